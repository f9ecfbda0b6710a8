// Requests that meet, top-level cases

// ---------------------------------------------------------------------------
// Counting the meetings
// ---------------------------------------------------------------------------

localparam int MeetKinds = 3;
localparam string MeetKindNames[MeetKinds] = '{"mispredicting resolve", "correction", "redirect"};
localparam int EnableBits = 4;
localparam string EnableNames[EnableBits] = '{"UBTB_EN", "TAGE_EN", "RAS_EN", "MPP_EN"};
localparam int WrittenRegs = 4;
localparam string WrittenNames[WrittenRegs] = '{"CTRL", "LATENCY", "HINT", "TRAIN"};
localparam int SecondClearLimit = 20000;

logic meet_checks = 1'b0;
cfg_t meet_cfg_last = '0;
logic meet_cfg_known = 1'b0;

// Commit and mispredict of one block in one cycle, by branch type
longint meet_commit_repair[8] = '{default: 0};

// Repair requests in the cycle of a fetch-target transfer
longint meet_transfer[MeetKinds] = '{default: 0};
longint meet_own_transfer = 0;
int unsigned meet_own_transfer_percent = 0;
logic meet_own_transfer_draw = 1'b0;
longint meet_transfer_same = 0;
logic meet_redirect_last = 1'b0;
longint meet_after_redirect = 0;

// Enable bits changed with blocks in flight, and of those with a lookup issued in the same
// cycle: [bit][cleared, set]
longint meet_enable_flight[EnableBits][2] = '{default: 0};
longint meet_enable_lookup[EnableBits][2] = '{default: 0};
longint meet_enable_idle[EnableBits][2] = '{default: 0};

// TRAIN.STARVE written while training waits, and the values written
longint meet_starve_busy = 0;
longint meet_starve_idle = 0;
longint meet_starve_values[int];

// CTRL.MPP_EN cleared with an episode live
longint meet_mpp_live = 0;
longint meet_mpp_idle = 0;

// Flush requests in the clear cycle of another flush, and the clears that followed
longint meet_clears = 0;
longint meet_clear_requests[2] = '{default: 0};
longint meet_second_clears = 0;
longint meet_second_missing = 0;
longint meet_second_worst = 0;
longint meet_pending_at = -1;
longint meet_flush_write_at = -1;
longint meet_flush_written = 0;

// Register writes by walk cycle of the dispatch block (0 when no walk is open)
longint meet_walk_writes[WrittenRegs][WalkCycles+1] = '{default: 0};
int meet_write_next = -1;

// Resolve lane 1 names the exit branch of the block transferred in the same cycle, with the
// opposite direction and the mispredict flag, in a cycle without other repair requests. No
// decoder or back end can send this, because neither has the block yet. A continuous
// assignment and a draw only while the setting is on leave the random streams of the other
// tests as they were.
function automatic resolve_t [ResolveWidth-1:0] meet_resolve_lanes(
    input resolve_t [ResolveWidth-1:0] lanes, input logic draw, input logic transfer,
    input fetch_target_t target, input logic corrected, input logic redirected);
  resolve_t [ResolveWidth-1:0] result;
  result = lanes;
  if (draw && transfer && target.exit_slot != RecNone && !lanes[1].valid &&
      !(lanes[0].valid && lanes[0].mispredict) && !corrected && !redirected) begin
    result[1]            = '0;
    result[1].valid      = 1'b1;
    result[1].ftq_idx    = target.ftq_idx;
    result[1].offset     = target.exit_offset;
    result[1].br_type    = BrCond;
    result[1].taken      = target.exit_kind != ExitTaken;
    result[1].target     = target.target;
    result[1].mispredict = 1'b1;
  end
  return result;
endfunction

assign resolve = meet_resolve_lanes(
    backend_resolve,
    meet_own_transfer_draw,
    fetch_valid && fetch_ready,
    fetch,
    predecode.valid,
    be_redirect.valid
);

function automatic int meet_written_reg(input logic [ApbAddrWidth-1:0] address);
  case (address)
    RegCtrl: return 0;
    RegLatency: return 1;
    RegHint: return 2;
    RegTrain: return 3;
    default: return -1;
  endcase
endfunction

function automatic logic meet_enable_of(input cfg_t c, input int b);
  case (b)
    0: return c.ubtb_en;
    1: return c.tage_en;
    2: return c.ras_en;
    default: return c.mpp_en;
  endcase
