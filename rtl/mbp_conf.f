+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_conf.sv
