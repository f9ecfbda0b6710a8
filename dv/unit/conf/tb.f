+incdir+rtl
+incdir+dv/unit
rtl/mbp_pkg.sv
rtl/mbp_conf.sv
dv/unit/conf/tb_conf.sv
