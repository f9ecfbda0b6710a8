// Storm test of the top-level testbench

// ---------------------------------------------------------------------------
// Meetings counted by the storm
// ---------------------------------------------------------------------------

localparam int StormWalkCycles = 6;
localparam int StormStall = 20;
localparam int StormWalkEvents = 8;
localparam string StormWalkEventNames[StormWalkEvents] = '{
    "redirect",
    "redirect with flush",
    "flush clear",
    "mispredicting resolve",
    "correction",
    "hold",
    "enable change",
    "FTQ full"
};
localparam int StormFill = 3;
localparam string StormFillNames[StormFill] = '{"empty", "one from full", "full"};
localparam int StormFillEvents = 4;
localparam string StormFillEventNames[StormFillEvents] = '{
    "walk cycle",
    "repair request",
    "walk decision",
    "finalise write"
};
localparam int StormPairs = 16;
localparam string StormPairNames[StormPairs] = '{
    "redirect and mispredicting resolve",
    "redirect and correction",
    "two mispredicting resolves",
    "mispredicting resolve and correction",
    "mispredict and commit of its own block",
    "mispredict and retirement of an older block",
    "resolve in its own transfer cycle",
    "episode during a walk",
    "enable change during an episode",
    "MPP_EN clear during an episode",
    "enable change with training busy",
    "flush clear with an episode live",
    "finalise override and a repair request",
    "redirect while an entry waits",
    "start beat in a flush clear cycle",
    "usefulness write in an aging cycle"
};
localparam int StormResetKinds = 5;
localparam string StormResetNames[StormResetKinds] = '{
    "walk",
    "episode",
    "flush pending",
    "FTQ full",
    "training busy"
};

logic storm_checks = 1'b0;
logic storm_on = 1'b0;
logic storm_writing = 1'b0;
logic storm_filling = 1'b0;
logic storm_writer_on = 1'b1;
logic storm_redirector_on = 1'b1;
logic storm_pauser_on = 1'b1;
int storm_walk_cycle = 0;
logic storm_active_last = 1'b0;
logic storm_decided_last = 1'b0;
cfg_t storm_cfg_last = '0;
logic storm_cfg_known = 1'b0;
logic storm_flush_pending = 1'b0;
longint storm_occupancy_worst = 0;
longint storm_ready_most = 0;
longint storm_full_least = FtqDepth;
longint storm_top_cycles[3][2] = '{default: 0};
longint storm_fins = 0;
longint storm_fin_overrides = 0;
longint storm_clears = 0;
longint storm_verbose_from = -1;
longint storm_verbose_to = -1;
longint storm_writes = 0;
longint storm_redirects = 0;
longint storm_pauses = 0;

longint storm_walk_hits[StormWalkEvents][StormWalkCycles+1] = '{default: 0};
longint storm_fill_hits[StormFillEvents][StormFill] = '{default: 0};
longint storm_pair_hits[StormPairs] = '{default: 0};
longint storm_reset_hits[StormResetKinds] = '{default: 0};
longint storm_reset_aimed[StormResetKinds] = '{default: 0};
longint storm_reset_aimed_met[StormResetKinds] = '{default: 0};
longint storm_state_cycles[StormResetKinds] = '{default: 0};
longint storm_cycles = 0;
logic storm_racing = 1'b0;
longint storm_raced_writes = 0;

// Blocks between the model's FTQ write pointer and the block training takes next
function automatic longint storm_occupancy();
  return longint'(dut.u_model_check.model.enq_ptr - dut.u_model_check.model.train_ptr);
endfunction

// While the FTQ refuses blocks for want of an entry, the model counts 127 or 128 blocks from
// its write pointer to training. ftq_enq_ready alone is also clear from a repair request to
// its restart.
function automatic int storm_fill();
  longint occupancy;
  occupancy = storm_occupancy();
  if (occupancy >= FtqDepth - 1 && !dut.ftq_enq_ready) return 2;
  if (occupancy >= FtqDepth - 2 && dut.ftq_enq_ready) return 1;
  if (occupancy == 0) return 0;
  return -1;
endfunction

function automatic logic storm_enables_differ(input cfg_t a, input cfg_t b);
  return a.ubtb_en != b.ubtb_en || a.tage_en != b.tage_en || a.vpc_en != b.vpc_en ||
      a.ras_en != b.ras_en || a.mpp_en != b.mpp_en;
endfunction

