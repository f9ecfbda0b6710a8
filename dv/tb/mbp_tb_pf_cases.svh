// Instruction prefetch, top-level cases

localparam logic [ApbAddrWidth-1:0] RegPf = 12'h014;
localparam logic [31:0] CtrlPfEn = 32'h0000_0040;
localparam int SquashAges = 4;

logic icache_reported = 1'b0;

// FTQ write cycle of every entry
longint pf_written_at[FtqDepth] = '{default: -1};

// Squashes that remove an entry 1, 2, 3, and 4 or more cycles after its FTQ write: the copy
// write, the scan read, the load stage and the output register of a block that met an empty
// scan
longint pf_squash_age[SquashAges] = '{default: 0};
longint pf_squash_waiting = 0;

// Blocks sent on the fetch-target port in the cycle after their FTQ write
longint pf_through_empty = 0;

// Requests taken while the fetch port refused, by distance from the fetch pointer
longint pf_far_taken = 0;
int pf_far_worst = 0;
longint pf_refused_cycles = 0;

// Overrides by the age of the oldest entry they remove (0 to 3, and 4 or more cycles after its
// FTQ write), and requests taken for entries behind a waiting entry
localparam int OverrideAges = 5;
longint pf_override_age[OverrideAges] = '{default: 0};
longint pf_behind_wait = 0;

// Lookups of the block before the dispatch block
region_t pf_before_region = '1;
longint pf_before_at = -1;

// Register writes
longint pf_en_clears = 0;
longint pf_en_clears_waiting = 0;
longint pf_en_sets = 0;
longint pf_dist_writes = 0;
longint pf_dist_lowered_waiting = 0;
logic [PfDistWidth-1:0] pf_dist_now = 7'd32;
longint pf_dist_values[int];

