rtl/mbp_pkg.sv
+incdir+dv/model
dv/model/mbp_model_pkg.sv
dv/model/tb_model_pf.sv
