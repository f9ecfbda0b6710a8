+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_wpb_tags.sv
rtl/mbp_wpb.sv
