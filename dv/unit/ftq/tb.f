+incdir+rtl
rtl/mbp_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/mbp_ram_1r1w.sv
rtl/mbp_ftq_repair.sv
rtl/mbp_ftq_reader.sv
rtl/mbp_ftq.sv
dv/unit/ftq/tb_ftq.sv
