+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_ram_1r1w.sv
rtl/mbp_pf.sv
