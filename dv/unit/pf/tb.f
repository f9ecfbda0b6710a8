+incdir+rtl
rtl/mbp_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/mbp_ram_1r1w.sv
rtl/mbp_pf.sv
dv/unit/pf/tb_pf.sv
