-f rtl/mbp_top.f
-f rtl/macros_sim.f
-f dv/tb/bench.f
