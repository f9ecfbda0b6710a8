// Confidence and cost

`include "mbp_assert.svh"

module mbp_conf
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the latency, hint and merge-point enable fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decision at s3
    // Only the JRS fold of the history and the provider fields of the predictions are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  conf_s3_t                  s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output conf_slot_t [NumSlots-1:0] s3_o,

    // Merge-point table lookup
    output logic       [NumSlots-1:0] mpt_lookup_valid_o,
    output pc_t        [NumSlots-1:0] mpt_lookup_pc_o,
    input  mp_lookup_t [NumSlots-1:0] mpt_lookup_i,

    // Training at commit
    input  logic        commit_valid_i,
    input  logic        commit_ready_i,
    // Only the block records, the JRS fold and the resolve latencies are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ftq_commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output conf_upd_t   upd_o
);

  localparam jrs_ctr_t JrsMax = '1;
  localparam int unsigned DiffWidth = BltAvgWidth + 1;
  localparam int unsigned BltBanks = 4;
  localparam int unsigned BltBankWidth = $clog2(BltBanks);
  localparam int unsigned BltRowWidth = BltIdxWidth - BltBankWidth;

  typedef logic signed [DiffWidth-1:0] blt_diff_t;

  // Provider counter is weak, by the table that provided it
  function automatic logic weak_of(input logic [ProviderWidth-1:0] provider,
                                   input logic [TageCtrWidth-1:0] ctr);
    if (provider == '0) return ctr inside {3'd1, 3'd2};
    return ctr inside {3'd3, 3'd4};
  endfunction

  // Move the average toward the sample, with an arithmetic shift
  function automatic blt_avg_t blt_step_direct(input blt_avg_t avg, input latency_t sample,
                                               input logic [3:0] weight);
    blt_diff_t diff;
    blt_diff_t step;
    diff = blt_diff_t'({1'b0, sample, 4'b0}) - blt_diff_t'({1'b0, avg});
    step = diff >>> weight;
    return blt_avg_t'(blt_diff_t'({1'b0, avg}) + step);
  endfunction

  // Compute the same step as avg - (avg >> weight) + (target >> weight) - borrow, where the
  // borrow comes from the bits shifted out. Only avg arrives late, from the table read, so the
  // shifted target and the mask do not wait for it and the sum needs one adder instead of two.
  function automatic blt_avg_t blt_step(input blt_avg_t avg, input latency_t sample,
                                        input logic [3:0] weight);
    blt_avg_t target;
    blt_avg_t mask;
    blt_avg_t drop;
    blt_avg_t rise;
    logic     borrow;
    target = {sample, 4'b0};
    mask   = blt_avg_t'((1 << weight) - 1);
    drop   = avg >> weight;
    rise   = target >> weight;
    borrow = (target & mask) < (avg & mask);
    return avg + ~drop + rise + blt_avg_t'(!borrow);
  endfunction

  // Tables
  jrs_ctr_t [JrsEntries-1:0] jrs_q;
  blt_avg_t [BltEntries-1:0] blt_q;

  // ---------------------------------------------------------------------------
  // s3 decision
  // ---------------------------------------------------------------------------

  pc_t      [  NumSlots-1:0] slot_pc;
  logic     [  NumSlots-1:0] slot_active;
  jrs_ctr_t [  NumSlots-1:0] slot_jrs;
  blt_avg_t [  NumSlots-1:0] slot_avg;
  conf_e    [  NumSlots-1:0] slot_conf;
  logic     [  NumSlots-1:0] slot_slow;
  logic     [  NumSlots-1:0] slot_pick_mp;
  logic     [  NumSlots-1:0] slot_used;
  logic     [  NumSlots-1:0] slot_hint;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_pc[s]     = {region_of(s3_i.start_pc), s3_i.offset[s]};
      slot_active[s] = s3_i.valid && s3_i.cond[s];
      slot_jrs[s]    = jrs_q[jrs_idx_of(slot_pc[s], s3_i.hist)];
      slot_avg[s]    = blt_q[blt_idx_of(slot_pc[s])];
    end
  end

  assign mpt_lookup_valid_o = slot_active;
  assign mpt_lookup_pc_o    = slot_pc;

  // Bucket each slot by confidence and latency
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      if (weak_of(s3_i.tage[s].provider, s3_i.tage[s].provider_ctr)) slot_conf[s] = ConfLow;
      else if (slot_jrs[s] == JrsMax) slot_conf[s] = ConfHigh;
      else slot_conf[s] = ConfMed;
      slot_slow[s] = slot_avg[s] >= cfg_i.lat_threshold;
      slot_pick_mp[s] = (slot_conf[s] == ConfLow) || ((slot_conf[s] == ConfMed) && slot_slow[s]);
      slot_used[s] = slot_active[s] && slot_pick_mp[s] && mpt_lookup_i[s].hit;
      slot_hint[s] = slot_used[s] && cfg_i.mpp_en && (mpt_lookup_i[s].conf >= cfg_i.hint_conf);
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      s3_o[s]      = '0;
      s3_o[s].conf = slot_active[s] ? slot_conf[s] : ConfNone;
      if (slot_used[s]) begin
        s3_o[s].mp.used = 1'b1;
        s3_o[s].mp.set  = mpt_set_of(slot_pc[s]);
        s3_o[s].mp.way  = mpt_lookup_i[s].way;
        s3_o[s].mp.gen  = mpt_lookup_i[s].gen;
      end
      if (slot_hint[s]) begin
        s3_o[s].hint.valid    = 1'b1;
        s3_o[s].hint.offset   = s3_i.offset[s];
        s3_o[s].hint.merge_pc = mpt_lookup_i[s].merge_pc;
        s3_o[s].hint.distance = mpt_lookup_i[s].distance;
        s3_o[s].hint.reg_vec  = mpt_lookup_i[s].reg_vec;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Training
  // ---------------------------------------------------------------------------

  // The handshake is registered first and the tables are read and written in the next cycle,
  // so the commit data from the FTQ's RAMs only reach a flop in the handshake cycle.
  logic                        train_valid_q;
  ftq_idx_t                    train_ftq_idx_q;
  logic       [NumRecords-1:0] train_jrs_q;
  jrs_idx_t   [NumRecords-1:0] train_jrs_idx_q;
  logic       [NumRecords-1:0] train_right_q;
  logic       [NumRecords-1:0] train_blt_q;
  blt_idx_t   [NumRecords-1:0] train_blt_idx_q;
  latency_t   [NumRecords-1:0] train_sample_q;

  logic                        commit_fire;
  rec_train_t                  commit_rec;
  pc_t        [NumRecords-1:0] commit_pc;

  assign commit_fire = commit_valid_i && commit_ready_i;
  assign commit_rec  = rec_train_of(commit_i.block);

  // Only conditional records train here, and rec_train_of already folds the trained flag into cond
  logic unused_trained;
  assign unused_trained = ^commit_rec.trained;

  always_comb begin
    for (int r = 0; r < NumRecords; r++) begin
      commit_pc[r] = {region_of(commit_i.block.start_pc), commit_i.block.rec[r].offset};
    end
  end

  // Capture which records train each table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_valid_q <= 1'b0;
      train_jrs_q   <= '0;
      train_blt_q   <= '0;
    end else begin
      train_valid_q <= commit_fire;
      for (int r = 0; r < NumRecords; r++) begin
        train_jrs_q[r] <= commit_fire && commit_rec.cond[r];
        train_blt_q[r] <= commit_fire && commit_rec.cond[r] && commit_i.resolve[r].resolved;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_fire) begin
      train_ftq_idx_q <= commit_i.idx;
      for (int r = 0; r < NumRecords; r++) begin
        train_jrs_idx_q[r] <= jrs_idx_of(commit_pc[r], commit_i.ckpt.hist);
        train_right_q[r]   <= commit_i.block.rec[r].pred_taken == commit_rec.taken[r];
        train_blt_idx_q[r] <= blt_idx_of(commit_pc[r]);
        train_sample_q[r]  <= commit_i.resolve[r].latency;
      end
    end
  end

  // Compute the new counter and average of each record
  jrs_ctr_t [NumRecords-1:0]                   jrs_old;
  jrs_ctr_t [NumRecords-1:0]                   jrs_new;
  blt_avg_t [  BltBanks-1:0][  NumRecords-1:0] blt_bank_new;
  blt_avg_t [NumRecords-1:0]                   blt_new;
  logic     [NumRecords-1:0][BltBankWidth-1:0] blt_bank;
  logic     [NumRecords-1:0][ BltRowWidth-1:0] blt_row;

  always_comb begin
    for (int r = 0; r < NumRecords; r++) begin
      jrs_old[r] = jrs_q[train_jrs_idx_q[r]];
      if (!train_right_q[r]) jrs_new[r] = '0;
      else if (jrs_old[r] == JrsMax) jrs_new[r] = JrsMax;
      else jrs_new[r] = jrs_old[r] + jrs_ctr_t'(1);
    end
  end

  // Step the average in each bank of 64 entries, so every copy reads a quarter of the table and
  // drives only the entries of its own bank
  always_comb begin
    for (int r = 0; r < NumRecords; r++) begin
      {blt_bank[r], blt_row[r]} = train_blt_idx_q[r];
      for (int b = 0; b < BltBanks; b++) begin
        blt_bank_new[b][r] =
            blt_step(blt_q[{BltBankWidth'(b), blt_row[r]}], train_sample_q[r], cfg_i.lat_weight);
      end
    end
  end

  // Step the average once more from the whole table for the update port. The bank copies drive
  // 64 registers each, and taking the port from them put that load and a bank mux on the path
  // from LATENCY.WEIGHT.
  always_comb begin
    for (int r = 0; r < NumRecords; r++) begin
      blt_new[r] = blt_step(blt_q[train_blt_idx_q[r]], train_sample_q[r], cfg_i.lat_weight);
    end
  end

  // Write in record order, so a later record naming the same entry is kept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jrs_q <= '0;
      blt_q <= '0;
    end else begin
      for (int r = 0; r < NumRecords; r++) begin
        if (train_jrs_q[r]) jrs_q[train_jrs_idx_q[r]] <= jrs_new[r];
        for (int b = 0; b < BltBanks; b++) begin
          if (train_blt_q[r] && blt_bank[r] == BltBankWidth'(b)) begin
            blt_q[{BltBankWidth'(b), blt_row[r]}] <= blt_bank_new[b][r];
          end
        end
      end
    end
  end

  // Show every write to the reference model
  always_comb begin
    upd_o           = '0;
    upd_o.ftq_idx   = train_valid_q ? train_ftq_idx_q : '0;
    upd_o.jrs_valid = train_jrs_q;
    upd_o.blt_valid = train_blt_q;
    for (int r = 0; r < NumRecords; r++) begin
      if (train_jrs_q[r]) begin
        upd_o.jrs_idx[r] = train_jrs_idx_q[r];
        upd_o.jrs_ctr[r] = jrs_new[r];
      end
      if (train_blt_q[r]) begin
        upd_o.blt_idx[r] = train_blt_idx_q[r];
        upd_o.blt_avg[r] = blt_new[r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MBP_ASSERT_KNOWN(CommitKnown, {commit_valid_i, commit_ready_i}, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(S3ValidKnown, s3_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(TrainKnown, {train_jrs_q, train_blt_q}, clk_i, rst_ni)
  `MBP_ASSERT(TrainOnlyAfterCommit, (|{train_jrs_q, train_blt_q}) |-> train_valid_q, clk_i, rst_ni)

  for (genvar r = 0; r < NumRecords; r++) begin : g_step_check
    `MBP_ASSERT(BltStepExact,
                train_blt_q[r] |-> blt_new[r] == blt_step_direct(
                    blt_q[train_blt_idx_q[r]], train_sample_q[r], cfg_i.lat_weight
                ),
                clk_i, rst_ni)
  end

  // Records of one block sit at different offsets, so they name different entries
  for (genvar a = 0; a < NumRecords; a++) begin : g_distinct
    for (genvar b = a + 1; b < NumRecords; b++) begin : g_pair
      `MBP_ASSERT_NEVER(
          JrsWritesDistinct,
          train_jrs_q[a] && train_jrs_q[b] && (train_jrs_idx_q[a] == train_jrs_idx_q[b]), clk_i,
          rst_ni)
      `MBP_ASSERT_NEVER(
          BltWritesDistinct,
          train_blt_q[a] && train_blt_q[b] && (train_blt_idx_q[a] == train_blt_idx_q[b]), clk_i,
          rst_ni)
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    `MBP_ASSERT(HintNeedsUse, s3_o[s].hint.valid |-> s3_o[s].mp.used, clk_i, rst_ni)
    `MBP_ASSERT(UseNeedsConditional, s3_o[s].mp.used |-> s3_o[s].conf != ConfNone, clk_i, rst_ni)
    `MBP_ASSERT(HighNeverUsed, s3_o[s].mp.used |-> s3_o[s].conf != ConfHigh, clk_i, rst_ni)
  end

endmodule