endfunction

// Called once per cycle with the sampled signals of the cycle before the edge
function automatic void meet_cases_step();
  longint now;
  logic   in_flight;
  logic   flush_request;
  logic   write_flush;
  int     written;
  now = cycle - 1;
  if (!meet_checks) return;

  // Commit of a block and a mispredict of the same block
  for (int l = 0; l < ResolveWidth; l++) begin
    if (!resolve[l].valid || !resolve[l].mispredict) continue;
    for (int r = 0; r < RetireWidth; r++)
    if (retire[r].valid && retire[r].last && retire[r].ftq_idx == resolve[l].ftq_idx)
      meet_commit_repair[int'(resolve[l].br_type)]++;
  end

  // Repair requests while a block is transferred, which the request squashes
  if (fetch_valid && fetch_ready) begin
    if ((backend_resolve[0].valid && backend_resolve[0].mispredict) ||
        (backend_resolve[1].valid && backend_resolve[1].mispredict))
      meet_transfer[0]++;
    if (predecode.valid) meet_transfer[1]++;
    if (be_redirect.valid) meet_transfer[2]++;
    for (int l = 0; l < ResolveWidth; l++)
    if (backend_resolve[l].valid && backend_resolve[l].mispredict &&
        backend_resolve[l].ftq_idx == fetch.ftq_idx)
      meet_transfer_same++;
    if (resolve[1] != backend_resolve[1]) meet_own_transfer++;
    if (predecode.valid && predecode.ftq_idx == fetch.ftq_idx) meet_transfer_same++;
  end

  // The fetch port offers nothing in the cycle after a back-end redirect
  if (meet_redirect_last && fetch_valid) begin
    meet_after_redirect++;
    tb_error($sformatf("fetch target offered in cycle %0d, the cycle after a back-end redirect", now
             ));
  end
  meet_redirect_last = be_redirect.valid && now > u_backend.walk_end;

  // Configuration changes, which take effect in the cycle after the access phase
  in_flight = u_backend.rob.size() != 0;
  if (meet_cfg_known) begin
    for (int b = 0; b < EnableBits; b++) begin
      if (meet_enable_of(dut.cfg, b) == meet_enable_of(meet_cfg_last, b)) continue;
      if (in_flight) meet_enable_flight[b][meet_enable_of(dut.cfg, b)]++;
      else meet_enable_idle[b][meet_enable_of(dut.cfg, b)]++;
      if (in_flight && dut.lookup.valid) meet_enable_lookup[b][meet_enable_of(dut.cfg, b)]++;
      $display("meet: cycle %0d: CTRL.%s %s%s%s", now, EnableNames[b], meet_enable_of(dut.cfg, b
               ) ? "set" : "cleared", in_flight ? " with blocks in flight" : "",
               dut.lookup.valid ? " and a lookup" : "");
    end
    if (meet_cfg_last.mpp_en && !dut.cfg.mpp_en) begin
      if (dut.u_model_check.model.mpp.ep_live) meet_mpp_live++;
      else meet_mpp_idle++;
    end
  end

  // Register writes, placed in the cycle in which they take effect
  if (meet_write_next >= 0) begin
    if (meet_write_next == 3) begin
      if (!dut.train_idle) meet_starve_busy++;
      else meet_starve_idle++;
      if (meet_starve_values.exists(dut.cfg.starve_limit))
        meet_starve_values[dut.cfg.starve_limit]++;
      else meet_starve_values[dut.cfg.starve_limit] = 1;
    end
    meet_walk_writes[meet_write_next][case_walk_cycle(now)]++;
  end
  meet_write_next = -1;
  write_flush = meet_flush_write_at == now;
  if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite) begin
    written = meet_written_reg(apb_req.paddr);
    if (written >= 0) meet_write_next = written;
    if (apb_req.paddr == RegCtrl && apb_req.pwdata[8]) begin
      meet_flush_write_at = now + 1;
      meet_flush_written++;
      // The walk tracker tells the monitor of flush writes in dispatch programs
      if (!label.exists("dispatch")) u_monitor.flush_requests.push_back(now);
    end
  end
  meet_cfg_last  = dut.cfg;
  meet_cfg_known = 1'b1;

  // A flush request in the clear cycle of another starts a second drain and clear
  flush_request  = write_flush || (be_redirect.valid && be_redirect.flush != FlushNone);
  if (dut.context_flush) begin
    meet_clears++;
    if (meet_pending_at >= 0 && now > meet_pending_at) begin
      meet_second_clears++;
      if (now - meet_pending_at > meet_second_worst) meet_second_worst = now - meet_pending_at;
      meet_pending_at = -1;
    end
    if (flush_request) begin
      meet_clear_requests[write_flush?0 : 1]++;
      meet_pending_at = now;
      if (u_monitor.verbose) $display("meet: flush request in the clear cycle %0d", now);
    end
  end
  if (meet_pending_at >= 0 && now - meet_pending_at > SecondClearLimit) begin
    meet_second_missing++;
    tb_error($sformatf(
             "flush requested in the clear cycle %0d was not followed by a clear of its own within %0d cycles",
             meet_pending_at,
             SecondClearLimit
             ));
    meet_pending_at = -1;
  end
