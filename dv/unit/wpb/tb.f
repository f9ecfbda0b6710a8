+incdir+rtl
+incdir+dv/unit/wpb
rtl/mbp_pkg.sv
rtl/mbp_wpb_tags.sv
rtl/mbp_wpb.sv
dv/unit/wpb/tb_wpb.sv