// Apply +pf_off and +pf_dist after a reset, before the first fetch
task automatic pf_settings();
  int distance;
  pf_dist_now = 7'd32;
  if ($test$plusargs("pf_off")) begin
    $display("prefetch: CTRL.PF_EN cleared before traffic");
    apb_write(RegCtrl, 32'h0000_001f);
  end
  if ($value$plusargs("pf_dist=%d", distance)) begin
    $display("prefetch: PF.DIST set to %0d before traffic", distance);
    apb_write(RegPf, 32'(distance));
  end
endtask

// Keep PF_EN in a CTRL value as +pf_off asks
function automatic logic [31:0] ctrl_with_pf(input logic [31:0] value);
  return $test$plusargs("pf_off") ? value & ~CtrlPfEn : value | CtrlPfEn;
endfunction

function automatic void icache_figures(input string name, input tb_icache_stats_t from,
                                       input longint cycles, input longint blocks,
                                       input longint instructions);
  tb_icache_stats_t s;
  s = u_icache.stats;
  $display(
      "icache: %s: %0d demand misses, %0d stall cycles, %.3f fetch blocks per cycle, %.3f instructions per cycle, %0d prefetches taken, %0d started a fill, %0d prefetched lines used, %0d evicted unused",
      name, s.demand_misses - from.demand_misses, s.stall_cycles - from.stall_cycles,
      real'(blocks) / real'(cycles), real'(instructions) / real'(cycles),
      s.pf_taken - from.pf_taken, s.pf_fills - from.pf_fills, s.pf_used - from.pf_used,
      s.pf_unused - from.pf_unused);
  icache_reported = 1'b1;
endfunction

function automatic logic pf_entry_squashed(input ftq_idx_t idx);
  return dut.ftq_squash.valid && u_icache.squashed(dut.ftq_squash, idx);
endfunction

// Called once per cycle with the sampled signals of the cycle before the edge
function automatic void pf_cases_step();
  longint now;
  logic seen[SquashAges];
  logic accepted;
  now = cycle - 1;
  accepted = dut.ftq_enq.valid && dut.ftq_enq_ready;

  // Squashes by the age of the entries they remove
  if (dut.ftq_squash.valid) begin
    foreach (seen[a]) seen[a] = 1'b0;
    for (int i = 0; i < FtqDepth; i++) begin
      longint age;
      if (!pf_entry_squashed(ftq_idx_t'(i)) || pf_written_at[i] < 0) continue;
      age = now - pf_written_at[i];
      if (age >= 1) seen[(age>=SquashAges)?SquashAges-1 : int'(age)-1] = 1'b1;
    end
    foreach (seen[a]) if (seen[a]) pf_squash_age[a]++;
    if (pf_valid && !pf_ready && pf_entry_squashed(pf.ftq_idx)) pf_squash_waiting++;
  end

  // Blocks that went straight through an empty FTQ
  if (fetch_valid && fetch_ready && pf_written_at[fetch.ftq_idx] == now - 1) pf_through_empty++;

  // Requests far ahead of a refused fetch port
  if (fetch_valid && !fetch_ready) pf_refused_cycles++;
  if (pf_valid && pf_ready && fetch_valid && !fetch_ready) begin
    int distance;
    distance = int'(ftq_idx_t'(pf.ftq_idx - fetch.ftq_idx));
    if (distance >= 16) pf_far_taken++;
    if (distance > pf_far_worst) pf_far_worst = distance;
  end

  // Note the lookups of the block before the dispatch block
  if (dut.lookup.valid && dut.lookup.region == pf_before_region) pf_before_at = now;

  // Overrides by the age of the oldest entry they remove, and requests made behind a waiting
  // entry. The I-cache model's view of the wait is the one at the start of this cycle.
  if (u_icache.wait_open && dut.ftq_fin.valid === 1'b1 && dut.ftq_fin.redirect === 1'b1 &&
      !dut.ftq_squash.valid) begin
    longint oldest;
    oldest = -1;
    for (int i = 0; i < FtqDepth; i++)
    if (u_icache.entry_seq[i] > u_icache.entry_seq[u_icache.wait_idx] &&
        (oldest < 0 || u_icache.entry_written_at[i] < oldest))
      oldest = u_icache.entry_written_at[i];
    if (oldest >= 0)
      pf_override_age[(now-oldest>=OverrideAges)?OverrideAges-1 : int'(now-oldest)]++;
  end
  if (u_icache.wait_open && pf_valid && pf_ready &&
      u_icache.entry_seq[pf.ftq_idx] > u_icache.entry_seq[u_icache.wait_idx])
    pf_behind_wait++;

  // Count register writes, and whether a request waited in their access phase
  if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite && !apb_rsp.pslverr) begin
    if (apb_req.paddr == RegCtrl) begin
      if (!apb_req.pwdata[6] && u_icache.pf_en_q) begin
        pf_en_clears++;
        if (pf_valid && !pf_ready) pf_en_clears_waiting++;
      end
      if (apb_req.pwdata[6] && !u_icache.pf_en_q) pf_en_sets++;
    end
    if (apb_req.paddr == RegPf) begin
      logic [PfDistWidth-1:0] distance;
      distance = apb_req.pwdata[PfDistWidth-1:0];
      pf_dist_writes++;
      pf_dist_values[int'(distance)] = 1;
      if (distance < pf_dist_now && pf_valid && !pf_ready) pf_dist_lowered_waiting++;
      pf_dist_now = distance;
    end
  end

  if (accepted) pf_written_at[dut.ftq_enq_idx] = now;
endfunction

function automatic void pf_withdrawals();
  string line;
  line = "";
  foreach (u_icache.withdrawn[k]) begin
    if (k != 0) line = {line, ", "};
    line = {line, $sformatf("%s %0d", u_icache.WithdrawNames[k], u_icache.withdrawn[k])};
  end
  $display("prefetch: %s: %0d requests taken, %0d withdrawn, with a %s", test_name,
           u_icache.stats.pf_taken, u_icache.withdrawals, line);
endfunction

function automatic void pf_require(input string what, input longint value, input longint least);
  $display("prefetch: %s: %s %0d (at least %0d)", test_name, what, value, least);
  if (value < least) tb_error($sformatf("%s: %s %0d, below %0d", test_name, what, value, least));
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Within the walk's latency bound the oldest entry that an override removes is two cycles old,
// so the scan can read it in the decision cycle and no request is made for it. Requests behind a
// waiting entry, and their withdrawal by the walk, need a later decision, and are only counted.
//
// Walks that override behind a waiting entry, and table clears that drop a waiting entry, on
// the dispatch program of top_vpc_wait. The handlers return through a chain of 16 jumps, so a
// pass touches more lines than the prefetch filter holds, and the I-cache refuses fetch in 30%
// of the cycles, so blocks wait behind the dispatch block.
task automatic test_pf_walk();
  mbp_model_vpc_pkg::mbp_model_vpc m;
  addr_t dispatch;
  fast_models();
  u_icache.stall_percent = 30;
  build_dispatch(8, 1'b0, 16);
  pf_before_region = region_t'(region(4 + 3 * 8 + 15) >> 5);
  dispatch = label["dispatch"];
  for (int h = 0; h < 8; h++) indirect_prefix[dispatch].push_back(h);
  indirect_order[dispatch] = '{1, 1, 2, 2};
  program_walk(ProgramBase, 200000);
  start_program(1'b0);
  void'(vpc_checked());
  m = dut.u_model_check.vpc_model;
  run_until(8000, 100000);
  $display("pf_walk: warm after %0d cycles, %0d entries waited, %0d overrides", cycle,
           wait_entries, m.stat_fin_overrides);

  // Clear the tables with training idle while an entry waits, keeping PF_EN set
  for (int pass = 0; pass < 4 && wait_drops == 0; pass++) begin
    for (int delay = 0; delay < 6; delay++) begin
      longint last;
      wait_training_idle();
      last = pf_before_at;
      while (pf_before_at == last && cycle - last < 4000) @(posedge clk_i);
      repeat (delay) @(posedge clk_i);
      apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
      repeat (40) @(posedge clk_i);
      u_backend.retire_enable = 1'b1;
      u_backend.last_retire_cycle = cycle;
      run_until(u_backend.retire_next + 600, 100000);
    end
    $display("pf_walk: clears, pass %0d done in cycle %0d, %0d drops", pass, cycle, wait_drops);
  end

  // Pause retirement, so the FTQ fills behind waiting entries
  for (int round = 0; round < 8; round++) begin
    u_backend.retire_enable = 1'b0;
    repeat (500) @(posedge clk_i);
    u_backend.retire_enable = 1'b1;
    u_backend.last_retire_cycle = cycle;
    repeat (400) @(posedge clk_i);
  end
  run_until(u_backend.retire_next + 20000, 200000);
  drain();
  vpc_figures();
  $display(
      "pf_walk: %0d entries waited, %0d overrides, %0d drops, %0d requests taken behind a waiting entry, %0d withdrawn by a walk removal",
      wait_entries, m.stat_fin_overrides, wait_drops, pf_behind_wait, u_icache.withdrawn[2]);
  $display(
      "pf_walk: overrides by the age of the oldest entry they remove: %0d at 0, %0d at 1, %0d at 2, %0d at 3, %0d at 4 or more cycles",
      pf_override_age[0], pf_override_age[1], pf_override_age[2], pf_override_age[3],
      pf_override_age[4]);
  pf_require("overrides of a waiting entry", m.stat_fin_overrides, 1);
  pf_require("table clears that dropped a waiting entry", wait_drops, 1);
  pf_require("overrides removing an entry old enough for the scan to read (2 cycles)",
             pf_override_age[2] + pf_override_age[3] + pf_override_age[4], 10);
endtask

// Repairs that remove entries in every stage of the scan, with the FTQ mostly empty
task automatic test_pf_repair();
  int records;
  if (!$value$plusargs("records=%d", records)) records = 20000;
  build_random(96, records + 10000);
  fast_models();
  u_icache.latency = 1;
  u_backend.resolve_min = 1;
  u_backend.resolve_max = 8;
  u_decoder.stale_percent = 50;
  u_backend.redirect_resolve_percent = 20;
  start_program(1'b0);
  run_until(records, 400000);
  drain();
  $display(
      "pf_repair: squashes by the age of the entries they remove: %0d at 1, %0d at 2, %0d at 3, %0d at 4 or more cycles",
      pf_squash_age[0], pf_squash_age[1], pf_squash_age[2], pf_squash_age[3]);
  $display(
      "pf_repair: %0d blocks sent in the cycle after their FTQ write, %0d squashes of a waiting request",
      pf_through_empty, pf_squash_waiting);
  for (int a = 0; a < SquashAges; a++)
    pf_require($sformatf(
               "squashes removing an entry %0d%s cycles after its write",
               a + 1,
               (a == SquashAges - 1) ? " or more" : ""
               ), pf_squash_age[a], 20);
  pf_require("blocks sent in the cycle after their FTQ write", pf_through_empty, 1000);
  if (u_icache.pf_ready_percent < 100)
    pf_require("requests withdrawn by a squash", u_icache.withdrawn[1], 5);
endtask

// The I-cache refuses fetch for hundreds of cycles at a time, so the scan runs far ahead
task automatic test_pf_refusal();
  int records;
  if (!$value$plusargs("records=%d", records)) records = 20000;
  build_random(512, records + 10000);
  fast_models();
  start_program(1'b0);
  run_until(2000, 100000);
  for (
      int round = 0;
      u_backend.retire_next < records && u_backend.retire_next < path_pc.size() - 1 &&
       cycle < 40 * records;
      round++
  ) begin
    int refuse;
    if (round % 20 == 0)
      $display(
          "pf_refusal: round %0d in cycle %0d, %0d of %0d instructions retired",
          round,
          cycle,
          u_backend.retire_next,
          records
      );
    refuse = $urandom_range(500, 200);
    u_icache.stall_percent = 100;
    repeat (refuse) @(posedge clk_i);
    u_icache.stall_percent = 0;
    u_backend.last_retire_cycle = cycle;
    repeat ($urandom_range(300, 50)) @(posedge clk_i);
  end
  drain();
  $display(
      "pf_refusal: %0d cycles with the fetch port refused, %0d requests taken 16 or more entries ahead of it, %0d at most",
      pf_refused_cycles, pf_far_taken, pf_far_worst);
  pf_require("requests taken 16 or more entries ahead of a refused fetch port", pf_far_taken, 100);
  pf_require("farthest request taken ahead of a refused fetch port", pf_far_worst,
             int'(pf_dist_now == 0 ? 1 : pf_dist_now) - 1);
  if (u_icache.tags_on) begin
    pf_require("prefetches that started a fill", u_icache.stats.pf_fills, 1);
    pf_require("prefetched lines used by a fetch", u_icache.stats.pf_used, 1);
  end
endtask

// CTRL.PF_EN and PF.DIST written at random in mid-stream. Half the writes start once a request
// waits on the port, so that many of them meet one in their access phase.
task automatic pf_writer(input int records);
  while (u_backend.retire_next < records && u_backend.retire_next < path_pc.size() - 1) begin
    repeat ($urandom_range(40, 2)) @(posedge clk_i);
    if ($urandom_range(1) == 0) begin
      longint start;
      start = cycle;
      while (!(pf_valid && !pf_ready) && cycle - start < 200) @(posedge clk_i);
    end
    if ($urandom_range(1) == 0) begin
      apb_write(RegCtrl, ($urandom_range(99) < 60) ? 32'h0000_005f : 32'h0000_001f);
    end else begin
      int distance;
      case ($urandom_range(
          5
      ))
        0: distance = 0;
        1: distance = 1;
        2: distance = 127;
        default: distance = $urandom_range(127);
      endcase
      apb_write(RegPf, 32'(distance));
    end
  end
endtask

task automatic test_pf_registers();
  int records;
  if (!$value$plusargs("records=%d", records)) records = 20000;
  build_random(2048, records + 10000);
  fast_models();
  u_icache.stall_percent = 20;
  start_program(1'b0);
  fork
    pf_writer(records);
    run_until(records, 400000);
  join
  apb_write(RegCtrl, 32'h0000_005f);
  drain();
  $display(
      "pf_registers: %0d PF_EN clears (%0d with a request waiting), %0d sets, %0d PF.DIST writes (%0d lowered it with a request waiting), %0d values",
      pf_en_clears, pf_en_clears_waiting, pf_en_sets, pf_dist_writes, pf_dist_lowered_waiting,
      pf_dist_values.num());
  pf_require("CTRL.PF_EN clears", pf_en_clears, 50);
  pf_require("PF.DIST writes", pf_dist_writes, 50);
  pf_require("PF.DIST writes of 0", pf_dist_values.exists(0), 1);
  pf_require("PF.DIST writes of 1", pf_dist_values.exists(1), 1);
  if (u_icache.pf_ready_percent < 100) begin
    pf_require("CTRL.PF_EN clears with a request waiting", pf_en_clears_waiting, 5);
    pf_require("requests withdrawn by a PF_EN clear", u_icache.withdrawn[4], 3);
    pf_require("PF.DIST lowered with a request waiting", pf_dist_lowered_waiting, 5);
  end
endtask
