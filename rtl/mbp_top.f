+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_ram_1rw.sv
rtl/mbp_ram_1r1w.sv
rtl/mbp_ctrl.sv
rtl/mbp_hist_fold.sv
rtl/mbp_hist.sv
rtl/mbp_ras.sv
rtl/mbp_ubtb.sv
rtl/mbp_fetch_shape.sv
rtl/mbp_fetch_s2.sv
rtl/mbp_fetch_gen.sv
rtl/mbp_vpc.sv
rtl/mbp_btb.sv
rtl/mbp_tage_table.sv
rtl/mbp_tage.sv
rtl/mbp_ftq_repair.sv
rtl/mbp_ftq_reader.sv
rtl/mbp_ftq.sv
rtl/mbp_conf.sv
rtl/mbp_mpt_ulist.sv
rtl/mbp_mpt.sv
rtl/mbp_wpb_tags.sv
rtl/mbp_wpb.sv
rtl/mbp_pf.sv
rtl/mbp_train_pkg.sv
rtl/mbp_train_queue.sv
rtl/mbp_train_btb_apply.sv
rtl/mbp_train_bim_apply.sv
rtl/mbp_train_bim_history.sv
rtl/mbp_train_tag_apply.sv
rtl/mbp_train_vpc.sv
rtl/mbp_train_gen.sv
rtl/mbp_train.sv
rtl/mbp_top.sv
