// Training arbiter unit testbench

`timescale 1ns / 1ps

module tb_train;
  import mbp_pkg::*;
  import mbp_train_pkg::BimHistDepth;

  // Aging every 128 trained conditionals keeps the plane clears in reach of a short run
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned NumRegions = 48;
  localparam int unsigned NumHists = 6;
  localparam int unsigned NumQueueSlots = NumTagged + 2;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned IdleBound = 3000;
  localparam int unsigned StarveLimit = 16;
  localparam int unsigned StarveSlack = 4;
  // Cycles from the starvation limit to the access: the place against the limit is decided one
  // cycle ahead, and the access is chosen in the cycle before it
  localparam int unsigned HurryCycles = 2;
  localparam int unsigned FlopLimits[3] = '{8, 16, 32};

  // -------------------------------------------------------------------------
  // Design under test with the real BTB and TAGE
  // -------------------------------------------------------------------------

  logic                                  clk;
  logic                                  rst_n;
  cfg_t                                  cfg;
  logic                                  init_busy;
  logic                                  commit_valid;
  logic                                  commit_ready;
  ftq_commit_t                           commit;
  lookup_req_t                           lookup;
  bank_t                                 next_bank;
  bank_steal_t                           steal;
  vpc_lookup_t                           vpc_lookup;
  logic                                  vpc_active;
  btb_addr_t                             btb_rd;
  btb_set_t                              btb_rd_data;
  btb_wr_t                               btb_wr;
  btb_useful_wr_t                        btb_useful_wr;
  bim_addr_t                             bim_rd;
  bim_row_t                              bim_rd_data;
  bim_wr_t                               bim_wr;
  bim_count_t                            bim_count;
  tage_addr_t       [     NumTagged-1:0] tag_rd;
  tage_row_t        [     NumTagged-1:0] tag_rd_data;
  tage_wr_t         [     NumTagged-1:0] tag_wr;
  tage_addr_t       [     NumTagged-1:0] useful_rd;
  tage_useful_row_t [     NumTagged-1:0] useful_rd_data;
  tage_useful_wr_t  [     NumTagged-1:0] useful_wr;
  use_alt_upd_t                          use_alt_upd;
  logic                                  age;
  logic                                  idle;
  train_drop_t                           train_drop;
  logic             [TrainDropWidth-1:0] drop_count;
  events_t                               events;
  btb_set_t                              btb_lookup_rsp;
  bim_row_t                              bim_lookup_row;
  tage_pred_t       [      NumSlots-1:0] tage_pred;

  mbp_train #(
      .AgeWidth(AgeWidth)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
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
      .btb_rd_o        (btb_rd),
      .btb_rd_data_i   (btb_rd_data),
      .btb_wr_o        (btb_wr),
      .btb_useful_wr_o (btb_useful_wr),
      .bim_rd_o        (bim_rd),
      .bim_rd_data_i   (bim_rd_data),
      .bim_wr_o        (bim_wr),
      .bim_count_o     (bim_count),
      .tag_rd_o        (tag_rd),
      .tag_rd_data_i   (tag_rd_data),
      .tag_wr_o        (tag_wr),
      .useful_rd_o     (useful_rd),
      .useful_rd_data_i(useful_rd_data),
      .useful_wr_o     (useful_wr),
      .use_alt_upd_o   (use_alt_upd),
      .age_o           (age),
      .idle_o          (idle),
      .drop_o          (train_drop),
      .drop_count_o    (drop_count),
      .events_o        (events)
  );

  mbp_btb u_btb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (1'b0),
      .lookup_i       (lookup),
      .lookup_rsp_o   (btb_lookup_rsp),
      .vpc_lookup_i   (vpc_lookup),
      .vpc_rsp_o      (),
      .train_rd_i     (btb_rd),
      .train_rd_data_o(btb_rd_data),
      .train_wr_i     (btb_wr),
      .useful_wr_i    (btb_useful_wr)
  );

  mbp_tage u_tage (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .init_busy_o     (init_busy),
      .lookup_i        (lookup),
      .bim_row_o       (bim_lookup_row),
      .vpc_lookup_i    (vpc_lookup),
      .vpc_offset_i    ('0),
      .vpc_pred_o      (),
      .slots_i         ('0),
      .pred_o          (tage_pred),
      .bim_rd_i        (bim_rd),
      .bim_rd_data_o   (bim_rd_data),
      .bim_wr_i        (bim_wr),
      .tag_rd_i        (tag_rd),
      .tag_rd_data_o   (tag_rd_data),
      .tag_wr_i        (tag_wr),
      .useful_rd_i     (useful_rd),
      .useful_rd_data_o(useful_rd_data),
      .useful_wr_i     (useful_wr),
      .use_alt_upd_i   (use_alt_upd),
      .age_i           (age)
  );

  // -------------------------------------------------------------------------
  // Clock, watchdog and verdict
  // -------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors, last: %s", msg);
      $fatal(1, "too many errors");
    end
  endfunction

  // -------------------------------------------------------------------------
  // Reference model of the tables, written from the training rules
  // -------------------------------------------------------------------------

  typedef struct packed {
    btb_entry_t [BtbWays-1:0] way;
    logic [BtbWays-1:0]       valid;
  } btb_canon_t;

  typedef logic [BtbWays-1:0][BtbUsefulWidth-1:0] btb_useful_t;

  bim_row_t         m_bim                 [ NumBanks] [BimRowsPerBank];
  tage_row_t        m_tag                 [NumTagged] [      NumBanks] [TageSetsPerBank];
  tage_useful_row_t m_tuse                [NumTagged] [      NumBanks] [TageSetsPerBank];
  btb_canon_t       m_btb                 [ NumBanks] [BtbSetsPerBank];
  btb_useful_t      m_buse                [ NumBanks] [BtbSetsPerBank];
  int unsigned      m_use_alt;
  int unsigned      m_age_count;
  bit               m_age_low;

  // Rows as written through the ports
  bim_row_t         o_bim                 [ NumBanks] [BimRowsPerBank];
  tage_row_t        o_tag                 [NumTagged] [      NumBanks] [TageSetsPerBank];
  tage_useful_row_t o_tuse                [NumTagged] [      NumBanks] [TageSetsPerBank];
  btb_canon_t       o_btb                 [ NumBanks] [BtbSetsPerBank];
  btb_useful_t      o_buse                [ NumBanks] [BtbSetsPerBank];

  // Every value a row takes in commit order; each write must match one at or after the last match
  bim_row_t         h_bim                 [int]       [             $];
  tage_row_t        h_tag                 [int]       [             $];
  tage_useful_row_t h_tuse                [int]       [             $];
  btb_canon_t       h_btb                 [int]       [             $];
  btb_useful_t      h_buse                [int]       [             $];
  int               p_bim                 [int];
  int               p_tag                 [int];
  int               p_tuse                [int];
  int               p_btb                 [int];
  int               p_buse                [int];

  // Bimodal rows whose write is still owed, as the history step that the write must reach
  int               owed_bim              [int];
  int               bim_insert_key;

  // Rows with an operation that entered unlinked and has neither read nor written
  bit               bim_unread            [int];

  // Every bimodal write since reset in order, so that a block can record the row of an earlier
  // lookup with that lookup's count
  int               bim_log_key           [        $];
  bim_row_t         bim_log_data          [        $];

  bit               exp_alt               [        $];
  int unsigned      exp_age_block         [        $];

  // Counters
  int unsigned      blocks_accepted;
  int unsigned      aging_blocks_accepted;
  bit               accepted_aging;
  int unsigned      ops_total;
  int unsigned      ops_skipped;
  int unsigned      bim_inserts;
  int unsigned      tag_inserts;
  int unsigned      alloc_held;
  int unsigned      drops_seen;
  int unsigned      drop_events;
  int unsigned      steal_events;
  int unsigned      shared_reads;
  int unsigned      lookups_valid;
  int unsigned      bim_writes;
  int unsigned      conds_trained;
  int unsigned      ages_seen;
  int unsigned      new_target_events;
  int unsigned      walk_bank_blocked;
  int unsigned      walk_cycles;
  int unsigned      held_cycles;
  int unsigned      pairs_seen;
  int unsigned      bim_heads;
  int unsigned      bim_linked;
  int unsigned      bim_reads;
  int unsigned      bim_gave_up;
  int unsigned      bim_history_rows;
  int unsigned      bim_history_passed;
  int unsigned      vpc_bim_ops;
  int               vpc_bim_keys          [        $];
  int unsigned      stale_percent;
  bit               vpc_active_q;
  bit               checks_off;

  function automatic btb_canon_t canon(input btb_canon_t value);
    btb_canon_t c;
    c = value;
    for (int w = 0; w < BtbWays; w++) if (!c.valid[w]) c.way[w] = '0;
    return c;
  endfunction

  function automatic void model_clear();
    for (int b = 0; b < NumBanks; b++) begin
      for (int r = 0; r < BimRowsPerBank; r++) begin
        m_bim[b][r] = '0;
        o_bim[b][r] = '0;
      end
      for (int s = 0; s < BtbSetsPerBank; s++) begin
        m_btb[b][s]  = '0;
        o_btb[b][s]  = '0;
        m_buse[b][s] = '0;
        o_buse[b][s] = '0;
      end
      for (int t = 0; t < NumTagged; t++) begin
        for (int s = 0; s < TageSetsPerBank; s++) begin
          m_tag[t][b][s]  = '0;
          o_tag[t][b][s]  = '0;
          m_tuse[t][b][s] = '0;
          o_tuse[t][b][s] = '0;
        end
      end
    end
    h_bim.delete();
    h_tag.delete();
    h_tuse.delete();
    h_btb.delete();
    h_buse.delete();
    p_bim.delete();
    p_tag.delete();
    p_tuse.delete();
    p_btb.delete();
    p_buse.delete();
    owed_bim.delete();
    bim_unread.delete();
    bim_log_key.delete();
    bim_log_data.delete();
    exp_alt.delete();
    exp_age_block.delete();
    m_use_alt   = 8;
    m_age_count = 0;
    m_age_low   = 1'b0;
  endfunction

  // Record a model row change
  function automatic void set_bim(input int b, input int r, input bim_row_t value);
    int key = b * BimRowsPerBank + r;
    if (!h_bim.exists(key)) begin
      h_bim[key].push_back(m_bim[b][r]);
      p_bim[key] = 0;
    end
    m_bim[b][r] = value;
    h_bim[key].push_back(value);
  endfunction

  function automatic void set_tag(input int t, input int b, input int s, input tage_row_t value);
    int key = (t * NumBanks + b) * TageSetsPerBank + s;
    if (!h_tag.exists(key)) begin
      h_tag[key].push_back(m_tag[t][b][s]);
      p_tag[key] = 0;
    end
    m_tag[t][b][s] = value;
    h_tag[key].push_back(value);
  endfunction

  function automatic void set_tuse(input int t, input int b, input int s,
                                   input tage_useful_row_t value);
    int key = (t * NumBanks + b) * TageSetsPerBank + s;
    if (!h_tuse.exists(key)) begin
      h_tuse[key].push_back(m_tuse[t][b][s]);
      p_tuse[key] = 0;
    end
    m_tuse[t][b][s] = value;
    h_tuse[key].push_back(value);
  endfunction

  function automatic void set_btb(input int b, input int s, input btb_canon_t value);
    int key = b * BtbSetsPerBank + s;
    if (!h_btb.exists(key)) begin
      h_btb[key].push_back(m_btb[b][s]);
      p_btb[key] = 0;
    end
    m_btb[b][s] = canon(value);
    h_btb[key].push_back(canon(value));
  endfunction

  function automatic void set_buse(input int b, input int s, input btb_useful_t value);
    int key = b * BtbSetsPerBank + s;
    if (!h_buse.exists(key)) begin
      h_buse[key].push_back(m_buse[b][s]);
      p_buse[key] = 0;
    end
    m_buse[b][s] = value;
    h_buse[key].push_back(value);
  endfunction

  function automatic int unsigned sat_step(input int unsigned value, input bit up,
                                           input int unsigned max);
    if (up) return (value == max) ? value : value + 1;
    return (value == 0) ? 0 : value - 1;
  endfunction

  // Count trained conditionals and age after the block that wraps the count
  function automatic void model_age(input int nconds);
    conds_trained += nconds;
    m_age_count += nconds;
    if (m_age_count >= (1 << AgeWidth)) begin
      m_age_count -= (1 << AgeWidth);
      for (int t = 0; t < NumTagged; t++)
      for (int b = 0; b < NumBanks; b++)
      for (int s = 0; s < TageSetsPerBank; s++)
      for (int w = 0; w < TageWays; w++) m_tuse[t][b][s][w][m_age_low?0 : 1] = 1'b0;
      m_age_low = !m_age_low;
      exp_age_block.push_back(aging_blocks_accepted);
      // Rows with pending history take the aged value as their next state
      foreach (h_tuse[key]) begin
        int t = key / (NumBanks * TageSetsPerBank);
        int b = (key / TageSetsPerBank) % NumBanks;
        int s = key % TageSetsPerBank;
        h_tuse[key].push_back(m_tuse[t][b][s]);
      end
    end
  endfunction

  // Exit record that a VPC walk trains, or -1 when the block trains as without VPC
  function automatic int vpc_exit(input ftq_commit_t c);
    ftq_block_t blk = c.block;
    int xi = int'(blk.exit_rec);
    if (!cfg.vpc_en || !c.meta.vpc.valid || blk.exit_rec == RecNone) return -1;
    if (blk.exit_kind != ExitTaken || !blk.rec[xi].valid || blk.rec[xi].false_hit) return -1;
    if (!(blk.rec[xi].btype inside {BrInd, BrICall})) return -1;
    return xi;
  endfunction

  // Whether the ports show an operation on the row in the bimodal queue: a write still owed, an
  // unlinked operation that has neither read nor written, a VPC operation that has not read, or a
  // write in this cycle, which the new operation takes over. An operation that read and released the row unchanged leaves no trace,
  // so a new one behind it counts as unlinked.
  function automatic bit bim_held(input int bank, input int row);
    int key = bank * BimRowsPerBank + row;
    return owed_bim.exists(
        key
    ) || bim_unread.exists(
        key
    ) || (bim_wr.valid && int'(bim_wr.bank) == bank && int'(bim_wr.row) == row);
  endfunction

  // Row that a lookup read when the bimodal write count stood at the given value
  function automatic bim_row_t row_at_count(input int bank, input int row, input int count);
    int key = bank * BimRowsPerBank + row;
    for (int i = count - 1; i >= 0; i--) if (bim_log_key[i] == key) return bim_log_data[i];
    return '0;
  endfunction

  // Apply one committed block in commit order, skipping the queues that dropped its operation
  function automatic void model_apply(input ftq_commit_t c, input logic [NumQueueSlots-1:0] drop);
    ftq_block_t blk = c.block;
    region_t region = region_of(blk.start_pc);
    int bank = int'(bank_of(region, 1'b0));
    bit has_exit = blk.exit_rec != RecNone;
    int xi = has_exit ? int'(blk.exit_rec) : 0;
    bit intr = blk.exit_kind == ExitIntr;
    bit trained[NumRecords];
    bit outcome[NumRecords];
    bit cond[NumRecords];
    int prov[NumRecords];
    bit bim_needed[NumRecords];
    bit tag_needed[NumRecords];
    bit any_bim;
    bim_row_t brow;
    int alloc_rec;
    int nconds;
    logic [NumQueueSlots-1:0] ops;

    nconds = 0;
    alloc_rec = -1;
    ops = '0;
    for (int r = 0; r < NumRecords; r++) begin
      bit inside_block;
      if (intr) inside_block = blk.rec[r].offset <= blk.end_offset;
      else if (has_exit) inside_block = blk.rec[r].offset <= blk.rec[xi].offset;
      else inside_block = 1'b1;
      trained[r] = blk.rec[r].valid && !blk.rec[r].false_hit && inside_block;
      outcome[r] = !intr && has_exit && xi == r && blk.exit_kind == ExitTaken;
      cond[r] = trained[r] && blk.rec[r].btype == BrCond;
      prov[r] = (r < NumSlots) ? int'(c.meta.tage[r].provider) : 0;
      if (cond[r]) nconds++;
      if (cond[r] && blk.rec[r].pred_taken != outcome[r] && prov[r] < NumTagged) alloc_rec = r;
    end

    // Leave out the steps that the recorded counters show to change nothing
    for (int r = 0; r < NumRecords; r++) begin
      tag_needed[r] = 1'b1;
      bim_needed[r] = c.meta.bim_row[blk.rec[r].offset] != (outcome[r] ? 2'd3 : 2'd0);
      if (r < NumSlots && c.meta.conf[r] != ConfNone) begin
        tage_pred_t p = c.meta.tage[r];
        bit right = blk.rec[r].pred_taken == outcome[r];
        tag_needed[r] = p.provider_ctr != (outcome[r] ? 7 : 0) ||
            p.provider_taken != p.alt_taken || !right;
      end
    end

    // Main BTB, without the exit that a VPC walk trains
    for (int r = 0; r < NumRecords; r++) begin
      bit taken_hit = trained[r] && outcome[r] && blk.rec[r].btb_hit;
      bit op = blk.rec[r].false_hit || (trained[r] && !blk.rec[r].btb_hit) ||
          (taken_hit && c.resolve[r].mispredict && !(blk.rec[r].btype inside {BrRet, BrCoret}));
      int set = int'(btb_set_of(region));
      if (r == vpc_exit(c)) continue;
      if (op) ops_total++;
      if (op) ops[0] = 1'b1;
      if (op && !drop[0]) begin
        btb_canon_t row = m_btb[bank][set];
        btb_useful_t uvec = m_buse[bank][set];
        int hit = -1;
        for (int w = BtbWays - 1; w >= 0; w--) begin
          if (row.valid[w] && row.way[w].tag == btb_tag_of(
                  region
              ) && row.way[w].asid == blk.asid && row.way[w].priv == blk.priv &&
                  row.way[w].offset == blk.rec[r].offset && row.way[w].btype != BrVirt)
            hit = w;
        end
        if (blk.rec[r].false_hit) begin
          if (hit >= 0) row.valid[hit] = 1'b0;
        end else if (hit >= 0) begin
          row.way[hit].btype  = blk.rec[r].btype;
          row.way[hit].rvc    = blk.rec[r].rvc;
          row.way[hit].target = blk.target;
        end else begin
          int victim = -1;
          for (int w = BtbWays - 1; w >= 0; w--) if (!row.valid[w]) victim = w;
          if (victim < 0) begin
            victim = 0;
            for (int w = 1; w < BtbWays; w++) if (uvec[w] < uvec[victim]) victim = w;
          end
          row.way[victim] = '{
              tag: btb_tag_of(region),
              asid: blk.asid,
              priv: blk.priv,
              offset: blk.rec[r].offset,
              btype: blk.rec[r].btype,
              rvc: blk.rec[r].rvc,
              target: blk.target
          };
          row.valid[victim] = 1'b1;
          uvec[victim] = '0;
        end
        if (canon(row) != m_btb[bank][set]) set_btb(bank, set, row);
        if (uvec != m_buse[bank][set]) set_buse(bank, set, uvec);
      end
      if (taken_hit && !c.resolve[r].mispredict) begin
        btb_useful_t uvec = m_buse[bank][set];
        uvec[blk.rec[r].btb_way] = sat_step(uvec[blk.rec[r].btb_way], 1'b1, 3);
        if (uvec != m_buse[bank][set]) set_buse(bank, set, uvec);
      end
    end

    // Bimodal: the row as it stands with the block's steps, whether read, taken over or carried
    any_bim = 1'b0;
    for (int r = 0; r < NumRecords; r++) if (cond[r] && bim_needed[r]) any_bim = 1'b1;
    if ((cond[0] || cond[1] || cond[2]) && !any_bim) ops_skipped++;
    if (any_bim) begin
      ops_total++;
      ops[1] = 1'b1;
    end
    if (any_bim && !drop[1]) begin
      int row = int'(bim_row_of(region));
      int key = bank * BimRowsPerBank + row;
      bit linked = bim_held(bank, row);
      brow = m_bim[bank][row];
      for (int r = 0; r < NumRecords; r++) begin
        if (cond[r] && bim_needed[r]) begin
          brow[blk.rec[r].offset] = sat_step(brow[blk.rec[r].offset], outcome[r], 3);
        end
      end
      if (linked) bim_linked++;
      else bim_heads++;

      // A step that changes nothing owes a write only when an older operation does
      if (brow != m_bim[bank][row] || owed_bim.exists(key)) begin
        set_bim(bank, row, brow);
        owed_bim[key] = h_bim[key].size() - 1;
      end

      if (!linked) bim_unread[key] = 1'b1;
      bim_insert_key = key;
    end

    // Tagged providers, uvec-alternate and usefulness
    for (int t = 0; t < NumTagged; t++) begin
      int set = int'(tage_set_of(region, c.ckpt.hist, t));
      tage_row_t row = m_tag[t][bank][set];
      tage_useful_row_t uvec = m_tuse[t][bank][set];
      bit any = 1'b0;
      bit skipped = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (cond[s] && prov[s] == t + 1 && !tag_needed[s]) skipped = 1'b1;
        if (cond[s] && prov[s] == t + 1 && tag_needed[s]) begin
          logic [TageTagMaxWidth-1:0] tag = tage_tag_of(region, c.ckpt.hist, blk.rec[s].offset, t);
          bit disagree = c.meta.tage[s].provider_taken != c.meta.tage[s].alt_taken;
          any = 1'b1;
          for (int w = 0; w < TageWays; w++) begin
            if (row[w].tag == tag) begin
              row[w].ctr = sat_step(row[w].ctr, outcome[s], 7);
              if (disagree)
                uvec[w] = sat_step(uvec[w], c.meta.tage[s].provider_taken == outcome[s], 3);
              break;
            end
          end
        end
      end
      if (skipped && !any) ops_skipped++;
      if (any) ops_total++;
      if (any) ops[t+2] = 1'b1;
      if (any && !drop[t+2]) begin
        if (row != m_tag[t][bank][set]) set_tag(t, bank, set, row);
        if (uvec != m_tuse[t][bank][set]) set_tuse(t, bank, set, uvec);
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (cond[s] && prov[s] != 0 && c.meta.tage[s].weak_new &&
          c.meta.tage[s].provider_taken != c.meta.tage[s].alt_taken) begin
        bit inc = c.meta.tage[s].alt_taken == outcome[s];
        exp_alt.push_back(inc);
        m_use_alt = sat_step(m_use_alt, inc, 15);
      end
    end

    // Check that every refusal names an operation of this block
    if ((drop & ~ops) != '0) begin
      fail($sformatf("refusal %b outside the operations %b of block %0d", drop, ops, c.idx));
    end

    // Allocate in the shortest table above the provider with a free way, never in a table that
    // refused the block's counter update
    if (alloc_rec >= 0) begin
      bit placed = 1'b0;
      for (int t = prov[alloc_rec]; t < NumTagged && !placed; t++) begin
        int set = int'(tage_set_of(region, c.ckpt.hist, t));
        logic [TageTagMaxWidth-1:0] tag = tage_tag_of(
            region, c.ckpt.hist, blk.rec[alloc_rec].offset, t
        );
        int held = -1;
        for (int w = TageWays - 1; w >= 0; w--) if (m_tag[t][bank][set][w].tag == tag) held = w;
        for (int w = 0; w < TageWays && !placed; w++) begin
          if (m_tuse[t][bank][set][w] == 0) begin
            // A way that already holds the tag takes the allocation instead of the victim
            automatic int way = held >= 0 ? held : w;
            tage_row_t row = m_tag[t][bank][set];
            row[way].tag = tag;
            row[way].ctr = outcome[alloc_rec] ? 3'd4 : 3'd3;
            placed = 1'b1;
            ops_total++;
            if (held >= 0) alloc_held++;
            if (!drop[t+2] && row != m_tag[t][bank][set]) set_tag(t, bank, set, row);
            if (!drop[t+2] && m_tuse[t][bank][set][way] != 0) begin
              tage_useful_row_t uvec = m_tuse[t][bank][set];
              uvec[way] = '0;
              set_tuse(t, bank, set, uvec);
            end
          end
        end
      end
      if (!placed) begin
        for (int t = prov[alloc_rec]; t < NumTagged; t++) begin
          int set = int'(tage_set_of(region, c.ckpt.hist, t));
          tage_useful_row_t uvec = m_tuse[t][bank][set];
          for (int w = 0; w < TageWays; w++) uvec[w] = sat_step(uvec[w], 1'b0, 3);
          if (uvec != m_tuse[t][bank][set]) set_tuse(t, bank, set, uvec);
        end
      end
    end

    model_age(nconds);
  endfunction

  // -------------------------------------------------------------------------
  // VPC training walk, written from the virtual-slot training rules
  // -------------------------------------------------------------------------

  int unsigned m_new_targets;
  int unsigned walks_modelled;

  function automatic int vslot_bank(input region_t region, input int slot);
    return int'(bank_of(region, slot[0]));
  endfunction

  function automatic int vslot_set(input region_t region, input int slot);
    return int'(btb_set_of(vpc_region(region, VpcSlotWidth'(slot))));
  endfunction

  // Way of a slot's entry: the real branch for slot 0, a virtual entry for slots 1 to 7
  function automatic int vslot_way(input region_t region, input int slot, input offset_t offset,
                                   input asid_t asid, input priv_t priv);
    region_t vregion = vpc_region(region, VpcSlotWidth'(slot));
    btb_canon_t row = m_btb[vslot_bank(region, slot)][vslot_set(region, slot)];
    for (int w = 0; w < BtbWays; w++) begin
      if (row.valid[w] && row.way[w].tag == btb_tag_of(
              vregion
          ) && row.way[w].asid == asid && row.way[w].priv == priv && row.way[w].offset == offset &&
              (row.way[w].btype == BrVirt) == (slot != 0))
        return w;
    end
    return -1;
  endfunction

  // Train one virtual slot as a conditional whose alternate is its provider
  function automatic void model_vslot(input region_t region, input int slot, input hist_ckpt_t hist,
                                      input offset_t offset, input int provider,
                                      input bit provider_taken, input bit outcome);
    region_t vregion = vpc_region(region, VpcSlotWidth'(slot));
    int bank = vslot_bank(region, slot);
    int prov = provider <= NumTagged ? provider : 0;
    if (prov == 0) begin
      bim_row_t brow = m_bim[bank][bim_row_of(vregion)];
      brow[offset] = sat_step(brow[offset], outcome, 3);
      ops_total++;
      vpc_bim_ops++;
      vpc_bim_keys.push_back(bank * BimRowsPerBank + int'(bim_row_of(vregion)));
      if (!bim_held(bank, int'(bim_row_of(vregion))))
        bim_unread[bank*BimRowsPerBank+int'(bim_row_of(vregion))] = 1'b1;
      if (brow != m_bim[bank][bim_row_of(vregion)]) set_bim(bank, bim_row_of(vregion), brow);
    end else begin
      int t = prov - 1;
      int set = int'(tage_set_of(vregion, hist, t));
      tage_row_t row = m_tag[t][bank][set];
      logic [TageTagMaxWidth-1:0] tag = tage_tag_of(vregion, hist, offset, t);
      ops_total++;
      for (int w = 0; w < TageWays; w++) begin
        if (row[w].tag == tag) begin
          row[w].ctr = sat_step(row[w].ctr, outcome, 7);
          break;
        end
      end
      if (row != m_tag[t][bank][set]) set_tag(t, bank, set, row);
    end
    if (provider_taken != outcome && prov < NumTagged) begin
      bit placed = 1'b0;
      for (int t = prov; t < NumTagged && !placed; t++) begin
        int set = int'(tage_set_of(vregion, hist, t));
        for (int w = 0; w < TageWays && !placed; w++) begin
          if (m_tuse[t][bank][set][w] == 0) begin
            tage_row_t row = m_tag[t][bank][set];
            row[w].tag = tage_tag_of(vregion, hist, offset, t);
            row[w].ctr = outcome ? 3'd4 : 3'd3;
            placed = 1'b1;
            ops_total++;
            if (row != m_tag[t][bank][set]) set_tag(t, bank, set, row);
          end
        end
      end
      if (!placed) begin
        for (int t = prov; t < NumTagged; t++) begin
          int set = int'(tage_set_of(vregion, hist, t));
          tage_useful_row_t uvec = m_tuse[t][bank][set];
          for (int w = 0; w < TageWays; w++) uvec[w] = sat_step(uvec[w], 1'b0, 3);
          if (uvec != m_tuse[t][bank][set]) set_tuse(t, bank, set, uvec);
        end
      end
    end
    model_age(1);
  endfunction

  // Apply the walk of a block after its other records
  function automatic void model_vpc(input ftq_commit_t c, input int xi);
    region_t region = region_of(c.block.start_pc);
    ftq_rec_t x = c.block.rec[xi];
    int winner;
    bit replace = 1'b0;
    bit decay = 1'b0;
    walks_modelled++;
    if (c.resolve[xi].mispredict) begin
      int useful[VpcSlots];
      int found = -1;
      int least = 0;
      bit all_useful = 1'b1;
      for (int s = 0; s < VpcSlots; s++) begin
        int w = vslot_way(region, s, x.offset, c.block.asid, c.block.priv);
        int b = vslot_bank(region, s);
        int set = vslot_set(region, s);
        useful[s] = w < 0 ? 0 : int'(m_buse[b][set][w]);
        if (w >= 0 && found < 0 && m_btb[b][set].way[w].target == c.block.target) found = s;
        if (useful[s] == 0) all_useful = 1'b0;
      end
      for (int s = 1; s < VpcSlots; s++) if (useful[s] <= useful[least]) least = s;
      winner  = found >= 0 ? found : least;
      replace = found < 0;
      decay   = found < 0 && all_useful;
    end else begin
      winner = c.meta.vpc.win ? int'(c.meta.vpc.win_slot) : 0;
    end

    // Main BTB: the trained slot, then the others when all eight were useful
    for (int s = 0; s < VpcSlots; s++) begin
      int b = vslot_bank(region, s);
      int set = vslot_set(region, s);
      int w = vslot_way(region, s, x.offset, c.block.asid, c.block.priv);
      btb_canon_t row = m_btb[b][set];
      btb_useful_t uvec = m_buse[b][set];
      if (s == winner && replace) begin
        if (w < 0) begin
          for (int v = BtbWays - 1; v >= 0; v--) if (!row.valid[v]) w = v;
          if (w < 0) begin
            w = 0;
            for (int v = 1; v < BtbWays; v++) if (uvec[v] < uvec[w]) w = v;
          end
          row.way[w].tag = btb_tag_of(vpc_region(region, VpcSlotWidth'(s)));
          row.way[w].asid = c.block.asid;
          row.way[w].priv = c.block.priv;
          row.way[w].offset = x.offset;
          row.valid[w] = 1'b1;
        end
        row.way[w].btype = s == 0 ? x.btype : BrVirt;
        row.way[w].rvc = x.rvc;
        row.way[w].target = c.block.target;
        uvec[w] = 2'd1;
        ops_total++;
      end else if (s == winner) begin
        if (w >= 0 && row.way[w].target == c.block.target) uvec[w] = sat_step(uvec[w], 1'b1, 3);
        ops_total++;
      end else if (decay) begin
        if (w >= 0) uvec[w] = sat_step(uvec[w], 1'b0, 3);
        ops_total++;
      end
      if (canon(row) != m_btb[b][set]) set_btb(b, set, row);
      if (uvec != m_buse[b][set]) set_buse(b, set, uvec);
    end
    if (replace) m_new_targets++;

    // TAGE: slots up to the winner, taken only for the winner. A correct prediction skips the
    // slots before the winner that were predicted not taken.
    for (int s = 0; s <= winner; s++) begin
      if (!c.resolve[xi].mispredict && s != winner && !c.meta.vpc.provider_taken[s]) continue;
      model_vslot(region, s, c.ckpt.hist, x.offset, int'(c.meta.vpc.provider[s]),
                  c.meta.vpc.provider_taken[s], s == winner);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Observe the write ports
  // -------------------------------------------------------------------------

  function automatic void check_bim(input int b, input int r);
    int key = b * BimRowsPerBank + r;
    int found = -1;
    if (!h_bim.exists(key)) begin
      if (o_bim[b][r] != m_bim[b][r])
        fail($sformatf("bimodal bank %0d row %0d unexpected write", b, r));
      return;
    end
    for (int i = p_bim[key]; i < h_bim[key].size(); i++) begin
      if (h_bim[key][i] == o_bim[b][r]) begin
        found = i;
        break;
      end
    end
    if (found < 0)
      fail($sformatf(
           "bimodal bank %0d row %0d wrote %h, expected one of the values after step %0d",
           b,
           r,
           o_bim[b][r],
           p_bim[key]
           ));
    else p_bim[key] = found;
  endfunction

  // Settle the owed write of a row once a write reaches its step, unless a new operation on the
  // row arrives in the same cycle and takes the write over
  function automatic void settle_bim(input int b, input int r);
    int key = b * BimRowsPerBank + r;
    if (!owed_bim.exists(key) || key == bim_insert_key || !h_bim.exists(key)) return;
    for (int i = owed_bim[key]; i < h_bim[key].size(); i++) begin
      if (h_bim[key][i] == o_bim[b][r]) begin
        owed_bim.delete(key);
        return;
      end
    end
  endfunction

  function automatic void check_tag(input int t, input int b, input int s);
    int key = (t * NumBanks + b) * TageSetsPerBank + s;
    int found = -1;
    if (!h_tag.exists(key)) begin
      if (o_tag[t][b][s] != m_tag[t][b][s])
        fail($sformatf("table %0d bank %0d set %0d unexpected write", t, b, s));
      return;
    end
    for (int i = p_tag[key]; i < h_tag[key].size(); i++) begin
      if (h_tag[key][i] == o_tag[t][b][s]) begin
        found = i;
        break;
      end
    end
    if (found < 0) fail($sformatf("table %0d bank %0d set %0d wrote %h", t, b, s, o_tag[t][b][s]));
    else p_tag[key] = found;
  endfunction

  function automatic void check_tuse(input int t, input int b, input int s);
    int key = (t * NumBanks + b) * TageSetsPerBank + s;
    int found = -1;
    if (!h_tuse.exists(key)) begin
      if (o_tuse[t][b][s] != m_tuse[t][b][s])
        fail($sformatf(
             "usefulness table %0d bank %0d set %0d unexpected write %h, model %h",
             t,
             b,
             s,
             o_tuse[t][b][s],
             m_tuse[t][b][s]
             ));
      return;
    end
    for (int i = p_tuse[key]; i < h_tuse[key].size(); i++) begin
      if (h_tuse[key][i] == o_tuse[t][b][s]) begin
        found = i;
        break;
      end
    end
    if (found < 0)
      fail($sformatf("usefulness table %0d bank %0d set %0d wrote %h", t, b, s, o_tuse[t][b][s]));
    else p_tuse[key] = found;
  endfunction

  function automatic void check_btb(input int b, input int s);
    int key = b * BtbSetsPerBank + s;
    int found = -1;
    if (!h_btb.exists(key)) begin
      if (o_btb[b][s] != m_btb[b][s])
        fail($sformatf(
             "BTB bank %0d set %0d unexpected write %p, model %p", b, s, o_btb[b][s], m_btb[b][s]));
      return;
    end
    for (int i = p_btb[key]; i < h_btb[key].size(); i++) begin
      if (h_btb[key][i] == o_btb[b][s]) begin
        found = i;
        break;
      end
    end
    if (found < 0) fail($sformatf("BTB bank %0d set %0d wrote a set no block produced", b, s));
    else p_btb[key] = found;
  endfunction

  function automatic void check_buse(input int b, input int s);
    int key = b * BtbSetsPerBank + s;
    int found = -1;
    if (!h_buse.exists(key)) begin
      if (o_buse[b][s] != m_buse[b][s])
        fail($sformatf("BTB usefulness bank %0d set %0d unexpected write", b, s));
      return;
    end
    for (int i = p_buse[key]; i < h_buse[key].size(); i++) begin
      if (h_buse[key][i] == o_buse[b][s]) begin
        found = i;
        break;
      end
    end
    if (found < 0) fail($sformatf("BTB usefulness bank %0d set %0d became %h", b, s, o_buse[b][s]));
    else p_buse[key] = found;
  endfunction

  // Compare every row once training is idle
  function automatic void compare_all(input string phase);
    int bad = 0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int r = 0; r < BimRowsPerBank; r++) if (o_bim[b][r] != m_bim[b][r]) bad++;
      for (int s = 0; s < BtbSetsPerBank; s++) begin
        if (o_btb[b][s] != m_btb[b][s]) bad++;
        if (o_buse[b][s] != m_buse[b][s]) bad++;
      end
      for (int t = 0; t < NumTagged; t++) begin
        for (int s = 0; s < TageSetsPerBank; s++) begin
          if (o_tag[t][b][s] != m_tag[t][b][s]) bad++;
          if (o_tuse[t][b][s] != m_tuse[t][b][s]) bad++;
        end
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d rows differ from the model when idle", phase, bad));
    if (exp_alt.size() != 0)
      fail($sformatf("%s: %0d uvec-alternate updates missing", phase, exp_alt.size()));
    $display("[%0d] %s: tables match the model (%0d blocks, %0d operations, %0d dropped)", cycle,
             phase, blocks_accepted, ops_total, drops_seen);
  endfunction

  // -------------------------------------------------------------------------
  // Stimulus: regions, branches and history checkpoints
  // -------------------------------------------------------------------------

  typedef struct {
    region_t  region;
    int       count;
    offset_t  offset[2];
    br_type_e btype[2];
    bit       rvc[2];
    int       bias[2];     // percent taken for conditionals
    pc_t      target[2];
    pc_t      alt_target;
  } region_info_t;

  region_info_t regions          [NumRegions];
  hist_ckpt_t   hists            [  NumHists];
  asid_t        block_asid;
  bit           allow_odd_shapes;

  function automatic void make_regions();
    for (int i = 0; i < NumRegions; i++) begin
      regions[i].region = region_t'({$urandom(), $urandom()});
      regions[i].count = 1 + ($urandom_range(0, 99) < 60);
      regions[i].offset[0] = offset_t'($urandom_range(0, 6));
      regions[i].offset[1] = offset_t'($urandom_range(8, 15));
      for (int j = 0; j < 2; j++) begin
        int kind = $urandom_range(0, 99);
        regions[i].btype[j] = kind < 70 ? BrCond : kind < 80 ? BrJump : kind < 88 ? BrCall :
                              kind < 94 ? BrInd : BrRet;
        regions[i].rvc[j] = $urandom_range(0, 1);
        regions[i].bias[j] = $urandom_range(0, 2) == 0 ? 50 : ($urandom_range(0, 1) ? 95 : 5);
        regions[i].target[j] = pc_t'({$urandom(), $urandom()});
      end
      regions[i].alt_target = pc_t'({$urandom(), $urandom()});
    end
    // A few regions share BTB sets and bimodal rows with others
    for (int i = 40; i < NumRegions; i++) begin
      regions[i].region[9:0] = regions[i-40].region[9:0];
    end
    for (int h = 0; h < NumHists; h++) begin
      hists[h] = hist_ckpt_t'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
    end
  endfunction

  // Predict a conditional from the model tables, as s3 would have recorded it
  function automatic tage_pred_t predict(input region_t region, input hist_ckpt_t hist,
                                         input offset_t offset);
    return predict_at(region, int'(bank_of(region, 1'b0)), hist, offset);
  endfunction

  // Bimodal row that a lookup of the region reads now
  function automatic bim_row_t looked_up_row(input region_t region);
    return m_bim[bank_of(region, 1'b0)][bim_row_of(region)];
  endfunction

  // Record the write count of a lookup that read the block's row now. A row that no lookup read
  // gets a count from before the history, so the operation reads the row instead of carrying it.
  function automatic ftq_commit_t counted(input ftq_commit_t c);
    region_t region = region_of(c.block.start_pc);
    if (c.meta.bim_row == looked_up_row(region)) c.meta.bim_count = bim_count;
    else c.meta.bim_count = bim_count - bim_count_t'(BimHistDepth + 1);
    return c;
  endfunction

  function automatic tage_pred_t predict_at(input region_t region, input int bank,
                                            input hist_ckpt_t hist, input offset_t offset);
    tage_pred_t p = '0;
    int hit_t[$];
    int hit_w[$];
    bit bim_taken = m_bim[bank][bim_row_of(region)][offset][1];
    for (int t = NumTagged - 1; t >= 0; t--) begin
      int set = int'(tage_set_of(region, hist, t));
      logic [TageTagMaxWidth-1:0] tag = tage_tag_of(region, hist, offset, t);
      for (int w = 0; w < TageWays; w++) begin
        if (m_tag[t][bank][set][w].tag == tag) begin
          hit_t.push_back(t);
          hit_w.push_back(w);
          break;
        end
      end
    end
    if (hit_t.size() == 0) begin
      p.provider = '0;
      p.provider_ctr = {1'b0, m_bim[bank][bim_row_of(region)][offset]};
      p.provider_taken = bim_taken;
      p.alt_taken = bim_taken;
      p.taken = bim_taken;
      return p;
    end
    begin
      int t = hit_t[0];
      int set = int'(tage_set_of(region, hist, t));
      logic [2:0] ctr = m_tag[t][bank][set][hit_w[0]].ctr;
      p.provider = ProviderWidth'(t + 1);
      p.provider_ctr = ctr;
      p.provider_taken = ctr >= 4;
      if (hit_t.size() > 1) begin
        int set2 = int'(tage_set_of(region, hist, hit_t[1]));
        p.alt = ProviderWidth'(hit_t[1] + 1);
        p.alt_taken = m_tag[hit_t[1]][bank][set2][hit_w[1]].ctr >= 4;
      end else begin
        p.alt_taken = bim_taken;
      end
      p.weak_new = (ctr == 3 || ctr == 4) && m_tuse[t][bank][set][hit_w[0]] == 0;
      p.used_alt = p.weak_new && m_use_alt >= 8;
      p.taken = p.used_alt ? p.alt_taken : p.provider_taken;
    end
    return p;
  endfunction

  function automatic int btb_way_of(input region_t region, input offset_t offset);
    int bank = int'(bank_of(region, 1'b0));
    int set = int'(btb_set_of(region));
    for (int w = 0; w < BtbWays; w++) begin
      if (m_btb[bank][set].valid[w] && m_btb[bank][set].way[w].tag == btb_tag_of(
              region
          ) && m_btb[bank][set].way[w].asid == block_asid && m_btb[bank][set].way[w].priv == 2'd3 &&
              m_btb[bank][set].way[w].offset == offset && m_btb[bank][set].way[w].btype != BrVirt)
        return w;
    end
    return -1;
  endfunction

  // Number blocks as the FTQ would, wrapping at its depth
  ftq_idx_t next_block_idx = '0;

  // Mark the slots that were conditional when the block was predicted
  function automatic ftq_commit_t with_conf(input ftq_commit_t c);
    for (int s = 0; s < NumSlots; s++) begin
      c.meta.conf[s] = c.block.rec[s].valid && c.block.rec[s].btype == BrCond ? ConfMed : ConfNone;
    end
    return c;
  endfunction

  // Record the bimodal table as slot 0's provider, with its recorded counter
  function automatic ftq_commit_t bimodal_provider(input ftq_commit_t c);
    c.meta.tage[0].provider = '0;
    c.meta.tage[0].provider_ctr = {1'b0, c.meta.bim_row[c.block.rec[0].offset]};
    return c;
  endfunction

  // Build the committed block of one pass through a region
  function automatic ftq_commit_t make_block(input int ri, input int hi, input int force_taken);
    ftq_commit_t c = '0;
    region_info_t g = regions[ri];
    int slot = 0;
    bit ended = 1'b0;
    c.block.start_pc = region_base(g.region);
    c.block.asid = block_asid;
    c.block.priv = 2'd3;
    c.block.exit_rec = RecNone;
    c.block.exit_kind = ExitFall;
    c.block.end_offset = 4'd15;
    c.block.target = region_base(g.region + region_t'(1));
    c.ckpt.hist = hists[hi];
    c.idx = next_block_idx;
    next_block_idx++;
    c.meta.bim_row   = looked_up_row(g.region);
    c.meta.bim_count = bim_count;

    // Give some blocks the row of an earlier lookup, 2 to 48 bimodal writes back, as the RAM
    // held it then
    if ($urandom_range(0, 99) < stale_percent && bim_log_key.size() > 2) begin
      int back = $urandom_range(2, 48);
      int at = bim_log_key.size() > back ? bim_log_key.size() - back : 0;
      c.meta.bim_row = row_at_count(int'(bank_of(g.region, 1'b0)), int'(bim_row_of(g.region)), at);
      c.meta.bim_count = bim_count_t'(at);
    end
    for (int j = 0; j < g.count && !ended; j++) begin
      int way = btb_way_of(g.region, g.offset[j]);
      bit actual;
      bit pred;
      pc_t target = (g.btype[j] == BrInd && $urandom_range(0, 3) == 0) ? g.alt_target : g.target[j];
      if (g.btype[j] == BrCond) begin
        actual = force_taken >= 0 ? force_taken[0] : ($urandom_range(0, 99) < g.bias[j]);
      end else begin
        actual = 1'b1;
      end
      if (way >= 0 && slot < NumSlots) begin
        ftq_rec_t rec = '0;
        rec.valid = 1'b1;
        rec.offset = g.offset[j];
        rec.btype = g.btype[j];
        rec.rvc = g.rvc[j];
        rec.btb_hit = 1'b1;
        rec.btb_way = BtbWayWidth'(way);
        if (g.btype[j] == BrCond) begin
          c.meta.tage[slot] = predict(g.region, hists[hi], g.offset[j]);
          pred = c.meta.tage[slot].taken;
        end else begin
          pred = 1'b1;
        end
        rec.pred_taken = pred;
        // An occasional false hit ends the block before the slot
        if (allow_odd_shapes && $urandom_range(0, 99) < 2) begin
          rec.valid = 1'b0;
          rec.false_hit = 1'b1;
          rec.pred_taken = 1'b0;
          c.block.rec[slot] = rec;
          c.meta.tage[slot] = '0;
          c.block.end_offset = g.offset[j];
          c.block.target = region_base(g.region) + pc_t'(g.offset[j]) + pc_t'(1);
          ended = 1'b1;
          break;
        end
        c.block.rec[slot] = rec;
        if (pred != actual || actual) begin
          c.block.exit_rec = exit_rec_e'(slot);
          c.block.exit_kind = actual ? ExitTaken : ExitFall;
          c.block.end_offset = g.offset[j];
          c.block.target = actual ? target : region_base(g.region) + pc_t'(g.offset[j]) + pc_t'(1);
          c.resolve[slot].mispredict = pred != actual ||
              (actual &&
               m_btb[bank_of(g.region, 1'b0)][btb_set_of(g.region)].way[way].target != target);
          c.resolve[slot].resolved = 1'b1;
          ended = 1'b1;
        end
        slot++;
      end else if (actual) begin
        ftq_rec_t rec = '0;
        rec.valid = 1'b1;
        rec.offset = g.offset[j];
        rec.btype = g.btype[j];
        rec.rvc = g.rvc[j];
        c.block.rec[RecCorr] = rec;
        c.block.exit_rec = RecCorr;
        c.block.exit_kind = ExitTaken;
        c.block.end_offset = g.offset[j];
        c.block.target = target;
        c.resolve[RecCorr].mispredict = 1'b1;
        ended = 1'b1;
      end
    end
    // An occasional back-end redirect cuts the block before its exit
    if (allow_odd_shapes && ended && c.block.exit_rec != RecNone && $urandom_range(0, 99) < 3) begin
      offset_t cut = c.block.end_offset == 0 ? 4'd0 : c.block.end_offset - 4'd1;
      for (int r = 0; r < NumRecords; r++) begin
        if (c.block.rec[r].offset > cut) begin
          c.block.rec[r] = '0;
          c.resolve[r]   = '0;
          if (r < NumSlots) c.meta.tage[r] = '0;
        end
      end
      c.block.exit_kind  = ExitIntr;
      c.block.exit_rec   = RecNone;
      c.block.end_offset = cut;
    end
    return with_conf(c);
  endfunction

  // Build a block that ends in a direct jump the BTB does not know, so it trains only the BTB
  function automatic ftq_commit_t make_jump_block(input region_t region, input offset_t offset,
                                                  input pc_t target);
    ftq_commit_t c = '0;
    c.idx = next_block_idx;
    next_block_idx++;
    c.block.start_pc = region_base(region);
    c.block.asid = block_asid;
    c.block.priv = 2'd3;
    c.block.exit_rec = RecCorr;
    c.block.exit_kind = ExitTaken;
    c.block.end_offset = offset;
    c.block.target = target;
    c.block.rec[RecCorr].valid = 1'b1;
    c.block.rec[RecCorr].offset = offset;
    c.block.rec[RecCorr].btype = BrJump;
    c.resolve[RecCorr].mispredict = 1'b1;
    c.ckpt.hist = hists[0];
    c.meta.bim_row = looked_up_row(region);
    c.meta.bim_count = bim_count;
    return with_conf(c);
  endfunction

  // Build a block whose only record is a conditional the BTB does not know, taken at its offset
  function automatic ftq_commit_t make_cond_block(input region_t region, input offset_t offset);
    ftq_commit_t c = '0;
    c.idx = next_block_idx;
    next_block_idx++;
    c.block.start_pc = region_base(region);
    c.block.asid = block_asid;
    c.block.priv = 2'd3;
    c.block.exit_rec = RecSlot0;
    c.block.exit_kind = ExitTaken;
    c.block.end_offset = offset;
    c.block.target = region_base(region + region_t'(3));
    c.block.rec[0].valid = 1'b1;
    c.block.rec[0].offset = offset;
    c.block.rec[0].btype = BrCond;
    c.meta.tage[0] = predict(region, hists[0], offset);
    c.meta.bim_row = looked_up_row(region);
    c.meta.bim_count = bim_count;
    c.block.rec[0].pred_taken = c.meta.tage[0].taken;
    c.resolve[0].mispredict = !c.meta.tage[0].taken;
    c.ckpt.hist = hists[0];
    return with_conf(c);
  endfunction

  // Build a block of a loop program from conditionals at the given offsets, in order
  function automatic ftq_commit_t make_loop_block(input region_t region, input offset_t start,
                                                  input offset_t offsets[$], input bit taken[$]);
    ftq_commit_t c = '0;
    int slot = 0;
    c.idx = next_block_idx;
    next_block_idx++;
    c.block.start_pc = region_base(region) + pc_t'(start);
    c.block.asid = block_asid;
    c.block.priv = 2'd3;
    c.block.exit_rec = RecNone;
    c.block.exit_kind = ExitFall;
    c.block.end_offset = 4'd15;
    c.block.target = region_base(region + region_t'(1));
    c.ckpt.hist = hists[0];
    c.meta.bim_row = looked_up_row(region);
    c.meta.bim_count = bim_count;
    foreach (offsets[j]) begin
      automatic int way = btb_way_of(region, offsets[j]);
      automatic ftq_rec_t rec = '0;
      rec.valid  = 1'b1;
      rec.offset = offsets[j];
      rec.btype  = BrCond;
      if (way >= 0 && slot < NumSlots) begin
        rec.btb_hit = 1'b1;
        rec.btb_way = BtbWayWidth'(way);
        c.meta.tage[slot] = predict(region, hists[0], offsets[j]);
        rec.pred_taken = c.meta.tage[slot].taken;
        c.block.rec[slot] = rec;
        if (rec.pred_taken != taken[j] || taken[j]) begin
          c.block.exit_rec   = exit_rec_e'(slot);
          c.block.exit_kind  = taken[j] ? ExitTaken : ExitFall;
          c.block.end_offset = offsets[j];
          if (!taken[j]) c.block.target = region_base(region) + pc_t'(offsets[j]) + pc_t'(1);
          c.resolve[slot].mispredict = rec.pred_taken != taken[j];
          c.resolve[slot].resolved   = 1'b1;
          break;
        end
        slot++;
      end else if (taken[j]) begin
        c.block.rec[RecCorr] = rec;
        c.block.exit_rec = RecCorr;
        c.block.exit_kind = ExitTaken;
        c.block.end_offset = offsets[j];
        c.resolve[RecCorr].mispredict = 1'b1;
        break;
      end
    end
    return with_conf(c);
  endfunction

  // Build a committed block whose indirect exit a prediction walk predicted from the model tables
  function automatic ftq_commit_t make_vpc_block(input region_t region, input offset_t offset,
                                                 input pc_t target, input int hi, input bit walk,
                                                 input bit with_cond = 1'b0);
    ftq_commit_t c = '0;
    int way = vslot_way(region, 0, offset, block_asid, 2'd3);
    int win = -1;
    c.idx = next_block_idx;
    next_block_idx++;
    c.block.start_pc = region_base(region);
    c.block.asid = block_asid;
    c.block.priv = 2'd3;
    c.block.exit_rec = RecSlot0;
    c.block.exit_kind = ExitTaken;
    c.block.end_offset = offset;
    c.block.target = target;
    c.block.rec[0].valid = 1'b1;
    c.block.rec[0].offset = offset;
    c.block.rec[0].btype = BrInd;
    c.block.rec[0].pred_taken = 1'b1;
    c.block.rec[0].btb_hit = way >= 0;
    c.block.rec[0].btb_way = way < 0 ? '0 : BtbWayWidth'(way);
    c.ckpt.hist = hists[hi];
    c.resolve[0].resolved = 1'b1;
    c.meta.bim_row = looked_up_row(region);
    c.meta.bim_count = bim_count;
    c.meta.vpc.valid = walk;
    for (int s = 0; s < VpcSlots; s++) begin
      tage_pred_t p = predict_at(
          vpc_region(region, VpcSlotWidth'(s)), vslot_bank(region, s), hists[hi], offset
      );
      int w = vslot_way(region, s, offset, block_asid, 2'd3);
      c.meta.vpc.provider[s] = p.provider;
      c.meta.vpc.provider_taken[s] = p.provider_taken;
      c.meta.vpc.btb_hit[s] = w >= 0;
      if (win < 0 && w >= 0 && p.provider_taken) win = s;
    end
    c.meta.vpc.win = win >= 0;
    c.meta.vpc.win_slot = win < 0 ? '0 : VpcSlotWidth'(win);

    // Put a not-taken conditional in slot 0 before the exit, which then moves to slot 1
    if (with_cond && offset > 0) begin
      offset_t cond_offset = offset - 4'd1;
      int cond_way = btb_way_of(region, cond_offset);
      c.block.rec[1] = c.block.rec[0];
      c.block.exit_rec = RecSlot1;
      c.block.rec[0] = '0;
      c.block.rec[0].valid = 1'b1;
      c.block.rec[0].offset = cond_offset;
      c.block.rec[0].btype = BrCond;
      c.block.rec[0].btb_hit = cond_way >= 0;
      c.block.rec[0].btb_way = cond_way < 0 ? '0 : BtbWayWidth'(cond_way);
      c.meta.tage[0] = predict(region, hists[hi], cond_offset);
      c.meta.tage[0].taken = 1'b0;
    end
    // The predicted target is the winner's, or slot 0's when no slot won
    begin
      int ps = win < 0 ? 0 : win;
      int w = vslot_way(region, ps, offset, block_asid, 2'd3);
      pc_t predicted = w < 0 ? '0 : m_btb[vslot_bank(
          region, ps
      )][vslot_set(
          region, ps
      )].way[w].target;
      c.resolve[0].mispredict = w < 0 || predicted != target;
    end
    // Keep the exit's resolve with its record
    if (c.block.exit_rec == RecSlot1) begin
      c.resolve[1] = c.resolve[0];
      c.resolve[0] = '0;
    end
    return with_conf(c);
  endfunction

  // Usefulness and target of one slot in the model
  function automatic int slot_useful(input region_t region, input offset_t offset, input int slot);
    int w = vslot_way(region, slot, offset, block_asid, 2'd3);
    return w < 0 ? -1 : int'(m_buse[vslot_bank(region, slot)][vslot_set(region, slot)][w]);
  endfunction

  function automatic int slot_of_target(input region_t region, input offset_t offset,
                                        input pc_t target);
    for (int s = 0; s < VpcSlots; s++) begin
      int w = vslot_way(region, s, offset, block_asid, 2'd3);
      if (w >= 0 && m_btb[vslot_bank(region, s)][vslot_set(region, s)].way[w].target == target)
        return s;
    end
    return -1;
  endfunction

  // Build a taken conditional block in tagged table t + 1's terms: an allocation above table 7
  // when the provider was table 7 and wrong, or a usefulness step of table 8's entry
  function automatic ftq_commit_t make_tag_block(input region_t region, input offset_t offset,
                                                 input int kind);
    ftq_commit_t c = make_cond_block(region, offset);
    c.meta.tage[0] = '0;
    case (kind)
      0: begin
        c.meta.tage[0].provider   = ProviderWidth'(NumTagged - 1);
        c.block.rec[0].pred_taken = 1'b0;
      end
      1: begin
        c.meta.tage[0].provider = ProviderWidth'(NumTagged);
        c.meta.tage[0].provider_taken = 1'b1;
        c.meta.tage[0].taken = 1'b1;
        c.block.rec[0].pred_taken = 1'b1;
      end
      default: begin
        c.meta.tage[0].provider = ProviderWidth'(NumTagged);
        c.meta.tage[0].alt_taken = 1'b1;
        c.meta.tage[0].taken = 1'b1;
        c.block.rec[0].pred_taken = 1'b1;
      end
    endcase
    c.resolve[0].mispredict = !c.block.rec[0].pred_taken;
    return c;
  endfunction

  // -------------------------------------------------------------------------
  // Drivers
  // -------------------------------------------------------------------------

  ftq_commit_t pending_blocks                                                              [$];
  ftq_commit_t issued_block;
  bit          issue_next;
  int unsigned accepted_now;
  int          lookup_mode;  // 0 none, 1 random, 2 one region, 3 loop, 4 in order
  int          lookup_percent;
  int          hammer_region;
  int          hammer_hist;  // history of the one-region lookup, random when negative
  bit          gen_random;
  int          random_left;
  int          loop_program;  // 0 none, 1 one taken at 11, 2 three not taken at 2, 5 and 8
  int          loop_regions;
  int          loop_warm;  // warm-up passes left, taking the conditionals one at a time
  int          loop_block;
  int          loop_lookup;
  region_t     next_region;
  localparam region_t LoopBase = region_t'(24'h5a5a00);
  localparam int unsigned LoopYounger = mbp_train_pkg::BtbQueueDepth - 1;
  bit      lookup_detour;
  region_t detour_region;
  int      vpc_lookup_mode;  // 0 none, 1 slot 1 with every lookup, 2 held banks
  bank_t   vpc_hold_bank;
  int      vpc_percent;  // share of random blocks that end in a walked indirect exit
  region_t vpc_regions                                                               [ 4];
  pc_t     vpc_targets                                                               [12];

  // Pick the next lookup, repeating one whose bank training took

  always @(negedge clk) begin
    automatic lookup_req_t l = '0;
    if (rst_n && !init_busy && lookup_mode != 0 && $urandom_range(0, 99) < lookup_percent) begin
      automatic int ri = lookup_mode == 2 ? hammer_region : $urandom_range(0, NumRegions - 1);
      l.valid  = 1'b1;
      l.region = regions[ri].region;
      l.bank   = bank_of(l.region, 1'b0);
      l.hist   = hists[$urandom_range(0, NumHists-1)];
      l.asid   = block_asid;
      l.priv   = 2'd3;
      if (lookup_mode == 2 && hammer_hist >= 0) l.hist = hists[hammer_hist];
    end

    // Send one lookup of another region when a case asks for it
    if (l.valid && lookup_detour) begin
      l.region = detour_region;
      l.bank = bank_of(l.region, 1'b0);
      lookup_detour = 1'b0;
    end

    // Look up the loop's regions in order, so the banks alternate as sequential blocks do
    if (rst_n && !init_busy && lookup_mode == 3) begin
      l.valid = 1'b1;
      l.region = LoopBase + region_t'((loop_lookup / (loop_program == 2 && loop_warm == 0 ? 2 : 1)) %
                                      loop_regions);
      l.bank = bank_of(l.region, 1'b0);
      l.hist = hists[0];
      l.asid = block_asid;
      l.priv = 2'd3;
      loop_lookup++;
    end

    // Look up one region after the other, as straight-line code does
    if (rst_n && !init_busy && lookup_mode == 4) begin
      l.valid  = 1'b1;
      l.region = next_region;
      l.bank   = bank_of(l.region, 1'b0);
      l.hist   = hists[0];
      l.asid   = block_asid;
      l.priv   = 2'd3;
    end
    if (l.valid && steal.valid && steal.bank == l.bank) l.valid = 1'b0;
    if (l.valid) next_region = l.region + 1'b1;
    lookup <= l;

    // Send the bank of the region after the lookup's, as the fetch generator does from s1
    next_bank <= bank_of(l.region + 1'b1, 1'b0);
    begin
      automatic vpc_lookup_t v = '0;
      if (vpc_lookup_mode == 1 && l.valid && !(steal.valid && steal.bank == (l.bank ^ 2'b01))) begin
        v.valid[1] = 1'b1;
        v.slot[1]  = 3'd1;
        v.region   = l.region;
        v.bank     = l.bank;
        v.hist     = l.hist;
      end else if (vpc_lookup_mode == 2) begin
        v.valid = 2'b11;
        v.slot  = {3'd1, 3'd0};
        v.bank  = vpc_hold_bank;
      end
      vpc_lookup <= v;
      vpc_active <= vpc_lookup_mode == 2;
    end

    if (rst_n && !init_busy && gen_random && random_left > 0 && pending_blocks.size() < 2 &&
        $urandom_range(
            0, 99
        ) < vpc_percent) begin
      automatic int  vi = $urandom_range(0, 3);
      automatic pc_t vt = vpc_targets[$urandom_range(0, $urandom_range(0, 1)?3 : 11)];
      pending_blocks.push_back(make_vpc_block(
                               vpc_regions[vi],
                               offset_t'(vi * 3 + 1),
                               vt,
                               $urandom_range(
                                   0, NumHists - 1
                               ),
                               1'b1,
                               $urandom_range(
                                   0, 3) == 0
                               ));
      random_left--;
    end else if (rst_n && !init_busy && gen_random && random_left > 0 && loop_program != 0 &&
                 pending_blocks.size() < 2) begin
      automatic region_t region = LoopBase + region_t'(loop_block % loop_regions);
      automatic offset_t offsets[$];
      automatic bit taken[$];
      if (loop_program == 1) begin
        offsets = '{4'd11};
        taken   = '{1'b1};
        pending_blocks.push_back(make_loop_block(region, 4'd0, offsets, taken));
        loop_block++;
      end else if (loop_warm > 0) begin
        offsets = '{offset_t'(2 + 3 * (loop_warm % 3))};
        taken   = '{1'b1};
        pending_blocks.push_back(make_loop_block(region, 4'd0, offsets, taken));
        loop_block++;
        if (loop_block % loop_regions == 0) loop_warm--;
      end else if (loop_block % 2 == 0) begin
        region  = LoopBase + region_t'((loop_block / 2) % loop_regions);
        offsets = '{4'd2, 4'd5};
        taken   = '{1'b0, 1'b0};
        pending_blocks.push_back(make_loop_block(region, 4'd0, offsets, taken));
        loop_block++;
      end else begin
        region  = LoopBase + region_t'((loop_block / 2) % loop_regions);
        offsets = '{4'd8};
        taken   = '{1'b0};
        pending_blocks.push_back(make_loop_block(region, 4'd6, offsets, taken));
        loop_block++;
      end
      random_left--;
    end else if (rst_n && !init_busy && gen_random && random_left > 0 &&
                 pending_blocks.size() < 2) begin
      pending_blocks.push_back(make_block(
                               $urandom_range(
                                   0, NumRegions - 1
                               ),
                               $urandom_range(
                                   0, 2
                               ) == 0 ? $urandom_range(
                                   0, NumHists - 1
                               ) : 0,
                               -1
                               ));
      random_left--;
    end
    commit_valid <= rst_n && pending_blocks.size() > 0;
    if (pending_blocks.size() > 0) commit <= pending_blocks[0];
  end

  // Check each cycle at the rising edge, model first
  always @(posedge clk) begin
    if (rst_n) begin
      automatic logic [NumQueueSlots-1:0] drop = train_drop.valid;
      automatic bit inserted = issue_next;

      // Check that refusals come with the issued block and carry its FTQ index
      if (drop != '0 && !issue_next && !checks_off)
        fail($sformatf("refusal %b without an issued block", drop));
      if (drop != '0 && issue_next && train_drop.ftq_idx != issued_block.idx) begin
        fail($sformatf("refusal names block %0d, not %0d", train_drop.ftq_idx, issued_block.idx));
      end

      bim_insert_key = -1;

      // Apply the block issued this cycle
      if (issue_next) begin
        model_apply(issued_block, drop);
        drops_seen += $countones(drop);
        if (vpc_exit(issued_block) >= 0) model_vpc(issued_block, vpc_exit(issued_block));
      end
      issue_next = 1'b0;
      accepted_now = commit_valid && commit_ready;
      accepted_aging = 1'b0;
      if (commit_valid && commit_ready) begin
        issued_block = pending_blocks.pop_front();
        issue_next   = 1'b1;
        blocks_accepted++;
        accepted_aging = rec_train_of(issued_block.block).cond != '0 || vpc_exit(issued_block) >= 0;
        if (accepted_aging) aging_blocks_accepted++;
      end
      if (drop != '0 && !(drop_possible(drop))) fail("a queue dropped while not full");
      if (checks_off) exp_alt.delete();

      // Writes to the lookup's bank need a stolen bank
      if (lookup.valid) begin
        lookups_valid++;
        if (btb_wr.valid && btb_wr.bank == lookup.bank) fail("BTB write in the lookup's bank");
        if (bim_wr.valid && bim_wr.bank == lookup.bank) fail("bimodal write in the lookup's bank");
        for (int t = 0; t < NumTagged; t++) begin
          if (tag_wr[t].valid && tag_wr[t].bank == lookup.bank)
            fail("tagged write in the lookup's bank");
          if (tag_rd[t].valid && tag_rd[t].bank == lookup.bank) begin
            if (tag_rd[t].set != tage_set_of(lookup.region, lookup.hist, t))
              fail("tagged read in the lookup's bank");
            else shared_reads++;
          end
        end
        if (bim_rd.valid && bim_rd.bank == lookup.bank) begin
          if (bim_rd.row != bim_row_of(lookup.region)) fail("bimodal read in the lookup's bank");
          else shared_reads++;
        end
        if (btb_rd.valid && btb_rd.bank == lookup.bank) begin
          if (btb_rd.set != btb_set_of(lookup.region)) fail("BTB read in the lookup's bank");
          else shared_reads++;
        end
      end
      if (steal.valid) steal_events++;
      if (events.train_drop) fail("train_drop shown as an event bit instead of a count");
      drop_events += drop_count;
      if (drop_count != $countones(drop)) begin
        fail($sformatf("drop count %0d for %0d refusals", drop_count, $countones(drop)));
      end
      if (events.vpc_new_target) new_target_events++;
      if (dut.walk_busy) walk_cycles++;
      if (commit_valid && !commit_ready) held_cycles++;
      if (dut.gen_pair_queues != '0) pairs_seen++;

      // Banks that a prediction walk reads take no training access, and no steal follows a walk
      for (int lane = 0; lane < 2; lane++) begin
        if (vpc_lookup.valid[lane]) begin
          automatic bank_t wb = lane == 0 ? vpc_lookup.bank : vpc_lookup.bank ^ 2'b01;
          if ((btb_rd.valid && btb_rd.bank == wb) || (btb_wr.valid && btb_wr.bank == wb) ||
              (bim_rd.valid && bim_rd.bank == wb) || (bim_wr.valid && bim_wr.bank == wb))
            fail($sformatf("training access in bank %0d that a walk reads", wb));
          for (int t = 0; t < NumTagged; t++) begin
            if ((tag_rd[t].valid && tag_rd[t].bank == wb) ||
                (tag_wr[t].valid && tag_wr[t].bank == wb))
              fail($sformatf("table %0d access in bank %0d that a walk reads", t, wb));
          end
          if (!idle) walk_bank_blocked++;
        end
      end
      if (vpc_active_q && steal.valid) fail("steal announced while a prediction walk ran");
      vpc_active_q = vpc_active;

      // Follow every write into the observed tables
      // Count the bimodal writes as the unit does, and log each one
      if (bim_count != bim_count_t'(bim_log_key.size()))
        fail($sformatf("bimodal write count %0d after %0d writes", bim_count, bim_log_key.size()));
      if (bim_wr.valid) begin
        bim_log_key.push_back(int'(bim_wr.bank) * BimRowsPerBank + int'(bim_wr.row));
        bim_log_data.push_back(bim_wr.data);
      end

      // Count carried rows taken from the history, and operations whose writes since the lookup
      // passed it and which must read
      if (dut.bim_ins_valid && dut.bim_ins_carries && !train_drop.valid[1]) begin
        if (!dut.bim_ins_near) bim_history_passed++;
        else if (dut.bim_current != dut.bim_ins_recorded) bim_history_rows++;
      end
      bim_gave_up += $countones(dut.u_bim_queue.give_up);

      if (bim_wr.valid) begin
        bim_writes++;
        o_bim[bim_wr.bank][bim_wr.row] = bim_wr.data;
        if (!checks_off) check_bim(bim_wr.bank, bim_wr.row);
        settle_bim(bim_wr.bank, bim_wr.row);
        bim_unread.delete(int'(bim_wr.bank) * BimRowsPerBank + int'(bim_wr.row));
      end

      if (bim_rd.valid) begin
        bim_reads++;
        bim_unread.delete(int'(bim_rd.bank) * BimRowsPerBank + int'(bim_rd.row));
      end

      // Check that idle training owes no bimodal write. An operation that gave up always writes,
      // so a row that was neither read nor written took its steps behind an older operation.
      if (idle && !inserted && !issue_next) begin
        foreach (owed_bim[key]) begin
          fail($sformatf(
               "bimodal bank %0d row %0d: training went idle without writing the row",
               key / BimRowsPerBank,
               key % BimRowsPerBank
               ));
        end
        owed_bim.delete();
        bim_unread.delete();
      end
      for (int t = 0; t < NumTagged; t++) begin
        if (tag_wr[t].valid) begin
          o_tag[t][tag_wr[t].bank][tag_wr[t].set] = tag_wr[t].data;
          if (!checks_off) check_tag(t, tag_wr[t].bank, tag_wr[t].set);
        end
        if (useful_wr[t].valid) begin
          for (int w = 0; w < TageWays; w++) begin
            if (useful_wr[t].mask[w])
              o_tuse[t][useful_wr[t].bank][useful_wr[t].set][w] = useful_wr[t].useful[w];
          end
          if (!age && !checks_off) check_tuse(t, useful_wr[t].bank, useful_wr[t].set);
        end
      end
      if (btb_wr.valid) begin
        btb_canon_t v;
        v.way = btb_wr.way;
        v.valid = btb_wr.way_valid;
        o_btb[btb_wr.bank][btb_wr.set] = canon(v);
        if (!checks_off) check_btb(btb_wr.bank, btb_wr.set);
      end
      if (btb_useful_wr.valid) begin
        for (int w = 0; w < BtbWays; w++) begin
          if (btb_useful_wr.mask[w]) begin
            if (btb_useful_wr.inc)
              o_buse[btb_useful_wr.bank][btb_useful_wr.set][w] = sat_step(
                o_buse[btb_useful_wr.bank][btb_useful_wr.set][w], 1'b1, 3
              );
            else o_buse[btb_useful_wr.bank][btb_useful_wr.set][w] = btb_useful_wr.useful[w];
          end
        end
        if (!checks_off) check_buse(btb_useful_wr.bank, btb_useful_wr.set);
      end

      // Use-alternate updates arrive in commit order
      if (use_alt_upd.valid && !checks_off) begin
        if (exp_alt.size() == 0) fail("unexpected uvec-alternate update");
        else if (exp_alt.pop_front() != use_alt_upd.inc)
          fail("uvec-alternate update in the wrong direction");
      end

      // Aging comes after the wrapping block and before the next one that trains a conditional.
      // Blocks without one may pass a walk whose slots wrap the count.
      if (age) begin
        ages_seen++;
        for (int t = 0; t < NumTagged; t++)
        for (int b = 0; b < NumBanks; b++)
        for (int s = 0; s < TageSetsPerBank; s++)
        for (int w = 0; w < TageWays; w++) o_tuse[t][b][s][w][(ages_seen%2)==0?0 : 1] = 1'b0;
        if (checks_off) exp_age_block.delete();
        else if (exp_age_block.size() == 0) fail("aging without a wrap");
        else if (exp_age_block.pop_front() != aging_blocks_accepted - accepted_aging)
          fail("aging out of place");
        for (int t = 0; t < NumTagged; t++)
        for (int b = 0; b < NumBanks; b++)
        for (int s = 0; s < TageSetsPerBank; s++)
        if (o_tuse[t][b][s] != m_tuse[t][b][s] && !checks_off)
          fail($sformatf("usefulness after aging differs in table %0d", t));
        h_tuse.delete();
        p_tuse.delete();
      end
    end
  end

  // A drop needs its queue full, seen from the design's own occupancy
  function automatic bit drop_possible(input logic [NumQueueSlots-1:0] drop);
    return (!drop[0] || (&dut.u_btb_queue.valid_q)) && (!drop[1] || (&dut.u_bim_queue.valid_q));
  endfunction

  // -------------------------------------------------------------------------
  // Sequences
  // -------------------------------------------------------------------------

  task automatic wait_idle(input string phase);
    int unsigned start = cycle;
    while (!(idle && pending_blocks.size() == 0 && !issue_next)) begin
      @(posedge clk);
      if (cycle - start > IdleBound) begin
        $display("FAIL: %s: training not idle after %0d cycles", phase, IdleBound);
        $fatal(1, "idle bound");
      end
    end
    repeat (2) @(posedge clk);
  endtask

  // Carry the aging count past its wrap with conditionals of a filler region, so that a block
  // that must not set off an aging step finds room
  task automatic wait_age_room(input region_t filler, input string phase);
    int unsigned tries = 0;
    int unsigned fillers = 0;
    while ((!dut.u_gen.age_room_o || pending_blocks.size() != 0 || issue_next) && tries < 200) begin
      if (!dut.u_gen.age_room_o && pending_blocks.size() == 0 && !issue_next) begin
        pending_blocks.push_back(make_cond_block(filler, offset_t'(tries)));
        fillers++;
      end
      @(posedge clk);
      tries++;
    end
    if (!dut.u_gen.age_room_o) fail($sformatf("%s: no room in the aging count", phase));
    if (fillers != 0) begin
      $display("[%0d] %s: %0d filler conditionals carried the aging count past its wrap", cycle,
               phase, fillers);
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    pending_blocks.delete();
    issue_next = 1'b0;
    repeat (cycles) @(posedge clk);
    model_clear();
    @(negedge clk);
    rst_n = 1'b1;
    ages_seen = 0;
    while (init_busy !== 1'b0) @(posedge clk);
  endtask

  task automatic run_random(input int count, input string phase);
    gen_random  = 1'b1;
    random_left = count;
    while (random_left > 0) @(posedge clk);
    gen_random = 1'b0;
    wait_idle(phase);
    compare_all(phase);
  endtask

  int unsigned bim_before;

  // Count the operations that the generator creates for the bimodal and tagged queues
  always @(posedge clk) begin
    if (rst_n) begin
      bim_inserts += int'(dut.bim_ins_valid);
      tag_inserts += $countones(dut.tag_ins_valid);
    end
  end

  // Build a conditional in slot 0 with the given outcome, metadata and confidence
  function automatic ftq_commit_t make_recorded_block(
      input region_t region, input offset_t offset, input bit taken, input tage_pred_t pred,
      input logic [BimCtrWidth-1:0] recorded_ctr, input conf_e conf);
    ftq_commit_t c = make_cond_block(region, offset);
    c.meta.tage[0] = pred;
    c.meta.bim_row[offset] = recorded_ctr;
    c = counted(c);
    c.meta.conf[0] = conf;
    c.block.rec[0].pred_taken = pred.taken;
    c.resolve[0].mispredict = pred.taken != taken;
    if (!taken) begin
      c.block.exit_rec   = RecNone;
      c.block.exit_kind  = ExitFall;
      c.block.end_offset = 4'd15;
      c.block.target     = region_base(region + region_t'(1));
    end
    return c;
  endfunction

  // Send one recorded block and check the bimodal and tagged operations it creates
  task automatic check_created(input string name, input region_t region, input bit taken,
                               input tage_pred_t pred, input logic [BimCtrWidth-1:0] recorded_ctr,
                               input conf_e conf, input int bim_expected, input int tag_expected);
    check_created_block(name, make_recorded_block(region, 4'd5, taken, pred, recorded_ctr, conf),
                        bim_expected, tag_expected);
  endtask

  task automatic check_created_block(input string name, input ftq_commit_t c,
                                     input int bim_expected, input int tag_expected);
    int unsigned bim_start = bim_inserts;
    int unsigned tag_start = tag_inserts;
    pending_blocks.push_back(c);
    wait_idle(name);
    $display("[%0d] recorded %s: %0d bimodal and %0d tagged operations (expected %0d and %0d)",
             cycle, name, bim_inserts - bim_start, tag_inserts - tag_start, bim_expected,
             tag_expected);
    // A negative tagged count leaves the allocation of a taken record 2 unchecked
    if (bim_inserts - bim_start != bim_expected ||
        (tag_expected >= 0 && tag_inserts - tag_start != tag_expected)) begin
      fail($sformatf(
           "recorded %s created %0d bimodal and %0d tagged operations, not %0d and %0d",
           name,
           bim_inserts - bim_start,
           tag_inserts - tag_start,
           bim_expected,
           tag_expected
           ));
    end
  endtask

  // Build a block whose slot 0 conditional was rightly predicted by a saturated tagged provider,
  // so that its only operation is the bimodal step from the given recorded row
  function automatic ftq_commit_t make_step_block(input region_t region, input offset_t offset,
                                                  input bim_row_t row, input bit taken);
    tage_pred_t  p = '0;
    ftq_commit_t c;
    p.provider = ProviderWidth'(3);
    p.alt = ProviderWidth'(1);
    p.provider_ctr = taken ? 3'd7 : 3'd0;
    p.provider_taken = taken;
    p.alt_taken = taken;
    p.taken = taken;
    c = make_recorded_block(region, offset, taken, p, row[offset], ConfHigh);
    c.meta.bim_row = row;
    c = counted(c);
    c.block.rec[0].btb_hit = 1'b1;
    return c;
  endfunction

  // Build a block whose record 2 is a conditional that a correction added, taken
  function automatic ftq_commit_t make_corrected_cond_block(
      input region_t region, input offset_t offset, input logic [BimCtrWidth-1:0] recorded_ctr);
    ftq_commit_t c = make_cond_block(region, offset);
    c.block.rec[RecCorr] = c.block.rec[0];
    c.block.rec[RecCorr].pred_taken = 1'b0;
    c.block.rec[0] = '0;
    c.meta.tage[0] = '0;
    c.block.exit_rec = RecCorr;
    c.resolve[0] = '0;
    c.resolve[RecCorr].mispredict = 1'b1;
    c.meta.bim_row[offset] = recorded_ctr;
    return with_conf(counted(c));
  endfunction

  // Region of bank b whose bimodal row is row
  function automatic region_t region_at(input region_t base, input int b, input int row);
    region_t region = base;
    region[8:2] = BimRowWidth'(row);
    region[1:0] = 2'(b) ^ region[3:2] ^ region[5:4];
    return region;
  endfunction

  // Step the given counters of a region's row to their values, one block per step under light
  // load, so that every operation reads
  task automatic set_counters(input region_t region, input offset_t offsets[$],
                              input logic [BimCtrWidth-1:0] values[$], input string name);
    int bank = int'(bank_of(region, 1'b0));
    int row = int'(bim_row_of(region));
    lookup_mode = 0;
    for (int step = 0; step < 3; step++) begin
      foreach (offsets[i]) begin
        automatic logic [BimCtrWidth-1:0] now = looked_up_row(region) [offsets[i]];
        if (now == values[i]) continue;
        pending_blocks.push_back(make_step_block(
                                 region, offsets[i], looked_up_row(region), values[i] > now));
        wait_idle(name);
      end
    end
    foreach (offsets[i]) begin
      if (o_bim[bank][row][offsets[i]] != values[i])
        fail($sformatf(
             "%s: counter %0d is %0d, not %0d",
             name,
             offsets[i],
             o_bim[bank][row][offsets[i]],
             values[i]
             ));
    end
  endtask

  // One block per cycle under full lookup load, each with a taken bimodal step in its own row, the
  // banks in turn, so that an operation that reads also writes. The first operations read, and
  // once the queue holds four the rest give up.
  // Keep four blocks of the stream waiting, each built when it is queued, so that its lookup comes
  // a few blocks ahead of its training as in the pipeline
  function automatic void make_stream_blocks(input region_t base, inout int made, input int count);
    while (pending_blocks.size() < 4 && made < count) begin
      automatic region_t  region = region_at(base, made % NumBanks, made % BimRowsPerBank);
      automatic bim_row_t row = looked_up_row(region);
      automatic offset_t  offset = offset_t'(made);

      // Pick a counter that the taken step still moves
      for (int o = 0; o < RegionHalfwords && row[offset] == 2'd3; o++) offset++;
      pending_blocks.push_back(make_step_block(region, offset, row, 1'b1));
      made++;
    end
  endfunction

  task automatic check_carried_stream(input int count);
    int made = 0;
    region_t base = region_t'({$urandom(), $urandom()});
    bit read_rows[int];
    bit written_rows[int];
    int unsigned writes_start;
    int unsigned reads = 0;
    int unsigned given_up = 0;
    int unsigned refused = 0;
    int unsigned held = 0;
    int unsigned accepted = 0;
    int unsigned first = 0;
    int unsigned last = 0;
    int unsigned waited = 0;

    // Carry the aging count past its wrap first, because an aging step can hold a block
    if (m_age_count + count >= (1 << AgeWidth)) begin
      automatic region_t filler = region_t'({$urandom(), $urandom()});
      automatic int fillers = (1 << AgeWidth) - m_age_count;
      for (int k = 0; k < fillers; k++) pending_blocks.push_back(make_cond_block(filler, 4'd2));
      wait_idle("carried stream aging");
    end

    lookup_mode = 4;
    lookup_percent = 100;
    next_region = base;
    wait_idle("carried stream set-up");
    writes_start = bim_writes;
    make_stream_blocks(base, made, count);
    while (!(idle && pending_blocks.size() == 0 && !issue_next) && waited < IdleBound) begin
      @(posedge clk);
      waited++;
      make_stream_blocks(base, made, count);
      if (commit_valid && commit_ready) begin
        if (accepted == 0) first = cycle;
        last = cycle;
        accepted++;
      end
      if (accepted != 0 && accepted < count && commit_valid && !commit_ready) held++;

      // Sort each row by its first access: a read, or a write without one
      if (accepted != 0 && bim_rd.valid) begin
        automatic int key = int'(bim_rd.bank) * BimRowsPerBank + int'(bim_rd.row);
        if (!read_rows.exists(key) && !written_rows.exists(key)) reads++;
        read_rows[key] = 1'b1;
      end
      if (accepted != 0 && bim_wr.valid) begin
        automatic int key = int'(bim_wr.bank) * BimRowsPerBank + int'(bim_wr.row);
        if (!read_rows.exists(key) && !written_rows.exists(key)) given_up++;
        written_rows[key] = 1'b1;
      end
      if (train_drop.valid[1]) refused++;
    end
    lookup_mode = 0;
    wait_idle("carried stream");
    $display(
        "[%0d] carried stream: %0d blocks accepted over %0d cycles, %0d bimodal writes, %0d operations read, %0d gave up, %0d refused",
        cycle, accepted, last - first + 1, bim_writes - writes_start, reads, given_up, refused);
    if (accepted != count || last - first + 1 != count || held != 0)
      fail($sformatf(
           "carried stream: %0d blocks took %0d cycles, %0d held", accepted, last - first + 1, held
           ));
    if (refused != 0) fail($sformatf("carried stream: the bimodal queue refused %0d", refused));
    if (reads + given_up != count)
      fail($sformatf(
           "carried stream: %0d rows read and %0d written without a read for %0d blocks",
           reads,
           given_up,
           count
           ));
    if (reads == 0 || given_up == 0)
      fail("carried stream: expected reads before the queue filled and carried rows after");
    compare_all("carried stream");
  endtask

  // Two blocks of one row back to back under light load: the first reads, the second links
  // behind it, and one write holds both steps on the row as read
  task automatic check_linked_pair();
    region_t region = region_t'({$urandom(), $urandom()});
    int bank = int'(bank_of(region, 1'b0));
    int row = int'(bim_row_of(region));
    bim_row_t first_row;
    bim_row_t second_row;
    bim_row_t expected;
    int unsigned linked_start = bim_linked;
    int unsigned writes = 0;
    int unsigned reads = 0;
    int unsigned accepted_at[$];
    bim_row_t written;
    set_counters(region, '{4'd3, 4'd9}, '{2'd1, 2'd2}, "linked pair set-up");
    first_row = looked_up_row(region);
    expected = first_row;
    expected[3] = 2'd0;
    expected[9] = 2'd1;

    // Give both recorded rows other counters than the table, which a read must not keep
    for (int o = 10; o < RegionHalfwords; o++) first_row[o] = ~first_row[o];
    second_row = first_row;
    second_row[12] = ~first_row[12];
    pending_blocks.push_back(make_step_block(region, 4'd3, first_row, 1'b0));
    pending_blocks.push_back(make_step_block(region, 4'd9, second_row, 1'b0));
    while (!(idle && pending_blocks.size() == 0 && !issue_next)) begin
      @(posedge clk);
      if (commit_valid && commit_ready) accepted_at.push_back(cycle);
      if (bim_wr.valid && int'(bim_wr.bank) == bank && int'(bim_wr.row) == row) begin
        writes++;
        written = bim_wr.data;
      end
      if (bim_rd.valid && int'(bim_rd.bank) == bank && int'(bim_rd.row) == row) reads++;
    end
    wait_idle("linked pair");
    $display("[%0d] linked pair: %0d writes of the row, %0d reads, %0d linked", cycle, writes,
             reads, bim_linked - linked_start);
    if (accepted_at.size() != 2 || accepted_at[1] != accepted_at[0] + 1)
      fail("linked pair: the blocks were not accepted back to back");
    if (bim_linked - linked_start != 1) fail("linked pair: the second operation did not link");
    if (reads != 1) fail($sformatf("linked pair: %0d reads of the row, expected one", reads));
    if (writes != 1) fail($sformatf("linked pair: %0d writes, expected one", writes));
    else if (written != expected)
      fail($sformatf("linked pair: wrote %h, expected %h", written, expected));
    compare_all("linked pair");
  endtask

  // Build the block of branches a and b, both not taken, which ends before branch c
  function automatic ftq_commit_t make_first_part(input region_t region, input bim_row_t row,
                                                  input offset_t a, input offset_t b,
                                                  input offset_t c);
    ftq_commit_t block = make_step_block(region, a, row, 1'b0);
    block.block.rec[1] = block.block.rec[0];
    block.block.rec[1].offset = b;
    block.meta.tage[1] = block.meta.tage[0];
    block.meta.conf[1] = block.meta.conf[0];
    block.block.end_offset = c - 1;
    block.block.target = region_base(region) + pc_t'(c);
    return block;
  endfunction

  // Fill the bimodal queue with five operations in one bank, which the lookup holds until they
  // starve, and keep the lookup there. The held region's successor is in the same bank, so the
  // next lookup is expected there too and an operation in the given region's bank is not passed
  // over for the held ones.
  task automatic load_bimodal_queue(input int hammer_index, input region_t away);
    region_t held;
    do begin
      held = region_t'({$urandom(), $urandom()});
    end while (bank_of(
        held, 1'b0
    ) != (bank_of(
        away, 1'b0
    ) ^ 2'd2) || bank_of(
        held + 1'b1, 1'b0
    ) != bank_of(
        held, 1'b0
    ));
    regions[hammer_index].region = held;
    hammer_region = hammer_index;
    hammer_hist = 0;
    lookup_mode = 2;
    lookup_percent = 100;
    for (int k = 1; k <= 5; k++) begin
      automatic
      region_t
      region = region_at(
          held, int'(bank_of(held, 1'b0)), (int'(bim_row_of(held)) + 2 * k) % BimRowsPerBank
      );
      automatic bim_row_t row = looked_up_row(region);
      row[0] = 2'd2;
      pending_blocks.push_back(make_step_block(region, 4'd0, row, 1'b0));
    end
    while (pending_blocks.size() != 0 || issue_next) @(posedge clk);
  endtask

  // A block P of branches a and b and its remainder Q from branch c, looked up back to back with
  // one recorded row but trained apart. Q must read the row that P wrote, or, while the queue
  // holds four or more operations, give up its read and take P's write from the history. Back to
  // back under load Q links behind P, so it can never give up. The row ends with every step.
  task automatic check_block_and_remainder(input string name, input bit loaded, input bit apart,
                                           input int hammer_index);
    region_t region = region_t'({$urandom(), $urandom()});
    int bank = int'(bank_of(region, 1'b0));
    int row = int'(bim_row_of(region));
    region_info_t saved = regions[hammer_index];
    bim_row_t recorded;
    bim_row_t expected;
    ftq_commit_t first;
    ftq_commit_t second;
    int unsigned first_reads = 0;
    int unsigned second_reads = 0;
    int unsigned second_writes = 0;
    int unsigned waited = 0;
    bit second_in = 1'b0;
    bit second_sent = !apart;
    set_counters(region, '{4'd2, 4'd6, 4'd12}, '{2'd2, 2'd2, 2'd1}, {name, " set-up"});
    recorded = looked_up_row(region);
    first = make_first_part(region, recorded, 4'd2, 4'd6, 4'd12);
    second = make_step_block(region, 4'd12, recorded, 1'b1);
    second.block.start_pc = region_base(region) + pc_t'(12);
    expected = recorded;
    expected[2] = 2'd1;
    expected[6] = 2'd1;
    expected[12] = 2'd2;
    if (loaded) load_bimodal_queue(hammer_index, region);

    // Send P, and Q either at once or a few cycles after P's write lands
    pending_blocks.push_back(first);
    if (!apart) pending_blocks.push_back(second);
    while (!(second_in && idle && pending_blocks.size() == 0 && !issue_next) &&
           waited < IdleBound) begin
      @(posedge clk);
      waited++;
      if (commit_valid && commit_ready && commit.idx == second.idx) second_in = 1'b1;
      if (bim_rd.valid && int'(bim_rd.bank) == bank && int'(bim_rd.row) == row) begin
        if (second_in) second_reads++;
        else first_reads++;
      end
      if (bim_wr.valid && int'(bim_wr.bank) == bank && int'(bim_wr.row) == row) begin
        if (second_in) second_writes++;
        else if (!second_sent) begin
          repeat (2) @(posedge clk);
          waited += 2;
          pending_blocks.push_back(second);
          second_sent = 1'b1;
        end
      end
    end
    lookup_mode = 0;
    regions[hammer_index] = saved;
    hammer_hist = -1;
    wait_idle(name);
    $display("[%0d] %s: P read the row %0d times, Q %0d times and wrote it %0d times, row %h",
             cycle, name, first_reads, second_reads, second_writes, o_bim[bank][row]);
    if (!second_in) fail($sformatf("%s: Q was never accepted", name));
    if (o_bim[bank][row] != expected)
      fail($sformatf(
           "%s: counters a, b and c are %0d, %0d and %0d, expected %0d, %0d and %0d",
           name,
           o_bim[bank][row][2],
           o_bim[bank][row][6],
           o_bim[bank][row][12],
           expected[2],
           expected[6],
           expected[12]
           ));
    if (!loaded && (first_reads != 1 || (apart && second_reads != 1)))
      fail($sformatf("%s: expected P and Q to read the row under light load", name));
    if (loaded && first_reads + second_reads != 0)
      fail($sformatf("%s: a carried row was read under load", name));
    if (second_writes == 0) fail($sformatf("%s: Q did not write the row", name));
    compare_all(name);
  endtask

  // A younger block E looked up before an older block F wrote the same row, and trained under
  // load. Within the history E gives up its read and takes F's write from it. With more than
  // BimHistDepth other writes in between, E reads the row even under load. The row ends with both
  // steps either way.
  task automatic check_history(input string name, input bit beyond, input int hammer_index);
    region_t region = region_t'({$urandom(), $urandom()});
    int bank = int'(bank_of(region, 1'b0));
    int row = int'(bim_row_of(region));
    region_info_t saved = regions[hammer_index];
    bim_row_t recorded;
    bim_row_t expected;
    ftq_commit_t older;
    ftq_commit_t younger;
    int unsigned rows_start;
    int unsigned passed_start;
    int unsigned writes_start;
    int unsigned reads = 0;
    int unsigned writes = 0;
    int unsigned waited = 0;
    bit younger_in = 1'b0;
    set_counters(region, '{4'd3, 4'd9}, '{2'd2, 2'd2}, {name, " set-up"});
    recorded = looked_up_row(region);
    younger = make_step_block(region, 4'd3, recorded, 1'b0);
    older = make_step_block(region, 4'd9, recorded, 1'b0);
    expected = recorded;
    expected[3] = 2'd1;
    expected[9] = 2'd1;

    // Train F first, then pass the history with writes of other rows
    pending_blocks.push_back(older);
    wait_idle({name, " older block"});
    writes_start = bim_writes;
    if (beyond) begin
      for (int k = 0; k < BimHistDepth + 8; k++) begin
        automatic
        region_t
        other = region_at(
            region ^ region_t'(1 << 12), k % NumBanks, (row + 1 + k) % BimRowsPerBank
        );
        automatic bim_row_t other_row = looked_up_row(other);
        automatic offset_t offset = offset_t'(k);
        for (int o = 0; o < RegionHalfwords && other_row[offset] == 2'd3; o++) offset++;
        pending_blocks.push_back(make_step_block(other, offset, other_row, 1'b1));
      end
      wait_idle({name, " other rows"});
    end
    $display("[%0d] %s: %0d bimodal writes after the older block's", cycle, name,
             bim_writes - writes_start);

    // Send E behind a loaded bimodal queue
    rows_start   = bim_history_rows;
    passed_start = bim_history_passed;
    load_bimodal_queue(hammer_index, region);
    pending_blocks.push_back(younger);
    while (!(younger_in && idle && pending_blocks.size() == 0 && !issue_next) &&
           waited < IdleBound) begin
      @(posedge clk);
      waited++;
      if (commit_valid && commit_ready && commit.idx == younger.idx) younger_in = 1'b1;
      if (younger_in && bim_rd.valid && int'(bim_rd.bank) == bank && int'(bim_rd.row) == row)
        reads++;
      if (younger_in && bim_wr.valid && int'(bim_wr.bank) == bank && int'(bim_wr.row) == row)
        writes++;
    end
    lookup_mode = 0;
    regions[hammer_index] = saved;
    hammer_hist = -1;
    wait_idle(name);
    $display("[%0d] %s: E read the row %0d times and wrote it %0d times, row %h", cycle, name,
             reads, writes, o_bim[bank][row]);
    if (!younger_in) fail($sformatf("%s: E was never accepted", name));
    if (o_bim[bank][row] != expected)
      fail($sformatf(
           "%s: counters 3 and 9 are %0d and %0d, expected 1 and 1",
           name,
           o_bim[bank][row][3],
           o_bim[bank][row][9]
           ));
    if (writes != 1) fail($sformatf("%s: E wrote the row %0d times", name, writes));
    if (!beyond && (reads != 0 || bim_history_rows == rows_start))
      fail($sformatf("%s: E did not take its row from the history", name));
    if (beyond && (reads != 1 || bim_history_passed == passed_start))
      fail($sformatf("%s: E did not read the row past the history", name));
    compare_all(name);
  endtask

  // A carried-row operation behind a VPC bimodal operation of the same row, and the reverse. The
  // lookup holds the row's bank on another row, so that the first operation is still queued when
  // the second arrives. The walk is predicted right on slot 0, so that it trains slot 0 alone and
  // leaves room in the bimodal queue.
  function automatic region_t bimodal_slot_region(input offset_t offset);
    region_t region;
    ftq_commit_t c;
    int tries = 0;
    do begin
      region = region_t'({$urandom(), $urandom()});
      c = make_vpc_block(region, offset, pc_t'({$urandom(), $urandom()}), 0, 1'b1);
      next_block_idx--;
      tries++;
    end while (tries < 100 && c.meta.vpc.provider[0] != 0);
    if (c.meta.vpc.provider[0] != 0)
      fail("no region whose virtual slot 0 the bimodal table provides");
    return region;
  endfunction

  task automatic check_vpc_and_carried(input int hammer_index);
    region_t region;
    int bank;
    int row;
    offset_t ox = 4'd7;
    bim_row_t start_row;
    bim_row_t seen;
    ftq_commit_t walked;
    ftq_commit_t carried;
    region_info_t saved = regions[hammer_index];
    int unsigned linked_start;
    int unsigned vpc_start;
    int unsigned writes = 0;
    int key;
    logic [BimCtrWidth-1:0] vpc_value;
    pc_t target;

    region = bimodal_slot_region(ox);
    bank = int'(bank_of(region, 1'b0));
    row = int'(bim_row_of(region));
    start_row = {$urandom(), $urandom()};
    start_row[ox] = 2'd1;
    start_row[4] = 2'd1;
    lookup_mode = 0;
    wait_idle("VPC and carried set-up");
    target = pc_t'({$urandom(), $urandom()});
    pending_blocks.push_back(make_vpc_block(region, ox, target, 0, 1'b0));
    set_counters(region, '{ox, 4'd4}, '{2'd1, 2'd1}, "VPC and carried set-up");
    seen = looked_up_row(region);
    regions[hammer_index].region = region ^ region_t'(1 << 7);
    hammer_region = hammer_index;
    hammer_hist = 0;

    // VPC operation first, then a block that recorded the row before the walk's step
    key = bank * BimRowsPerBank + row;
    linked_start = bim_linked;
    vpc_start = vpc_bim_ops;
    vpc_bim_keys.delete();
    lookup_mode = 2;
    lookup_percent = 100;
    walked = make_vpc_block(region, ox, target, 0, 1'b1);
    carried = make_step_block(region, 4'd4, seen, 1'b0);
    pending_blocks.push_back(walked);
    pending_blocks.push_back(carried);
    while (!(idle && pending_blocks.size() == 0 && !issue_next)) begin
      @(posedge clk);
      if (bim_wr.valid && int'(bim_wr.bank) == bank && int'(bim_wr.row) == row) writes++;
    end
    lookup_mode = 0;
    wait_idle("VPC then carried");
    vpc_value = m_bim[bank][row][ox];
    $display("[%0d] VPC then carried: %0d VPC bimodal steps, %0d linked, %0d writes of the row",
             cycle, vpc_bim_ops - vpc_start, bim_linked - linked_start, writes);
    if (!(key inside {vpc_bim_keys})) fail("VPC then carried: the walk took no step on the row");
    if (bim_linked - linked_start != 1)
      fail("VPC then carried: the carried operation did not link behind the walk's");
    if (o_bim[bank][row][ox] == seen[ox] || o_bim[bank][row][ox] != vpc_value ||
        o_bim[bank][row][4] != 2'd0)
      fail($sformatf(
           "VPC then carried: counters %0d and 4 are %0d and %0d",
           ox,
           o_bim[bank][row][ox],
           o_bim[bank][row][4]
           ));
    compare_all("VPC then carried");

    // Carried operation first, then the walk's step on the same row of a fresh region
    region = bimodal_slot_region(ox);
    bank = int'(bank_of(region, 1'b0));
    row = int'(bim_row_of(region));
    key = bank * BimRowsPerBank + row;
    regions[hammer_index].region = region ^ region_t'(1 << 7);
    start_row[ox] = 2'd2;
    start_row[ox-1] = 2'd1;
    set_counters(region, '{ox, ox - 4'd1}, '{2'd2, 2'd1}, "carried then VPC set-up");
    seen = looked_up_row(region);
    seen[ox] = 2'd1;
    writes = 0;
    vpc_start = vpc_bim_ops;
    vpc_bim_keys.delete();
    lookup_mode = 2;
    walked = make_vpc_block(region, ox, pc_t'({$urandom(), $urandom()}), 0, 1'b1, 1'b1);
    walked.meta.bim_row = seen;
    walked = counted(walked);
    pending_blocks.push_back(walked);
    while (!(idle && pending_blocks.size() == 0 && !issue_next)) begin
      @(posedge clk);
      if (bim_wr.valid && int'(bim_wr.bank) == bank && int'(bim_wr.row) == row) writes++;
    end
    lookup_mode = 0;
    wait_idle("carried then VPC");
    $display("[%0d] carried then VPC: %0d VPC bimodal steps, %0d writes of the row", cycle,
             vpc_bim_ops - vpc_start, writes);
    if (!(key inside {vpc_bim_keys})) fail("carried then VPC: the walk took no step on the row");
    if (o_bim[bank][row][ox-1] != 2'd0 || o_bim[bank][row][ox] == start_row[ox] ||
        o_bim[bank][row][ox] != m_bim[bank][row][ox])
      fail($sformatf(
           "carried then VPC: counters %0d and %0d are %0d and %0d",
           ox - 1,
           ox,
           o_bim[bank][row][ox-1],
           o_bim[bank][row][ox]
           ));
    compare_all("carried then VPC");
    regions[hammer_index] = saved;
    hammer_hist = -1;
  endtask

  // A loop in one region: the lookup reads one BTB set of bank a in every cycle, and the next
  // lookup is expected in the next region's bank e. Younger jumps in bank a are chosen ahead of the
  // oldest jump, which waits in bank e, and the lookup cancels them in every cycle. For the read
  // case their sets already hold them, so they write nothing, and the oldest waits to read. For
  // the write case the first of them is on the lookup's own set and reads with the lookup, and
  // the oldest waits to write.
  task automatic check_loop_oldest(input string name, input bit reads);
    region_t loop_region = region_t'({$urandom(), $urandom()});
    region_t wait_region = region_t'({$urandom(), $urandom()});
    region_t entry_region = region_t'({$urandom(), $urandom()});
    region_t younger_region[LoopYounger];
    offset_t younger_offset[LoopYounger];
    pc_t younger_target[LoopYounger];
    bank_t loop_bank;
    bank_t expected_bank;
    int wait_set;
    ftq_commit_t waiter;
    string served = reads ? "read" : "written";
    bit accepted = 1'b0;
    int read_at = -1;
    int served_at = -1;
    int earliest = -1;
    int waited;
    int unsigned elapsed = 0;
    int unsigned loop_reads = 0;
    int unsigned loop_writes = 0;
    int unsigned steals_before;

    // Clear the low region bits, so that the next region lies in another bank
    loop_region[1:0] = 2'd0;
    loop_bank = bank_of(loop_region, 1'b0);
    expected_bank = bank_of(loop_region + 1'b1, 1'b0);
    wait_region[1:0] = wait_region[1:0] ^ bank_of(wait_region, 1'b0) ^ expected_bank;
    wait_set = int'(btb_set_of(wait_region));

    // Enter the loop from another set of bank e whose next region is in bank e too
    entry_region[3:0] = 4'b0111;
    entry_region[5:4] = expected_bank ^ 2'd2;
    if (int'(btb_set_of(entry_region)) == wait_set) entry_region[8] = !entry_region[8];
    detour_region = entry_region;

    // Put the younger jumps on sets of bank a
    for (int k = 0; k < LoopYounger; k++) begin
      younger_region[k] = reads || k != 0 ? loop_region ^ (region_t'(k + 1) << 6) : loop_region;
      younger_offset[k] = offset_t'($urandom_range(0, 15));
      younger_target[k] = pc_t'({$urandom(), $urandom()});
    end

    // Check the banks that the case rests on
    if (loop_bank == expected_bank || bank_of(
            wait_region, 1'b0
        ) != expected_bank || bank_of(
            entry_region, 1'b0
        ) != expected_bank || bank_of(
            entry_region + 1'b1, 1'b0
        ) != expected_bank)
      fail($sformatf("%s: the regions are not in the banks the case needs", name));
    foreach (younger_region[k]) begin
      if (bank_of(younger_region[k], 1'b0) != loop_bank)
        fail($sformatf("%s: younger jump %0d is not in the loop's bank", name, k));
    end

    // Place the younger jumps of the read case beforehand with the lookup idle
    lookup_mode = 0;
    wait_idle($sformatf("%s set-up", name));
    if (reads) begin
      for (int k = 0; k < LoopYounger; k++) begin
        pending_blocks.push_back(make_jump_block(
                                 younger_region[k], younger_offset[k], younger_target[k]));
      end
      wait_idle($sformatf("%s set-up", name));
      compare_all($sformatf("%s set-up", name));
    end

    // Loop in the region
    regions[1].region = loop_region;
    hammer_region = 1;
    lookup_mode = 2;
    lookup_percent = 100;
    repeat (2) @(posedge clk);
    steals_before = steal_events;

    // Queue the oldest jump, then the younger ones
    waiter = make_jump_block(wait_region, 4'd5, pc_t'({$urandom(), $urandom()}));
    pending_blocks.push_back(waiter);
    for (int k = 0; k < LoopYounger; k++) begin
      pending_blocks.push_back(make_jump_block(
                               younger_region[k], younger_offset[k], younger_target[k]));
    end

    // Follow the oldest jump from its commit. Its operation enters the queue in the next cycle and
    // can be read in the cycle after that. Its row then reaches the apply stage, from which the
    // write can go in the following cycle. The entry lookup cancels the first read or write.
    if (reads) earliest = 2;
    while (served_at < 0 && elapsed < 8 * StarveLimit) begin
      @(posedge clk);
      if (!accepted) accepted = commit_valid && commit_ready && commit.idx == waiter.idx;
      else elapsed++;
      if (btb_rd.valid && btb_rd.bank == loop_bank) loop_reads++;
      if (btb_wr.valid && btb_wr.bank == loop_bank) loop_writes++;
      if (btb_rd.valid && btb_rd.bank == expected_bank && int'(btb_rd.set) == wait_set) begin
        read_at = int'(elapsed);
        if (reads) served_at = read_at;
        else earliest = read_at + 2;
      end
      if (!reads && btb_wr.valid && btb_wr.bank == expected_bank && int'(btb_wr.set) == wait_set)
        served_at = int'(elapsed);
      if (accepted && int'(elapsed) == earliest - 1) lookup_detour = 1'b1;
    end

    // Check the wait against the limit and the bound
    waited = served_at - earliest;
    $display(
        "[%0d] %s: the oldest jump was %s %0d cycles after its earliest cycle, bound %0d (TRAIN.STARVE %0d + %0d)",
        cycle, name, served, waited, StarveLimit + HurryCycles, StarveLimit, HurryCycles);
    $display("[%0d] %s: %0d reads, %0d writes and %0d steals in the loop's bank meanwhile", cycle,
             name, loop_reads, loop_writes, steal_events - steals_before);
    if (served_at < 0) begin
      fail($sformatf("%s: the oldest jump was not %s within %0d cycles", name, served, elapsed));
    end else if (waited > int'(StarveLimit + HurryCycles)) begin
      fail($sformatf(
           "%s: the oldest jump was %s %0d cycles after its earliest cycle, bound %0d",
           name,
           served,
           waited,
           StarveLimit + HurryCycles
           ));
    end else if (waited < int'(StarveLimit)) begin
      fail($sformatf(
           "%s: the oldest jump was %s after %0d cycles, before its limit, so the younger jumps did not go ahead of it",
           name,
           served,
           waited
           ));
    end
    lookup_mode = 0;
    wait_idle(name);
    compare_all(name);
  endtask

  // Table 8, whose usefulness counters sit in flops beside its RAM rows
  localparam int unsigned FlopTable = NumTagged - 1;
  localparam offset_t FlopOffset = 4'd5;
  localparam int unsigned AgeRoomMargin = 16;

  int flop_recent[$];

  // Find the lowest table 8 way of a set that holds the tag, or -1
  function automatic int flop_way_of(input bank_t bank, input int set,
                                     input logic [TageTagMaxWidth-1:0] tag);
    for (int w = 0; w < TageWays; w++) begin
      if (m_tag[FlopTable][bank][set][w].tag == tag) return w;
    end
    return -1;
  endfunction

  // Take a loop set with a way of usefulness 0 that does not hold the tag yet
  function automatic bit flop_loop_usable(input bank_t bank, input int set,
                                          input logic [TageTagMaxWidth-1:0] tag);
    bit free_way = 1'b0;
    for (int w = 0; w < TageWays; w++) begin
      if (m_tuse[FlopTable][bank][set][w] == 0) free_way = 1'b1;
    end
    return tag != '0 && free_way && flop_way_of(bank, set, tag) < 0;
  endfunction

  // Build a not-taken conditional with the given recorded provider. The bimodal counter is
  // recorded at 0 and the record hit the BTB, so the block creates neither a bimodal nor a BTB
  // operation.
  function automatic ftq_commit_t make_flop_block(input region_t region, input int provider,
                                                  input int unsigned provider_ctr,
                                                  input bit provider_taken, input bit alt_taken);
    tage_pred_t  p = '0;
    ftq_commit_t c;
    p.provider = ProviderWidth'(provider);
    p.provider_ctr = 3'(provider_ctr);
    p.provider_taken = provider_taken;
    p.alt_taken = alt_taken;
    p.taken = provider_taken;
    c = make_recorded_block(region, FlopOffset, 1'b0, p, 2'd0, ConfMed);
    c.block.rec[0].btb_hit = 1'b1;
    c.block.rec[0].btb_way = '0;

    // End a mispredicted fall-through at its branch
    if (p.taken) begin
      c.block.exit_rec   = RecSlot0;
      c.block.exit_kind  = ExitFall;
      c.block.end_offset = FlopOffset;
      c.block.target     = region_base(region) + pc_t'(FlopOffset) + pc_t'(1);
    end
    return c;
  endfunction

  // Pick a region in the bank on a table 8 set that no recent operation used and whose row does
  // not hold the region's tag, so that its operation reads and then writes nothing
  function automatic region_t flop_younger(input bank_t bank, input int flop_set);
    for (int tries = 0; tries < 1000; tries++) begin
      automatic region_t region = region_t'({$urandom(), $urandom()});
      automatic int set;
      automatic logic [TageTagMaxWidth-1:0] tag;
      region[1:0] = region[1:0] ^ bank_of(region, 1'b0) ^ bank;
      set = int'(tage_set_of(region, hists[0], FlopTable));
      tag = tage_tag_of(region, hists[0], FlopOffset, FlopTable);
      if (set == flop_set || tag == '0 || set inside {flop_recent}) continue;
      if (flop_way_of(bank, set, tag) >= 0) continue;
      flop_recent.push_back(set);
      if (flop_recent.size() > 32) void'(flop_recent.pop_front());
      return region;
    end
    fail("loop flop-only write: no free set for a younger operation");
    return '0;
  endfunction

  // A loop in one region of bank a, the next lookup expected in bank a ^ 1. The oldest operation
  // of table 8's queue shares the lookup's read of its set and holds a write that changes only the
  // usefulness flops. Younger operations wait to read other sets of bank a, so one of them is
  // chosen in every cycle, cancelled by the lookup, and cancels the held write with it.
  task automatic check_loop_flop_write(input string name, input int unsigned limit);
    region_t loop_region;
    bank_t loop_bank;
    int flop_set;
    int flop_way = -1;
    logic [TageTagMaxWidth-1:0] flop_tag;
    ftq_commit_t oldest;
    bit accepted = 1'b0;
    int read_at = -1;
    int served_at = -1;
    int waited;
    int unsigned watched = 0;
    int unsigned watch_limit = 4 * limit + 16;
    int unsigned cancelled = 0;
    int unsigned loop_steals = 0;
    int unsigned off_loop = 0;
    int unsigned ram_writes = 0;
    int unsigned younger = 0;
    int unsigned tries = 0;
    bit loop_usable;

    // Set the limit with training idle
    lookup_mode = 0;
    wait_idle($sformatf("%s set-up", name));
    cfg.starve_limit = 8'(limit);
    flop_recent.delete();

    // Carry the aging count past its wrap when the case might not fit before it
    if ((1 << AgeWidth) - m_age_count < 2 * limit + AgeRoomMargin) begin
      automatic int fillers = (1 << AgeWidth) - m_age_count;
      automatic region_t filler = region_t'({$urandom(), $urandom()});
      for (int i = 0; i < fillers; i++) begin
        pending_blocks.push_back(make_flop_block(filler, 0, 0, 0, 0));
      end
      wait_idle($sformatf("%s aging fillers", name));
      $display(
          "[%0d] %s: %0d conditionals that create no operation carried the aging count past its wrap",
          cycle, name, fillers);
    end

    // Find a loop region whose table 8 set has a free way and does not hold the tag
    do begin
      loop_region = region_t'({$urandom(), $urandom()});
      loop_region[1:0] = 2'd0;
      loop_bank = bank_of(loop_region, 1'b0);
      flop_set = int'(tage_set_of(loop_region, hists[0], FlopTable));
      flop_tag = tage_tag_of(loop_region, hists[0], FlopOffset, FlopTable);
      loop_usable = flop_loop_usable(loop_bank, flop_set, flop_tag);
      tries++;
    end while (tries < 1000 && !loop_usable);
    flop_recent.push_back(flop_set);

    // Allocate the entry from a wrong table 7 provider, then step its counter down to 0
    pending_blocks.push_back(make_flop_block(loop_region, FlopTable, 4, 1, 1));
    wait_idle($sformatf("%s allocation", name));
    for (int step = 0; step < 4; step++) begin
      flop_way = flop_way_of(loop_bank, flop_set, flop_tag);
      if (flop_way < 0 || m_tag[FlopTable][loop_bank][flop_set][flop_way].ctr == 0) break;
      pending_blocks.push_back(
          make_flop_block(
          loop_region, FlopTable + 1, m_tag[FlopTable][loop_bank][flop_set][flop_way].ctr, 0, 0));
      wait_idle($sformatf("%s counter step", name));
    end
    compare_all($sformatf("%s set-up", name));

    // Check that the oldest operation's write will change only the usefulness flops
    if (flop_way < 0 || m_tag[FlopTable][loop_bank][flop_set][flop_way].ctr != 0 ||
        m_tuse[FlopTable][loop_bank][flop_set][flop_way] == 2'd3) begin
      fail($sformatf("%s: set-up left no entry at counter 0 with room to raise its usefulness", name
           ));
      return;
    end

    // Loop in the region with the blocks' history, so the lookup reads the oldest's set
    regions[1].region = loop_region;
    hammer_region = 1;
    hammer_hist = 0;
    lookup_mode = 2;
    lookup_percent = 100;
    repeat (2) @(posedge clk);

    // Queue the oldest operation and a full queue of younger ones behind it
    oldest = make_flop_block(loop_region, FlopTable + 1, 0, 0, 1);
    pending_blocks.push_back(oldest);
    for (int k = 0; k < mbp_train_pkg::TrainQueueDepth - 1; k++) begin
      pending_blocks.push_back(make_flop_block(
                               flop_younger(loop_bank, flop_set), FlopTable + 1, 3, 0, 0));
      younger++;
    end

    // Follow the oldest operation from its commit to its usefulness write, and refill the queue
    // with one younger operation at a time as younger ones leave it
    while (served_at < 0 && watched < watch_limit) begin
      @(posedge clk);
      if (!accepted) accepted = commit_valid && commit_ready && commit.idx == oldest.idx;
      else watched++;
      if (accepted && pending_blocks.size() == 0 && !issue_next &&
          !(&dut.g_tag[FlopTable].u_queue.valid_q)) begin
        pending_blocks.push_back(make_flop_block(
                                 flop_younger(loop_bank, flop_set), FlopTable + 1, 3, 0, 0));
        younger++;
      end
      if (accepted && read_at < 0 && tag_rd[FlopTable].valid &&
          tag_rd[FlopTable].bank == loop_bank && int'(tag_rd[FlopTable].set) == flop_set)
        read_at = int'(watched);
      if (read_at >= 0 && int'(watched) > read_at) begin
        if (!(lookup.valid && lookup.bank == loop_bank) &&
            !(steal.valid && steal.bank == loop_bank))
          off_loop++;
        if (next_bank == loop_bank) off_loop++;
        if (steal.valid && steal.bank == loop_bank) loop_steals++;
        if (dut.g_tag[FlopTable].u_queue.plan_valid_q &&
            dut.g_tag[FlopTable].u_queue.plan_bank == loop_bank && !tag_rd[FlopTable].valid)
          cancelled++;
        if (tag_wr[FlopTable].valid && tag_wr[FlopTable].bank == loop_bank &&
            int'(tag_wr[FlopTable].set) == flop_set)
          ram_writes++;
        if (useful_wr[FlopTable].valid && useful_wr[FlopTable].bank == loop_bank &&
            int'(useful_wr[FlopTable].set) == flop_set && useful_wr[FlopTable].mask[flop_way])
          served_at = int'(watched);
      end
    end

    // Check the wait against the bound. The write can go at the earliest in the cycle after its
    // apply, which is the cycle after its read. From then a younger read is chosen in its bank in
    // every cycle, so it counts TRAIN.STARVE cycles, and HurryCycles more pass while its place
    // against the limit is decided and the write is chosen.
    waited = served_at - (read_at + 2);
    if (read_at >= 0 && served_at >= 0) begin
      $display(
          "[%0d] %s: the usefulness write went out %0d cycles after its apply, %0d after its earliest cycle, bound %0d (TRAIN.STARVE %0d + %0d)",
          cycle, name, served_at - (read_at + 1), waited, limit + HurryCycles, limit, HurryCycles);
    end
    $display(
        "[%0d] %s: %0d younger reads in bank %0d chosen and cancelled, %0d steals, %0d younger blocks",
        cycle, name, cancelled, loop_bank, loop_steals, younger);
    if (read_at < 0) begin
      fail($sformatf(
           "%s: the oldest operation did not read its set within %0d cycles", name, watched));
    end else if (served_at < 0) begin
      fail($sformatf(
           "%s: the usefulness write did not go within %0d cycles of the read",
           name,
           int'(watched) - read_at
           ));
    end else if (waited > int'(limit + HurryCycles)) begin
      fail(
          $sformatf(
          "%s: the usefulness write waited %0d cycles, bound %0d", name, waited, limit + HurryCycles
          ));
    end else if (waited < int'(limit)) begin
      fail($sformatf(
           "%s: the usefulness write went after %0d cycles, before its limit, so no younger read held it",
           name,
           waited
           ));
    end
    if (ram_writes != 0) fail($sformatf("%s: the oldest operation wrote its RAM row", name));
    if (cancelled == 0) fail($sformatf("%s: no younger read was chosen and cancelled", name));
    if (off_loop != 0) begin
      fail($sformatf(
           "%s: %0d cycles without the loop in bank %0d or with it expected next",
           name,
           off_loop,
           loop_bank
           ));
    end

    // Drain with the lookup idle and restore the limit
    lookup_mode = 0;
    hammer_hist = -1;
    wait_idle(name);
    compare_all(name);
    cfg.starve_limit = 8'(StarveLimit);
  endtask

  initial begin
    int seed;
    int unsigned start_cycle;
    int unsigned ops_start;
    int unsigned drops_start;
    int unsigned skipped_start;
    int unsigned blocks_start;
    int unsigned held_start;

    // The simulator's seed drives $urandom unless +seed overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg = '0;
    cfg.tage_en = 1'b1;
    cfg.starve_limit = 8'(StarveLimit);
    rst_n = 1'b0;
    commit_valid = 1'b0;
    lookup = '0;
    next_bank = '0;
    vpc_lookup = '0;
    vpc_active = 1'b0;
    vpc_lookup_mode = 0;
    vpc_percent = 0;
    checks_off = 1'b0;
    stale_percent = 20;
    for (int i = 0; i < 4; i++) vpc_regions[i] = region_t'({$urandom(), $urandom()});
    for (int i = 0; i < 12; i++) vpc_targets[i] = pc_t'({$urandom(), $urandom()});
    lookup_mode = 0;
    lookup_percent = 0;
    hammer_hist = -1;
    lookup_detour = 1'b0;
    gen_random = 1'b0;
    loop_program = 0;
    loop_regions = 1;
    loop_warm = 0;
    loop_block = 0;
    loop_lookup = 0;
    block_asid = 16'h0012;
    allow_odd_shapes = 1'b1;
    make_regions();
    model_clear();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (init_busy !== 1'b0) @(posedge clk);
    $display("[%0d] init walk done", cycle);

    // Saturated, rightly predicted records create no operation, and weak ones create theirs
    begin
      automatic region_t region = region_t'(24'h3c3c11);
      tage_pred_t p;

      // Bimodal provider
      p = '0;
      p.provider_ctr = 3'd3;
      p.provider_taken = 1'b1;
      p.alt_taken = 1'b1;
      p.taken = 1'b1;
      check_created("bimodal 3, taken", region, 1'b1, p, 2'd3, ConfHigh, 0, 0);
      p.provider_ctr = 3'd2;
      check_created("bimodal 2, taken", region, 1'b1, p, 2'd2, ConfMed, 1, 0);
      p = '0;
      check_created("bimodal 0, not taken", region, 1'b0, p, 2'd0, ConfHigh, 0, 0);
      check_created("not conditional at prediction, bimodal 0", region, 1'b0, p, 2'd0, ConfNone, 0,
                    0);
      check_created("not conditional at prediction, bimodal 1", region, 1'b0, p, 2'd1, ConfNone, 1,
                    0);

      // Record 2 from a correction, taken
      check_created_block("record 2 at 3, taken", make_corrected_cond_block(region, 4'd7, 2'd3), 0,
                          -1);
      check_created_block("record 2 at 2, taken", make_corrected_cond_block(region, 4'd7, 2'd2), 1,
                          -1);

      // Tagged provider in table 3 with the bimodal table as alternate
      p = '0;
      p.provider = ProviderWidth'(3);
      p.provider_ctr = 3'd7;
      p.provider_taken = 1'b1;
      p.alt_taken = 1'b1;
      p.taken = 1'b1;
      check_created("table 3 at 7, bimodal at 3", region, 1'b1, p, 2'd3, ConfHigh, 0, 0);
      p.provider_ctr = 3'd6;
      check_created("table 3 at 6, bimodal at 3", region, 1'b1, p, 2'd3, ConfMed, 0, 1);
      p.provider_ctr = 3'd7;
      check_created("table 3 at 7, bimodal weak on the outcome's side", region, 1'b1, p, 2'd2,
                    ConfHigh, 1, 0);
      p.alt_taken = 1'b0;
      check_created("table 3 at 7, bimodal disagrees", region, 1'b1, p, 2'd0, ConfHigh, 1, 1);

      // Check that a tagged alternate leaves the decision to the recorded bimodal counter
      p.alt = ProviderWidth'(1);
      p.alt_taken = 1'b1;
      check_created("table 3 at 7, table 1 agrees, bimodal at 3", region, 1'b1, p, 2'd3, ConfHigh,
                    0, 0);
      check_created("table 3 at 7, table 1 agrees, bimodal at 2", region, 1'b1, p, 2'd2, ConfHigh,
                    1, 0);
      check_created("table 3 at 7, table 1 agrees, bimodal disagrees", region, 1'b1, p, 2'd1,
                    ConfHigh, 1, 0);
      p.provider_ctr = 3'd0;
      p.provider_taken = 1'b0;
      p.alt_taken = 1'b0;
      p.taken = 1'b0;
      check_created("table 3 at 0, table 1 agrees, bimodal at 0, not taken", region, 1'b0, p, 2'd0,
                    ConfHigh, 0, 0);
      check_created("table 3 at 0, bimodal disagrees, not taken", region, 1'b0, p, 2'd2, ConfHigh,
                    1, 0);
      compare_all("recorded counters");
    end

    // Carried bimodal rows
    check_carried_stream(120);
    check_linked_pair();
    check_block_and_remainder("block and remainder", 1'b0, 1'b1, NumRegions - 1);
    check_block_and_remainder("block and remainder under load", 1'b1, 1'b1, NumRegions - 1);
    check_block_and_remainder("block and linked remainder under load", 1'b1, 1'b0, NumRegions - 1);
    check_history("row written since the lookup", 1'b0, NumRegions - 1);
    check_history("row written past the history", 1'b1, NumRegions - 1);

    // Random traffic with half the cycles looking up
    lookup_mode = 1;
    lookup_percent = 50;
    run_random(3000, "random, half lookup load");

    // Two in-flight instances of one conditional one step from saturation
    begin
      automatic int ri = 0;
      int bank;
      int row;
      ftq_commit_t c;
      region_info_t spare;
      while (!(regions[ri].btype[0] == BrCond)) ri++;
      regions[ri].count = 1;
      bank = int'(bank_of(regions[ri].region, 1'b0));
      row = int'(bim_row_of(regions[ri].region));
      // Bring the counter to 2 through the bimodal table
      allow_odd_shapes = 1'b0;
      for (
          int tries = 0; tries < 20 && m_bim[bank][row][regions[ri].offset[0]] != 2'd2; tries++
      ) begin
        c = make_block(ri, 0, m_bim[bank][row][regions[ri].offset[0]] < 2);
        c = bimodal_provider(c);
        c.meta.tage[1] = '0;
        pending_blocks.push_back(c);
        wait_idle("counter set-up");
      end
      // Hold the bank with lookups of another row, so that the second instance meets the first
      // in the queue. Apart, both would step from the recorded 2.
      spare = regions[NumRegions-1];
      regions[NumRegions-1].region = regions[ri].region ^ region_t'(1 << 7);
      hammer_region = NumRegions - 1;
      for (int pair = 0; pair < 2; pair++) begin
        automatic ftq_commit_t first = make_block(ri, 0, 1);
        automatic ftq_commit_t second = make_block(ri, 0, pair == 0);
        automatic int unsigned linked_start = bim_linked;
        first = bimodal_provider(first);
        second = bimodal_provider(second);
        lookup_mode = 2;
        lookup_percent = 100;
        pending_blocks.push_back(first);
        pending_blocks.push_back(second);
        wait_idle("in-flight pair");
        lookup_mode = 1;
        lookup_percent = 50;
        if (bim_linked - linked_start != 1)
          fail($sformatf(
               "in-flight pair %0d: the second instance did not link behind the first", pair));
        // From 2: taken then taken gives 3; taken then not taken gives 2
        if (o_bim[bank][row][regions[ri].offset[0]] != (pair == 0 ? 2'd3 : 2'd2)) begin
          fail($sformatf(
               "in-flight pair %0d left counter %0d", pair, o_bim[bank][row][regions[ri].offset[0]]
               ));
        end
        if (pair == 0) begin
          // Bring it back to 2 for the second pair
          c = make_block(ri, 0, 0);
          c = bimodal_provider(c);
          pending_blocks.push_back(c);
          wait_idle("counter set-up");
        end
      end
      regions[NumRegions-1] = spare;
      compare_all("in-flight pair");
      allow_odd_shapes = 1'b1;
    end

    // Allocations of one tag to one set of table 8: the second finds the tag the first placed in
    // way 1 and writes it there, although way 0 has become the lowest way of usefulness zero
    lookup_mode = 0;
    wait_idle("tag uniqueness set-up");
    begin
      automatic int t = NumTagged - 1;
      automatic region_t region;
      automatic offset_t ox = 4'd3;
      automatic offset_t oy = 4'd8;
      automatic logic [TageTagMaxWidth-1:0] tx;
      automatic logic [TageTagMaxWidth-1:0] ty;
      automatic int bank;
      automatic int set;
      automatic int tries = 0;
      automatic int unsigned held_before = alloc_held;
      automatic int holding = 0;

      // Find a set whose ways are both of usefulness zero and hold neither tag
      do begin
        region = region_t'({$urandom(), $urandom()});
        bank = int'(bank_of(region, 1'b0));
        set = int'(tage_set_of(region, hists[0], t));
        tx = tage_tag_of(region, hists[0], ox, t);
        ty = tage_tag_of(region, hists[0], oy, t);
        tries++;
      end while (tries < 1000 &&
                 (m_tuse[t][bank][set] != '0 || tx == ty || m_tag[t][bank][set][0].tag == tx ||
                  m_tag[t][bank][set][0].tag == ty || m_tag[t][bank][set][1].tag == tx ||
                  m_tag[t][bank][set][1].tag == ty));
      wait_age_room(region ^ region_t'(1 << 7), "tag uniqueness");

      // Place Y in way 0 and make it useful, then place X in way 1
      pending_blocks.push_back(make_tag_block(region, oy, 0));
      wait_idle("tag uniqueness: Y placed");
      pending_blocks.push_back(make_tag_block(region, oy, 1));
      wait_idle("tag uniqueness: Y useful");
      pending_blocks.push_back(make_tag_block(region, ox, 0));
      wait_idle("tag uniqueness: X placed");
      if (o_tag[t][bank][set][0].tag != ty || o_tag[t][bank][set][1].tag != tx)
        fail("tag uniqueness: set-up did not place Y in way 0 and X in way 1");

      // Lower Y's usefulness and allocate X again while the lowering is still queued
      pending_blocks.push_back(make_tag_block(region, oy, 2));
      pending_blocks.push_back(make_tag_block(region, ox, 0));
      wait_idle("tag uniqueness: X again");
      for (int w = 0; w < TageWays; w++) if (o_tag[t][bank][set][w].tag == tx) holding++;
      if (holding != 1 || o_tag[t][bank][set][1].tag != tx)
        fail($sformatf("tag uniqueness: X held by %0d ways after the second allocation", holding));
      if (alloc_held != held_before + 1)
        fail($sformatf(
             "tag uniqueness: %0d allocations found their tag, expected 1", alloc_held - held_before
             ));
      compare_all("tag uniqueness");
      $display("[%0d] tag uniqueness: the second allocation of one tag wrote way 1 again", cycle);
    end

    // One region in every lookup, so training must steal its bank
    lookup_mode = 2;
    lookup_percent = 100;
    hammer_region = 3;
    begin
      automatic int unsigned steals_before = steal_events;
      for (int i = 0; i < 60; i++) pending_blocks.push_back(make_block(3, i % NumHists, -1));
      wait_idle("starvation steal");
      compare_all("starvation steal");
      if (steal_events == steals_before) fail("no steal while the lookup held the bank");
      $display("[%0d] starvation: %0d steals", cycle, steal_events - steals_before);
    end

    // Same-row merging: one region back to back
    lookup_mode = 1;
    lookup_percent = 50;
    bim_before = bim_writes;
    allow_odd_shapes = 1'b0;
    begin
      automatic int ri = 5;
      automatic int sent = 0;
      regions[ri].btype[0] = BrCond;
      regions[ri].bias[0] = 50;
      regions[ri].count = 1;
      for (int i = 0; i < 40; i++) begin
        automatic ftq_commit_t c = make_block(ri, 0, i % 2);
        c = bimodal_provider(c);
        pending_blocks.push_back(c);
        sent++;
      end
      wait_idle("same-row merging");
      compare_all("same-row merging");
      if (bim_writes - bim_before >= sent) fail("same-row operations did not merge");
      $display("[%0d] merging: %0d blocks, %0d bimodal writes", cycle, sent,
               bim_writes - bim_before);
    end

    // A burst of single-jump blocks, then idle
    begin
      automatic int unsigned start = cycle;
      for (int i = 0; i < NumRegions; i++) begin
        regions[i].count = 1;
        regions[i].btype[0] = BrJump;
        regions[i].offset[0] = offset_t'(i % 16);
        regions[i].region = region_t'({$urandom(), $urandom()});
        pending_blocks.push_back(make_block(i, 0, -1));
      end
      wait_idle("jump burst");
      compare_all("jump burst");
      $display("[%0d] jump burst: idle after %0d cycles", cycle, cycle - start);
      make_regions();
      allow_odd_shapes = 1'b1;
    end

    // Reset in mid-traffic, then traffic again from a clean table state
    gen_random  = 1'b1;
    random_left = 1000;
    repeat (400) @(posedge clk);
    $display("[%0d] reset in mid-traffic", cycle);
    do_reset(4);
    gen_random = 1'b0;
    run_random(1500, "after reset");

    // Full prediction load: a lookup every cycle, a block offered every cycle
    lookup_mode = 1;
    lookup_percent = 100;
    ops_start = ops_total;
    skipped_start = ops_skipped;
    drops_start = drops_seen;
    blocks_start = blocks_accepted;
    start_cycle = cycle;
    held_start = held_cycles;
    run_random(6000, "full lookup load");
    begin
      automatic real rate = 100.0 * real'(drops_seen - drops_start) / real'(ops_total - ops_start);
      $display("[%0d] full load: %0d blocks in %0d cycles, %0d operations, %0d dropped (%0.3f%%)",
               cycle, blocks_accepted - blocks_start, cycle - start_cycle, ops_total - ops_start,
               drops_seen - drops_start, rate);
      $display("[%0d] full load: %0d bimodal and tagged operations left out by their metadata",
               cycle, ops_skipped - skipped_start);
      $display(
          "[%0d] full load: the commit reader held an offered block in %0d of %0d cycles (%0.3f%%)",
          cycle, held_cycles - held_start, cycle - start_cycle,
          100.0 * real'(held_cycles - held_start) / real'(cycle - start_cycle));
      if (rate >= 1.0) fail($sformatf("drop rate %0.3f%% is not under 1%%", rate));
    end

    // Loop programs at full load, one committed block per cycle
    for (int prog = 1; prog <= 2 && $test$plusargs("loops"); prog++) begin
      automatic real rate;
      wait_idle("loop program set-up");
      loop_program = prog;
      loop_regions = prog == 1 ? 40 : 24;
      loop_warm = prog == 1 ? 0 : 6;
      loop_block = 0;
      loop_lookup = 0;
      lookup_mode = 3;
      run_random(prog == 1 ? 400 : 6 * 24 + 400, $sformatf("loop program %0d warm-up", prog));
      ops_start = ops_total;
      skipped_start = ops_skipped;
      drops_start = drops_seen;
      blocks_start = blocks_accepted;
      start_cycle = cycle;
      run_random(3000, $sformatf("loop program %0d", prog));
      // Count a run that creates no operation as 0%, because nothing was there to drop
      rate = ops_total == ops_start ? 0.0 :
          100.0 * real'(drops_seen - drops_start) / real'(ops_total - ops_start);
      $display(
          "[%0d] loop program %0d: %0d blocks in %0d cycles, %0d operations, %0d dropped (%0.3f%%)",
          cycle, prog, blocks_accepted - blocks_start, cycle - start_cycle, ops_total - ops_start,
          drops_seen - drops_start, rate);
      $display("[%0d] loop program %0d: %0d bimodal and tagged operations left out", cycle, prog,
               ops_skipped - skipped_start);
      if (rate >= 1.0)
        fail($sformatf("loop program %0d drop rate %0.3f%% is not under 1%%", prog, rate));
      loop_program = 0;
      lookup_mode  = 0;
    end

    // Starvation bound: a BTB operation on another row of the lookup's bank
    lookup_mode = 0;
    allow_odd_shapes = 1'b0;
    wait_idle("starvation bound set-up");
    begin
      automatic int ri = 0;
      automatic int rl = 1;
      automatic bank_t bank;
      automatic bit accepted = 1'b0;
      automatic bit stolen = 1'b0;
      automatic int unsigned lost = 0;
      automatic int unsigned waited = 0;
      regions[ri].region    = region_t'({$urandom(), $urandom()});
      regions[ri].count     = 1;
      regions[ri].btype[0]  = BrJump;
      regions[ri].offset[0] = 4'd3;
      // Flip a set bit above the bank bits, so the lookup keeps the bank on another set
      regions[rl]           = regions[ri];
      regions[rl].region[7] = !regions[ri].region[7];
      bank                  = bank_of(regions[ri].region, 1'b0);
      if (btb_way_of(regions[ri].region, 4'd3) >= 0) fail("starvation bound: region already known");
      hammer_region  = rl;
      lookup_mode    = 2;
      lookup_percent = 100;
      repeat (2) @(posedge clk);
      pending_blocks.push_back(make_block(ri, 0, -1));

      // Count the cycles the lookup holds the bank from the issue to the first steal
      while (!stolen && waited < StarveLimit + 3 * StarveSlack) begin
        @(posedge clk);
        if (!accepted) begin
          accepted = commit_valid && commit_ready;
        end else if (steal.valid && steal.bank == bank) begin
          stolen = 1'b1;
        end else begin
          if (lookup.valid && lookup.bank == bank) lost++;
          waited++;
        end
      end
      if (!stolen) begin
        fail($sformatf("starvation bound: no steal after %0d cycles of lost bank access", lost));
      end else if (lost < StarveLimit) begin
        fail($sformatf("starvation bound: steal after only %0d lost cycles", lost));
      end else begin
        if (lost > StarveLimit + StarveSlack) begin
          fail($sformatf("starvation bound: steal after %0d lost cycles", lost));
        end
        $display("[%0d] starvation bound: first steal after %0d lost cycles, limit %0d", cycle,
                 lost, StarveLimit);
      end
      lookup_mode = 0;
      wait_idle("starvation bound");
      compare_all("starvation bound");
    end

    // Passed-over read: the lookup holds a BTB read's bank on another set while jumps on one set
    // of another bank forward to each other and fresh jumps in a third bank read ahead of it.
    // The region's low bits 4'b0111 put the region after it in the same bank, so the next lookup
    // is expected in the held bank too.
    begin
      automatic region_t wait_region = region_t'({$urandom(), 28'($urandom()), 4'b0111});
      automatic region_t stream_region = wait_region ^ region_t'(2);
      automatic bank_t bank = bank_of(wait_region, 1'b0);
      automatic bit accepted = 1'b0;
      automatic bit served = 1'b0;
      automatic int unsigned waited = 0;
      automatic int unsigned reads_ahead = 0;
      automatic int unsigned forwards = 0;
      automatic pc_t target = pc_t'({$urandom(), $urandom()});
      automatic ftq_commit_t waiter;

      // Hold the bank with the lookup on another set
      regions[1].region = wait_region ^ region_t'(1 << 7);
      hammer_region = 1;
      lookup_mode = 2;
      lookup_percent = 100;
      repeat (2) @(posedge clk);

      // Queue the waiting jump, then the stream
      waiter = make_jump_block(wait_region, 4'd5, target);
      pending_blocks.push_back(waiter);
      for (int i = 0; i < 32; i++) begin
        automatic region_t fresh = region_t'({$urandom(), $urandom()});
        fresh[1:0] = fresh[1:0] ^ bank_of(fresh, 1'b0) ^ bank ^ 2'd1;
        pending_blocks.push_back(make_jump_block(stream_region, offset_t'(i % 16), target));
        pending_blocks.push_back(make_jump_block(fresh, offset_t'(i % 16), target));
      end

      // Count the cycles from the waiting block's commit to its read
      while (!served && waited < 8 * StarveLimit) begin
        @(posedge clk);
        if (!accepted) begin
          accepted = commit_valid && commit_ready && commit.idx == waiter.idx;
        end else begin
          if (btb_rd.valid && btb_rd.bank == bank && btb_rd.set == btb_set_of(wait_region))
            served = 1'b1;
          else waited++;
          if (btb_rd.valid && btb_rd.bank != bank) reads_ahead++;
          if (dut.u_btb_queue.sel_fw) forwards++;
        end
      end
      $display(
          "[%0d] passed-over read: served after %0d cycles, %0d reads and %0d forwards went ahead, limit %0d",
          cycle, waited, reads_ahead, forwards, StarveLimit);
      if (!served) fail($sformatf("passed-over read: not served after %0d cycles", waited));
      else if (waited > StarveLimit + 2 * StarveSlack)
        fail($sformatf("passed-over read: served after %0d cycles, limit %0d", waited, StarveLimit
             ));
      if (forwards == 0) fail("passed-over read: no forward while the read waited");
      lookup_mode = 0;
      wait_idle("passed-over read");
      compare_all("passed-over read");
    end

    // Expected bank: while the lookup moves on to the next region in every cycle, a BTB read is
    // chosen away from the bank of the next lookup, so no read is cancelled by the lookup while an
    // operation waited in another bank without a write held in it
    begin
      automatic int unsigned reads = 0;
      automatic int unsigned met_reads = 0;
      automatic int unsigned lost_reads = 0;
      automatic bit free_waited = 1'b0;
      automatic pc_t target = pc_t'({$urandom(), $urandom()});
      automatic int unsigned drops_before;
      wait_idle("expected bank set-up");
      drops_before = drops_seen;
      next_region  = region_t'({$urandom(), $urandom()});
      lookup_mode  = 4;
      repeat (2) @(posedge clk);
      for (int i = 0; i < 48; i++) begin
        pending_blocks.push_back(make_jump_block(
                                 region_t'({$urandom(), $urandom()}), offset_t'(i % 16), target));
      end
      for (int c = 0; c < 200 && (pending_blocks.size() != 0 || !idle); c++) begin
        automatic bit free_waits = 1'b0;
        automatic bit met;
        automatic bank_t expected;
        @(posedge clk);
        if (btb_rd.valid) reads++;
        met = dut.u_btb_queue.rd_try_o && lookup.valid && lookup.bank == btb_rd.bank;
        if (met && btb_set_of(lookup.region) != btb_rd.set) begin
          met_reads++;
          if (free_waited) lost_reads++;
        end

        // Note an operation that can be chosen for the next cycle outside the expected bank
        expected = lookup.valid ? next_bank : lookup.bank;
        for (int i = 0; i < mbp_train_pkg::BtbQueueDepth; i++) begin
          automatic bank_t b = dut.u_btb_queue.bank_q[i];
          if (dut.u_btb_queue.waiting[i] && b != expected && !dut.u_btb_queue.write_banks[b] &&
              !(btb_rd.valid && dut.u_btb_queue.plan_sel_q[i]))
            free_waits = 1'b1;
        end
        if (dut.u_btb_queue.hurry_read != '0 || dut.u_btb_queue.hurry_write != '0)
          free_waits = 1'b0;
        free_waited = free_waits;
      end
      $display(
          "[%0d] expected bank: %0d reads, %0d dropped, %0d chosen reads met the lookup, %0d with another bank free",
          cycle, reads, drops_seen - drops_before, met_reads, lost_reads);
      if (reads < 24) fail($sformatf("expected bank: %0d reads for 48 operations", reads));
      if (met_reads == 0) fail("expected bank: no chosen read met the lookup");
      if (lost_reads != 0)
        fail($sformatf(
             "expected bank: %0d reads met the lookup while another bank was free", lost_reads));
      lookup_mode = 0;
      wait_idle("expected bank");
      compare_all("expected bank");
    end

    // Oldest write and oldest read of the BTB queue under a loop in one region
    check_loop_oldest("loop oldest write", 1'b0);
    check_loop_oldest("loop oldest read", 1'b1);

    // Oldest write of a tagged queue that changes only the usefulness flops, under the same loop
    foreach (FlopLimits[i]) begin
      check_loop_flop_write($sformatf("loop flop-only write, TRAIN.STARVE %0d", FlopLimits[i]),
                            FlopLimits[i]);
    end

    // Same row: the read shares the lookup's access and the clean result writes nothing
    begin
      automatic int ri = 2;
      automatic ftq_commit_t c;
      automatic int unsigned steals_before;
      automatic int unsigned shared_before;
      regions[ri].region    = region_t'({$urandom(), $urandom()});
      regions[ri].count     = 1;
      regions[ri].btype[0]  = BrJump;
      regions[ri].offset[0] = 4'd9;
      c                     = make_block(ri, 0, -1);
      pending_blocks.push_back(c);
      wait_idle("same-row set-up");
      hammer_region  = ri;
      lookup_mode    = 2;
      lookup_percent = 100;
      repeat (2) @(posedge clk);
      steals_before = steal_events;
      shared_before = shared_reads;
      pending_blocks.push_back(c);
      wait_idle("same-row share");
      if (steal_events != steals_before) begin
        fail($sformatf("same-row share: %0d steals", steal_events - steals_before));
      end
      if (shared_reads == shared_before) fail("same-row share: the read did not share the lookup");
      lookup_mode = 0;
      compare_all("same-row share");
      $display("[%0d] same-row share: done without a steal", cycle);
    end

    // VPC training walks on one indirect branch, from an empty slot set to all eight useful
    cfg.vpc_en = 1'b1;
    lookup_mode = 0;
    allow_odd_shapes = 1'b0;
    wait_idle("VPC set-up");
    check_vpc_and_carried(2);
    begin
      automatic region_t vr = region_t'({$urandom(), $urandom()});
      automatic offset_t vo = 4'd6;
      automatic pc_t vt[12];
      automatic int unsigned events_before;
      automatic int prior[VpcSlots];
      automatic ftq_commit_t c;
      for (int i = 0; i < 12; i++) vt[i] = pc_t'({$urandom(), $urandom()});

      // A block without a walk places slot 0 as without VPC
      pending_blocks.push_back(make_vpc_block(vr, vo, vt[0], 0, 1'b0));
      wait_idle("VPC slot 0");
      compare_all("VPC block without a walk");
      if (slot_of_target(vr, vo, vt[0]) != 0)
        fail("VPC: a block without a walk did not place slot 0");

      // A new target takes the highest free slot and trains it
      events_before = new_target_events;
      pending_blocks.push_back(make_vpc_block(vr, vo, vt[1], 1, 1'b1));
      wait_idle("VPC new target");
      compare_all("VPC new target, free slot");
      if (slot_of_target(vr, vo, vt[1]) != 7 || slot_useful(vr, vo, 7) != 1)
        fail($sformatf(
             "VPC new target: slot %0d, usefulness %0d, expected slot 7 at 1",
             slot_of_target(
                 vr, vo, vt[1]
             ),
             slot_useful(
                 vr, vo, 7
             )
             ));
      if (new_target_events != events_before + 1) fail("VPC new target: no vpc_new_target event");

      // A correct prediction from slot 7 raises its usefulness
      c = make_vpc_block(vr, vo, vt[1], 1, 1'b1);
      c.meta.vpc.win = 1'b1;
      c.meta.vpc.win_slot = 3'd7;
      c.resolve[0].mispredict = 1'b0;
      pending_blocks.push_back(c);
      wait_idle("VPC correct prediction");
      compare_all("VPC correct prediction from slot 7");
      if (slot_useful(vr, vo, 7) != 2) fail("VPC correct prediction: slot 7 usefulness not 2");

      // A misprediction whose target is in slot 0 trains slot 0 without a new target
      events_before = new_target_events;
      c = make_vpc_block(vr, vo, vt[0], 2, 1'b1);
      c.meta.vpc.win = 1'b1;
      c.meta.vpc.win_slot = 3'd7;
      c.resolve[0].mispredict = 1'b1;
      pending_blocks.push_back(c);
      wait_idle("VPC target in slot 0");
      compare_all("VPC target found in slot 0");
      if (slot_useful(vr, vo, 0) != 1) fail("VPC target in slot 0: usefulness not raised");
      if (new_target_events != events_before) fail("VPC target in slot 0: counted as new");

      // Two back-to-back mispredicts to one new target: the second walk sees the first one's write
      events_before = new_target_events;
      pending_blocks.push_back(make_vpc_block(vr, vo, vt[2], 3, 1'b1));
      pending_blocks.push_back(make_vpc_block(vr, vo, vt[2], 3, 1'b1));
      wait_idle("VPC back-to-back");
      compare_all("VPC back-to-back mispredicts");
      if (slot_of_target(vr, vo, vt[2]) != 6 || slot_useful(vr, vo, 6) != 2)
        fail($sformatf(
             "VPC back-to-back: slot %0d, usefulness %0d, expected slot 6 at 2",
             slot_of_target(
                 vr, vo, vt[2]
             ),
             slot_useful(
                 vr, vo, 6
             )
             ));
      if (new_target_events != events_before + 1)
        fail($sformatf(
             "VPC back-to-back: %0d new targets, expected 1", new_target_events - events_before));

      // Fill slots 5 to 1, then a ninth target finds all eight useful
      for (int i = 3; i < 8; i++) begin
        pending_blocks.push_back(make_vpc_block(vr, vo, vt[i], i % NumHists, 1'b1));
        wait_idle("VPC fill");
        if (slot_of_target(vr, vo, vt[i]) != 8 - i)
          fail($sformatf("VPC fill: target %0d in slot %0d", i, slot_of_target(vr, vo, vt[i])));
      end
      compare_all("VPC slots filled");
      for (int k = 0; k < VpcSlots; k++) begin
        prior[k] = slot_useful(vr, vo, k);
        if (prior[k] < 1) fail($sformatf("VPC fill: slot %0d not useful", k));
      end
      events_before = new_target_events;
      pending_blocks.push_back(make_vpc_block(vr, vo, vt[8], 4, 1'b1));
      wait_idle("VPC all useful");
      compare_all("VPC all eight useful");
      if (slot_of_target(vr, vo, vt[8]) != 5) fail("VPC all useful: not placed in slot 5");
      if (slot_of_target(vr, vo, vt[3]) != -1) fail("VPC all useful: slot 5's old target kept");
      for (int k = 0; k < VpcSlots; k++) begin
        automatic int expected = k == 5 ? 1 : (prior[k] > 0 ? prior[k] - 1 : 0);
        if (slot_useful(vr, vo, k) != expected)
          fail($sformatf(
               "VPC all useful: slot %0d usefulness %0d, expected %0d",
               k,
               slot_useful(
                   vr, vo, k
               ),
               expected
               ));
      end
      if (new_target_events != events_before + 1) fail("VPC all useful: no vpc_new_target event");
      $display("[%0d] VPC walks: %0d modelled, %0d new targets", cycle, walks_modelled,
               new_target_events);

      // A walk whose banks a prediction walk holds waits without a training access or a steal
      vpc_hold_bank   = bank_of(vr, 1'b0);
      vpc_lookup_mode = 2;
      repeat (2) @(posedge clk);
      begin
        automatic int unsigned blocked_before = walk_bank_blocked;
        pending_blocks.push_back(make_vpc_block(vr, vo, vt[9], 5, 1'b1));
        repeat (40) @(posedge clk);
        if (idle) fail("VPC walk-busy banks: the walk finished while its banks were held");
        if (walk_bank_blocked == blocked_before) fail("VPC walk-busy banks: nothing waited");
        vpc_lookup_mode = 0;
        wait_idle("VPC walk-busy banks");
        compare_all("VPC walk-busy banks");
        if (slot_of_target(vr, vo, vt[9]) < 0) fail("VPC walk-busy banks: target not placed");
        $display("[%0d] VPC walk-busy banks: training waited %0d cycles", cycle,
                 walk_bank_blocked - blocked_before);
      end

      // While a walk's banks are held, a jump block in another bank pair passes the walk and a
      // jump block on the walk's slot 0 set waits for it
      vpc_lookup_mode = 2;
      repeat (2) @(posedge clk);
      begin
        automatic region_t far = vr ^ region_t'(2);
        pending_blocks.push_back(make_vpc_block(vr, vo, vt[10], 1, 1'b1));
        pending_blocks.push_back(make_jump_block(far, 4'd3, vt[11]));
        pending_blocks.push_back(make_jump_block(vr, 4'd2, vt[11]));
        repeat (40) @(posedge clk);
        if (idle) fail("VPC pass: the walk finished while its banks were held");
        if (pending_blocks.size() != 1)
          fail($sformatf(
               "VPC pass: %0d blocks wait, expected only the one on slot 0's set",
               pending_blocks.size()
               ));
        vpc_lookup_mode = 0;
        wait_idle("VPC pass");
        compare_all("VPC blocks passing a walk");
        if (btb_way_of(far, 4'd3) < 0 || btb_way_of(vr, 4'd2) < 0)
          fail("VPC pass: a jump was not placed");
      end

      // While a walk probes, a conditional block in the other bank pair passes it and one in the
      // walk's own pair waits
      vpc_lookup_mode = 2;
      repeat (2) @(posedge clk);
      begin
        automatic region_t far = vr ^ region_t'(2);
        automatic region_t near = vr ^ region_t'(1);
        wait_age_room(far ^ region_t'(1 << 7), "VPC conditional pass");
        pending_blocks.push_back(make_vpc_block(vr, vo, pc_t'({$urandom(), $urandom()}), 2, 1'b1));
        pending_blocks.push_back(make_cond_block(far, 4'd7));
        pending_blocks.push_back(make_cond_block(near, 4'd7));
        repeat (40) @(posedge clk);
        if (idle) fail("VPC conditional pass: the walk finished while its banks were held");
        if (pending_blocks.size() != 1)
          fail($sformatf(
               "VPC conditional pass: %0d blocks wait, expected only the one in the walk's pair",
               pending_blocks.size()
               ));
        vpc_lookup_mode = 0;
        wait_idle("VPC conditional pass");
        compare_all("VPC conditional blocks passing a walk");
        $display("[%0d] VPC conditional pass: the block in the other bank pair passed the walk",
                 cycle);
      end

      // Fill the BTB queue with jumps in the walk's held banks, so a correct prediction hands its
      // slot to the generator and then waits to queue its BTB write. A conditional block in the
      // walk's pair still waits, and one in the other pair passes.
      vpc_lookup_mode = 2;
      repeat (2) @(posedge clk);
      begin
        automatic region_t far = vr ^ region_t'(2);
        automatic region_t near = vr ^ region_t'(1);
        automatic int slot = -1;
        automatic bit handed = 1'b0;
        automatic ftq_commit_t c;
        for (int i = 0; i < 12 && slot < 0; i++) begin
          slot = slot_of_target(vr, vo, vt[i]);
          if (slot >= 0) c = make_vpc_block(vr, vo, vt[i], 3, 1'b1);
        end
        if (slot < 0) fail("VPC handed-over pass: no slot holds a known target");
        c.meta.vpc.win = 1'b1;
        c.meta.vpc.win_slot = VpcSlotWidth'(slot);
        c.meta.vpc.provider_taken = VpcSlots'(1) << slot;
        c.resolve[0].mispredict = 1'b0;
        wait_age_room(far ^ region_t'(1 << 7), "VPC handed-over pass");
        for (int k = 1; k < mbp_train_pkg::BtbQueueDepth; k++) begin
          pending_blocks.push_back(make_jump_block(vr ^ (region_t'(k) << 7), offset_t'(k), vt[11]));
        end
        pending_blocks.push_back(c);
        pending_blocks.push_back(make_cond_block(far, 4'd9));
        pending_blocks.push_back(make_cond_block(near, 4'd9));
        repeat (60) begin
          @(posedge clk);
          if (dut.u_vpc.state_q == 2'd2 && dut.u_vpc.tage_done_q) handed = 1'b1;
        end
        if (!handed || dut.u_vpc.state_q != 2'd2)
          fail("VPC handed-over pass: the walk did not wait with its slot handed over");
        if (pending_blocks.size() != 1)
          fail($sformatf(
               "VPC handed-over pass: %0d blocks wait, expected only the one in the walk's pair",
               pending_blocks.size()
               ));
        vpc_lookup_mode = 0;
        wait_idle("VPC handed-over pass");
        compare_all("VPC conditional blocks after the slots are handed over");
        $display("[%0d] VPC handed-over pass: the block in the walk's pair waited", cycle);
      end

      // A BTB operation at the starvation limit in a bank a walk holds leaves the queue's reads
      // to operations in free banks, so no read is cancelled while one of them waits without a
      // write held in its bank. The jumps go to the bank of the other pair that the idle lookup
      // port does not leave expected for the next lookup.
      vpc_lookup_mode = 2;
      repeat (2) @(posedge clk);
      begin
        automatic bank_t held = bank_of(vr, 1'b0);
        automatic region_t far = vr ^ region_t'(((held ^ 2'd2) == lookup.bank) ? 3 : 2);
        automatic int unsigned free_reads = 0;
        automatic int unsigned lost_reads = 0;
        automatic bit free_waited = 1'b0;
        pending_blocks.push_back(make_jump_block(vr ^ region_t'(1 << 7), 4'd11, vt[11]));
        repeat (2 * StarveLimit) @(posedge clk);
        if (dut.u_btb_queue.at_limit_q == '0)
          fail("held bank at the limit: no operation at the limit");
        for (int k = 1; k <= 4; k++) begin
          pending_blocks.push_back(make_jump_block(far ^ (region_t'(k) << 7), offset_t'(k), vt[11]
                                   ));
        end
        repeat (40) begin
          automatic bit free_waits = 1'b0;
          automatic bank_t expected;
          @(posedge clk);
          if (btb_rd.valid && (btb_rd.bank | 2'b01) != (held | 2'b01)) free_reads++;
          expected = lookup.valid ? next_bank : lookup.bank;
          for (int i = 0; i < mbp_train_pkg::BtbQueueDepth; i++) begin
            automatic bank_t b = dut.u_btb_queue.bank_q[i];
            if (dut.u_btb_queue.waiting[i] && (b | 2'b01) != (held | 2'b01) && b != expected &&
                !dut.u_btb_queue.write_banks[b])
              free_waits = 1'b1;
          end
          if (free_waited && free_waits && dut.u_btb_queue.rd_try_o && !btb_rd.valid) lost_reads++;
          free_waited = free_waits;
        end
        if (free_reads < 4)
          fail($sformatf("held bank at the limit: %0d reads in free banks, expected 4", free_reads
               ));
        if (lost_reads != 0)
          fail($sformatf(
               "held bank at the limit: %0d cancelled reads while a free bank waited", lost_reads));
        vpc_lookup_mode = 0;
        wait_idle("held bank at the limit");
        compare_all("held bank at the limit");
        $display("[%0d] held bank at the limit: %0d reads went to free banks, %0d were cancelled",
                 cycle, free_reads, lost_reads);
      end
    end

    // Random traffic with walked indirect exits mixed in, half the cycles looking up
    allow_odd_shapes = 1'b1;
    lookup_mode = 1;
    lookup_percent = 50;
    vpc_lookup_mode = 1;
    vpc_percent = 20;
    run_random(3000, "random with VPC walks, half lookup load");

    // Reset while walks are in flight, then walks again from a clean table state
    begin
      automatic int unsigned walks_before = walks_modelled;
      gen_random  = 1'b1;
      random_left = 1000;
      repeat (300) @(posedge clk);
      if (!dut.walk_busy) @(posedge dut.walk_busy);
      $display("[%0d] reset during a VPC walk", cycle);
      do_reset(4);
      gen_random = 1'b0;
      run_random(1000, "after reset during a VPC walk");
      if (walks_modelled == walks_before) fail("reset during a VPC walk: no walk ran");
    end

    // Full prediction load with VPC on: a lookup and a virtual slot 1 read every cycle, and a
    // quarter of the blocks end in a walked indirect exit with mostly new targets
    lookup_percent = 100;
    vpc_percent = 25;
    ops_start = ops_total;
    drops_start = drops_seen;
    blocks_start = blocks_accepted;
    start_cycle = cycle;
    held_start = held_cycles;
    begin
      automatic int unsigned walks_start = walks_modelled;
      automatic int unsigned pairs_start = pairs_seen;
      automatic int unsigned walk_cycles_start = walk_cycles;
      automatic real rate;
      run_random(6000, "full lookup load with VPC");
      rate = 100.0 * real'(drops_seen - drops_start) / real'(ops_total - ops_start);
      $display(
          "[%0d] full load with VPC: %0d blocks in %0d cycles, %0d operations, %0d dropped (%0.3f%%)",
          cycle, blocks_accepted - blocks_start, cycle - start_cycle, ops_total - ops_start,
          drops_seen - drops_start, rate);
      $display(
          "[%0d] full load with VPC: %0d walked blocks held the commit reader %0d cycles on average",
          cycle, walks_modelled - walks_start,
          (walk_cycles - walk_cycles_start) / (walks_modelled - walks_start));
      $display(
          "[%0d] full load with VPC: the commit reader held an offered block in %0d of %0d cycles (%0.3f%%), %0d slot pairs",
          cycle, held_cycles - held_start, cycle - start_cycle,
          100.0 * real'(held_cycles - held_start) / real'(cycle - start_cycle),
          pairs_seen - pairs_start);
      if (rate >= 1.0) fail($sformatf("drop rate with VPC %0.3f%% is not under 1%%", rate));
    end
    vpc_lookup_mode = 0;
    vpc_percent = 0;

    // Summary checks
    repeat (300) @(posedge clk);
    if (drop_events != drops_seen)
      fail($sformatf("%0d drop events for %0d drops", drop_events, drops_seen));
    if (shared_reads == 0) fail("no training read shared the lookup's access");
    if (ages_seen == 0) fail("aging never happened");
    if (pairs_seen == 0) fail("no two virtual slots were handed over in one cycle");
    $display("[%0d] shared reads %0d, steals %0d, ages %0d, conditionals %0d, slot pairs %0d",
             cycle, shared_reads, steal_events, ages_seen, conds_trained, pairs_seen);
    $display(
        "[%0d] bimodal operations: %0d unlinked, %0d linked, %0d reads, %0d gave up their reads",
        cycle, bim_heads, bim_linked, bim_reads, bim_gave_up);
    $display("[%0d] carried rows taken from the history %0d, operations past the history %0d",
             cycle, bim_history_rows, bim_history_passed);
    if (bim_reads == 0 || bim_gave_up == 0 || bim_linked == 0)
      fail("the bimodal queue did not see reads, given-up reads and linked operations");
    if (bim_history_rows == 0 || bim_history_passed == 0)
      fail("no carried row came from the history, or none passed it");
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
