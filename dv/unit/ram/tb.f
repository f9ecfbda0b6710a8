+incdir+rtl
+incdir+dv/unit
rtl/mbp_ram_1rw.sv
rtl/mbp_ram_1r1w.sv
-f rtl/macros_sim.f
dv/unit/ram/tb_ram.sv
