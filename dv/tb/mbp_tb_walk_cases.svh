// Waiting-entry cases of the top-level testbench

// ---------------------------------------------------------------------------
// Waiting entries, removed entries and late finalise writes
// ---------------------------------------------------------------------------

localparam int WaitBound = 8;
localparam int IdleBound = 64;
localparam int CaseKinds = 5;
localparam int CaseRepair = 0;
localparam int CaseFlushIdle = 1;
localparam int CaseFlushBusy = 2;
localparam int CaseSfence = 3;
localparam int CaseVpcOff = 4;
localparam string CaseNames[CaseKinds] = '{
    "repair",
    "flush, training idle",
    "flush, training busy",
    "sfence redirect",
    "VPC_EN clear"
};
localparam int CaseOutcomes = 4;
localparam string OutcomeNames[CaseOutcomes] = '{"confirmed", "overridden", "dropped", "squashed"};

logic case_checks = 1'b0;
logic case_wait_live = 1'b0;
logic case_wait_orphan = 1'b0;
ftq_idx_t case_wait_idx = '0;
longint case_wait_at = -1;
longint case_idle = 0;
longint case_wait_late = 0;
longint case_hangs = 0;
logic case_dead[FtqDepth] = '{default: 1'b0};
longint case_dead_at[FtqDepth] = '{default: 0};
ftq_idx_t case_enq_next = '0;
longint case_resent = 0;
longint case_repair_at = -1;
longint case_late_fins = 0;
longint case_squash_writes = 0;
longint case_squash_decisions[2] = '{default: 0};
logic case_vpc_en = 1'b1;
int case_flush_next = -1;
int case_pending = -1;
longint case_hits[CaseKinds][WalkCycles+1] = '{default: 0};
longint case_waiting[CaseKinds][WalkCycles+1] = '{default: 0};
longint case_outcome[CaseKinds][CaseOutcomes] = '{default: 0};
longint case_wins[VpcSlots+1] = '{default: 0};
longint case_last_cycle[CaseKinds] = '{default: -1};
int case_last_at[CaseKinds] = '{default: 0};
logic case_last_waiting[CaseKinds] = '{default: 1'b0};

// Latency of every decided walk counted from its block's lookup and from its start
logic lookup_latency = 1'b0;
longint latency_lookup_of[region_t];
logic latency_open = 1'b0;
region_t latency_region = '0;
longint latency_lookup_at = -1;
longint latency_start_at = -1;
longint latency_walks[VpcSlots+1] = '{default: 0};
longint latency_worst_lookup[VpcSlots+1] = '{default: 0};
longint latency_worst_start[VpcSlots+1] = '{default: 0};
longint latency_late[VpcSlots+1] = '{default: 0};

// Bubbles behind blocks that hit in the micro-BTB, walked (1) or not (0)
logic dispatch_bubbles = 1'b0;
longint db_prev_at = -1;
region_t db_prev_region = '0;
logic db_prev_ubtb = 1'b0;
logic db_dirty = 1'b1;
longint db_walk_start = -1;
longint db_replays = 0;
longint db_samples[2] = '{default: 0};
longint db_bubbles[2] = '{default: 0};
longint db_lost[2] = '{default: 0};
longint db_wait = 0;
longint db_repeat = 0;
longint db_hold = 0;

// Repair requests as the back end and decoder send them. A resolve that names the block of
// its own transfer cycle repairs nothing.
function automatic logic case_repair_now();
  return be_redirect.valid || predecode.valid ||
           (backend_resolve[0].valid && backend_resolve[0].mispredict) ||
           (backend_resolve[1].valid && backend_resolve[1].mispredict);
endfunction

