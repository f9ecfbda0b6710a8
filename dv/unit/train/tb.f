+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_ram_1rw.sv
rtl/mbp_btb.sv
rtl/mbp_tage_table.sv
rtl/mbp_tage.sv
rtl/mbp_train_pkg.sv
rtl/mbp_train_queue.sv
rtl/mbp_train_btb_apply.sv
rtl/mbp_train_bim_apply.sv
rtl/mbp_train_bim_history.sv
rtl/mbp_train_tag_apply.sv
rtl/mbp_train_vpc.sv
rtl/mbp_train_gen.sv
rtl/mbp_train.sv
-f rtl/macros_sim.f
dv/unit/train/tb_train.sv
