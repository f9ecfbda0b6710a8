-f rtl/mbp_tage.f
-f rtl/macros_sim.f
dv/unit/tage/tb_tage.sv
