+incdir+rtl
+incdir+dv/unit
rtl/mbp_pkg.sv
rtl/mbp_ctrl.sv
dv/unit/ctrl/tb_ctrl.sv
