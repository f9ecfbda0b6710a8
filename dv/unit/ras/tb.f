+incdir+rtl
+incdir+dv/unit
rtl/mbp_pkg.sv
rtl/mbp_ras.sv
dv/unit/ras/tb_ras.sv
