+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_ras.sv
dv/unit/ras/tb_ras.sv
