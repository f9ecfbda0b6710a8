+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_conf.sv
dv/unit/conf/tb_conf.sv
