-f rtl/mbp_top.f
-f rtl/macros_sim.f
+incdir+dv/model
+incdir+dv/tb
dv/model/mbp_model_pkg.sv
dv/model/mbp_model_vpc_pkg.sv
dv/model/mbp_model_check.sv
dv/model/mbp_model_bind.sv
dv/model/tb_model.sv
