+incdir+dv/model
+incdir+dv/tb
dv/model/mbp_model_pkg.sv
dv/model/mbp_model_vpc_pkg.sv
dv/model/mbp_model_check.sv
dv/model/mbp_model_bind.sv
dv/tb/mbp_tb_pkg.sv
dv/tb/mbp_tb_prog_pkg.sv
dv/tb/mbp_tb_icache.sv
dv/tb/mbp_tb_decoder.sv
dv/tb/mbp_tb_backend.sv
dv/tb/mbp_tb_monitor.sv
dv/tb/mbp_tb_backlog.sv
dv/tb/mbp_tb_cover.sv
dv/tb/tb_top.sv