endfunction

task automatic meet_require(input string what, input longint value, input longint least);
  $display("%s: %s: %0d (at least %0d)", test_name, what, value, least);
  if (value < least) tb_error($sformatf("%s: %s: %0d, below %0d", test_name, what, value, least));
endtask

// Wait until the model holds a live merge-point episode
task automatic wait_episode(input int limit);
  longint start;
  start = cycle;
  while (!dut.u_model_check.model.mpp.ep_live && cycle - start < limit) @(posedge clk_i);
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// A mispredicted branch at the head of the back end resolves in the cycle it retires, so
// its block commits in the cycle of its own repair. Slow resolves keep branches unresolved
// until they reach the head. The run stops at its first testbench error, because the back
// end cannot follow the true path once a restart goes astray.
task automatic test_meet_commit_repair();
  longint total;
  build_random(48, 40000);
  u_icache.stall_percent = 10;
  u_backend.resolve_min = 12;
  u_backend.resolve_max = 24;
  u_backend.head_resolve_percent = 100;
  start_program(1'b0);
  meet_checks = 1'b1;
  while (u_backend.retire_next < 8000 && error_count == 0) begin
    run_until(u_backend.retire_next + 1000, 20000);
    $display("%s: cycle %0d, %0d retired, %0d commits in the cycle of their mispredict", test_name,
             cycle, u_backend.retire_next, u_backend.head_resolves);
  end
  if (error_count != 0) $display("%s: stopped at the first error in cycle %0d", test_name, cycle);
  drain();
  total = 0;
  foreach (meet_commit_repair[t]) total += meet_commit_repair[t];
  $display("%s: %0d head branches resolved in their retirement cycle", test_name,
           u_backend.head_resolves);
  $display(
      "%s: commit and mispredict of one block in one cycle: %0d conditional, %0d jump, %0d call, %0d return, %0d indirect",
      test_name, meet_commit_repair[int'(BrCond)], meet_commit_repair[int'(BrJump)],
      meet_commit_repair[int'(BrCall)], meet_commit_repair[int'(BrRet)],
      meet_commit_repair[int'(BrInd)] + meet_commit_repair[int'(BrICall)]);
  meet_require("commits of a block in the cycle of its mispredict", total, 100);
  meet_require("of them at a conditional branch", meet_commit_repair[int'(BrCond)], 20);
  meet_require("of them at another branch", total - meet_commit_repair[int'(BrCond)], 5);
endtask

// Mispredicts, corrections and redirects in cycles in which the fetch port transfers a block
// behind the one they name. The I-cache takes a block in every cycle and the back end
// resolves fast, and fences clear the BTB so that corrections keep coming.
task automatic test_meet_repair_transfer();
  build_random(48, 25000);
  u_icache.stall_percent = 0;
  u_icache.latency = 1;
  u_backend.resolve_min = 1;
  u_backend.resolve_max = 6;
  u_backend.execute_max = 1;
  u_backend.trap_per_mille = 4;
  u_backend.flush_percent = 30;
  u_decoder.stale_percent = 50;
  start_program(1'b0);
  meet_checks = 1'b1;
  case_checks = 1'b1;
  meet_own_transfer_percent = 5;
  run_until(15000, 200000);
  meet_own_transfer_percent = 0;
  drain();
  foreach (meet_transfer[k])
    $display(
        "%s: %s in the cycle of a transfer: %0d", test_name, MeetKindNames[k], meet_transfer[k]
    );
  $display("%s: %0d of them named the transferred entry itself", test_name, meet_transfer_same);
  $display("%s: %0d removed entries sent, %0d offers in the cycle after a redirect", test_name,
           case_resent, meet_after_redirect);
  meet_require("mispredicting resolves in the cycle of a transfer", meet_transfer[0], 100);
  meet_require("corrections in the cycle of a transfer", meet_transfer[1], 20);
  meet_require("redirects in the cycle of a transfer", meet_transfer[2], 5);
  $display(
      "%s: %0d resolves sent in their own block's transfer cycle, the model counted %0d and recorded %0d mispredict flags",
      test_name, meet_own_transfer, dut.u_model_check.model.stat_transfer_requests,
      dut.u_model_check.model.stat_transfer_flags);
  meet_require("resolves in their own block's transfer cycle", meet_own_transfer, 50);
  // Every such resolve names a record, so the model must have marked it
  if (dut.u_model_check.model.stat_transfer_flags < meet_own_transfer)
    tb_error($sformatf(
             "%s: the model recorded %0d mispredict flags in transfer cycles, %0d were sent",
             test_name,
             dut.u_model_check.model.stat_transfer_flags,
             meet_own_transfer
             ));
endtask

// CTRL.UBTB_EN, TAGE_EN and RAS_EN cleared and set again while lookups run and blocks wait in
// the FTQ, one bit per phase so that a mismatch names its bit
task automatic test_meet_enables();
  int bits[3] = '{0, 1, 3};
  int errors_before;
  int unsigned model_before;
  build_random(48, 40000);
  fast_models();
  u_icache.stall_percent = 10;
  start_program(1'b0);
  meet_checks = 1'b1;
  run_until(2000, 100000);
  foreach (bits[b]) begin
    errors_before = error_count;
    model_before  = dut.u_model_check.model.error_total;
    $display("%s: %s phase from cycle %0d", test_name, EnableNames[b], cycle);
    for (int round = 0; round < 50; round++) begin
      repeat ($urandom_range(30)) @(posedge clk_i);
      apb_write(RegCtrl, ctrl_with_pf(32'h0000_001f & ~(32'd1 << bits[b])));
      repeat ($urandom_range(200, 10)) @(posedge clk_i);
      apb_write(RegCtrl, ctrl_with_pf(32'h0000_001f));
    end
    run_until(u_backend.retire_next + 500, 100000);
    $display(
        "%s: %s phase ends in cycle %0d with %0d testbench errors and %0d model mismatches, %0d retired",
        test_name, EnableNames[b], cycle, error_count - errors_before,
        dut.u_model_check.model.error_total - model_before, u_backend.retire_next);
  end
  drain();
  for (int b = 0; b < 3; b++) begin
    $display(
        "%s: %s cleared %0d and set %0d times with blocks in flight (%0d and %0d with a lookup), %0d and %0d without",
        test_name, EnableNames[b], meet_enable_flight[b][0], meet_enable_flight[b][1],
        meet_enable_lookup[b][0], meet_enable_lookup[b][1], meet_enable_idle[b][0],
        meet_enable_idle[b][1]);
    meet_require($sformatf("%s changes with blocks in flight and a lookup", EnableNames[b]),
                 meet_enable_lookup[b].sum(), 3);
    meet_require($sformatf("%s clears with blocks in flight", EnableNames[b]),
                 meet_enable_flight[b][0], 15);
    meet_require($sformatf("%s sets with blocks in flight", EnableNames[b]),
                 meet_enable_flight[b][1], 15);
  end
endtask

// TRAIN.STARVE rewritten while training is busy, including its extremes
task automatic test_meet_starve();
  logic [31:0] values[6] = '{32'd1, 32'd0, 32'd255, 32'd2, 32'd16, 32'd5};
  build_random(48, 40000);
  fast_models();
  u_icache.stall_percent = 0;
  start_program(1'b0);
  meet_checks = 1'b1;
  run_until(2000, 100000);
  for (int round = 0; round < 60; round++) begin
    foreach (values[v]) begin
      repeat ($urandom_range(60, 5)) @(posedge clk_i);
      apb_write(RegTrain, values[v]);
    end
    if (round % 20 == 19)
      $display(
          "%s: round %0d done in cycle %0d, %0d retired",
          test_name,
          round,
          cycle,
          u_backend.retire_next
      );
  end
  apb_write(RegTrain, 32'd16);
  run_until(u_backend.retire_next + 1000, 100000);
  drain();
  $display("%s: TRAIN.STARVE written %0d times with training busy, %0d with training idle",
           test_name, meet_starve_busy, meet_starve_idle);
  foreach (meet_starve_values[v])
    $display("%s: value %0d written %0d times", test_name, v, meet_starve_values[v]);
  $display("%s: %0d training steals, %0d lookup repeats, %0d training drops", test_name,
           u_monitor.events_of("train_starve"), u_monitor.events_of("lookup_replay"),
           u_monitor.events_of("train_drop"));
  meet_require("TRAIN.STARVE writes with training busy", meet_starve_busy, 200);
  meet_require("training steals", u_monitor.events_of("train_starve"), 1);
endtask

// CTRL.MPP_EN cleared while the wrong-path buffer holds a live episode, and set again
task automatic test_meet_mpp_clear();
  longint merges;
  build_hammocks('{3, 2, 5, 1, 4, 2}, '{0, 3, 0, 2, 0, 1}, '{"", "", "", "", "", ""}, 40000);
  start_program(1'b0);
  mp_favour_merge();
  meet_checks = 1'b1;
  run_until(4000, 100000);
  merges = 0;
  for (int round = 0; round < 60; round++) begin
    longint merges_before;
    wait_episode(4000);
    apb_write(RegCtrl, ctrl_with_pf(32'h0000_000f));
    merges_before = u_monitor.events_of("merge_found");
    repeat ($urandom_range(150, 20)) @(posedge clk_i);
    merges += u_monitor.events_of("merge_found") - merges_before;
    apb_write(RegCtrl, ctrl_with_pf(32'h0000_001f));
    repeat ($urandom_range(300, 50)) @(posedge clk_i);
  end
  run_until(u_backend.retire_next + 1000, 100000);
  drain();
  mp_figures();
  $display("%s: MPP_EN cleared %0d times with an episode live, %0d without", test_name,
           meet_mpp_live, meet_mpp_idle);
  $display("%s: %0d merges found while MPP_EN was clear", test_name, merges);
  meet_require("MPP_EN clears with an episode live", meet_mpp_live, 30);
endtask

// A flush requested in the clear cycle of another. The first request clears at once with
// training idle, and the second, a redirect with FlushSfence or a CTRL.FLUSH write, is swept
// over the cycles around that clear.
task automatic test_meet_flush_clear();
  build_loops(60000);
  fast_models();
  start_program(1'b0);
  meet_checks = 1'b1;
  run_until(3000, 100000);
  for (int pass = 0; pass < 6; pass++) begin
    for (int delay = 0; delay < 10; delay++) begin
      // CTRL.FLUSH, then a redirect with a flush. The restart of the redirect that emptied
      // the FTQ comes first, because the monitor times a restart that a later flush holds
      // back as late.
      wait_training_idle();
      repeat (10) @(posedge clk_i);
      fork
        apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
        begin
          repeat (delay) @(posedge clk_i);
          u_backend.redirect_wanted = 1'b1;
          u_backend.redirect_wanted_flush = FlushSfence;
        end
      join
      repeat (60) @(posedge clk_i);
      u_backend.retire_enable = 1'b1;
      u_backend.last_retire_cycle = cycle;
      run_until(u_backend.retire_next + 150, 100000);

      // A redirect with a flush, then CTRL.FLUSH
      wait_training_idle();
      repeat (60) @(posedge clk_i);
      u_backend.redirect_wanted = 1'b1;
      u_backend.redirect_wanted_flush = FlushFencei;
      repeat (delay) @(posedge clk_i);
      apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
      repeat (60) @(posedge clk_i);
      u_backend.retire_enable = 1'b1;
      u_backend.last_retire_cycle = cycle;
      run_until(u_backend.retire_next + 150, 100000);
    end
    $display("%s: pass %0d done in cycle %0d, %0d and %0d requests in a clear cycle", test_name,
             pass, cycle, meet_clear_requests[0], meet_clear_requests[1]);
  end
  drain();
  $display(
      "%s: %0d clears, %0d flush writes, requests in a clear cycle: %0d CTRL.FLUSH, %0d redirects",
      test_name, meet_clears, meet_flush_written, meet_clear_requests[0], meet_clear_requests[1]);
  $display("%s: %0d second clears, up to %0d cycles after the request, %0d missing", test_name,
           meet_second_clears, meet_second_worst, meet_second_missing);
  $display("%s: %0d restarts came after a second flush clear", test_name, u_monitor.second_clears);
  meet_require("CTRL.FLUSH writes in a clear cycle", meet_clear_requests[0], 3);
  meet_require("redirects with a flush in a clear cycle", meet_clear_requests[1], 3);
  meet_require("second clears", meet_second_clears,
               meet_clear_requests[0] + meet_clear_requests[1]);
endtask

// CTRL.FLUSH written while the wrong-path buffer holds a live episode
task automatic test_meet_flush_episode();
  int unsigned live;
  build_hammocks('{3, 2, 5, 1, 4, 2}, '{0, 3, 0, 2, 0, 1}, '{"", "", "", "", "", ""}, 40000);
  start_program(1'b0);
  mp_favour_merge();
  meet_checks = 1'b1;
  run_until(4000, 100000);
  live = dut.u_model_check.model.mpp.stat_flush_live;
  for (int round = 0; round < 40; round++) begin
    wait_episode(4000);
    apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
    repeat ($urandom_range(400, 100)) @(posedge clk_i);
  end
  run_until(u_backend.retire_next + 1000, 100000);
  drain();
  mp_figures();
  $display("%s: %0d CTRL.FLUSH writes, %0d clears", test_name, meet_flush_written, meet_clears);
  meet_require("context flushes that cleared a live episode",
               dut.u_model_check.model.mpp.stat_flush_live - live, 15);
endtask

// Every writable register written in each cycle of a dispatch walk, with the waiting-entry
// checks on. CTRL keeps VPC_EN set and moves the other enables and UPDATE_MAX.
task automatic test_meet_vpc_write();
  logic [31:0] controls[6] = '{32'h1e, 32'h1d, 32'h17, 32'h0f, 32'h3f, 32'h1f};
  logic [31:0] latencies[2] = '{32'h0002_0140, 32'h0003_0280};
  int order[$];
  int missing;
  order = '{1, 1, 2, 2};
  fast_models();
  case_program(1'b0, order);
  start_program(1'b0);
  void'(vpc_checked());
  case_checks = 1'b1;
  meet_checks = 1'b1;
  run_until(8000, 100000);
  for (int pass = 0; pass < 3; pass++) begin
    for (int delay = 0; delay < 8; delay++) begin
      wait_walk(delay);
      apb_write(RegCtrl, ctrl_with_pf(controls[(pass*8+delay)%6]));
      wait_walk(delay);
      apb_write(RegLatency, latencies[delay%2]);
      wait_walk(delay);
      apb_write(RegHint, 32'(delay % 8));
      wait_walk(delay);
      apb_write(RegTrain, (delay % 2 == 0) ? 32'd1 : 32'd16);
      run_until(u_backend.retire_next + 200, 100000);
    end
    $display("%s: pass %0d done in cycle %0d", test_name, pass, cycle);
  end
  apb_write(RegCtrl, ctrl_with_pf(32'h0000_001f));
  run_until(u_backend.retire_next + 1000, 100000);
  drain();
  vpc_figures();
  report_wait_cases(CaseRepair, CaseRepair, 1, 0, 1, 0);
  missing = 0;
  for (int r = 0; r < WrittenRegs; r++) begin
    string line;
    line = "";
    for (int at = 1; at <= WalkCycles; at++)
    line = {line, $sformatf(" %4d", meet_walk_writes[r][at])};
    $display("%s: %s writes by walk cycle 1 to %0d:%s", test_name, WrittenNames[r], WalkCycles,
             line);
    for (int at = 1; at <= 5; at++)
    if (meet_walk_writes[r][at] == 0) begin
      missing++;
      tb_error($sformatf("%s: no %s write in walk cycle %0d", test_name, WrittenNames[r], at));
    end
  end
  $display("%s: %0d register and walk cycle pairs not reached", test_name, missing);
endtask

// A redirect held through the initialization walk, then a redirect into another context before
// anything retires, swept over the cycles around the walk's end. A redirect up to cycle 127 is
// held in place of the first, and one from cycle 128 on restarts after the held one.
task automatic test_meet_walk_end();
  localparam longint FirstCycle = 126;
  localparam longint LastCycle = 131;
  localparam int Passes = 2;
  int failed_rounds;
  failed_rounds = 0;
  build_loops(40000);
  start_program(1'b0);
  meet_checks = 1'b1;
  run_until(2000, 100000);
  for (int pass = 0; pass < Passes; pass++) begin
    for (longint at = FirstCycle; at <= LastCycle; at++) begin
      addr_t       redirect_pc;
      asid_t       held_asid;
      priv_t       held_priv;
      asid_t       new_asid;
      priv_t       new_priv;
      restart_t    seen          [$];
      longint      seen_at       [$];
      restart_t    want          [$];
      string       line;
      int          errors_before;
      int unsigned model_before;
      longint      pulses;
      longint      want_pulses;

      // Reset with a redirect in the first cycle, away from the reset vector
      errors_before = error_count;
      model_before  = dut.u_model_check.model.error_total;
      redirect_pc   = next_record_pc();
      apply_reset($urandom_range(4, 1), 1'b1, redirect_pc, region(200));
      held_asid = u_backend.asid;
      held_priv = u_backend.priv;
      new_asid  = held_asid ^ 16'h5a5a ^ asid_t'(at);
      new_priv  = (held_priv == 2'd3) ? 2'd1 : 2'd3;

      // Redirect in cycle at and record every restart up to the first fetch target
      while (cycle - reset_release < at + 8) begin
        @(negedge clk_i);
        if (cycle - reset_release == at - 1) begin
          u_backend.asid = new_asid;
          u_backend.priv = new_priv;
          u_backend.redirect_new_context = 1'b0;
          u_backend.redirect_request = 1'b1;
        end
        if (dut.restart.valid) begin
          seen.push_back(dut.restart);
          seen_at.push_back(cycle - reset_release);
        end
      end
      pulses = u_monitor.events_of("be_redirect");
      if (reset_redirects != 2 || reset_last_redirect != at)
        tb_error($sformatf(
                 "meet_walk_end: %0d redirects after reset, the last in cycle %0d, not 2 and %0d",
                 reset_redirects,
                 reset_last_redirect,
                 at
                 ));

      // Build the restarts that the guides give, each with the reset history and return stack
      if (at >= InitWalkCycles) begin
        want.push_back('{valid: 1'b1, pc: pc_of(redirect_pc), asid: held_asid, priv: held_priv,
                       default: '0});
      end
      want.push_back('{valid: 1'b1, pc: pc_of(redirect_pc), asid: new_asid, priv: new_priv,
                     default: '0});
      want_pulses = want.size();

      // Compare them in order
      line = "";
      foreach (seen[k])
      line = {
        line, $sformatf(" %0d (ASID %h, privilege %0d)", seen_at[k], seen[k].asid, seen[k].priv)
      };
      $display("meet_walk_end: pass %0d, redirect in cycle %0d, restarts in cycles%s", pass, at,
               (line == "") ? " none" : line);
      if (seen.size() != want.size())
        tb_error($sformatf(
                 "meet_walk_end: redirect in cycle %0d: %0d restarts, expected %0d",
                 at,
                 seen.size(),
                 want.size()
                 ));
      foreach (seen[k]) begin
        if (k >= want.size()) break;
        if (seen[k] != want[k])
          tb_error($sformatf(
                   "meet_walk_end: redirect in cycle %0d: restart %0d in cycle %0d is %h, expected %h",
                   at,
                   k,
                   seen_at[k],
                   seen[k],
                   want[k]
                   ));
      end
      if (pulses != want_pulses)
        tb_error($sformatf(
                 "meet_walk_end: redirect in cycle %0d: %0d be_redirect pulses, expected %0d",
                 at,
                 pulses,
                 want_pulses
                 ));

      // Run on in the new context, so that every check of the round closes
      run_until(u_backend.retire_next + 300, 50000);
      if (error_count != errors_before || dut.u_model_check.model.error_total != model_before)
        failed_rounds++;
    end
  end
  drain();
  $display("%s: %0d of %0d rounds with testbench errors or model mismatches", test_name,
           failed_rounds, Passes * (LastCycle - FirstCycle + 1));
endtask
