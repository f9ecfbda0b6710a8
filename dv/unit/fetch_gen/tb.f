-f rtl/mbp_fetch_gen.f
dv/unit/fetch_gen/tb_fetch_gen.sv
