// Reference model checker

module mbp_model_check
  import mbp_pkg::*;
  import mbp_model_pkg::*;
  import mbp_model_vpc_pkg::*;
#(
    parameter int unsigned PrintedErrors = 50
) (
    input logic clk_i,
    input logic rst_ni,
    input pc_t  reset_pc_i,

    // Ports
    input logic                             fetch_valid_o,
    input logic                             fetch_ready_i,
    input fetch_target_t                    fetch_o,
    input mp_hint_t      [    NumSlots-1:0] hint_o,
    input predecode_t                       predecode_i,
    input resolve_t      [ResolveWidth-1:0] resolve_i,
    input retire_t       [ RetireWidth-1:0] retire_i,
    input mp_stream_t                       mp_stream_i,
    input be_redirect_t                     be_redirect_i,
    input events_t                          events_o,

    // Control
    input cfg_t cfg,
    input logic init_busy,
    input logic context_flush,

    // Prediction pipeline
    input lookup_req_t   lookup,
    input bank_steal_t   steal,
    input hist_upd_t     hist_upd,
    input hist_restore_t hist_restore,
    input ras_upd_t      ras_upd,
    input ras_restore_t  ras_restore,
    input ftq_enq_t      ftq_enq,
    input logic          ftq_enq_ready,
    input restart_t      restart,
    input vpc_lookup_t   vpc_lookup,

    // Training
    input logic                            commit_valid,
    input ftq_commit_t                     commit,
    input logic                            commit_ready,
    input btb_wr_t                         btb_train_wr,
    input btb_useful_wr_t                  btb_useful_wr,
    input bim_wr_t                         bim_train_wr,
    input tage_wr_t        [NumTagged-1:0] tag_train_wr,
    input tage_useful_wr_t [NumTagged-1:0] tag_useful_wr,
    input use_alt_upd_t                    use_alt_upd,
    input logic                            tage_age,
    input train_drop_t                     train_drop,
    input event_counts_t                   event_counts,

    // Merge-point nets. A net that mbp_top lacks stays unknown, and its group reports
    // that the check cannot run.
    input ftq_idx_t    ftq_enq_idx = 'x,
    input mp_insert_t  mp_insert = 'x,
    input conf_upd_t   conf_upd = 'x,
    input mpt_change_t mpt_change = 'x,

    // Early FTQ write of a walked block. Without these nets the model expects every walk to
    // have decided by its block's FTQ write, and reports a block that it expects to wait.
    input logic     ftq_enq_wait = 'x,
    input ftq_fin_t ftq_fin = 'x,

    // Walk reads and holds in progress
    input logic vpc_active = 'x,

    // Prefetch port, register bus and the FTQ's squash. Without the prefetch nets the pf
    // group reports that it cannot run.
    input logic        pf_valid_o = 'x,
    input logic        pf_ready_i = 'x,
    input prefetch_t   pf_o = 'x,
    input apb_req_t    apb_i,
    input apb_rsp_t    apb_o,
    input ftq_squash_t ftq_squash = 'x
);

  mbp_model     model;
  mbp_model_vpc vpc_model;
  bit           walking;
  bit           finished;

  // Select check groups
  initial begin
    string on_list;
    string off_list;
    vpc_model = new();
    model    = vpc_model;
    model.print_limit = PrintedErrors;
    walking  = 1'b1;
    finished = 1'b0;
    model.verbose = $test$plusargs("model_verbose");
    on_list  = "";
    off_list = "";
    for (int i = 0; i < NumChecks; i++) begin
      string name;
      name = check_name(check_e'(i));
      if ($test$plusargs({"model_off_", name})) begin
        if (check_e'(i) == ChkPf) $display("model: the pf group stays on, +model_off_pf ignored");
        else model.enabled[i] = 1'b0;
      end
      if ($test$plusargs({"model_on_", name})) model.enabled[i] = 1'b1;
      if (model.enabled[i]) on_list = {on_list, " ", name};
      else off_list = {off_list, " ", name};
    end
    $display("model: checks enabled:%s", on_list);
    $display("model: checks disabled:%s", (off_list == "") ? " none" : off_list);
  end

  // Follow the unit once per cycle
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vpc_model.end_walks();
      model.reset();
      walking <= 1'b1;
    end else begin
      model_snap snap;
      ftq_block_t pf_block;
      pf_cycle_t pf_in;
      logic [NumTagged-1:0] tag_valid;
      logic [NumTagged-1:0] useful_valid;
      model.cycle++;
      vpc_model.vpc_en_last = model.cfg.vpc_en;
      model.set_cfg(cfg);
      model.ubtb_apply();
      snap = null;
      pf_block = ftq_enq.block;

      if (init_busy) begin
        model.on_requests(resolve_i, predecode_i, be_redirect_i, 1'b1);
      end else begin
        if (walking) begin
          model.walk_done(reset_pc_i);
          walking <= 1'b0;
        end

        // Table changes that landed last cycle
        model.mpp.check_change(mpt_change, !$isunknown(mpt_change.flush));

        // Ports first, so requests of this cycle squash this cycle's writes
        model.on_offer(fetch_valid_o, fetch_o, fetch_ready_i);
        if (fetch_valid_o && fetch_ready_i) begin
          model.on_hint(hint_o);
          model.on_fetch(fetch_o);
        end else begin
          for (int s = 0; s < NumSlots; s++)
          if (hint_o[s].valid)
            model.report(ChkMerge, $sformatf("hint on slot %0d without a transfer", s));
        end
        model.mpp.begin_cycle(context_flush);
        model.on_retire(retire_i);
        model.on_requests(resolve_i, predecode_i, be_redirect_i, 1'b0);

        // Lookup issue, FTQ write and restart
        if (ras_restore.valid) model.on_ras_restore(ras_restore, hist_restore.ckpt, restart.valid);
        if (lookup.valid && !(steal.valid && steal.bank == lookup.bank))
          snap = model.on_lookup(lookup, hist_upd, ras_upd, hist_restore.valid || restart.valid);
        if (vpc_lookup.valid != '0) model.on_vpc_lookup(vpc_lookup);
        vpc_model.check_slot1(snap, lookup.valid && snap == null, vpc_active);
        vpc_model.on_steal(steal);
        if (ftq_enq.valid && ftq_enq_ready) begin
          longint unsigned enq_before;
          enq_before = model.enq_ptr;
          model.mpp.record_enq($isunknown(ftq_enq_idx) ? ftq_idx_t'(model.enq_ptr) : ftq_enq_idx,
                               ftq_enq);
          model.enq_wait = ftq_enq_wait;
          model.on_enq(ftq_enq);

          // The prefetch copy takes the block as the model predicted it. A block that the
          // model drops under a repair is removed again before the scan can read it.
          if (model.enq_ptr != enq_before) pf_block = model.ftq[enq_before%FtqDepth].block;
        end
        if (ftq_fin.valid === 1'b1 || ftq_fin.drop === 1'b1)
          vpc_model.on_fin(ftq_fin, context_flush);
        if (restart.valid) model.on_restart(restart);
        if (snap != null) model.keep_lookup(snap);

        // Unknown control bits hide transfers from the model, reported once each
        for (int t = 0; t < NumTagged; t++) begin
          tag_valid[t]    = tag_train_wr[t].valid;
          useful_valid[t] = tag_useful_wr[t].valid;
        end
        if ($isunknown(
                {
                  lookup.valid,
                  ftq_enq.valid,
                  ftq_enq_ready,
                  restart.valid,
                  commit_valid,
                  commit_ready,
                  btb_train_wr.valid,
                  btb_useful_wr.valid,
                  bim_train_wr.valid,
                  use_alt_upd.valid,
                  tage_age,
                  tag_valid,
                  useful_valid,
                  train_drop.valid,
                  events_o.train_drop
                }
            )) begin
          unknown_once(0, ChkEnq, $isunknown({lookup.valid, ftq_enq.valid, ftq_enq_ready}),
                       "lookup or FTQ write valid");
          unknown_once(1, ChkRestart, $isunknown(restart.valid), "restart valid");
          unknown_once(2, ChkCommit, $isunknown({commit_valid, commit_ready}), "commit handshake");
          unknown_once(3, ChkBtb, $isunknown(btb_train_wr.valid), "BTB write valid");
          unknown_once(4, ChkBtb, $isunknown(btb_useful_wr.valid), "BTB usefulness write valid");
          unknown_once(5, ChkBim, $isunknown(bim_train_wr.valid), "bimodal write valid");
          for (int t = 0; t < NumTagged; t++) begin
            unknown_once(6, ChkTag, $isunknown(tag_train_wr[t].valid), "tagged write valid");
            unknown_once(7, ChkTagUseful, $isunknown(tag_useful_wr[t].valid),
                         "tagged usefulness write valid");
          end
          unknown_once(8, ChkUseAlt, $isunknown({use_alt_upd.valid, tage_age}),
                       "use-alternate or aging pulse");
          unknown_once(9, ChkDrop, $isunknown({train_drop.valid, events_o.train_drop}),
                       "queue refusal or train_drop pulse");
        end

        // Commit, refusals and table writes
        if (commit_valid && commit_ready) model.on_commit(commit);
        unknown_once(10, ChkDrop, $isunknown(event_counts.train_drop), "train_drop count");
        model.on_train_drop(train_drop, event_counts.train_drop, events_o.train_drop);
        if (btb_train_wr.valid) model.on_btb_write(btb_train_wr);
        if (btb_useful_wr.valid) model.on_btb_useful(btb_useful_wr);
        if (bim_train_wr.valid) model.on_bim_write(bim_train_wr);
        for (int t = 0; t < NumTagged; t++) begin
          if (tag_useful_wr[t].valid) model.on_tag_useful(t, tag_useful_wr[t]);
        end
        for (int t = 0; t < NumTagged; t++) begin
          if (tag_train_wr[t].valid) model.on_tag_write(t, tag_train_wr[t]);
        end
        if (use_alt_upd.valid) model.on_use_alt(use_alt_upd.inc);
        if (tage_age) model.on_age();
        if (context_flush) model.context_flush();
        model.vpc_events(events_o);

        // Merge-point stream, then the writes that land at the end of the cycle
        model.mpp.on_stream(mp_stream_i, retire_i);
        model.mpp.train_tables(conf_upd, !$isunknown({conf_upd.jrs_valid, conf_upd.blt_valid}));
        model.mpp.table_cycle(retire_i);
        model.mpp.check_insert(mp_insert, !$isunknown(mp_insert.valid));
        model.mpp.on_events(events_o);
        model.on_ftq_refuse(events_o, ftq_enq.valid, ftq_enq_ready);
      end

      // Prefetch unit, from the FTQ side of this cycle
      if ($isunknown(ftq_squash.valid)) model.pf.unknown_once(3, "ftq_squash");
      pf_in               = '0;
      pf_in.flush         = context_flush === 1'b1;
      pf_in.squash        = ftq_squash;
      pf_in.squash.valid  = ftq_squash.valid === 1'b1;
      pf_in.fetch_fire    = fetch_valid_o === 1'b1 && fetch_ready_i === 1'b1;
      pf_in.fetch_idx     = fetch_o.ftq_idx;
      pf_in.enq_fire      = ftq_enq.valid === 1'b1 && ftq_enq_ready === 1'b1;
      pf_in.enq_idx_known = !$isunknown(ftq_enq_idx);
      pf_in.enq_idx       = ftq_enq_idx;
      pf_in.enq_wait      = ftq_enq_wait === 1'b1;
      pf_in.enq_pc        = pf_block.start_pc;
      pf_in.enq_straddle  = pf_block.straddle;
      pf_in.enq_asid      = pf_block.asid;
      pf_in.enq_priv      = pf_block.priv;
      pf_in.fin_redirect  = ftq_fin.valid === 1'b1 && ftq_fin.redirect === 1'b1;
      pf_in.fin_drop      = ftq_fin.drop === 1'b1;
      pf_in.apb           = apb_i;
      pf_in.pready        = apb_o.pready === 1'b1;
      pf_in.ready         = pf_ready_i;
      model.pf.step(pf_in, pf_valid_o, pf_o, events_o);

    end
  end

  // One live misprediction tags the merge-point state. An insert comes three cycles after
  // the retirement that found it, so it must name the episode of that cycle, and each
  // episode inserts at most once.
  localparam int unsigned InsertDelay = 3;

  logic                         episode_q;
  pc_t                          episode_pc_q;
  logic [           15:0]       episode_seq_q;
  logic [InsertDelay-1:0]       episode_d;
  pc_t  [InsertDelay-1:0]       episode_pc_d;
  logic [InsertDelay-1:0][15:0] episode_seq_d;
  logic [           15:0]       inserted_seq_q;
  logic                         inserted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      episode_q      <= 1'b0;
      episode_pc_q   <= '0;
      episode_seq_q  <= '0;
      episode_d      <= '0;
      episode_pc_d   <= '0;
      episode_seq_d  <= '0;
      inserted_seq_q <= '0;
      inserted_q     <= 1'b0;
    end else begin
      episode_d     <= {episode_d[InsertDelay-2:0], episode_q};
      episode_pc_d  <= {episode_pc_d[InsertDelay-2:0], episode_pc_q};
      episode_seq_d <= {episode_seq_d[InsertDelay-2:0], episode_seq_q};
      if (context_flush) begin
        episode_q <= 1'b0;
      end else if (!init_busy && mp_stream_i.valid && mp_stream_i.start) begin
        episode_q     <= mp_stream_i.cond && cfg.mpp_en;
        episode_pc_q  <= mp_stream_i.br_pc;
        episode_seq_q <= episode_seq_q + 1'b1;
      end
      if (mp_insert.valid === 1'b1) begin
        inserted_q     <= 1'b1;
        inserted_seq_q <= episode_seq_d[InsertDelay-1];
      end
    end
  end

  a_insert_one_episode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || init_busy)
      mp_insert.valid === 1'b1 |-> episode_d[InsertDelay-1] &&
          mp_insert.br_pc == episode_pc_d[InsertDelay-1] &&
          !(inserted_q && inserted_seq_q == episode_seq_d[InsertDelay-1]))
  else
    model.report(ChkMpTag, $sformatf(
                 "insert of %h names no episode live at its merge, or one that already inserted",
                 mp_insert.br_pc
                 ));

  bit unknown_seen[11];

  function automatic void unknown_once(int index, check_e group, bit unknown, string what);
    if (!unknown || unknown_seen[index]) return;
    unknown_seen[index] = 1'b1;
    model.report(group, $sformatf("%s is unknown (reported once)", what));
  endfunction

  // End-of-test check, called by the testbench
  function automatic int unsigned finish();
    model.final_check();
    model.summary();
    finished = 1'b1;
    return model.error_total;
  endfunction

  final begin
    if (!finished) model.summary();
  end

endmodule
