// Maracay-BPU top level

module mbp_top
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reset vector
    input pc_t reset_pc_i,

    // Fetch target to the I-cache
    output logic          fetch_valid_o,
    input  logic          fetch_ready_i,
    output fetch_target_t fetch_o,

    // Merge-point hint to rename
    output mp_hint_t [NumSlots-1:0] hint_o,

    // Instruction prefetch to the I-cache
    output logic      pf_valid_o,
    input  logic      pf_ready_i,
    output prefetch_t pf_o,

    // Predecode correction from the decoder
    input predecode_t predecode_i,

    // Back end
    input resolve_t     [ResolveWidth-1:0] resolve_i,
    input retire_t      [ RetireWidth-1:0] retire_i,
    input mp_stream_t                      mp_stream_i,
    input be_redirect_t                    be_redirect_i,

    // Register bus
    input  apb_req_t apb_i,
    output apb_rsp_t apb_o,

    // Performance events
    output events_t events_o
);

  // Control
  cfg_t                                    cfg;
  logic                                    pred_hold;
  logic                                    context_flush;
  logic                                    flush_req;
  logic                                    commit_pending;
  logic                                    train_idle;
  logic                                    init_busy;
  events_t          [UnitEventSources-1:0] unit_events;
  event_counts_t                           event_counts;
  event_counts_t                           mpt_event_counts;
  logic                                    ftq_refuse;
  logic                                    ftq_refuse_train;
  logic                                    ftq_full_train;

  // Prediction pipeline
  lookup_req_t                             lookup;
  bank_t                                   next_bank;
  btb_set_t                                btb_lookup_rsp;
  bim_row_t                                bim_lookup_row;
  bim_count_t                              bim_count;
  tage_slots_t                             tage_slots;
  tage_pred_t       [        NumSlots-1:0] tage_pred;
  hist_ckpt_t                              hist_ckpt;
  hist_upd_t                               hist_upd;
  hist_restore_t                           hist_restore;
  ras_ckpt_t                               ras_ckpt;
  ras_upd_t                                ras_upd;
  ras_restore_t                            ras_restore;
  ftq_enq_t                                ftq_enq;
  logic                                    ftq_enq_ready;
  logic                                    ftq_offer;
  ftq_idx_t                                ftq_enq_idx;
  ftq_squash_t                             ftq_squash;
  ftq_pf_enq_t                             ftq_pf_enq;
  ftq_ptr_t                                ftq_enq_ptr;
  ftq_ptr_t                                ftq_fetch_ptr;
  restart_t                                restart;

  // VPC walk
  logic                                    vpc_s1_want;
  logic                                    vpc_s1_read;
  offset_t                                 vpc_s1_offset;
  vpc_start_t                              vpc_start;
  logic                                    vpc_start_act;
  logic                                    vpc_abort;
  logic                                    ftq_enq_wait;
  ftq_fin_t                                ftq_fin;
  logic                                    vpc_busy;
  vpc_result_t                             vpc_result;
  vpc_lookup_t                             vpc_lookup;
  offset_t                                 vpc_offset;
  btb_set_t         [                 1:0] btb_vpc_rsp;
  tage_pred_t       [                 1:0] tage_vpc_pred;
  logic                                    vpc_active;
  logic             [                 1:0] vpc_walk_read;
  bank_t                                   vpc_walk_bank;
  tage_pred_t       [        NumSlots-1:0] s3_tage;
  // Confidence and merge-point structures
  conf_s3_t                                conf_s3;
  conf_slot_t       [        NumSlots-1:0] conf_decision;
  logic             [        NumSlots-1:0] mpt_lookup_valid;
  pc_t              [        NumSlots-1:0] mpt_lookup_pc;
  mp_lookup_t       [        NumSlots-1:0] mpt_lookup;
  mp_insert_t                              mp_insert;
  conf_upd_t                               conf_upd;
  mpt_change_t                             mpt_change;

  // Training
  logic                                    commit_valid;
  logic                                    commit_ready;
  ftq_commit_t                             commit;
  bank_steal_t                             steal;
  btb_addr_t                               btb_train_rd;
  btb_set_t                                btb_train_rd_data;
  btb_wr_t                                 btb_train_wr;
  btb_useful_wr_t                          btb_useful_wr;
  bim_addr_t                               bim_train_rd;
  bim_row_t                                bim_train_rd_data;
  bim_wr_t                                 bim_train_wr;
  tage_addr_t       [       NumTagged-1:0] tag_train_rd;
  tage_row_t        [       NumTagged-1:0] tag_train_rd_data;
  tage_wr_t         [       NumTagged-1:0] tag_train_wr;
  tage_addr_t       [       NumTagged-1:0] tag_useful_rd;
  tage_useful_row_t [       NumTagged-1:0] tag_useful_rd_data;
  tage_useful_wr_t  [       NumTagged-1:0] tag_useful_wr;
  use_alt_upd_t                            use_alt_upd;
  logic                                    tage_age;
  train_drop_t                             train_drop;
  logic             [  TrainDropWidth-1:0] train_drop_count;

  mbp_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_i           (apb_i),
      .apb_o           (apb_o),
      .cfg_o           (cfg),
      .init_busy_i     (init_busy),
      .flush_req_i     (flush_req),
      .commit_pending_i(commit_pending),
      .train_idle_i    (train_idle),
      .pred_hold_o     (pred_hold),
      .flush_o         (context_flush),
      .unit_events_i   (unit_events),
      .event_counts_i  (event_counts),
      .events_o        (events_o)
  );

  mbp_fetch_gen u_fetch_gen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .reset_pc_i     (reset_pc_i),
      .init_busy_i    (init_busy),
      .hold_i         (pred_hold),
      .flush_i        (context_flush),
      .restart_i      (restart),
      .steal_i        (steal),
      .lookup_o       (lookup),
      .next_bank_o    (next_bank),
      .btb_rsp_i      (btb_lookup_rsp),
      .bim_row_i      (bim_lookup_row),
      .bim_count_i    (bim_count),
      .tage_slots_o   (tage_slots),
      .tage_pred_i    (tage_pred),
      .hist_ckpt_i    (hist_ckpt),
      .hist_upd_o     (hist_upd),
      .hist_restore_o (hist_restore),
      .ras_ckpt_i     (ras_ckpt),
      .ras_upd_o      (ras_upd),
      .ras_restore_o  (ras_restore),
      .ftq_enq_o      (ftq_enq),
      .ftq_enq_ready_i(ftq_enq_ready),
      .ftq_offer_o    (ftq_offer),
      .ftq_enq_wait_o (ftq_enq_wait),
      .ftq_fin_o      (ftq_fin),
      .ftq_squash_i   (ftq_squash.valid),
      .vpc_s1_want_o  (vpc_s1_want),
      .vpc_s1_read_o  (vpc_s1_read),
      .vpc_s1_offset_o(vpc_s1_offset),
      .vpc_start_o    (vpc_start),
      .vpc_start_act_o(vpc_start_act),
      .vpc_abort_o    (vpc_abort),
      .vpc_busy_i     (vpc_busy),
      .vpc_result_i   (vpc_result),
      .vpc_walk_read_i(vpc_walk_read),
      .vpc_walk_bank_i(vpc_walk_bank),
      .s3_tage_o      (s3_tage),
      .conf_s3_o      (conf_s3),
      .conf_s3_i      (conf_decision),
      .events_o       (unit_events[0])
  );

  mbp_vpc u_vpc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s1_want_i   (vpc_s1_want),
      .s1_read_i   (vpc_s1_read),
      .lookup_i    (lookup),
      .s1_offset_i (vpc_s1_offset),
      .start_i     (vpc_start),
      .start_act_i (vpc_start_act),
      .abort_i     (vpc_abort),
      .tage_pred_i (s3_tage),
      .steal_i     (steal),
      .busy_o      (vpc_busy),
      .result_o    (vpc_result),
      .walk_read_o (vpc_walk_read),
      .walk_bank_o (vpc_walk_bank),
      .vpc_lookup_o(vpc_lookup),
      .vpc_offset_o(vpc_offset),
      .btb_rsp_i   (btb_vpc_rsp),
      .vpc_pred_i  (tage_vpc_pred),
      .active_o    (vpc_active)
  );

  mbp_hist u_hist (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .upd_i    (hist_upd),
      .restore_i(hist_restore),
      .ckpt_o   (hist_ckpt)
  );

  mbp_ras u_ras (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (context_flush),
      .upd_i    (ras_upd),
      .restore_i(ras_restore),
      .ckpt_o   (ras_ckpt)
  );

  mbp_btb u_btb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (context_flush),
      .lookup_i       (lookup),
      .lookup_rsp_o   (btb_lookup_rsp),
      .vpc_lookup_i   (vpc_lookup),
      .vpc_rsp_o      (btb_vpc_rsp),
      .train_rd_i     (btb_train_rd),
      .train_rd_data_o(btb_train_rd_data),
      .train_wr_i     (btb_train_wr),
      .useful_wr_i    (btb_useful_wr)
  );

  mbp_tage u_tage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .init_busy_o     (init_busy),
      .lookup_i        (lookup),
      .bim_row_o       (bim_lookup_row),
      .slots_i         (tage_slots),
      .pred_o          (tage_pred),
      .vpc_lookup_i    (vpc_lookup),
      .vpc_offset_i    (vpc_offset),
      .vpc_pred_o      (tage_vpc_pred),
      .bim_rd_i        (bim_train_rd),
      .bim_rd_data_o   (bim_train_rd_data),
      .bim_wr_i        (bim_train_wr),
      .tag_rd_i        (tag_train_rd),
      .tag_rd_data_o   (tag_train_rd_data),
      .tag_wr_i        (tag_train_wr),
      .useful_rd_i     (tag_useful_rd),
      .useful_rd_data_o(tag_useful_rd_data),
      .useful_wr_i     (tag_useful_wr),
      .use_alt_upd_i   (use_alt_upd),
      .age_i           (tage_age)
  );

  mbp_ftq u_ftq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .init_busy_i           (init_busy),
      .enq_i                 (ftq_enq),
      .enq_offer_i           (ftq_offer),
      .enq_ready_o           (ftq_enq_ready),
      .enq_idx_o             (ftq_enq_idx),
      .enq_wait_i            (ftq_enq_wait),
      .fin_i                 (ftq_fin),
      .fetch_valid_o         (fetch_valid_o),
      .fetch_ready_i         (fetch_ready_i),
      .fetch_o               (fetch_o),
      .hint_o                (hint_o),
      .predecode_i           (predecode_i),
      .resolve_i             (resolve_i),
      .retire_i              (retire_i),
      .be_redirect_i         (be_redirect_i),
      .restart_o             (restart),
      .commit_valid_o        (commit_valid),
      .commit_o              (commit),
      .commit_ready_i        (commit_ready),
      .commit_pending_o      (commit_pending),
      .squash_o              (ftq_squash),
      .pf_enq_o              (ftq_pf_enq),
      .enq_ptr_o             (ftq_enq_ptr),
      .fetch_ptr_o           (ftq_fetch_ptr),
      .flush_req_o           (flush_req),
      .events_o              (unit_events[1]),
      .evt_ftq_refuse_o      (ftq_refuse),
      .evt_ftq_refuse_train_o(ftq_refuse_train),
      .evt_ftq_full_train_o  (ftq_full_train)
  );

  mbp_train u_train (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .init_busy_i     (init_busy),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit),
      .commit_ready_o  (commit_ready),
      .lookup_i        (lookup),
      .next_bank_i     (next_bank),
      .steal_o         (steal),
      .vpc_lookup_i    (vpc_lookup),
      .vpc_active_i    (vpc_active),
      .btb_rd_o        (btb_train_rd),
      .btb_rd_data_i   (btb_train_rd_data),
      .btb_wr_o        (btb_train_wr),
      .btb_useful_wr_o (btb_useful_wr),
      .bim_rd_o        (bim_train_rd),
      .bim_rd_data_i   (bim_train_rd_data),
      .bim_wr_o        (bim_train_wr),
      .bim_count_o     (bim_count),
      .tag_rd_o        (tag_train_rd),
      .tag_rd_data_i   (tag_train_rd_data),
      .tag_wr_o        (tag_train_wr),
      .useful_rd_o     (tag_useful_rd),
      .useful_rd_data_i(tag_useful_rd_data),
      .useful_wr_o     (tag_useful_wr),
      .use_alt_upd_o   (use_alt_upd),
      .age_o           (tage_age),
      .idle_o          (train_idle),
      .drop_o          (train_drop),
      .drop_count_o    (train_drop_count),
      .events_o        (unit_events[2])
  );

  mbp_conf u_conf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .s3_i              (conf_s3),
      .s3_o              (conf_decision),
      .mpt_lookup_valid_o(mpt_lookup_valid),
      .mpt_lookup_pc_o   (mpt_lookup_pc),
      .mpt_lookup_i      (mpt_lookup),
      .commit_valid_i    (commit_valid),
      .commit_ready_i    (commit_ready),
      .commit_i          (commit),
      .upd_o             (conf_upd)
  );

  mbp_mpt u_mpt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .flush_i       (context_flush),
      .lookup_valid_i(mpt_lookup_valid),
      .lookup_pc_i   (mpt_lookup_pc),
      .lookup_o      (mpt_lookup),
      .insert_i      (mp_insert),
      .enq_i         (ftq_enq),
      .enq_ready_i   (ftq_enq_ready),
      .enq_idx_i     (ftq_enq_idx),
      .retire_i      (retire_i),
      .event_counts_o(mpt_event_counts),
      .change_o      (mpt_change)
  );

  // Add the training refusals to the merge-point counts
  always_comb begin
    event_counts            = mpt_event_counts;
    event_counts.train_drop = train_drop_count;
  end

  // Refusals of the FTQ as a source of their own
  always_comb begin
    unit_events[4]                  = '0;
    unit_events[4].ftq_refuse       = ftq_refuse;
    unit_events[4].ftq_refuse_train = ftq_refuse_train;
    unit_events[4].ftq_full_train   = ftq_full_train;
  end

  mbp_pf u_pf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .flush_i      (context_flush),
      .enq_i        (ftq_pf_enq),
      .enq_ptr_i    (ftq_enq_ptr),
      .fetch_ptr_i  (ftq_fetch_ptr),
      .fetch_valid_i(fetch_valid_o),
      .fetch_ready_i(fetch_ready_i),
      .squash_i     (ftq_squash),
      .pf_valid_o   (pf_valid_o),
      .pf_ready_i   (pf_ready_i),
      .pf_o         (pf_o),
      .events_o     (unit_events[5])
  );

  mbp_wpb u_wpb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (cfg),
      .flush_i (context_flush),
      .stream_i(mp_stream_i),
      .retire_i(retire_i),
      .squash_i(ftq_squash),
      .enq_i   (ftq_pf_enq),
      .insert_o(mp_insert),
      .events_o(unit_events[3])
  );

endmodule
