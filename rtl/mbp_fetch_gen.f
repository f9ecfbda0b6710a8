+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_ram_1rw.sv
rtl/mbp_ram_1r1w.sv
rtl/mbp_fetch_shape.sv
rtl/mbp_fetch_s2.sv
rtl/mbp_ubtb.sv
rtl/mbp_fetch_gen.sv
