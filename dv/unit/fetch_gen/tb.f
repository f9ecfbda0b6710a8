-f rtl/mbp_fetch_gen.f
rtl/mbp_vpc.sv
dv/unit/fetch_gen/tb_fetch_gen.sv
