+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_train_pkg.sv
rtl/mbp_train_queue.sv
rtl/mbp_train_btb_apply.sv
rtl/mbp_train_bim_apply.sv
rtl/mbp_train_bim_history.sv
rtl/mbp_train_tag_apply.sv
rtl/mbp_train_vpc.sv
rtl/mbp_train_gen.sv
rtl/mbp_train.sv
