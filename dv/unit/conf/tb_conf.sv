// Confidence and cost testbench

module tb_conf;
  import mbp_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned NumRegions = 6;
  localparam int unsigned NumHists = 3;

  logic                       clk;
  logic                       rst_n;
  cfg_t                       cfg;
  conf_s3_t                   s3;
  conf_slot_t  [NumSlots-1:0] s3_out;
  logic        [NumSlots-1:0] mpt_valid;
  pc_t         [NumSlots-1:0] mpt_pc;
  mp_lookup_t  [NumSlots-1:0] mpt_rsp;
  logic                       commit_valid;
  logic                       commit_ready;
  ftq_commit_t                commit;
  conf_upd_t                  upd;

  int unsigned                cycle;
  int unsigned                checks;
  int unsigned                errors;

  mbp_conf dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .s3_i              (s3),
      .s3_o              (s3_out),
      .mpt_lookup_valid_o(mpt_valid),
      .mpt_lookup_pc_o   (mpt_pc),
      .mpt_lookup_i      (mpt_rsp),
      .commit_valid_i    (commit_valid),
      .commit_ready_i    (commit_ready),
      .commit_i          (commit),
      .upd_o             (upd)
  );

  // Clock and watchdog
  `include "mbp_tb_clock.svh"

  // ---------------------------------------------------------------------------
  // Reference tables, written from the guide's formulas
  // ---------------------------------------------------------------------------

  int jrs_ref[JrsEntries];
  int blt_ref[BltEntries];

  function automatic int jrs_index(input pc_t pc, input int fold);
    longint unsigned value;
    value = longint'(pc);
    return int'((value & 'h3ff) ^ ((value >> 10) & 'h3ff) ^ fold);
  endfunction

  function automatic int blt_index(input pc_t pc);
    longint unsigned value;
    value = longint'(pc);
    return int'((value & 'hff) ^ ((value >> 8) & 'hff));
  endfunction

  function automatic int mpt_set(input pc_t pc);
    longint unsigned value;
    value = longint'(pc);
    return int'((value & 'h1f) ^ ((value >> 5) & 'h1f));
  endfunction

  // Divide by a power of two, rounding toward minus infinity
  function automatic int floor_div(input int value, input int weight);
    int divisor;
    divisor = 1 << weight;
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int blt_next(input int avg, input int sample, input int weight);
    return avg + floor_div(sample * 16 - avg, weight);
  endfunction

  function automatic int jrs_next(input int ctr, input bit right);
    if (!right) return 0;
    return (ctr == 15) ? 15 : ctr + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus tasks
  // ---------------------------------------------------------------------------

  pc_t regions[NumRegions];
  int  folds  [  NumHists];

  task automatic idle();
    s3 = '0;
    mpt_rsp = '0;
    commit_valid = 1'b0;
    commit_ready = 1'b0;
    commit = '0;
  endtask

  function automatic void fail(input string what);
    errors++;
    $display("FAIL: cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1);
  endfunction

  // Build a committed block with conditional records at the given offsets
  function automatic ftq_commit_t make_commit(
      input pc_t start, input int fold, input int unsigned count, input int offsets[3],
      input bit taken[3], input bit pred[3], input int latency[3]);
    ftq_commit_t c;
    c = '0;
    c.idx = ftq_idx_t'($urandom);
    c.block.start_pc = start;
    c.block.end_offset = offset_t'(RegionHalfwords - 1);
    c.block.exit_kind = ExitFall;
    c.block.exit_rec = RecNone;
    c.ckpt.hist.fold_idx[3] = TageSetWidth'(fold);
    for (int r = 0; r < int'(count); r++) begin
      c.block.rec[r].valid = 1'b1;
      c.block.rec[r].offset = offset_t'(offsets[r]);
      c.block.rec[r].btype = BrCond;
      c.block.rec[r].pred_taken = pred[r];
      c.resolve[r].resolved = latency[r] >= 0;
      c.resolve[r].latency = latency_t'((latency[r] >= 0) ? latency[r] : 0);
      if (taken[r]) begin
        c.block.exit_kind  = ExitTaken;
        c.block.exit_rec   = exit_rec_e'(r);
        c.block.end_offset = offset_t'(offsets[r]);
        break;
      end
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected writes of a committed block, from the reference tables
  // ---------------------------------------------------------------------------

  typedef struct {
    bit jrs_valid[NumRecords];
    int jrs_idx[NumRecords];
    int jrs_ctr[NumRecords];
    bit blt_valid[NumRecords];
    int blt_idx[NumRecords];
    int blt_avg[NumRecords];
    int ftq_idx;
  } expect_t;

  // Records that train: valid, not a false hit, inside the retired part of the block
  function automatic expect_t expect_of(input ftq_commit_t c, input int weight);
    expect_t e;
    int      limit;
    bit      has_exit;
    bit      intr;
    has_exit = c.block.exit_rec != RecNone;
    intr = c.block.exit_kind == ExitIntr;
    limit = 15;
    if (intr) limit = int'(c.block.end_offset);
    else if (has_exit) limit = int'(c.block.rec[int'(c.block.exit_rec)].offset);
    e.ftq_idx = int'(c.idx);
    for (int r = 0; r < NumRecords; r++) begin
      bit  trains;
      bit  outcome;
      pc_t pc;
      pc = {region_of(c.block.start_pc), c.block.rec[r].offset};
      trains = c.block.rec[r].valid && !c.block.rec[r].false_hit
          && int'(c.block.rec[r].offset) <= limit && c.block.rec[r].btype == BrCond;
      outcome = !intr && has_exit && int'(c.block.exit_rec) == r && c.block.exit_kind == ExitTaken;
      e.jrs_valid[r] = trains;
      e.jrs_idx[r] = jrs_index(pc, int'(c.ckpt.hist.fold_idx[3]));
      e.jrs_ctr[r] = jrs_next(jrs_ref[e.jrs_idx[r]], c.block.rec[r].pred_taken == outcome);
      e.blt_valid[r] = trains && c.resolve[r].resolved;
      e.blt_idx[r] = blt_index(pc);
      e.blt_avg[r] = blt_next(blt_ref[e.blt_idx[r]], int'(c.resolve[r].latency), weight);
    end
    return e;
  endfunction

  function automatic void check_upd(input expect_t e, input bit any);
    checks++;
    for (int r = 0; r < NumRecords; r++) begin
      bit jv;
      bit bv;
      jv = any && e.jrs_valid[r];
      bv = any && e.blt_valid[r];
      if (upd.jrs_valid[r] !== jv || upd.blt_valid[r] !== bv) begin
        fail($sformatf(
             "record %0d write valid jrs %b blt %b, expected %b %b",
             r,
             upd.jrs_valid[r],
             upd.blt_valid[r],
             jv,
             bv
             ));
        continue;
      end
      if (jv && (int'(upd.jrs_idx[r]) != e.jrs_idx[r] || int'(upd.jrs_ctr[r]) != e.jrs_ctr[r]))
        fail($sformatf(
             "record %0d JRS write [%0d]=%0d, expected [%0d]=%0d",
             r,
             upd.jrs_idx[r],
             upd.jrs_ctr[r],
             e.jrs_idx[r],
             e.jrs_ctr[r]
             ));
      if (bv && (int'(upd.blt_idx[r]) != e.blt_idx[r] || int'(upd.blt_avg[r]) != e.blt_avg[r]))
        fail($sformatf(
             "record %0d latency write [%0d]=%0d, expected [%0d]=%0d",
             r,
             upd.blt_idx[r],
             upd.blt_avg[r],
             e.blt_idx[r],
             e.blt_avg[r]
             ));
    end
    if (any && (e.jrs_valid[0] || e.jrs_valid[1] || e.jrs_valid[2])
        && int'(upd.ftq_idx) != e.ftq_idx)
      fail($sformatf("write block %0d, expected %0d", upd.ftq_idx, e.ftq_idx));
  endfunction

  // Land the expected writes in the reference tables, in record order
  function automatic void apply(input expect_t e, input bit any);
    if (!any) return;
    for (int r = 0; r < NumRecords; r++) begin
      if (e.jrs_valid[r]) jrs_ref[e.jrs_idx[r]] = e.jrs_ctr[r];
      if (e.blt_valid[r]) blt_ref[e.blt_idx[r]] = e.blt_avg[r];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected decision
  // ---------------------------------------------------------------------------

  int unsigned bucket_seen[3][2];
  int unsigned used_seen;
  int unsigned hint_seen;
  int unsigned hint_gated;

  function automatic void check_decision();
    for (int s = 0; s < NumSlots; s++) begin
      pc_t   pc;
      bit    active;
      bit    is_weak;
      int    ctr;
      int    jrs;
      int    avg;
      conf_e conf;
      bit    slow;
      bit    pick;
      bit    used;
      bit    hint;
      pc = {region_of(s3.start_pc), s3.offset[s]};
      active = s3.valid && s3.cond[s];
      ctr = int'(s3.tage[s].provider_ctr);
      is_weak = (s3.tage[s].provider == 0) ? (ctr == 1 || ctr == 2) : (ctr == 3 || ctr == 4);
      jrs = jrs_ref[jrs_index(pc, int'(s3.hist.fold_idx[3]))];
      avg = blt_ref[blt_index(pc)];
      conf = is_weak ? ConfLow : (jrs == 15) ? ConfHigh : ConfMed;
      slow = avg >= int'(cfg.lat_threshold);
      pick = conf == ConfLow || (conf == ConfMed && slow);
      used = active && pick && mpt_rsp[s].hit;
      hint = used && cfg.mpp_en && mpt_rsp[s].conf >= cfg.hint_conf;
      checks++;
      if (active) bucket_seen[int'(conf)][slow]++;
      if (used) used_seen++;
      if (hint) hint_seen++;
      if (used && !hint) hint_gated++;

      if (mpt_valid[s] !== active || (active && mpt_pc[s] !== pc))
        fail($sformatf(
             "slot %0d lookup %b %h, expected %b %h", s, mpt_valid[s], mpt_pc[s], active, pc));
      if (s3_out[s].conf !== (active ? conf : ConfNone))
        fail($sformatf(
             "slot %0d confidence %s, expected %s (jrs %0d, ctr %0d)",
             s,
             s3_out[s].conf.name(),
             active ? conf.name() : "ConfNone",
             jrs,
             ctr
             ));
      if (s3_out[s].mp.used !== used)
        fail($sformatf("slot %0d used %b, expected %b (avg %0d)", s, s3_out[s].mp.used, used, avg));
      if (used && (int'(s3_out[s].mp.set) != mpt_set(
              pc
          ) || s3_out[s].mp.way !== mpt_rsp[s].way || s3_out[s].mp.gen !== mpt_rsp[s].gen))
        fail($sformatf("slot %0d merge-point metadata %p", s, s3_out[s].mp));
      if (!used && s3_out[s].mp !== '0)
        fail($sformatf("slot %0d metadata %p without use", s, s3_out[s].mp));
      if (s3_out[s].hint.valid !== hint)
        fail($sformatf("slot %0d hint %b, expected %b", s, s3_out[s].hint.valid, hint));
      if (hint && (s3_out[s].hint.offset !== s3.offset[s]
                   || s3_out[s].hint.merge_pc !== mpt_rsp[s].merge_pc
                   || s3_out[s].hint.distance !== mpt_rsp[s].distance
                   || s3_out[s].hint.reg_vec !== mpt_rsp[s].reg_vec
                   || s3_out[s].hint.ftq_idx !== '0))
        fail($sformatf("slot %0d hint payload %p", s, s3_out[s].hint));
      if (!hint && s3_out[s].hint !== '0)
        fail($sformatf("slot %0d hint payload %p without a hint", s, s3_out[s].hint));
    end
  endfunction

  // Random s3 block over the pooled regions and histories
  task automatic random_s3();
    int o0;
    s3 = '0;
    s3.valid = $urandom_range(0, 7) != 0;
    s3.start_pc = regions[$urandom_range(0, NumRegions-1)];
    s3.hist.fold_idx[3] = TageSetWidth'(folds[$urandom_range(0, NumHists-1)]);
    s3.hist.path = PathWidth'($urandom);
    o0 = $urandom_range(0, 7);
    s3.offset[0] = offset_t'(o0);
    s3.offset[1] = offset_t'($urandom_range(o0 + 1, 15));
    for (int s = 0; s < NumSlots; s++) begin
      s3.cond[s] = $urandom_range(0, 5) != 0;
      s3.tage[s].provider = ($urandom_range(0, 2) == 0) ? '0 : ProviderWidth'($urandom_range(1, 8));
      s3.tage[s].provider_ctr = (s3.tage[s].provider == '0) ? TageCtrWidth'($urandom_range(0, 3)) :
          TageCtrWidth'($urandom_range(0, 7));
      s3.tage[s].taken = $urandom;
      mpt_rsp[s] = '0;
      mpt_rsp[s].hit = $urandom_range(0, 3) != 0;
      mpt_rsp[s].way = MptWayWidth'($urandom);
      mpt_rsp[s].conf = MptConfWidth'($urandom);
      mpt_rsp[s].gen = MptGenWidth'($urandom);
      mpt_rsp[s].distance = dist_t'($urandom_range(1, MergeWindow));
      mpt_rsp[s].merge_pc = pc_t'({$urandom, $urandom});
      mpt_rsp[s].reg_vec = {$urandom, $urandom};
    end
  endtask

  // Random committed block. Even regions see short latencies and odd ones long latencies, so
  // both sides of the threshold are populated.
  task automatic random_commit();
    int region;
    int count;
    int offsets[3];
    bit taken[3];
    bit pred[3];
    int latency[3];
    int exit_at;
    region = $urandom_range(0, NumRegions - 1);
    count = $urandom_range(1, 3);
    offsets[0] = $urandom_range(0, 4);
    offsets[1] = $urandom_range(offsets[0] + 1, 9);
    offsets[2] = $urandom_range(offsets[1] + 1, 15);
    exit_at = $urandom_range(0, 3);
    for (int r = 0; r < 3; r++) begin
      taken[r] = r == exit_at;
      pred[r]  = ($urandom_range(0, 9) == 0) ? !taken[r] : taken[r];
      if ($urandom_range(0, 4) == 0) latency[r] = -1;
      else if (region % 2 == 0) latency[r] = $urandom_range(0, 30);
      else latency[r] = ($urandom_range(0, 9) == 0) ? 255 : $urandom_range(30, 254);
    end
    commit = make_commit(regions[region], folds[$urandom_range(0, NumHists-1)], count, offsets,
                         taken, pred, latency);

    // Occasionally a false hit, a non-conditional record or an interrupted block
    case ($urandom_range(
        0, 11
    ))
      0: commit.block.rec[$urandom_range(0, count-1)].false_hit = 1'b1;
      1: commit.block.rec[$urandom_range(0, count-1)].btype = BrJump;
      2: begin
        commit.block.exit_kind  = ExitIntr;
        commit.block.exit_rec   = RecNone;
        commit.block.end_offset = offset_t'($urandom_range(0, 15));
      end
      default: ;
    endcase
    commit_valid = $urandom_range(0, 3) != 0;
    commit_ready = $urandom_range(0, 3) != 0;
  endtask

  // ---------------------------------------------------------------------------
  // One cycle: check last cycle's writes, drive, check the decision, land the writes
  // ---------------------------------------------------------------------------

  ftq_commit_t last_commit;
  bit          last_fire;

  task automatic cycle_check(input bit check_s3);
    expect_t e;
    #1;
    e = expect_of(last_commit, int'(cfg.lat_weight));
    check_upd(e, last_fire);
    if (check_s3) check_decision();
    apply(e, last_fire);
    last_commit = commit;
    last_fire   = commit_valid && commit_ready;
  endtask

  // Drive at the falling edge, check just after it
  task automatic step(input bit check_s3);
    cycle_check(check_s3);
    @(negedge clk);
  endtask

  task automatic commit_one(input pc_t start, input int fold, input int offset, input bit taken,
                            input bit pred, input int latency);
    int offsets[3];
    bit taken_v[3];
    bit pred_v[3];
    int latency_v[3];
    offsets = '{offset, 15, 15};
    taken_v = '{taken, 1'b0, 1'b0};
    pred_v = '{pred, 1'b0, 1'b0};
    latency_v = '{latency, -1, -1};
    idle();
    commit = make_commit(start, fold, 1, offsets, taken_v, pred_v, latency_v);
    commit_valid = 1'b1;
    commit_ready = 1'b1;
    step(1'b0);
    idle();
  endtask

  task automatic expect_value(input string what, input int seen, input int expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  pc_t probe_pc;
  int  probe_jrs;
  int  probe_blt;

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    last_commit = '0;
    last_fire = 1'b0;
    cfg = '0;
    cfg.mpp_en = 1'b1;
    cfg.lat_threshold = 12'h280;
    cfg.lat_weight = 4'd3;
    cfg.hint_conf = 3'd4;
    for (int i = 0; i < NumRegions; i++) regions[i] = pc_t'({$urandom, $urandom}) & ~pc_t'('hf);
    for (int i = 0; i < NumHists; i++) folds[i] = $urandom_range(0, 127);
    for (int i = 0; i < JrsEntries; i++) jrs_ref[i] = 0;
    for (int i = 0; i < BltEntries; i++) blt_ref[i] = 0;
    idle();

    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Reset leaves every counter and average at zero
    probe_pc  = regions[0] | pc_t'(3);
    probe_jrs = jrs_index(probe_pc, folds[0]);
    probe_blt = blt_index(probe_pc);
    expect_value("JRS after reset", int'(dut.jrs_q[probe_jrs]), 0);
    expect_value("average after reset", int'(dut.blt_q[probe_blt]), 0);
    $display("tb_conf: reset clears the tables");

    // Latency arithmetic worked by hand, weight 3 from zero. These branches mispredict, so their
    // JRS counter stays at zero for the next part.
    commit_one(regions[0], folds[0], 3, 1'b1, 1'b0, 100);
    step(1'b0);
    expect_value("average after 100 cycles", int'(dut.blt_q[probe_blt]), 200);
    commit_one(regions[0], folds[0], 3, 1'b1, 1'b0, 0);
    step(1'b0);
    expect_value("average after 0 cycles", int'(dut.blt_q[probe_blt]), 175);
    commit_one(regions[0], folds[0], 3, 1'b1, 1'b0, 10);
    step(1'b0);
    expect_value("arithmetic shift rounds down", int'(dut.blt_q[probe_blt]), 173);
    cfg.lat_weight = 4'd0;
    commit_one(regions[0], folds[0], 3, 1'b1, 1'b0, 255);
    step(1'b0);
    expect_value("weight 0 takes the sample", int'(dut.blt_q[probe_blt]), 4080);
    cfg.lat_weight = 4'd15;
    commit_one(regions[0], folds[0], 3, 1'b1, 1'b0, 0);
    step(1'b0);
    expect_value("weight 15 moves by the sign", int'(dut.blt_q[probe_blt]), 4079);
    cfg.lat_weight = 4'd3;
    $display("tb_conf: latency averages as worked by hand");

    // JRS counts right directions up to 15 and clears on a wrong one
    for (int n = 1; n <= 17; n++) begin
      commit_one(regions[0], folds[0], 3, 1'b0, 1'b0, -1);
      step(1'b0);
      expect_value("JRS count", int'(dut.jrs_q[probe_jrs]), (n > 15) ? 15 : n);
    end
    commit_one(regions[0], folds[0], 3, 1'b1, 1'b0, -1);
    step(1'b0);
    expect_value("JRS cleared", int'(dut.jrs_q[probe_jrs]), 0);
    expect_value("unresolved record leaves the average", int'(dut.blt_q[probe_blt]), 4079);
    $display("tb_conf: JRS saturates at 15 and clears on a wrong direction");

    // A lookup in the cycle of a write sees the old value
    for (int n = 0; n < 15; n++) commit_one(regions[0], folds[0], 3, 1'b1, 1'b1, -1);
    idle();
    commit = make_commit(
        regions[0],
        folds[0],
        1,
        '{3, 15, 15},
        '{1'b1, 1'b0, 1'b0},
        '{1'b0, 1'b0, 1'b0},
        '{-1, -1, -1}
    );
    commit_valid = 1'b1;
    commit_ready = 1'b1;
    step(1'b0);
    idle();
    s3.valid = 1'b1;
    s3.start_pc = regions[0];
    s3.hist.fold_idx[3] = TageSetWidth'(folds[0]);
    s3.cond[0] = 1'b1;
    s3.offset[0] = offset_t'(3);
    s3.offset[1] = offset_t'(9);
    s3.tage[0].provider = ProviderWidth'(2);
    s3.tage[0].provider_ctr = 3'd7;
    checks++;
    if (upd.jrs_valid[0] !== 1'b1 || upd.jrs_ctr[0] !== '0) fail("clearing write not shown");
    #1;
    if (s3_out[0].conf !== ConfHigh) fail("lookup in the write cycle did not see the old value");
    step(1'b1);
    if (s3_out[0].conf !== ConfMed) fail("lookup after the write did not see the new value");
    idle();
    $display("tb_conf: same-cycle lookup sees the value before the write");

    // Random commits and lookups in four register settings
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: begin
          cfg.lat_threshold = 12'h280;
          cfg.lat_weight = 4'd3;
          cfg.hint_conf = 3'd4;
          cfg.mpp_en = 1'b1;
        end
        1: begin
          cfg.lat_threshold = 12'h800;
          cfg.lat_weight = 4'd0;
          cfg.hint_conf = 3'd0;
          cfg.mpp_en = 1'b1;
        end
        2: begin
          cfg.lat_threshold = 12'h100;
          cfg.lat_weight = 4'd1;
          cfg.hint_conf = 3'd7;
          cfg.mpp_en = 1'b0;
        end
        default: begin
          cfg.lat_threshold = 12'h280;
          cfg.lat_weight = 4'd3;
          cfg.hint_conf = 3'd4;
          cfg.mpp_en = 1'b1;
        end
      endcase
      for (int i = 0; i < 3; i++) for (int j = 0; j < 2; j++) bucket_seen[i][j] = 0;
      for (int n = 0; n < int'(RandomCycles / 4); n++) begin
        idle();
        random_s3();
        random_commit();
        step(1'b1);
      end
      $display(
          "tb_conf: phase %0d threshold %0d weight %0d: low %0d/%0d medium %0d/%0d high %0d/%0d (fast/slow)",
          phase, cfg.lat_threshold, cfg.lat_weight, bucket_seen[0][0], bucket_seen[0][1],
          bucket_seen[1][0], bucket_seen[1][1], bucket_seen[2][0], bucket_seen[2][1]);
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 2; j++) begin
          checks++;
          if (bucket_seen[i][j] < 20)
            fail($sformatf(
                 "phase %0d reached bucket %0d/%0d only %0d times", phase, i, j, bucket_seen[i][j]
                 ));
        end
      end
    end
    idle();
    step(1'b0);
    step(1'b0);

    $display("tb_conf: %0d slots used the table, %0d sent a hint, %0d were held back", used_seen,
             hint_seen, hint_gated);
    if (used_seen == 0 || hint_seen == 0 || hint_gated == 0) fail("a hint outcome was never seen");
    if (errors != 0) begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