function automatic void case_mark_dead(input ftq_idx_t first, input int count, input longint now);
  for (int i = 0; i < count; i++) begin
    case_dead[first+ftq_idx_t'(i)] = 1'b1;
    case_dead_at[first+ftq_idx_t'(i)] = now;
  end
endfunction

// Walk cycle of the dispatch block, its lookup counted as 1
function automatic int case_walk_cycle(input longint now);
  if (!label.exists("dispatch")) return 0;
  if (dut.lookup.valid && dut.lookup.region == region_t'(label["dispatch"] >> 5)) return 1;
  if (walk_lookup_at < 0 || now - walk_lookup_at + 1 > WalkCycles) return 0;
  return int'(now - walk_lookup_at + 1);
endfunction

function automatic void case_note(input int kind, input int at, input logic waiting);
  case_last_cycle[kind] = cycle - 1;
  case_last_at[kind] = at;
  case_last_waiting[kind] = waiting;
  if (at < 1 || at > WalkCycles) return;
  case_hits[kind][at]++;
  if (waiting) begin
    case_waiting[kind][at]++;
    case_pending = kind;
  end
endfunction

// Called once per cycle with the sampled signals of the cycle before the edge
function automatic void walk_cases_step();
  longint now;
  logic   fin;
  logic   drop;
  logic   repair;
  logic   squash_cycle;
  int     at;
  now = cycle - 1;
  if (dispatch_bubbles) follow_dispatch_bubbles(now);
  if (lookup_latency) follow_lookup_latency(now);
  if (!case_checks) return;
  fin = dut.ftq_fin.valid === 1'b1;
  drop = dut.ftq_fin.drop === 1'b1;
  repair = case_repair_now();
  squash_cycle = case_repair_at >= 0 && now == case_repair_at + 1;
  at = case_walk_cycle(now);

  // Place the events of the cycle in the dispatch walk
  if ((backend_resolve[0].valid && backend_resolve[0].mispredict) || (backend_resolve[1].valid && backend_resolve[1].mispredict) ||
        predecode.valid)
    case_note(CaseRepair, at, walk_waiting);
  // A CTRL write takes effect in the cycle after its access phase
  if (case_flush_next >= 0) case_note(case_flush_next, at, walk_waiting);
  case_flush_next = -1;
  if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
        apb_req.paddr == RegCtrl && apb_req.pwdata[8])
    case_flush_next = dut.train_idle ? CaseFlushIdle : CaseFlushBusy;
  if (be_redirect.valid && be_redirect.flush != FlushNone) case_note(CaseSfence, at, walk_waiting);
  if (case_vpc_en && !dut.cfg.vpc_en) case_note(CaseVpcOff, at, walk_waiting);
  case_vpc_en = dut.cfg.vpc_en;
  if (dut.vpc_result.valid)
    case_wins[dut.vpc_result.meta.win?int'(dut.vpc_result.meta.win_slot) : VpcSlots]++;

  // No removed entry may be sent before it is written again
  if (fetch_valid && fetch_ready) begin
    if (case_dead[fetch.ftq_idx]) begin
      case_resent++;
      tb_error($sformatf(
               "FTQ entry %0d, removed in cycle %0d, sent in cycle %0d before it was written again",
               fetch.ftq_idx,
               case_dead_at[fetch.ftq_idx],
               now
               ));
      case_dead[fetch.ftq_idx] = 1'b0;
    end
    if (case_wait_live && fetch.ftq_idx == case_wait_idx) case_wait_live = 1'b0;
  end

  // A walk ends when the restart reaches s1, one cycle after the repair's squash
  if (fin && case_repair_at >= 0 && case_wait_at >= 0 && case_repair_at >= case_wait_at - 1 &&
        now >= case_repair_at + 2) begin
    case_late_fins++;
    tb_error($sformatf(
             "finalise write of FTQ entry %0d in cycle %0d, written in cycle %0d, after the restart of the repair requested in cycle %0d reached s1 in cycle %0d",
             case_wait_idx,
             now,
             case_wait_at,
             case_repair_at,
             case_repair_at + 2
             ));
  end

  // Outcome of a waiting entry that an event met
  if (case_pending >= 0) begin
    if (fin) case_outcome[case_pending][dut.ftq_fin.redirect?1 : 0]++;
    else if (drop) case_outcome[case_pending][2]++;
    else if (squash_cycle) case_outcome[case_pending][3]++;
    if (fin || drop || squash_cycle) case_pending = -1;
  end

  // Entries removed in this cycle
  if (dut.ftq_squash.valid === 1'b1)
    case_mark_dead(ftq_idx_t'(dut.ftq_squash.first),
                   int'(ftq_ptr_t'(dut.ftq_squash.last - dut.ftq_squash.first)), now);
  if (dut.ftq_squash.valid === 1'b1) case_enq_next = ftq_idx_t'(dut.ftq_squash.first);
  if (case_wait_live && !squash_cycle && fin && dut.ftq_fin.redirect) begin
    case_mark_dead(case_wait_idx + 1'b1, int'(ftq_idx_t'(case_enq_next - case_wait_idx - 1'b1)),
                   now);
    case_enq_next = case_wait_idx + 1'b1;
  end
  if (case_wait_live && drop) begin
    case_mark_dead(case_wait_idx, int'(ftq_idx_t'(case_enq_next - case_wait_idx)), now);
    case_enq_next = case_wait_idx;
  end
  if (fin || drop) case_wait_live = 1'b0;
  if (case_wait_live && !case_wait_orphan && squash_cycle && case_repair_at >= case_wait_at)
    case_wait_live = 1'b0;

  // Entries written in this cycle. A block that s3 writes in a repair's squash cycle lies on
  // the squashed path, so it is never sent.
  if (dut.ftq_enq.valid && dut.ftq_enq_ready) begin
    case_dead[dut.ftq_enq_idx] = squash_cycle;
    case_dead_at[dut.ftq_enq_idx] = now;
    case_enq_next = dut.ftq_enq_idx + 1'b1;
    if (case_wait_live && dut.ftq_enq_idx == case_wait_idx) case_wait_live = 1'b0;
    if (dut.ftq_enq_wait === 1'b1) begin
      case_wait_live = 1'b1;
      case_wait_orphan = squash_cycle;
      case_wait_idx = dut.ftq_enq_idx;
      case_wait_at = now;
      if (squash_cycle) case_squash_writes++;
    end
  end
  if (case_wait_live && case_wait_orphan && dut.vpc_result.valid) begin
    if (now == case_repair_at + 2) case_squash_decisions[0]++;
    else if (now > case_repair_at + 2) case_squash_decisions[1]++;
  end
  if (repair) case_repair_at = now;

  // Bound the wait, and the fetch port's idle time while an entry waits
  if (case_wait_live && !case_wait_orphan && now - case_wait_at > WaitBound) begin
    case_wait_late++;
    tb_error($sformatf(
             "FTQ entry %0d written as waiting in cycle %0d has no finalise write, drop or repair squash by cycle %0d",
             case_wait_idx,
             case_wait_at,
             now
             ));
    case_wait_orphan = 1'b1;
  end
  if (fetch_valid || dut.pred_hold || !case_wait_live) case_idle = 0;
  else case_idle++;
  if (case_idle > IdleBound) begin
    case_hangs++;
    tb_error($sformatf(
             "fetch port idle for %0d cycles up to cycle %0d at FTQ entry %0d, written as waiting in cycle %0d",
             IdleBound,
             now,
             case_wait_idx,
             case_wait_at
             ));
    case_wait_live = 1'b0;
    case_idle = 0;
  end
endfunction

// One walk runs at a time. It starts with the first pair read after its block's latest
// lookup, which a walk that waited in s2 also reads again, and ends at its decision.
function automatic void follow_lookup_latency(input longint now);
  int k;
  int bound;
  longint lookup_at;
  if (dut.vpc_lookup.valid != '0 && latency_lookup_of.exists(dut.vpc_lookup.region)) begin
    lookup_at = latency_lookup_of[dut.vpc_lookup.region];
    if (now > lookup_at && (!latency_open || latency_region != dut.vpc_lookup.region ||
                              latency_lookup_at != lookup_at)) begin
      latency_open = 1'b1;
      latency_region = dut.vpc_lookup.region;
      latency_lookup_at = lookup_at;
      latency_start_at = now;
    end
  end
  if (dut.vpc_result.valid && latency_open) begin
    // A walk without a winner has no slot, so no bound applies to it
    k = dut.vpc_result.meta.win ? int'(dut.vpc_result.meta.win_slot) : VpcSlots;
    bound = (k == VpcSlots) ? WalkCycles : (k + 2) / 2 + 2;
    latency_walks[k]++;
    if (now - latency_lookup_at + 1 > latency_worst_lookup[k])
      latency_worst_lookup[k] = now - latency_lookup_at + 1;
    if (now - latency_start_at + 1 > latency_worst_start[k])
      latency_worst_start[k] = now - latency_start_at + 1;
    if (k != VpcSlots && now - latency_lookup_at + 1 > bound) begin
      latency_late[k]++;
      if (latency_late.sum() <= 5)
        $display(
            "%s: walk at %h looked up in cycle %0d, started in %0d, decided slot %0d in %0d (cycle %0d from the lookup, bound %0d)",
            test_name,
            byte_address(
                {latency_region, 4'd0}
            ),
            latency_lookup_at,
            latency_start_at,
            k + 1,
            now,
            now - latency_lookup_at + 1,
            bound
        );
    end
    latency_open = 1'b0;
  end
  if (case_repair_now()) latency_open = 1'b0;
  if (dut.lookup.valid) latency_lookup_of[dut.lookup.region] = now;
endfunction

// Print the decision cycle per slot both ways, and fail on the count from the lookup
function automatic void report_lookup_latency();
  longint late;
  late = 0;
  $display("%s: slot  bound  walks  worst from lookup  worst from start  late from lookup",
           test_name);
  for (int k = 0; k < VpcSlots; k++) begin
    $display("%s: %4d  %5d  %5d  %17d  %16d  %16d", test_name, k + 1, (k + 2) / 2 + 2,
             latency_walks[k], latency_worst_lookup[k], latency_worst_start[k], latency_late[k]);
    late += latency_late[k];
  end
  $display("%s: none      -  %5d  %17d  %16d                 -", test_name,
           latency_walks[VpcSlots], latency_worst_lookup[VpcSlots], latency_worst_start[VpcSlots]);
  if (late != 0)
    tb_error(
        $sformatf(
        "%s: %0d walks decided past ceil(k/2)+2 counted from their block's lookup", test_name, late
        ));
endfunction

// Bubbles between the lookup of a micro-BTB hit and the next lookup. Samples with a repair,
// restart, hold or full FTQ in between are left out. Of a walked block's bubbles, the cycles
// before its walk started are the wait in s2, and the rest not taken by lookup repeats is
// the hold of the next block in s1 behind the walk.
function automatic void follow_dispatch_bubbles(input longint now);
  longint gap;
  longint wait_cycles;
  longint repeats;
  int     walked;
  if (db_prev_at >= 0 && now == db_prev_at + 1) db_prev_ubtb = events.ubtb_hit;
  if (db_prev_at >= 0 && now > db_prev_at && db_walk_start < 0 && dut.vpc_lookup.valid != '0 &&
        dut.vpc_lookup.region == db_prev_region)
    db_walk_start = now;
  if (events.lookup_replay && db_prev_at >= 0 && now - 1 >= db_prev_at) db_replays++;
  if (case_repair_now() || dut.restart.valid || !dut.ftq_enq_ready || dut.pred_hold ||
        dut.ftq_fin.drop === 1'b1 || (dut.ftq_fin.valid === 1'b1 && dut.ftq_fin.redirect === 1'b1))
    db_dirty = 1'b1;
  if (!dut.lookup.valid) return;
  if (db_prev_at >= 0 && !db_dirty && db_prev_ubtb) begin
    gap = now - db_prev_at - 1;
    walked = (db_walk_start >= 0) ? 1 : 0;
    db_samples[walked]++;
    db_bubbles[walked] += gap;
    if (gap != 0) db_lost[walked]++;
    if (walked != 0) begin
      wait_cycles = db_walk_start - db_prev_at - 1;
      if (wait_cycles > gap) wait_cycles = gap;
      repeats = (db_replays > gap - wait_cycles) ? gap - wait_cycles : db_replays;
      db_wait += wait_cycles;
      db_repeat += repeats;
      db_hold += gap - wait_cycles - repeats;
    end
  end
  db_prev_at = now;
  db_prev_region = dut.lookup.region;
  db_prev_ubtb = 1'b0;
  db_dirty = 1'b0;
  db_walk_start = -1;
  db_replays = 0;
endfunction

function automatic void report_dispatch_bubbles();
  real per_walked;
  real per_other;
  per_walked = (db_samples[1] == 0) ? 0.0 : real'(db_bubbles[1]) / real'(db_samples[1]);
  per_other  = (db_samples[0] == 0) ? 0.0 : real'(db_bubbles[0]) / real'(db_samples[0]);
  $display(
      "dispatch_bubbles: %s: %0d walked micro-BTB hits, %.3f bubbles per dispatch (target 0), %0d with a bubble",
      program_name, db_samples[1], per_walked, db_lost[1]);
  if (db_samples[1] != 0)
    $display(
        "dispatch_bubbles: %s: per dispatch %.3f held in s1 behind a walk, %.3f waiting in s2, %.3f lookup repeats",
        program_name,
        real'(db_hold) / real'(db_samples[1]),
        real'(db_wait) / real'(db_samples[1]),
        real'(db_repeat) / real'(db_samples[1])
    );
  $display("dispatch_bubbles: %s: %0d other micro-BTB hits, %.3f bubbles each", program_name,
           db_samples[0], per_other);
  if (db_samples[1] < 100)
    tb_error($sformatf("dispatch_bubbles: only %0d walked micro-BTB hits measured", db_samples[1]));
  else if (per_walked > 0.05)
    tb_error($sformatf(
             "dispatch_bubbles: %.3f bubbles per walked micro-BTB hit, target 0", per_walked));
endfunction

// ---------------------------------------------------------------------------
// Events while an entry waits for its walk
// ---------------------------------------------------------------------------

// Require each kind in walk cycles first to last, and with an entry waiting in walk cycles
// first_waiting to last_waiting
function automatic void report_wait_cases(input int first_kind, input int last_kind,
                                          input int first, input int last, input int first_waiting,
                                          input int last_waiting);
  for (int kind = first_kind; kind <= last_kind; kind++) begin
    string line;
    string waiting;
    line = "";
    waiting = "";
    for (int at = 1; at <= WalkCycles; at++) begin
      line = {line, $sformatf(" %4d", case_hits[kind][at])};
      waiting = {waiting, $sformatf(" %4d", case_waiting[kind][at])};
    end
    $display("%s: %s walk cycle 1 to %0d:%s", test_name, CaseNames[kind], WalkCycles, line);
    $display("%s: %s with an entry waiting:%s", test_name, CaseNames[kind], waiting);
    line = "";
    for (int o = 0; o < CaseOutcomes; o++)
    line = {line, $sformatf(" %0d %s", case_outcome[kind][o], OutcomeNames[o])};
    $display("%s: %s waiting entries met:%s", test_name, CaseNames[kind], line);
    for (int at = first; at <= last; at++)
    if (case_hits[kind][at] == 0)
      tb_error($sformatf("%s: no %s in walk cycle %0d", test_name, CaseNames[kind], at));
    for (int at = first_waiting; at <= last_waiting; at++)
    if (case_waiting[kind][at] == 0)
      tb_error($sformatf(
               "%s: no %s met a waiting entry in walk cycle %0d", test_name, CaseNames[kind], at));
  end
  $display("%s: winning slots (0 to 7, none):%s", test_name, slot_line(case_wins));
  $display(
      "%s: %0d waiting entries past %0d cycles, %0d hangs, %0d removed entries sent, %0d finalise writes after a restart",
      test_name, case_wait_late, WaitBound, case_hangs, case_resent, case_late_fins);
  $display(
      "%s: %0d entries written as waiting in a squash cycle, whose walks decided %0d times in the restart cycle and %0d times later",
      test_name, case_squash_writes, case_squash_decisions[0], case_squash_decisions[1]);
endfunction

function automatic string slot_line(input longint counts[VpcSlots+1]);
  string line;
  line = "";
  for (int k = 0; k <= VpcSlots; k++) line = {line, $sformatf(" %0d", counts[k])};
  return line;
endfunction

// Dispatch program whose walks decide late: every target placed once, then an order
function automatic void case_program(input logic branches, input int order[$]);
  addr_t dispatch;
  build_dispatch(8, branches);
  dispatch = label["dispatch"];
  for (int h = 0; h < 8; h++) indirect_prefix[dispatch].push_back(h);
  indirect_order[dispatch] = order;
  program_walk(ProgramBase, 400000);
endfunction

// Mispredicting resolves at random times under a slow back end, so that repairs meet every
// cycle of the dispatch walk. The walk wins at one slot throughout (+winner, 2 or 4).
task automatic test_vpc_repair_wait();
  int winner;
  int order  [$];
  if (!$value$plusargs("winner=%d", winner)) winner = 2;
  order = '{8 - winner};
  case_program(1'b1, order);
  u_backend.resolve_min = 2;
  u_backend.resolve_max = 12;
  start_program(1'b0);
  void'(vpc_checked());
  case_checks = 1'b1;
  $display("vpc_repair_wait: handler %0d every visit, a conditional in every handler", 8 - winner);
  run_until(60000, 600000);
  drain();
  vpc_figures();
  report_wait_cases(CaseRepair, CaseRepair, 1, 5, 4, (winner + 1) / 2 + 3);
  if (case_wins[winner] == 0)
    tb_error($sformatf("vpc_repair_wait: no walk won at slot %0d", winner));
  if (case_hits[CaseRepair][2] < 20)
    tb_error(
        $sformatf(
        "vpc_repair_wait: only %0d repairs with the walked block in s2", case_hits[CaseRepair][2]));
endtask

// Starts of a flush event: after a lookup of another block as wait_walk waits, in mid-cycle
// after a lookup of the dispatch block, or in mid-cycle after a walk that decided in walk
// cycle 5 or later
localparam int FlushAfterOther = 0;
localparam int FlushAfterLookup = 1;
localparam int FlushAfterDecision = 2;
localparam int FlushAimBudget = 200000;

// Wait for the start, then some cycles more. The signals are read a step after the falling
// edge, once the models' falling-edge updates have settled, so that the next rising edge
// starts a register write's setup phase or the back end's redirect.
task automatic flush_wait_start(input int start, input int delay);
  longint from;
  logic   seen;
  if (start == FlushAfterOther) begin
    wait_walk(delay);
    return;
  end
  from = cycle;
  do begin
    @(negedge clk_i);
    #1;
    if (start == FlushAfterLookup)
      seen = dut.lookup.valid && dut.lookup.region == region_t'(label["dispatch"] >> 5);
    else
      seen = dut.vpc_result.valid && walk_lookup_at >= 0 && cycle - walk_lookup_at + 1 >= 5 &&
          cycle - walk_lookup_at + 1 <= WalkCycles;
  end while (!seen && cycle - from < 2000);
  if (!seen)
    tb_error($sformatf(
             "vpc_flush_wait: no %s for 2000 cycles",
             (start == FlushAfterLookup) ? "dispatch lookup" : "late walk decision"
             ));
  repeat (delay) @(negedge clk_i);
endtask

// Send one flush kind, then let the unit relearn
task automatic flush_wait_event(input int kind, input int start, input int delay);
  if (kind == CaseFlushIdle) wait_training_idle();
  flush_wait_start(start, delay);
  if (kind == CaseSfence) begin
    u_backend.redirect_wanted = 1'b1;
    u_backend.redirect_wanted_flush = FlushSfence;
  end else begin
    apb_write(RegCtrl, 32'h0000_011f);
  end
  repeat (40) @(posedge clk_i);
  if (kind == CaseFlushIdle) begin
    u_backend.retire_enable = 1'b1;
    u_backend.last_retire_cycle = cycle;
  end
  run_until(u_backend.retire_next + 600, 100000);
endtask

// Repeat one flush kind until it meets walk cycle at, with an entry waiting if asked, within
// FlushAimBudget cycles. Started in the dispatch block's lookup cycle, a redirect meets walk
// cycle 2 and a CTRL.FLUSH write walk cycle 4, so later cycles follow from the delay. Walk
// cycles 2 and 3 of a CTRL.FLUSH write are aimed from the decision of a late walk, because
// the next dispatch block, held in s1 behind it, is then most often looked up two cycles
// after the decision. An entry waits only in a walk that decides late, and training is often
// busy in walk cycles 2 and 3 of such a walk, so a write counted as training idle with an
// entry waiting in walk cycle 4 takes the most tries.
task automatic flush_wait_aim(input int kind, input int at, input logic waiting);
  int     tries;
  longint from;
  longint noted_at;
  logic   met;
  string  target;
  target = $sformatf("%s in walk cycle %0d%s", CaseNames[kind], at,
                     waiting ? " with an entry waiting" : "");
  tries = 0;
  from = cycle;
  met = 1'b0;
  while (!met && cycle - from < FlushAimBudget) begin
    noted_at = case_last_cycle[kind];
    if (kind == CaseSfence) flush_wait_event(kind, FlushAfterLookup, at - 2);
    else if (at >= 4) flush_wait_event(kind, FlushAfterLookup, at - 4);
    else flush_wait_event(kind, FlushAfterDecision, at - 2);
    tries++;
    met = case_last_cycle[kind] != noted_at && case_last_at[kind] == at &&
        (case_last_waiting[kind] || !waiting);
    if (case_last_cycle[kind] == noted_at)
      $display("vpc_flush_wait: aim at %s: try %0d not counted as this kind", target, tries);
    else
      $display(
          "vpc_flush_wait: aim at %s: try %0d met walk cycle %0d%s",
          target,
          tries,
          case_last_at[kind],
          case_last_waiting[kind] ? " with an entry waiting" : ""
      );
  end
  $display("vpc_flush_wait: aim at %s: %s after %0d tries in %0d cycles (budget %0d)", target,
           met ? "met" : "not met", tries, cycle - from, FlushAimBudget);
  if (!met)
    tb_error($sformatf("vpc_flush_wait: %s not met within %0d cycles", target, FlushAimBudget));
endtask

// Context flushes while an entry waits: CTRL.FLUSH with training idle and busy, and a
// back-end redirect of kind FlushSfence. A sweep spreads them over the walk, then each is
// aimed at every walk cycle that the test requires.
task automatic test_vpc_flush_wait();
  int order[$];
  longint aim_start;
  order = '{1, 1, 2, 2};
  fast_models();
  case_program(1'b0, order);
  start_program(1'b0);
  void'(vpc_checked());
  case_checks = 1'b1;
  run_until(8000, 100000);
  $display("vpc_flush_wait: warm after %0d cycles", cycle);
  for (int pass = 0; pass < 6; pass++) begin
    for (int delay = 0; delay < 8; delay++) begin
      flush_wait_event(CaseFlushIdle, FlushAfterOther, delay);
      flush_wait_event(CaseFlushBusy, FlushAfterOther, delay);
      flush_wait_event(CaseSfence, FlushAfterOther, delay);
    end
    $display("vpc_flush_wait: pass %0d done in cycle %0d", pass, cycle);
  end

  aim_start = cycle;
  for (int kind = CaseFlushIdle; kind <= CaseSfence; kind++) begin
    flush_wait_aim(kind, 2, 1'b0);
    flush_wait_aim(kind, 3, 1'b0);
    flush_wait_aim(kind, 4, 1'b1);
    flush_wait_aim(kind, 5, 1'b1);
  end
  $display("vpc_flush_wait: aimed events done in %0d cycles", cycle - aim_start);
  drain();
  vpc_figures();
  report_wait_cases(CaseFlushIdle, CaseSfence, 2, 5, 4, 5);
endtask

// CTRL.VPC_EN cleared while an entry waits, then set again
task automatic test_vpc_off_wait();
  int order[$];
  order = '{1, 1, 2, 2};
  fast_models();
  case_program(1'b0, order);
  start_program(1'b0);
  void'(vpc_checked());
  case_checks = 1'b1;
  run_until(8000, 100000);
  $display("vpc_off_wait: warm after %0d cycles", cycle);
  for (int pass = 0; pass < 8; pass++) begin
    for (int delay = 0; delay < 8; delay++) begin
      wait_walk(delay);
      apb_write(RegCtrl, CtrlNoVpc);
      repeat (40) @(posedge clk_i);
      apb_write(RegCtrl, 32'h0000_001f);
      run_until(u_backend.retire_next + 600, 100000);
    end
    $display("vpc_off_wait: pass %0d done in cycle %0d", pass, cycle);
  end
  drain();
  vpc_figures();
  report_wait_cases(CaseVpcOff, CaseVpcOff, 1, 5, 4, 5);
endtask