// State that a reset is aimed at, by kind
function automatic logic storm_state(input int kind);
  case (kind)
    0: return dut.vpc_active;
    1: return dut.u_model_check.model.mpp.ep_live;
    2: return storm_flush_pending;
    3: return storm_fill() == 2;
    default: return !dut.train_idle;
  endcase
endfunction

// Called once per cycle with the sampled signals of the cycle before the edge
function automatic void storm_step();
  logic mispredict[ResolveWidth];
  logic any_mispredict;
  logic redirect;
  logic flush_redirect;
  logic correction;
  logic changed;
  logic episode;
  logic repair;
  logic events_now[StormWalkEvents];
  int fill;
  if (!storm_checks) return;

  // Print the models' traffic in a window of cycles
  if (cycle == storm_verbose_from || cycle == storm_verbose_to) begin
    u_monitor.verbose = cycle == storm_verbose_from;
    u_icache.verbose  = u_monitor.verbose;
    u_backend.verbose = u_monitor.verbose;
  end

  if (u_monitor.verbose && storm_cfg_known && dut.cfg != storm_cfg_last)
    $display(
        "storm: cycle %0d: CTRL enables %05b, was %05b",
        cycle - 1,
        {
          dut.cfg.mpp_en, dut.cfg.ras_en, dut.cfg.vpc_en, dut.cfg.tage_en, dut.cfg.ubtb_en
        },
        {
          storm_cfg_last.mpp_en,
          storm_cfg_last.ras_en,
          storm_cfg_last.vpc_en,
          storm_cfg_last.tage_en,
          storm_cfg_last.ubtb_en
        }
    );

  foreach (mispredict[l]) mispredict[l] = resolve[l].valid && resolve[l].mispredict;
  any_mispredict = mispredict[0] || mispredict[1];
  redirect = be_redirect.valid;
  flush_redirect = redirect && be_redirect.flush != FlushNone;
  correction = predecode.valid;
  changed = storm_cfg_known && storm_enables_differ(dut.cfg, storm_cfg_last);
  episode = dut.u_model_check.model.mpp.ep_live;
  repair = redirect || correction || any_mispredict;
  fill = storm_fill();
  if (storm_occupancy() > storm_occupancy_worst) storm_occupancy_worst = storm_occupancy();
  if (dut.ftq_enq_ready && storm_occupancy() > storm_ready_most)
    storm_ready_most = storm_occupancy();
  if (!dut.ftq_enq_ready && storm_occupancy() < storm_full_least)
    storm_full_least = storm_occupancy();
  if (storm_occupancy() >= FtqDepth - 2 && storm_occupancy() <= FtqDepth)
    storm_top_cycles[storm_occupancy()-(FtqDepth-2)][dut.ftq_enq_ready]++;
  if (dut.ftq_fin.valid === 1'b1) storm_fins++;
  if (dut.ftq_fin.valid === 1'b1 && dut.ftq_fin.redirect === 1'b1) storm_fin_overrides++;
  if (dut.context_flush) storm_clears++;

  // Count the cycles of the storm that hold each state a reset is aimed at
  if (storm_on) begin
    storm_cycles++;
    for (int k = 0; k < StormResetKinds; k++) if (storm_state(k)) storm_state_cycles[k]++;
  end

  // Follow the walk, its first cycle counted as 1
  if (!dut.vpc_active) storm_walk_cycle = 0;
  else if (storm_active_last && !storm_decided_last) storm_walk_cycle++;
  else storm_walk_cycle = 1;
  storm_active_last = dut.vpc_active;
  storm_decided_last = dut.vpc_result.valid;

  // Place the events of the cycle in the walk
  events_now = '{
      redirect && !flush_redirect,
      flush_redirect,
      dut.context_flush,
      any_mispredict,
      correction,
      dut.pred_hold,
      changed,
      !dut.ftq_enq_ready
  };
  if (storm_walk_cycle != 0) begin
    foreach (events_now[e])
    if (events_now[e])
      storm_walk_hits[e][(storm_walk_cycle>StormWalkCycles)?StormWalkCycles : storm_walk_cycle]++;
  end

  // Fullness of the FTQ against walks, repairs and finalise writes
  if (fill >= 0) begin
    if (storm_walk_cycle != 0) storm_fill_hits[0][fill]++;
    if (repair) storm_fill_hits[1][fill]++;
    if (dut.vpc_result.valid) storm_fill_hits[2][fill]++;
    if (dut.ftq_fin.valid === 1'b1) storm_fill_hits[3][fill]++;
  end

  // Requests that meet in one cycle
  if (redirect && any_mispredict) storm_pair_hits[0]++;
  if (redirect && correction) storm_pair_hits[1]++;
  if (mispredict[0] && mispredict[1]) storm_pair_hits[2]++;
  if (any_mispredict && correction) storm_pair_hits[3]++;
  for (int l = 0; l < ResolveWidth; l++) begin
    if (!mispredict[l]) continue;
    for (int r = 0; r < RetireWidth; r++) begin
      if (!retire[r].valid || !retire[r].last) continue;
      if (retire[r].ftq_idx == resolve[l].ftq_idx) storm_pair_hits[4]++;
      else storm_pair_hits[5]++;
    end
  end
  if (fetch_valid && fetch_ready && resolve[1] != backend_resolve[1]) storm_pair_hits[6]++;
  if (episode && storm_walk_cycle != 0) storm_pair_hits[7]++;
  if (episode && changed) storm_pair_hits[8]++;
  if (episode && storm_cfg_known && storm_cfg_last.mpp_en && !dut.cfg.mpp_en) storm_pair_hits[9]++;
  if (changed && !dut.train_idle) storm_pair_hits[10]++;
  if (episode && dut.context_flush) storm_pair_hits[11]++;
  if (dut.ftq_fin.valid === 1'b1 && dut.ftq_fin.redirect === 1'b1 && repair) storm_pair_hits[12]++;
  if (redirect && dut.u_model_check.ftq_enq_wait === 1'b1) storm_pair_hits[13]++;
  if (mp_stream.valid && mp_stream.start && dut.context_flush) storm_pair_hits[14]++;
  if (dut.tage_age) begin
    for (int t = 0; t < NumTagged; t++) if (dut.tag_useful_wr[t].valid) storm_pair_hits[15]++;
  end

  // Flush requests that have not cleared yet
  if (flush_redirect) storm_flush_pending = 1'b1;
  if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
      apb_req.paddr == RegCtrl && apb_req.pwdata[8])
    storm_flush_pending = 1'b1;
  if (dut.context_flush) storm_flush_pending = 1'b0;

  storm_cfg_last  = dut.cfg;
  storm_cfg_known = 1'b1;
endfunction

// ---------------------------------------------------------------------------
// Stimulus threads
// ---------------------------------------------------------------------------

// Wait for a walk to start, up to a limit
task automatic storm_wait_walk(input int limit);
  int waited;
  waited = 0;
  @(posedge clk_i);
  while (!(dut.vpc_active && storm_walk_cycle <= 1) && waited < limit && storm_on) begin
    @(posedge clk_i);
    waited++;
  end
endtask

function automatic logic [31:0] storm_ctrl_value();
  logic [31:0] value;
  value = '0;
  for (int b = 0; b < 5; b++) value[b] = $urandom_range(99) < 85;
  value[5] = $urandom_range(1);
  value[8] = $urandom_range(99) < 1;
  return value;
endfunction

// Register writes, half of them placed a few cycles after a walk starts
task automatic storm_writer();
  int pick;
  int gap;
  logic [31:0] starve[6] = '{32'd0, 32'd1, 32'd2, 32'd5, 32'd16, 32'd255};
  while (storm_on) begin
    if ($urandom_range(1)) begin
      storm_wait_walk(300);
      repeat ($urandom_range(5)) @(posedge clk_i);
    end else begin
      gap = $urandom_range(40, 2);
      for (int i = 0; i < gap && storm_on; i++) @(posedge clk_i);
    end
    if (!storm_on) break;
    storm_writing = 1'b1;
    pick = $urandom_range(9);
    if (pick < 6) apb_write(RegCtrl, ctrl_with_pf(storm_ctrl_value()));
    else if (pick == 6) apb_write(RegLatency, {12'd0, 4'($urandom), 4'd0, 12'($urandom)});
    else if (pick == 7) apb_write(RegHint, 32'($urandom_range(7)));
    else apb_write(RegTrain, starve[$urandom_range(5)]);
    storm_writing = 1'b0;
    storm_writes++;
  end
endtask

// Back-end redirects placed in the walk, some of them with a flush kind
task automatic storm_redirector();
  int kind;
  while (storm_on) begin
    storm_wait_walk(300);
    if (!storm_on) break;
    if ($urandom_range(7) != 0 || storm_filling) continue;
    repeat ($urandom_range(6)) @(posedge clk_i);
    kind = $urandom_range(39);
    u_backend.redirect_wanted = 1'b1;
    u_backend.redirect_wanted_flush = (kind < 39) ?
        FlushNone : ($urandom_range(1) == 0) ? FlushSfence : FlushFencei;
    storm_redirects++;
  end
endtask

// Retirement paused now and then with resolves held to the oldest branch, so the FTQ fills,
// then let through one instruction per cycle, so it stays near full while walks and repairs
// go on
task automatic storm_pauser();
  int gap;
  while (storm_on) begin
    gap = $urandom_range(1500, 200);
    for (int i = 0; i < gap && storm_on; i++) @(posedge clk_i);
    if (!storm_on) break;
    storm_pauses++;
    storm_filling = 1'b1;
    u_backend.retire_enable = 1'b0;
    u_backend.resolve_window = 1;
    u_icache.stall_percent = 100;
    gap = $urandom_range(400, 30);
    for (int i = 0; i < gap && storm_on && storm_fill() != 2; i++) @(posedge clk_i);
    gap = $urandom_range(20);
    for (int i = 0; i < gap && storm_on; i++) @(posedge clk_i);
    u_backend.resolve_window = 0;
    u_icache.stall_percent = StormStall;
    storm_filling = 1'b0;
    gap = $urandom_range(20);
    for (int i = 0; i < gap && storm_on; i++) @(posedge clk_i);
    u_backend.retire_width = 1;
    u_backend.retire_enable = 1'b1;
    u_backend.last_retire_cycle = cycle;
    gap = $urandom_range(300, 50);
    for (int i = 0; i < gap && storm_on; i++) @(posedge clk_i);
    u_backend.retire_width = RetireWidth;
  end
  u_backend.resolve_window = 0;
  u_backend.retire_width = RetireWidth;
  u_icache.stall_percent = StormStall;
  storm_filling = 1'b0;
endtask

task automatic storm_run(input int records);
  storm_on = 1'b1;
  fork
    if (storm_writer_on) storm_writer();
    if (storm_redirector_on) storm_redirector();
    if (storm_pauser_on) storm_pauser();
    begin
      run_until(records, 600000);
      storm_on = 1'b0;
    end
  join
  u_backend.retire_enable = 1'b1;
  u_backend.last_retire_cycle = cycle;
  u_backend.redirect_wanted = 1'b0;
endtask

// Reset once the drawn condition holds, then restart every model
task automatic storm_reset(input int round);
  int   kind;
  int   waited;
  int   held;
  int   delay;
  logic met;
  kind = round % StormResetKinds;

  // Set what the aimed state needs, which the last register write may have cleared
  case (kind)
    0, 1: apb_write(RegCtrl, ctrl_with_pf(32'h0000_001f));
    2: apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
    3: u_backend.retire_enable = 1'b0;
    default: ;
  endcase

  // Wait until the state has held for one to three cycles, reading each cycle's state after
  // its rising edge, so that a reset in the last of them meets it. A flush with training idle
  // clears two cycles after its request, so reset at once.
  delay  = (kind == 2) ? 0 : $urandom_range(2);
  waited = 0;
  held   = 0;
  do begin
    @(posedge clk_i);
    #1;
    waited++;
    met  = storm_state(kind);
    held = met ? held + 1 : 0;
  end while (held <= delay && waited < 5000);

  // Race a HINT write with the reset on every other round, its setup phase one to three
  // cycles before reset asserts, so its access phase waits in reset
  if (round % 2 == 1) race_reset_write();

  // Count what the reset meets in its cycle, read after the rising edge before it
  #1;
  for (int k = 0; k < StormResetKinds; k++) if (storm_state(k)) storm_reset_hits[k]++;
  storm_reset_aimed[kind]++;
  if (storm_state(kind)) storm_reset_aimed_met[kind]++;
  $display("storm: reset %0d in cycle %0d aimed at %s after %0d cycles, met it: %0d", round, cycle,
           StormResetNames[kind], waited, storm_state(kind));
  apply_reset($urandom_range(4, 1), round % 2 == 0, next_record_pc(), next_record_pc());
  storm_forget_state();
  if (round % 2 == 1) check_raced_write();
endtask

// Forget what the reset removed, before the checks of the next cycle run
task automatic storm_forget_state();
  u_backend.retire_enable = 1'b1;
  u_backend.last_retire_cycle = cycle;
  u_backend.redirect_wanted = 1'b0;
  storm_flush_pending = 1'b0;
  storm_walk_cycle = 0;
  storm_active_last = 1'b0;
  storm_cfg_known = 1'b0;
  meet_pending_at = -1;

  // Forget the walk and waiting-entry state of the dispatch program
  case_dead = '{default: 1'b0};
  case_wait_live = 1'b0;
  case_pending = -1;
  case_repair_at = -1;
  case_idle = 0;
  case_enq_next = '0;
  walk_open = 1'b0;
  walk_aborted = 1'b0;
  walk_waiting = 1'b0;
  walk_lookup_at = -1;
  wait_live = 1'b0;
endtask

logic [31:0] storm_raced_value;

task automatic race_reset_write();
  int values[7] = '{0, 1, 2, 3, 5, 6, 7};
  storm_raced_value = 32'(values[$urandom_range(6)]);
  storm_racing = 1'b1;
  fork
    begin
      apb_write(RegHint, storm_raced_value);
      storm_racing = 1'b0;
    end
  join_none
  repeat ($urandom_range(2)) @(posedge clk_i);
endtask

// The write completes once pready rises after reset and then holds, so HINT reads its value
task automatic check_raced_write();
  logic [31:0] value;
  int waited;
  waited = 0;
  while (storm_racing && waited < 100) begin
    @(posedge clk_i);
    waited++;
  end
  if (storm_racing) begin
    tb_error("storm: register write set up before reset never completed");
    return;
  end
  apb_read(RegHint, value);
  storm_raced_writes++;
  $display("storm: HINT written with %0d across reset, reads %0d", storm_raced_value, value);
  if (value != storm_raced_value)
    tb_error($sformatf(
             "storm: HINT written with %0d in an access phase that waited in reset reads %0d",
             storm_raced_value,
             value
             ));
endtask

// ---------------------------------------------------------------------------
// Report
// ---------------------------------------------------------------------------

// An override in a repair's request cycle needs many waiting entries, which only the
// dispatch program gives. A start beat lands in a clear cycle once or twice a run, and no run
// has sent a usefulness write with an aging pulse, so those two are printed only.
function automatic logic storm_pair_required(input int pair);
  if (pair == 12) return label.exists("dispatch");
  return pair < 14;
endfunction

function automatic string storm_pad(input string text, input int width);
  string padded;
  padded = text;
  while (padded.len() < width) padded = {padded, " "};
  return padded;
endfunction

task automatic storm_require(input string what, input longint value);
  if (value == 0) tb_error($sformatf("storm: no %s", what));
endtask

task automatic storm_report();
  int missing;
  string line;
  missing = 0;
  $display("storm: %0d register writes, %0d redirects placed in walks, %0d retirement pauses",
           storm_writes, storm_redirects, storm_pauses);
  $display(
      "storm: blocks between the FTQ write and training: at most %0d, at most %0d with ftq_enq_ready set, at least %0d with it clear",
      storm_occupancy_worst, storm_ready_most, storm_full_least);
  for (int level = 0; level < 3; level++)
    $display(
        "storm: cycles with %0d blocks: %0d with ftq_enq_ready set, %0d with it clear",
        FtqDepth - 2 + level,
        storm_top_cycles[level][1],
        storm_top_cycles[level][0]
    );
  $display("storm: %0d restarts held by a flush requested after their repair",
           u_monitor.held_restarts);
  $display("storm: %0d finalise writes, %0d of them overrides, %0d context flush clears",
           storm_fins, storm_fin_overrides, storm_clears);
  $display("storm: event during a walk        walk cycle 1 to %0d (the last counts %0d and later)",
           StormWalkCycles, StormWalkCycles);
  // A clear comes two cycles after its request at the earliest and holds s1 from the cycle
  // after it, so only a walk that waited in s2 can start in a clear cycle. Clears are few, so
  // one clear in walk cycles 1 to 3 is required, not one in each.
  if (storm_walk_hits[2][1] + storm_walk_hits[2][2] + storm_walk_hits[2][3] == 0) begin
    missing++;
    storm_require("flush clear in walk cycles 1 to 3", 0);
  end
  foreach (storm_walk_hits[e]) begin
    line = "";
    for (int at = 1; at <= StormWalkCycles; at++) begin
      line = {line, $sformatf(" %6d", storm_walk_hits[e][at])};
      if (at <= 3 && e != 2 && storm_walk_hits[e][at] == 0) begin
        missing++;
        storm_require($sformatf("%s in walk cycle %0d", StormWalkEventNames[e], at), 0);
      end
    end
    $display("storm: %s%s", storm_pad(StormWalkEventNames[e], 24), line);
  end
  $display("storm: FTQ               empty  one from full  full");
  foreach (storm_fill_hits[e]) begin
    $display("storm: %s %7d %14d %5d", storm_pad(StormFillEventNames[e], 16),
             storm_fill_hits[e][0], storm_fill_hits[e][1], storm_fill_hits[e][2]);
    for (int f = 0; f < StormFill; f++)
    if (storm_fill_hits[e][f] == 0 && (e < 2 || f != 0)) begin
      missing++;
      storm_require($sformatf("%s with the FTQ %s", StormFillEventNames[e], StormFillNames[f]), 0);
    end
  end
  foreach (storm_pair_hits[p]) begin
    $display("storm: %s: %0d%s", StormPairNames[p], storm_pair_hits[p], storm_pair_required(p
             ) ? "" : " (not required)");
    if (storm_pair_hits[p] == 0 && storm_pair_required(p)) begin
      missing++;
      storm_require(StormPairNames[p], 0);
    end
  end
  foreach (storm_reset_hits[k]) begin
    $display(
        "storm: reset with %s: %0d, %0d of %0d resets aimed at it met it, held in %.1f%% of the storm's cycles",
        StormResetNames[k], storm_reset_hits[k], storm_reset_aimed_met[k], storm_reset_aimed[k],
        100.0 * real'(storm_state_cycles[k]) / real'((storm_cycles == 0) ? 1 : storm_cycles));
    if (storm_reset_hits[k] == 0) begin
      missing++;
      storm_require($sformatf("reset with %s", StormResetNames[k]), 0);
    end
  end
  $display("storm: %0d register writes raced with a reset", storm_raced_writes);
  if (storm_raced_writes == 0) begin
    missing++;
    storm_require("register write raced with a reset", 0);
  end
  $display("storm: %0d combinations not reached", missing);
endtask

// ---------------------------------------------------------------------------
// Test
// ---------------------------------------------------------------------------

// Random code with many indirect jumps, or with the dispatch plusarg a dispatch branch to
// eight handlers at random with the waiting-entry checks on. Every back-end request kind comes
// at a high rate, with register writes and redirects placed in walks, retirement pauses and
// resets aimed at live state.
task automatic test_storm();
  int records;
  int resets;
  if (!$value$plusargs("records=%d", records)) records = 40000;
  if (!$value$plusargs("resets=%d", resets)) resets = 10;
  if (!$value$plusargs("indirect_percent=%d", indirect_percent)) indirect_percent = 25;
  storm_writer_on = !$test$plusargs("no_writer");
  storm_redirector_on = !$test$plusargs("no_redirector");
  storm_pauser_on = !$test$plusargs("no_pauser");
  void'($value$plusargs("print_from=%d", storm_verbose_from));
  void'($value$plusargs("print_to=%d", storm_verbose_to));
  if ($test$plusargs("dispatch")) begin
    build_dispatch(8, 1'b1);
    program_walk(ProgramBase, records + 10000);
    case_checks = 1'b1;
  end else begin
    build_random(48, records + 10000);
  end
  u_icache.stall_percent = StormStall;
  u_icache.latency = 1 + $urandom_range(2);
  u_backend.resolve_min = 1;
  u_backend.resolve_max = 16;
  u_backend.trap_per_mille = 6;
  u_backend.asid_change_percent = 25;
  u_backend.flush_percent = 5;
  u_backend.sparse_lanes = 1'b1;
  u_backend.redirect_resolve_percent = 50;
  u_backend.late_resolve_percent = 20;
  u_backend.head_resolve_percent = 10;
  u_backend.trap_in_stream = 1'b1;
  u_backend.break_rule_percent = 10;
  u_decoder.stale_percent = 50;
  start_program(1'b0);
  meet_checks = 1'b1;
  storm_checks = 1'b1;
  meet_own_transfer_percent = 3;
  for (int r = 0; r < resets; r++) begin
    storm_run((r + 1) * records / (resets + 1));
    $display("storm: phase %0d done in cycle %0d, %0d retired, %0d errors", r, cycle,
             u_backend.retire_next, error_count);
    storm_reset(r);
  end
  storm_run(records);
  meet_own_transfer_percent = 0;
  drain();
  storm_report();
  if (vpc_checked()) vpc_figures();
endtask
