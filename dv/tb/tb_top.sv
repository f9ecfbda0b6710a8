// Maracay-BPU top-level testbench

module tb_top;
  import mbp_pkg::*;
  import mbp_tb_pkg::*;
  import mbp_tb_prog_pkg::*;

  localparam int StallLimit = 4000;
  localparam int DrainCycles = 400;
  localparam int DrainLimit = 20000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegLatency = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegHint = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegTrain = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegEvent = 12'h100;
  localparam logic [31:0] PfEnable = 32'h0000_0040;
  localparam logic [31:0] CtrlNoVpc = 32'h0000_001b;
  localparam logic [31:0] CtrlNoUbtb = 32'h0000_001e;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  always #5 clk_i = ~clk_i;

  // Start with a falling reset edge so that asynchronous resets take effect at once
  initial #1 rst_ni = 1'b0;

  // Ports
  `include "mbp_tb_dut.svh"

  // Back-end resolves before the transfer-cycle lane is added
  resolve_t [ResolveWidth-1:0] backend_resolve;

  initial apb_req = '0;

  logic pf_hold;

  mbp_tb_icache u_icache (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_valid_i(fetch_valid),
      .fetch_i      (fetch),
      .fetch_ready_o(fetch_ready),
      .pf_valid_i   (pf_valid),
      .pf_i         (pf),
      .pf_hold_i    (pf_hold),
      .pf_ready_o   (pf_ready)
  );

  // Refuse prefetches in runs as +pf_refuse asks, beside the I-cache model's own refusals
  int unsigned pf_refuse_left;
  int unsigned pf_refuse_percent;
  int unsigned pf_refuse_run;
  logic [31:0] pf_refuse_state;
  assign pf_hold = pf_refuse_left != 0;

  mbp_tb_decoder u_decoder (.predecode_o(predecode));

  mbp_tb_backend u_backend (
      .resolve_o    (backend_resolve),
      .retire_o     (retire),
      .mp_stream_o  (mp_stream),
      .be_redirect_o(be_redirect)
  );

  mbp_tb_monitor u_monitor ();

  // Nothing transfers while reset is asserted
  property p_idle_in_reset;
    @(posedge clk_i) !rst_ni |-> !fetch_valid;
  endproperty
  a_idle_in_reset :
  assert property (p_idle_in_reset)
  else tb_error("fetch target offered during reset");

  // A hint describes the block transferred in its own cycle
  for (genvar s = 0; s < NumSlots; s++) begin : g_hint
    a_hint_with_transfer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hint[s].valid |-> fetch_valid && fetch_ready && hint[s].ftq_idx == fetch.ftq_idx)
    else tb_error($sformatf("hint on slot %0d without its block's transfer", s));
  end

  // Pulses of the FTQ refusal events, where the design has them
  longint refuse_pulses = 0;
  longint refuse_train_pulses = 0;
  longint full_train_pulses = 0;

  // Run state
  string  test_name;
  logic   running = 1'b0;
  logic   frozen = 1'b0;
  longint reset_release = 0;
  longint first_fetch = -1;

  // Reset timing at the ports, in the cycles of the interface guide's reset table
  localparam longint LastInitSetup = 127;
  localparam longint HeldRedirectPulse = 131;
  localparam longint FirstEnqPulse = 132;
  localparam longint FirstFetchCycle = 132;
  longint reset_redirects = 0;
  longint reset_last_redirect = -1;
  logic reset_flush = 1'b0;
  logic reset_ready_high = 1'b1;
  longint first_enq = -1;
  longint first_redirect_pulse = -1;
  longint status_setup = -1;
  longint status_reads_at_end[2] = '{0, 0};
  longint quiet_resets = 0;
  longint quiet_ready_resets = 0;
  longint held_resets = 0;

  // Probe the units' internal state, which a gate-level netlist does not have
`ifndef MBP_GATE_NETLIST
  mbp_tb_backlog u_backlog (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .running_i(running)
  );
`endif

  // Test-specific state
  addr_t  chain_start        [     $];
  logic   chain_seen         [addr_t];
  int     flush_epoch = 0;
  logic   ras_checked = 1'b0;
  longint ras_shown = 0;
  int     ras_armed = 0;
  addr_t  ras_exits          [     $];
  longint ras_requests = 0;
  longint ras_skipped = 0;
  longint walk_flushes = 0;
  longint walk_redirects = 0;

  // Events that meet a walk of the dispatch block, by kind and by walk cycle (its lookup is 1)
  localparam int WalkEventKinds = 5;
  localparam int WalkCycles = 8;
  localparam string WalkEventNames[WalkEventKinds] = '{
      "flush clear",
      "restart",
      "restart with flush",
      "hold",
      "FTQ full at s3"
  };
  longint walk_lookup_at = -1;
  logic   walk_open = 1'b0;
  logic   walk_aborted = 1'b0;
  logic   walk_waiting = 1'b0;
  longint flush_request_at = -1;
  longint flush_clear_in_walk = 0;
  int     walk_event_kind = -1;
  int     walk_event_cycle = 0;
  longint walk_event_hits         [WalkEventKinds]                 [WalkCycles+1] = '{default: 0};
  longint walk_event_decided      [WalkEventKinds] = '{default: 0};
  longint walk_event_at = -1;
  longint other_lookup_at = -1;
  longint walk_written_at = -1;

  // Walks in order of their lookups, for the queue and FTQ-full rules
  typedef struct {
    region_t region;
    longint  lookup_at;
    longint  start_at;
    longint  decision_at;
    longint  older_decision;
    int      behind;
    logic    queued;
  } walk_t;

  walk_t walks_open[$];
  longint queue_starts = 0;
  longint queue_late_starts = 0;
  longint queue_busy_lookups = 0;
  longint queue_held = 0;
  longint queue_decided_at = -1;
  longint full_decisions = 0;
  longint walks_dropped = 0;
  longint walks_full = 0;

  // Entries written before their walk decided, and what met them while they waited
  logic wait_live = 1'b0;
  longint wait_entries = 0;
  longint wait_redirects = 0;
  longint wait_resolves = 0;
  longint wait_corrections = 0;
  longint wait_full_fins = 0;
  longint wait_hold_fins = 0;
  longint wait_drops = 0;
  longint walked_full_s3 = 0;

  // Bubbles of walked exits of the dispatch block, by winning slot (VpcSlots for no winner) and
  // by case: confirmed micro-BTB target, overridden target, confirmed BTB target
  typedef struct {
    longint walks;
    longint bubbles;
    longint replays;
    longint decision;
    longint over;
    longint over_guide;
    longint worst_over;
  } walk_bubbles_t;

  localparam int WalkConfirmed = 0;
  localparam int WalkOverridden = 1;
  localparam int WalkBtb = 2;
  walk_bubbles_t walk_bubbles              [VpcSlots+1][3];
  longint        bubble_lookup_at = -1;
  logic          bubble_ubtb = 1'b0;
  logic          bubble_decided = 1'b0;
  longint        bubble_decision = 0;
  int            bubble_slot = 0;
  logic          bubble_differs = 1'b0;
  longint        bubble_replays = 0;
  logic          bubble_measure = 1'b0;
  longint        bubble_full_cycles = 0;
  longint        bubble_early = -1;
  longint        bubble_full_walks = 0;
  longint        bubble_lookups_before = 0;
  longint        bubble_lookups_after = 0;
  longint        bubble_second_before = -1;
  longint        bubble_second_after = -1;
  int            walk_event_last = 0;
  longint        asid_changes = 0;
  asid_t         last_asid = '0;

  // Hints waiting for their branch to retire, and merge points being watched
  typedef struct packed {
    pc_t    merge_pc;
    dist_t  distance;
    longint count;
  } hint_watch_t;

  mp_hint_t    hint_open         [FtqDepth] [NumSlots] = '{default: '0};
  hint_watch_t hint_watch        [       $];
  longint      hints_retired = 0;
  longint      hints_right = 0;
  longint      hints_wrong = 0;

  `include "mbp_tb_walk_cases.svh"
  `include "mbp_tb_meet_cases.svh"
  `include "mbp_tb_ubtb_cases.svh"
  `include "mbp_tb_storm.svh"
  `include "mbp_tb_pf_cases.svh"
  `include "mbp_tb_pf_gain.svh"
  `include "mbp_tb_ras_cases.svh"
  `include "mbp_tb_wpb_cases.svh"
  `include "mbp_tb_load_cases.svh"

  // ---------------------------------------------------------------------------
  // One cycle of the models
  // ---------------------------------------------------------------------------

  // Back end first, so its squashes reach the decoder and I-cache in the same cycle
  task automatic step_models();
    predecode_t corr;
    tb_block_t head;
    logic head_valid;
    logic stale;

    // Back end
    head_valid = u_icache.ready.size() != 0;
    if (head_valid) head = u_icache.ready[0];
    u_backend.step();
    if (u_backend.squash_now.valid) begin
      u_icache.squash(u_backend.squash_now);
      u_decoder.squash(u_backend.squash_now);
    end
    if (u_backend.restart_now.valid) begin
      u_icache.expect_next(u_backend.restart_now.idx_valid, u_backend.restart_now.idx,
                           u_backend.restart_now.pc_valid, u_backend.restart_now.pc);
      u_icache.expect_context(u_backend.asid, u_backend.priv);
      u_monitor.note_request(cycle);
      u_monitor.add_check(u_backend.restart_now);
    end
    foreach (u_backend.retired_now[i]) begin
      u_monitor.note_retire(u_backend.retired_now[i]);
      follow_hints(u_backend.retired_now[i]);
    end
    if (u_backend.record_redirect_now) begin
      image = image_patched;
      $display("patch: code rewritten in place at cycle %0d", cycle);
    end
    if (u_backend.cut_now) u_monitor.note_cut(u_backend.cut_idx, u_backend.cut_offset);
    foreach (u_backend.late_checks[i]) u_monitor.add_check(u_backend.late_checks[i]);

    // Decoder
    u_decoder.step(u_icache.ready, u_backend.in_q.size(), corr, u_icache.restart_pc_valid,
                   u_icache.restart_pc);
    if (u_backend.squash_now.valid && head_valid && !corr.valid &&
        u_decoder.stale_percent != 0 && $urandom_range(
            99
        ) < u_decoder.stale_percent &&
            (u_backend.squash_now.all || head.seq > u_backend.squash_now.block_seq))
      u_decoder.stale_correction(head, stale);
    if (u_decoder.squash_now.valid) begin
      u_icache.squash(u_decoder.squash_now);
      u_icache.expect_next(u_decoder.restart_now.idx_valid, u_decoder.restart_now.idx,
                           u_decoder.restart_now.pc_valid, u_decoder.restart_now.pc);
      u_monitor.note_request(cycle);
    end
    while (u_decoder.out.size() != 0) u_backend.in_q.push_back(u_decoder.out.pop_front());

    // I-cache
    u_icache.step();
  endtask

  always @(posedge clk_i) begin
    tb_block_t block;
    logic took;
    cycle++;
    if (!rst_ni) begin
      u_icache.hold_reset();
      u_decoder.hold_reset();
      u_backend.hold_reset();
    end else if (running) begin
      reset_timing_step();
      u_monitor.sample(dut.lookup, dut.ftq_enq_ready, dut.commit_valid, dut.commit_ready,
                       dut.commit, events, dut.event_counts, dut.bim_train_wr);
      if (NumEvents >= 24) begin
        if (events[NumEvents-1-22]) refuse_pulses++;
        if (events[NumEvents-1-23]) refuse_train_pulses++;
      end
      if (NumEvents >= 25) begin
        if (events[NumEvents-1-24]) full_train_pulses++;
      end
      walk_cases_step();
      meet_cases_step();
      storm_step();
      late_cases_step();
      meet_own_transfer_draw <= meet_own_transfer_percent != 0 && $urandom_range(
          99
      ) < meet_own_transfer_percent;
      if (label.exists("dispatch")) begin
        watch_walks();
        track_walk();
        follow_wait();
      end
      pf_cases_step();
      if (fetch_valid && fetch_ready) begin
        for (int s = 0; s < NumSlots; s++) hint_open[fetch.ftq_idx][s] = hint[s];
      end
      u_icache.sample(took, block);
      u_icache.tick();
      u_icache.follow_port(dut.ftq_enq.valid && dut.ftq_enq_ready, dut.ftq_enq_idx,
                           dut.ftq_enq_wait, dut.ftq_fin, dut.ftq_squash, dut.context_flush,
                           apb_req, apb_rsp);
      if (took) begin
        u_monitor.note_block(block);
        fetch_hooks(block);
      end
      if (frozen) begin
        u_icache.hold_reset();
        u_decoder.hold_reset();
        u_backend.hold_reset();
      end else begin
        step_models();
      end

      // Watchdog
      if (cycle - u_backend.last_retire_cycle > StallLimit && u_backend.retire_enable) begin
        tb_error($sformatf("no retirement for %0d cycles", StallLimit));
        u_backend.last_retire_cycle = cycle;
      end
    end
  end

  // Redirects that reach the unit while a prediction walk is in progress
  function automatic void watch_walks();
    if (be_redirect.valid) begin
      if (dut.vpc_active) begin
        walk_redirects++;
        if (be_redirect.flush != FlushNone) walk_flushes++;
      end
      if (be_redirect.asid != last_asid && dut.u_model_check.vpc_model.stat_new_targets != 0)
        asid_changes++;
      last_asid = be_redirect.asid;
    end
  endfunction

  // Place restarts, flush requests and table clears within the walk of the dispatch block.
  // Signals are sampled at the clock edge, so they belong to the cycle before it.
  function automatic void track_walk();
    region_t dispatch_region;
    longint  now;
    int      at;
    dispatch_region = region_t'(label["dispatch"] >> 5);
    now = cycle - 1;
    at = (walk_lookup_at < 0) ? 0 : int'(now - walk_lookup_at + 1);

    if (test_name == "bubbles") follow_walk_bubbles(dispatch_region, now);
    if (test_name == "vpc_queue") follow_walk_queue(now);

    // Nothing of an aborted walk may reach the FTQ until the block is looked up again. A
    // block written before its walk decides keeps the walk open until the finalise write.
    if (dut.ftq_enq.valid && dut.ftq_enq_ready &&
        region_t'(dut.ftq_enq.block.start_pc >> OffsetWidth) == dispatch_region) begin
      if (walk_aborted)
        tb_error($sformatf(
                 "dispatch block written into the FTQ in cycle %0d after its walk met a %s in cycle %0d (walk cycle %0d)",
                 now,
                 WalkEventNames[walk_event_last],
                 walk_event_at,
                 walk_event_cycle
                 ));
      walk_aborted = 1'b0;
      walk_waiting = dut.u_model_check.ftq_enq_wait === 1'b1;
      walk_open = walk_waiting;
      if (!walk_waiting) walk_written_at = now;
    end
    if (walk_waiting && dut.u_model_check.ftq_fin.valid === 1'b1) begin
      walk_waiting = 1'b0;
      if (!walk_aborted) begin
        walk_open = 1'b0;
        walk_written_at = now;
      end
    end
    if (dut.u_model_check.ftq_fin.drop === 1'b1) walk_waiting = 1'b0;
    if (dut.lookup.valid && dut.lookup.region == dispatch_region) begin
      walk_lookup_at = now;
      walk_open = 1'b1;
      walk_aborted = 1'b0;
      walk_waiting = 1'b0;
      at = 1;
    end else if (dut.lookup.valid) begin
      other_lookup_at = now;
    end

    // An event in the cycle of the FTQ write comes after the walk decided
    if (walk_written_at == now && (be_redirect.valid || dut.context_flush ||
                                   (flush_request_at == now && walk_event_kind == 3))) begin
      if (be_redirect.valid) walk_event_decided[(be_redirect.flush==FlushNone)?1 : 2]++;
      else if (dut.context_flush && walk_event_kind == 0) walk_event_decided[0]++;
      else if (walk_event_kind == 3) walk_event_decided[3]++;
    end

    // Record the requests of the cycle
    if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
        apb_req.paddr == RegCtrl && apb_req.pwdata[8]) begin
      flush_request_at = cycle;
      u_monitor.flush_requests.push_back(now);
    end
    if (flush_request_at == now && walk_open && walk_event_kind == 3) note_walk_event(3, at);
    if (be_redirect.valid && walk_open)
      note_walk_event((be_redirect.flush == FlushNone) ? 1 : 2, at);
    // The dispatch block reaches s3 in walk cycle 3, where a full FTQ refuses it
    if (walk_open && !walk_waiting && at == 3 && !dut.ftq_enq_ready) begin
      walked_full_s3++;
      note_walk_event(4, at);
    end
    if (dut.context_flush) begin
      if (dut.vpc_active) flush_clear_in_walk++;
      if (walk_open && walk_event_kind == 0) note_walk_event(0, at);
    end
  endfunction

  // Bubbles of one walk: the cycles up to the lookup of the second block after the walked
  // block that stays, beyond one per block. Lookups behind an overriding walk are squashed,
  // so those count from the decision on. Cycles with the FTQ full are not counted, because s1
  // then waits for an entry, and a walked block that meets a full FTQ at s3 is left out. The
  // requirement allows a confirmed micro-BTB target no bubble but the lookup repeats that the
  // walk's reads force, and so does the guide, whatever the decision cycle. An override may
  // cost its decision cycle minus one.
  function automatic void follow_walk_bubbles(input region_t dispatch_region, input longint now);
    if (bubble_lookup_at == now - 1) bubble_ubtb = events.ubtb_hit;
    if (events.lookup_replay && bubble_lookup_at >= 0 && now - 1 >= bubble_lookup_at)
      bubble_replays++;
    if (!dut.ftq_enq_ready && bubble_lookup_at >= 0 && now > bubble_lookup_at &&
        (bubble_second_before < 0 || bubble_second_after < 0))
      bubble_full_cycles++;
    if (be_redirect.valid || (|{backend_resolve[0].valid && backend_resolve[0].mispredict,
                                backend_resolve[1].valid && backend_resolve[1].mispredict}) || predecode.valid) begin
      bubble_lookup_at = -1;
      bubble_early = -1;
    end
    // A walked block that meets a full FTQ at s3, in walk cycle 3, is predicted again
    if (bubble_lookup_at >= 0 && now == bubble_lookup_at + 2 && !dut.ftq_enq_ready &&
        !bubble_decided) begin
      bubble_lookup_at = -1;
      bubble_early = -1;
    end
    if (dut.vpc_result.valid && bubble_lookup_at >= 0 && !bubble_decided) begin
      bubble_decided = 1'b1;
      bubble_decision = now - bubble_lookup_at + 1;
      bubble_slot = dut.vpc_result.meta.win ? int'(dut.vpc_result.meta.win_slot) : VpcSlots;
      bubble_differs = dut.vpc_result.differs;
      if (!bubble_differs && bubble_early >= 0) close_walk_bubbles(bubble_early);
      bubble_early = -1;
    end
    if (dut.lookup.valid && bubble_lookup_at >= 0 && now > bubble_lookup_at) begin
      bubble_lookups_before++;
      if (bubble_lookups_before == 2) bubble_second_before = now;
      if (bubble_decided && now > bubble_lookup_at + bubble_decision - 1) begin
        bubble_lookups_after++;
        if (bubble_lookups_after == 2) bubble_second_after = now;
      end
    end
    if (!(dut.lookup.valid && dut.lookup.region == dispatch_region)) return;
    if (bubble_lookup_at < 0) open_walk_bubbles(now);
    else if (!bubble_decided) bubble_early = now;
    else if (!bubble_differs || now > bubble_lookup_at + bubble_decision - 1)
      close_walk_bubbles(now);
  endfunction

  function automatic void open_walk_bubbles(input longint at);
    bubble_lookup_at = at;
    bubble_ubtb = 1'b0;
    bubble_decided = 1'b0;
    bubble_replays = 0;
    bubble_full_cycles = 0;
    bubble_early = -1;
    bubble_lookups_before = 0;
    bubble_lookups_after = 0;
    bubble_second_before = -1;
    bubble_second_after = -1;
  endfunction

  function automatic void close_walk_bubbles(input longint next_lookup);
    int kind;
    int bubbles;
    int allowed;
    int guide;
    longint second;
    // Count up to the second block that stays after the walked one. The first can be looked up
    // behind a walk that has not decided, and the second waits for the decision.
    second = bubble_differs ? bubble_second_after : bubble_second_before;
    if (second < 0) begin
      open_walk_bubbles(next_lookup);
      return;
    end
    bubbles = int'(second - bubble_lookup_at) - 2 - int'(bubble_full_cycles);
    if (bubble_differs) begin
      kind = WalkOverridden;
      allowed = int'(bubble_decision) - 1 + int'(bubble_replays);
      guide = allowed;
    end else if (bubble_ubtb) begin
      kind = WalkConfirmed;
      allowed = int'(bubble_replays);
      guide = allowed;
    end else begin
      kind = WalkBtb;
      allowed = bubbles;
      guide = bubbles;
    end
    if (bubble_measure) begin
      if (bubble_full_cycles != 0) bubble_full_walks++;
      walk_bubbles[bubble_slot][kind].walks++;
      walk_bubbles[bubble_slot][kind].bubbles += bubbles;
      walk_bubbles[bubble_slot][kind].replays += bubble_replays;
      walk_bubbles[bubble_slot][kind].decision += bubble_decision;
      if (bubbles > allowed) begin
        walk_bubbles[bubble_slot][kind].over++;
        if (bubbles - allowed > walk_bubbles[bubble_slot][kind].worst_over)
          walk_bubbles[bubble_slot][kind].worst_over = bubbles - allowed;
      end
      if (bubbles > guide) walk_bubbles[bubble_slot][kind].over_guide++;
    end
    open_walk_bubbles(next_lookup);
  endfunction

  // Every walk starts in the cycle after its block's lookup and reads slots 2 and 3 first.
  // A handler block, whose micro-BTB entry has the walk bit set, is held in s1 while a walk
  // is in progress, which includes the cycle in which it decides or ends at s3. After
  // warm-up none is looked up then, and it is looked up in the cycle after the older walk's
  // last cycle.
  function automatic void follow_walk_queue(input longint now);
    region_t handler_region;
    logic    busy;
    logic    decided_last;
    handler_region = region_t'(label["handler"] >> 5);

    // A restart ends every walk
    if (be_redirect.valid || (|{backend_resolve[0].valid && backend_resolve[0].mispredict,
                                backend_resolve[1].valid && backend_resolve[1].mispredict}) || predecode.valid) begin
      walks_open.delete();
      queue_decided_at = -1;
      return;
    end

    // The first pair read after the lookup cycle starts the walk. A slot-1 read alone belongs
    // to a lookup of the same cycle, such as the repeat of a block.
    if (dut.vpc_lookup.valid != '0 && !(dut.vpc_lookup.valid == 2'b10 &&
                                        dut.vpc_lookup.slot[1] == 1)) begin
      foreach (walks_open[i]) begin
        if (walks_open[i].region != dut.vpc_lookup.region || walks_open[i].start_at >= 0 ||
            walks_open[i].lookup_at == now)
          continue;
        walks_open[i].start_at = now;
        queue_starts++;
        if (now != walks_open[i].lookup_at + 1 || !(dut.vpc_lookup.valid == 2'b11 &&
                                                     dut.vpc_lookup.slot[0] == 2 &&
                                                     dut.vpc_lookup.slot[1] == 3)) begin
          queue_late_starts++;
          tb_error($sformatf(
                   "vpc_queue: walk at %h looked up in %0d started in %0d reading slots %0d/%0d (lanes %b), not in the next cycle with slots 2 and 3",
                   byte_address(
                       {walks_open[i].region, 4'd0}
                   ),
                   walks_open[i].lookup_at,
                   now,
                   dut.vpc_lookup.slot[0],
                   dut.vpc_lookup.slot[1],
                   dut.vpc_lookup.valid
                   ));
        end
        break;
      end
    end

    // Note a walk in progress before this cycle's decision or end
    busy = 1'b0;
    foreach (walks_open[i]) if (walks_open[i].start_at >= 0) busy = 1'b1;

    // A decision closes the oldest started walk
    decided_last = queue_decided_at == now - 1;
    if (dut.vpc_result.valid) begin
      int w;
      w = -1;
      foreach (walks_open[i]) if (w < 0 && walks_open[i].start_at >= 0) w = i;
      if (w >= 0) begin
        if (!dut.ftq_enq_ready) full_decisions++;
        walks_open.delete(w);
        queue_decided_at = now;
      end
    end

    // A walk ends at s3, the cycle after its start, without a decision when its branch is not
    // the exit or the FTQ is full
    foreach (walks_open[i]) begin
      if (walks_open[i].start_at < 0 || walks_open[i].start_at != now - 1) continue;
      if (!dut.ftq_enq_ready) begin
        walks_full++;
        walks_open.delete(i);
        queue_decided_at = now;
      end else if (dut.ftq_enq.valid &&
                   walks_open[i].region == region_t'(dut.ftq_enq.block.start_pc >> OffsetWidth) &&
                   !dut.ftq_enq.meta.vpc.valid && dut.u_model_check.ftq_enq_wait !== 1'b1) begin
        walks_dropped++;
        walks_open.delete(i);
        queue_decided_at = now;
      end
      break;
    end

    // A handler lookup during a walk, or held behind one
    if (dut.lookup.valid) begin
      walk_t x;
      if (dut.lookup.region == handler_region) begin
        if (busy && u_backend.retire_next > 2000) begin
          queue_busy_lookups++;
          tb_error($sformatf(
                   "vpc_queue: handler looked up in cycle %0d while a walk is in progress", now));
        end
        if (decided_last) queue_held++;
      end

      // A later lookup of the same block, such as its repeat, replaces one that never walked
      for (int i = walks_open.size() - 1; i >= 0; i--)
      if (walks_open[i].region == dut.lookup.region && walks_open[i].start_at < 0)
        walks_open.delete(i);
      x.region = dut.lookup.region;
      x.lookup_at = now;
      x.start_at = -1;
      x.decision_at = -1;
      x.older_decision = -1;
      x.behind = 0;
      x.queued = busy;
      walks_open.push_back(x);
    end

    // Drop lookups that never walked
    while (walks_open.size() != 0 && walks_open[0].start_at < 0 && walks_open[0].lookup_at < now - 12)
    void'(walks_open.pop_front());
  endfunction

  // Count the requests, holds and full FTQ cycles that meet a waiting entry. A finalise write,
  // a drop or a restart ends the wait.
  function automatic void follow_wait();
    logic fin;
    logic drop;
    fin  = dut.u_model_check.ftq_fin.valid === 1'b1;
    drop = dut.u_model_check.ftq_fin.drop === 1'b1;
    if (wait_live) begin
      if (be_redirect.valid) wait_redirects++;
      if ((backend_resolve[0].valid && backend_resolve[0].mispredict) || (backend_resolve[1].valid && backend_resolve[1].mispredict))
        wait_resolves++;
      if (predecode.valid) wait_corrections++;
      if (fin && !dut.ftq_enq_ready) wait_full_fins++;
      if (fin && dut.pred_hold) wait_hold_fins++;
      if (drop) wait_drops++;
    end
    if (fin || drop || dut.restart.valid) wait_live = 1'b0;
    if (dut.ftq_enq.valid && dut.ftq_enq_ready && dut.u_model_check.ftq_enq_wait === 1'b1) begin
      wait_live = 1'b1;
      wait_entries++;
    end
  endfunction

  function automatic void note_walk_event(input int kind, input int at);
    if (at < 1 || at > WalkCycles) return;
    walk_event_hits[kind][at]++;
    walk_event_cycle = at;
    walk_event_at = cycle - 1;
    walk_event_last = kind;
    if (kind == 3 && walk_waiting) return;
    walk_open = 1'b0;
    walk_aborted = 1'b1;
    if (u_monitor.verbose) $display("walk: %s in walk cycle %0d", WalkEventNames[kind], at);
  endfunction

  // A hinted branch's merge point is right when the merge PC retires within the distance
  function automatic void follow_hints(input tb_insn_t x);
    for (int i = 0; i < hint_watch.size(); i++) begin
      hint_watch[i].count++;
      if (hint_watch[i].merge_pc == pc_of(x.pc)) begin
        hints_right++;
        hint_watch.delete(i--);
      end else if (hint_watch[i].count >= hint_watch[i].distance) begin
        hints_wrong++;
        hint_watch.delete(i--);
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      mp_hint_t h;
      h = hint_open[x.ftq_idx][s];
      if (!h.valid || h.offset != x.offset) continue;
      hints_retired++;
      hint_watch.push_back('{merge_pc: h.merge_pc, distance: h.distance, count: 0});
      hint_open[x.ftq_idx][s].valid = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------

  task automatic apb_write(input logic [ApbAddrWidth-1:0] address, input logic [31:0] data);
    apb_req_t r;
    r = '0;
    r.psel = 1'b1;
    r.pwrite = 1'b1;
    r.paddr = address;
    r.pwdata = data;
    r.pstrb = '1;
    @(posedge clk_i);
    apb_req <= r;
    r.penable = 1'b1;
    @(posedge clk_i);
    apb_req <= r;
    do @(posedge clk_i); while (!apb_rsp.pready);
    if (apb_rsp.pslverr)
      tb_error($sformatf("register write to %03h answered with an error", address));
    apb_req <= '0;
  endtask

  task automatic apb_read(input logic [ApbAddrWidth-1:0] address, output logic [31:0] data);
    apb_req_t r;
    r = '0;
    r.psel = 1'b1;
    r.paddr = address;
    @(posedge clk_i);
    apb_req <= r;
    r.penable = 1'b1;
    @(posedge clk_i);
    apb_req <= r;
    do @(posedge clk_i); while (!apb_rsp.pready);
    data = apb_rsp.prdata;
    if (apb_rsp.pslverr)
      tb_error($sformatf("register read of %03h answered with an error", address));
    apb_req <= '0;
  endtask

  // Compare the event counters with the pulses seen since reset
  task automatic check_counters();
    string names[16] = '{
        "block_enq",
        "fetch_sent",
        "ubtb_hit",
        "s2_override",
        "s3_override",
        "remainder",
        "lookup_replay",
        "mispredict",
        "correction",
        "be_redirect",
        "context_flush",
        "block_commit",
        "train_drop",
        "train_starve",
        "vpc_walk",
        "vpc_new_target"
    };
    string mp_names[9] = '{
        "hint_sent",
        "merge_found",
        "episode_abandoned",
        "update_drop",
        "mp_conf_up",
        "mp_conf_down",
        "ftq_refuse",
        "ftq_refuse_train",
        "ftq_full_train"
    };
    logic [31:0] value;
    string counts;
    counts = "";
    foreach (names[i]) begin
      apb_read(RegEvent + 12'(4 * i), value);
      counts = {counts, $sformatf(" %s %0d", names[i], value)};
      if (value != 32'(u_monitor.events_of(names[i])))
        tb_error($sformatf(
                 "EVENT[%0d] (%s) reads %0d, %0d pulses seen",
                 i,
                 names[i],
                 value,
                 u_monitor.events_of(
                     names[i]
                 )
                 ));

      // Hold the refusal counter to the model's refusals as well
      if (names[i] == "train_drop" && value != 32'(dut.u_model_check.model.drop_counted))
        tb_error($sformatf(
                 "EVENT[%0d] (train_drop) reads %0d, the model counted %0d",
                 i,
                 value,
                 dut.u_model_check.model.drop_counted
                 ));
    end
    foreach (mp_names[i]) begin
      apb_read(RegEvent + 12'(4 * (16 + i)), value);
      counts = {counts, $sformatf(" %s %0d", mp_names[i], value)};
      if (value != 32'(u_monitor.events_of(mp_names[i])))
        tb_error($sformatf(
                 "EVENT[%0d] (%s) reads %0d, %0d pulses seen",
                 16 + i,
                 mp_names[i],
                 value,
                 u_monitor.events_of(
                     mp_names[i]
                 )
                 ));

      // Hold the counted events to the model's own occurrences as well
      if (i >= 3 && i <= 5 &&
          value != 32'(dut.u_model_check.model.mpp.counted[mbp_model_pkg::EvDrop + i - 3]))
        tb_error($sformatf(
                 "EVENT[%0d] (%s) reads %0d, the model counted %0d",
                 16 + i,
                 mp_names[i],
                 value,
                 dut.u_model_check.model.mpp.counted[mbp_model_pkg::EvDrop+i-3]
                 ));
    end
    $display("counters: EVENT[0..24] read back, %0d blocks enqueued, %0d commits",
             u_monitor.events_of("block_enq"), u_monitor.events_of("block_commit"));
    $display("counters:%s", counts);
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Compare the cycles after reset with the interface guide's reset table. Each call sees the
  // ports of the cycle that just ended, and cycle 1 starts at the first rising edge with rst_ni
  // high.
  function automatic void reset_timing_step();
    longint since;
    logic   quiet;
    since = cycle - 1 - reset_release;

    // Note what can move the first block
    if (first_fetch < 0) begin
      if (be_redirect.valid) begin
        reset_redirects++;
        reset_last_redirect = since;
        if (be_redirect.flush != FlushNone) reset_flush = 1'b1;
      end
      if (apb_req.psel && apb_req.pwrite && apb_req.paddr == RegCtrl && apb_req.pwdata[8])
        reset_flush = 1'b1;
      if (events.context_flush) reset_flush = 1'b1;
      if (since < InitWalkCycles && !fetch_ready) reset_ready_high = 1'b0;
    end

    // Hold every STATUS read to the last setup cycle that returns INIT 1
    if (apb_req.psel && !apb_req.penable)
      status_setup = (!apb_req.pwrite && apb_req.paddr == RegStatus) ? since : -1;
    if (apb_req.psel && apb_req.penable && apb_rsp.pready && status_setup >= 0) begin
      if (apb_rsp.prdata[0] !== (status_setup <= LastInitSetup))
        tb_error($sformatf(
                 "STATUS read set up in cycle %0d after reset returns INIT %b",
                 status_setup,
                 apb_rsp.prdata[0]
                 ));
      if (status_setup == LastInitSetup) status_reads_at_end[0]++;
      if (status_setup == LastInitSetup + 1) status_reads_at_end[1]++;
      status_setup = -1;
    end

    // Time the first pulse of a redirect held through the walk
    if (events.be_redirect && first_redirect_pulse < 0) begin
      first_redirect_pulse = since;
      if (reset_redirects != 0 && reset_last_redirect < InitWalkCycles && !reset_flush) begin
        held_resets++;
        if (since != HeldRedirectPulse)
          tb_error($sformatf(
                   "be_redirect pulse of a redirect held through the walk in cycle %0d, expected %0d",
                   since,
                   HeldRedirectPulse
                   ));
      end
    end

    // Time the first block and the first fetch target
    if (events.block_enq && first_enq < 0) first_enq = since;
    if (fetch_valid && first_fetch < 0) begin
      first_fetch = cycle - 1;
      quiet = reset_redirects == 0 && !reset_flush;
      $display(
          "reset: first block_enq pulse in cycle %0d, first fetch target in cycle %0d, %0d redirect cycles, flush %0b, fetch_ready_i high through the walk %0b",
          first_enq, since, reset_redirects, reset_flush, reset_ready_high);
      if (since < FirstFetchCycle)
        tb_error($sformatf(
                 "fetch target in cycle %0d after reset, before cycle %0d", since, FirstFetchCycle
                 ));
      if (quiet) begin
        quiet_resets++;
        if (reset_ready_high) quiet_ready_resets++;
        if (since != FirstFetchCycle)
          tb_error($sformatf(
                   "first fetch target in cycle %0d after a quiet reset, expected %0d",
                   since,
                   FirstFetchCycle
                   ));
        if (first_enq != FirstEnqPulse)
          tb_error($sformatf(
                   "first block_enq pulse in cycle %0d after a quiet reset, expected %0d",
                   first_enq,
                   FirstEnqPulse
                   ));
      end
    end
  endfunction

  // Hold reset for some cycles, then restart every model at the next unretired instruction
  task automatic apply_reset(input int cycles, input logic first_requests, input addr_t redirect_pc,
                             input addr_t start_pc);
    int record;
    tb_restart_t held;
    logic [31:0] status;
    running = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk_i);
    record   = u_backend.retire_next;
    reset_pc = pc_of(start_pc);
    u_backend.reset_state(record);
    u_icache.reset_state(pc_of(first_requests ? redirect_pc : start_pc));
    u_decoder.reset_state();
    u_monitor.reset_state();
    first_fetch = -1;
    first_enq = -1;
    first_redirect_pulse = -1;
    reset_redirects = 0;
    reset_last_redirect = -1;
    reset_flush = 1'b0;
    reset_ready_high = 1'b1;
    status_setup = -1;
    rst_ni = 1'b1;
    reset_release = cycle;
    u_backend.walk_end = cycle + InitWalkCycles + 2;
    running = 1'b1;
    if (first_requests) begin
      // Nothing is fetched yet, so no retirement can be offered in this cycle
      u_backend.first_cycle_requests(redirect_pc, 16'h1234, 2'd1);
      u_decoder.predecode_q = '{
          valid: 1'b1,
          ftq_idx: ftq_idx_t'($urandom),
          offset: '0,
          kind: CorrMissedJump,
          br_type: BrJump,
          rvc: 1'b0,
          target: pc_of(redirect_pc + 128)
      };
      u_icache.ready_q = 1'b1;
      u_icache.expect_context(16'h1234, 2'd1);
      u_monitor.note_request(cycle + 1);
      held = '0;
      held.valid = 1'b1;
      held.request = cycle + 1;
      held.pc = redirect_pc;
      held.check_history = 1'b1;
      held.taken = u_backend.epoch_taken;
      held.first = u_backend.epoch_taken;
      u_monitor.add_check(held);
      $display("reset: requests on every port in the first cycle, redirect to %h", redirect_pc);

      // Read STATUS with the setup phase in the first cycle
      apb_req = '{
          psel: 1'b1,
          penable: 1'b0,
          pwrite: 1'b0,
          paddr: RegStatus,
          pwdata: '0,
          pstrb: '0,
          pprot: '0
      };
      @(posedge clk_i);
      apb_req <= '{
          psel: 1'b1,
          penable: 1'b1,
          pwrite: 1'b0,
          paddr: RegStatus,
          pwdata: '0,
          pstrb: '0,
          pprot: '0
      };
      do @(posedge clk_i); while (!apb_rsp.pready);
      status = apb_rsp.prdata;
      apb_req <= '0;
      $display("reset: STATUS %08h in the first cycles after reset", status);
      if (!status[0]) tb_error("STATUS.INIT is clear during the initialization walk");
    end
    $display("reset: released in cycle %0d, restart at record %0d", cycle, record);
    pf_settings();
  endtask

  function automatic addr_t next_record_pc();
    return path_pc[u_backend.retire_next];
  endfunction

  // ---------------------------------------------------------------------------
  // Running
  // ---------------------------------------------------------------------------

  task automatic run_until(input int records, input longint max_cycles);
    longint start;
    longint last_report;
    start = cycle;
    last_report = cycle;
    while (u_backend.retire_next < records && cycle - start < max_cycles &&
           u_backend.retire_next < path_pc.size() - 1) begin
      @(posedge clk_i);
      if (cycle - last_report >= 20000) begin
        last_report = cycle;
        $display("progress: cycle %0d, %0d of %0d instructions retired, %0d errors", cycle,
                 u_backend.retire_next, records, error_count);
      end
    end
    if (u_backend.retire_next < records && u_backend.retire_next < path_pc.size() - 1)
      tb_error($sformatf(
               "watchdog: %0d of %0d instructions retired after %0d cycles",
               u_backend.retire_next,
               records,
               max_cycles
               ));
  endtask

  // Stop the models, let training settle and close the open checks. Training walks can
  // hold the commit reader for a while, so the wait is extended until every completed
  // block has committed, within a limit.
  task automatic drain();
    int extra;
    logic [31:0] ctrl;
    u_backend.retire_enable = 1'b0;
    frozen = 1'b1;
    repeat (DrainCycles) @(posedge clk_i);
    extra = 0;
    while (u_monitor.done_blocks != u_monitor.committed_blocks && extra < DrainLimit) begin
      @(posedge clk_i);
      extra++;
    end
    if (extra != 0)
      $display("drain: %0d cycles past %0d until every block committed", extra, DrainCycles);
    repeat (DrainCycles) @(posedge clk_i);
    u_monitor.final_checks();

    // Clear PF_EN while the counters are read, because a request that waits counts pf_waiting
    // in every cycle
    apb_read(RegCtrl, ctrl);
    apb_write(RegCtrl, ctrl & ~PfEnable);
    repeat (8) @(posedge clk_i);
    check_counters();
    check_pf_counters();
    apb_write(RegCtrl, ctrl);
  endtask

  // Compare the prefetch counters with the model's occurrences since reset
  task automatic check_pf_counters();
    string names[4] = '{"pf_taken", "pf_filtered", "pf_withdrawn", "pf_waiting"};
    logic [31:0] value;
    string counts;
    counts = "";
    foreach (names[i]) begin
      apb_read(RegEvent + 12'(4 * (25 + i)), value);
      counts = {counts, $sformatf(" %s %0d", names[i], value)};
      if (value != 32'(dut.u_model_check.model.pf.counted[i]))
        tb_error($sformatf(
                 "EVENT[%0d] (%s) reads %0d, the model counted %0d",
                 25 + i,
                 names[i],
                 value,
                 dut.u_model_check.model.pf.counted[i]
                 ));
    end
    $display("counters: EVENT[25..28] read back with PF_EN clear:%s", counts);
    if (pf_refuse_percent != 0 && (dut.u_model_check.model.pf.counted[2] == 0 ||
                                   dut.u_model_check.model.pf.counted[3] == 0))
      tb_error("prefetch refusals left no request waiting or none withdrawn");
  endtask

  // Close the reference model, which compares every prediction and table write
  task automatic close_model();
    int unsigned mismatches;
    mismatches = dut.u_model_check.finish();
    $display("model: %0d mismatches", mismatches);
    if (mismatches != 0) tb_error($sformatf("reference model reports %0d mismatches", mismatches));
  endtask

  task automatic fast_models();
    u_icache.stall_percent = 0;
    u_icache.latency = 2;
    u_backend.resolve_min = 2;
    u_backend.resolve_max = 6;
    u_backend.execute_max = 1;
  endtask

  // Fetch blocks per cycle over a window of cycles
  task automatic measure_rate(input int cycles, output real rate);
    longint start_blocks;
    start_blocks = u_icache.accepted;
    repeat (cycles) @(posedge clk_i);
    rate = real'(u_icache.accepted - start_blocks) / real'(cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Checks on fetched blocks for single tests
  // ---------------------------------------------------------------------------

  function automatic void fetch_hooks(input tb_block_t block);
    addr_t start;
    addr_t exit_pc;
    start   = byte_address(block.ft.start_pc);
    exit_pc = region_address(block.ft.start_pc) + 2 * addr_t'(block.ft.exit_offset);

    // No old jump may hit after a fence
    if (test_name == "dr04_fence" && chain_seen.exists(start)) begin
      if (!chain_seen[start] && block.ft.exit_kind == ExitTaken)
        tb_error($sformatf("block at %h predicts its jump after FENCE.I", start));
      chain_seen[start] = 1'b1;
    end

    // After the branch repaired, the caller's return shows the pointer-and-top limit. The
    // check needs a clean wrong path: two returns, the second call, then only the callee.
    if (test_name == "dr07_ras_limit") begin
      if (u_backend.path_repairs_at.exists(
              label["branch"]
          ) && u_backend.path_repairs_at[label["branch"]] > ras_armed) begin
        ras_armed = u_backend.path_repairs_at[label["branch"]];
        ras_checked = ras_exits.size() == 3 && ras_exits[0] == label["ret_b"] &&
                      ras_exits[1] == label["ret_a"] && ras_exits[2] == label["call_c"] &&
                      u_monitor.request_count == ras_requests + 1;
        if (!ras_checked) ras_skipped++;
        if (u_monitor.verbose)
          $display(
              "dr07: wrong path %p, %0d requests", ras_exits, u_monitor.request_count - ras_requests
          );
        ras_exits.delete();
      end
      if (start == label["branch"] && block.ft.exit_kind == ExitTaken) begin
        ras_exits.delete();
        ras_requests = u_monitor.request_count;
      end else if (block.ft.exit_kind == ExitTaken) begin
        ras_exits.push_back(exit_pc);
      end else if (start < label["callee"] || start >= label["callee_end"]) begin
        ras_exits.push_back(start);
      end
      if (ras_checked == 1 && block.ft.exit_kind == ExitTaken && exit_pc == label["ret_a"]) begin
        ras_checked = 0;
        ras_shown++;
        $display("dr07: return at %h predicted to %h after the repair (limit gives %h)", exit_pc,
                 byte_address(block.ft.target), label["after_c"]);
        if (byte_address(block.ft.target) != label["after_c"])
          tb_error($sformatf(
                   "return at %h predicted to %h, the pointer-and-top limit gives %h",
                   exit_pc,
                   byte_address(
                       block.ft.target
                   ),
                   label["after_c"]
                   ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic start_program(input logic first_requests);
    reset_pc = pc_of(path_pc[0]);
    u_backend.retire_next = 0;
    apply_reset(10, first_requests, path_pc[0], first_requests ? region(200) : path_pc[0]);
  endtask

  task automatic test_throughput(input string kind);
    real rate;
    longint mispredicts;
    fast_models();
    case (kind)
      "straight": build_straight(256, 80000);
      "loops": build_loops(80000);
      default: build_branchy(64, 80000);
    endcase
    start_program(1'b0);
    $display("%s: warming up", test_name);
    run_until(40000, 200000);
    mispredicts = u_backend.path_mispredicts;
    measure_rate(4000, rate);
    $display("%s: %.3f fetch blocks per cycle on warm %s code (target at least 0.95)", test_name,
             rate, kind);
    $display("%s: %0d mispredicts on the true path in the window", test_name,
             u_backend.path_mispredicts - mispredicts);
    $display("%s: remainder blocks %0d, micro-BTB hits %0d, s2 overrides %0d, s3 overrides %0d",
             test_name, u_monitor.events_of("remainder"), u_monitor.events_of("ubtb_hit"),
             u_monitor.events_of("s2_override"), u_monitor.events_of("s3_override"));
    if (rate < 0.95) tb_error($sformatf("%.3f fetch blocks per cycle, below 0.95", rate));
    drain();
  endtask

  task automatic test_bubbles();
    real rate;
    real bubbles;
    fast_models();
    build_jump_ring(16, 60000);
    start_program(1'b0);
    run_until(2000, 50000);
    measure_rate(2000, rate);
    bubbles = 1.0 / rate - 1.0;
    $display("bubbles: %.3f bubbles per taken branch on micro-BTB hits (target 0)", bubbles);
    if (bubbles > 0.05) tb_error($sformatf("%.3f bubbles per taken micro-BTB hit", bubbles));

    $display("bubbles: micro-BTB disabled");
    apb_write(RegCtrl, ctrl_with_pf(32'h0000_001e));
    run_until(u_backend.retire_next + 2000, 50000);
    measure_rate(2000, rate);
    bubbles = 1.0 / rate - 1.0;
    $display("bubbles: %.3f bubbles per taken branch on main-BTB hits (target 1)", bubbles);
    if (bubbles > 1.05) tb_error($sformatf("%.3f bubbles per taken main-BTB hit", bubbles));
    drain();
    if ($test$plusargs("walked")) walked_bubbles();
  endtask

  // Count the repairs of any kind started so far
  function automatic longint repairs_total();
    return u_backend.path_mispredicts + u_backend.wrong_mispredicts + u_backend.redirects +
        corrections_total();
  endfunction

  // Taken conditionals on main-BTB hits, in a ring of +regions regions
  task automatic test_bubbles_cond();
    int regions;
    real rate;
    real bubbles;
    longint repairs;
    longint s2_overrides;
    longint s3_overrides;
    longint hits;
    if (!$value$plusargs("regions=%d", regions)) regions = 24;
    fast_models();
    build_cond_ring(regions, 60000);
    start_program(1'b0);
    if ($test$plusargs("ubtb_off")) apb_write(RegCtrl, ctrl_with_pf(32'h0000_001e));
    $display("bubbles: %0d regions with a taken conditional at halfword 11, micro-BTB %s", regions,
             $test$plusargs("ubtb_off") ? "disabled" : "enabled");

    // Warm the tables, then keep 400 cycles free of repairs ahead of the window
    run_until(6000, 60000);
    repairs = repairs_total();
    repeat (400) @(posedge clk_i);
    s2_overrides = u_monitor.events_of("s2_override");
    s3_overrides = u_monitor.events_of("s3_override");
    hits = u_monitor.events_of("ubtb_hit");
    measure_rate(2000, rate);
    bubbles = 1.0 / rate - 1.0;
    $display("bubbles: %.3f blocks per cycle, %.3f bubbles per taken conditional (target 1)", rate,
             bubbles);
    $display("bubbles: window has %0d s2 overrides, %0d s3 overrides, %0d micro-BTB hits",
             u_monitor.events_of("s2_override") - s2_overrides, u_monitor.events_of("s3_override"
             ) - s3_overrides, u_monitor.events_of("ubtb_hit") - hits);
    if (repairs_total() != repairs)
      tb_error($sformatf("%0d repairs in the measured window", repairs_total() - repairs));
    if (bubbles > 1.05) tb_error($sformatf("%.3f bubbles per taken conditional", bubbles));
    drain();
  endtask

  // Training refusals under full prediction load: one block predicted, committed and trained
  // in every cycle, eight retirements per cycle and 30% of the rightly predicted branches
  // resolved. The figure is refusals on the train_drop net over the records trained in the
  // window.
  task automatic test_full_load();
    string load_program;
    int cycles;
    longint blocks;
    longint committed;
    longint trained;
    longint events;
    longint refused;
    real committed_rate;
    real fetched_rate;
    real drop;
    longint tagged_alt;
    real tagged_alt_share;
    if (!$value$plusargs("program=%s", load_program)) load_program = "cond_ring";
    if (!$value$plusargs("cycles=%d", cycles) || cycles < 3000) cycles = 3000;
    fast_models();
    u_backend.right_resolve_percent = 30;
    if (load_program == "not_taken_three") build_not_taken_three(24, 120000);
    else if (load_program == "cond_ring_skip") build_cond_ring_skip(48, 120000);
    else build_cond_ring(40, 120000);
    start_program(1'b0);
    $display("full_load: %s, warming up", load_program);
    run_until(20000, 100000);

    // Count every refusal on the net over the window
    blocks = u_icache.accepted;
    committed = u_monitor.committed_blocks;
    trained = u_monitor.trained_records;
    events = u_monitor.events_of("train_drop");
    tagged_alt = dut.u_model_check.model.stat_tagged_alt;
    refused = 0;
    repeat (cycles) begin
      @(posedge clk_i);
      refused += $countones(dut.train_drop.valid);
    end
    blocks = u_icache.accepted - blocks;
    committed = u_monitor.committed_blocks - committed;
    trained = u_monitor.trained_records - trained;
    events = u_monitor.events_of("train_drop") - events;
    tagged_alt = dut.u_model_check.model.stat_tagged_alt - tagged_alt;
    tagged_alt_share = (trained == 0) ? 0.0 : 100.0 * real'(tagged_alt) / real'(trained);
    committed_rate = real'(committed) / real'(cycles);
    fetched_rate = real'(blocks) / real'(cycles);
    drop = (trained == 0) ? 100.0 : 100.0 * real'(refused) / real'(trained);
    $display(
        "full_load: %0d cycles, %0d blocks fetched (%.3f per cycle), %0d committed (%.3f per cycle)",
        cycles, blocks, fetched_rate, committed, committed_rate);
    $display(
        "full_load: %0d refusals for %0d trained records (%.3f%%, target below 1%%), %0d counted by train_drop",
        refused, trained, drop, events);
    $display("full_load: %0d rightly predicted branches retired without a resolve",
             u_backend.right_unresolved);
    $display("full_load: %0d trained records (%.1f%%) had a tagged provider and a tagged alternate",
             tagged_alt, tagged_alt_share);

    // Require the pattern to reach the case that it was built for
    if (load_program == "cond_ring_skip" && tagged_alt_share < 50.0)
      tb_error($sformatf(
               "only %.1f%% of the trained records had a tagged alternate, at least 50%% needed",
               tagged_alt_share
               ));
    if (committed_rate < 0.99 || fetched_rate < 0.99)
      tb_error($sformatf(
               "load below one block per cycle: %.3f fetched, %.3f committed",
               fetched_rate,
               committed_rate
               ));
    if (trained == 0) tb_error("no record trained in the window");
    if (drop >= 1.0)
      tb_error($sformatf("%.3f%% of training updates dropped, target below 1%%", drop));
    drain();
  endtask

  // Input of the skip ring's full-load tests, held to its terms in every cycle after reset:
  // fetch ready, and every block taken by the decoder in the cycle after its transfer
  logic   load_watch = 1'b0;
  longint load_ready_low = 0;
  longint load_late_decodes = 0;
  longint load_accepted_seen = 0;

  // Check at the falling edge, after the models' step. Without I-cache latency, the one block
  // that may still wait for the decoder is the one taken at the last rising edge.
  always @(negedge clk_i) begin
    if (load_watch && rst_ni && running && cycle > reset_release) begin
      if (!u_icache.ready_q) load_ready_low++;
      if (u_icache.pending.size() != 0 || u_icache.ready.size() > 1 ||
          (u_icache.ready.size() == 1 && (u_icache.accepted == load_accepted_seen ||
                                          u_icache.ready[0].seq != u_icache.next_seq - 1)))
        load_late_decodes++;
    end
    load_accepted_seen = u_icache.accepted;
  end

  // Read EVENT[12] and EVENT[11], and the cycle after each read
  task automatic read_load_counters(output logic [31:0] drops, output logic [31:0] commits,
                                    output longint drops_at, output longint commits_at);
    apb_read(RegEvent + 12'(4 * 12), drops);
    drops_at = cycle;
    apb_read(RegEvent + 12'(4 * 11), commits);
    commits_at = cycle;
  endtask

  // Training refusals under full load on the ring of build_rvc_ring_skip (full_load_skip) or the
  // two rings of build_shared_rings (load_shared_rings) with +pairs branch pairs, 30 by default.
  // +require_moved fails a window in which no bimodal write met a row that another write changed
  // after the block's lookup. Every instruction executes in +execute cycles, or in +execute to +execute_max cycles at
  // random. The warm-up ends after 400 cycles without a repair, and the 3,000-cycle window is
  // measured with EVENT[12], EVENT[11] and the retired branches.
  task automatic test_full_load_window();
    localparam int Window = 3000;
    localparam int Quiet = 400;
    localparam longint WarmLimit = 200000;
    int execute;
    int execute_max;
    int pairs;
    longint refused[LoadQueues];
    string queues;
    longint warm_start;
    longint quiet_from;
    longint repairs;
    longint window_start;
    logic [31:0] ctrl;
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    logic [31:0] commits_before;
    logic [31:0] commits_after;
    longint drops_read;
    longint commits_read;
    longint drops_span;
    longint commits_span;
    longint fetched;
    longint branches;
    longint records;
    longint net_refusals;
    longint window_repairs;
    longint unit_repairs;
    longint tagged_alt;
    longint bim_writes;
    longint bim_moved;
    longint bim_errors;
    longint drops;
    longint commits;
    real fetched_rate;
    real committed_rate;
    real drop;
    if (!$value$plusargs("execute=%d", execute) || execute < 1) execute = 1;
    if (!$value$plusargs("execute_max=%d", execute_max) || execute_max < execute)
      execute_max = execute;
    if (!$value$plusargs("pairs=%d", pairs) || pairs < 1) pairs = 30;

    // Keep fetch ready, decode in the cycle after the transfer, set the execution time
    u_icache.stall_percent = 0;
    u_icache.latency = 0;
    u_backend.execute_min = execute;
    u_backend.execute_max = execute_max;
    u_backend.resolve_min = execute;
    u_backend.resolve_max = execute_max;
    u_backend.right_resolve_percent = 30;
    if (test_name == "load_shared_rings") build_shared_rings(150000, pairs);
    else build_rvc_ring_skip(48, 400000);
    load_watch = 1'b1;
    start_program(1'b0);
    if (test_name == "load_shared_rings")
      $display(
          "%s: rings of %0d regions at PC 400000 and 402000 with shared bimodal counters, %0d to %0d-cycle execution, warming up",
          test_name,
          pairs,
          execute,
          execute_max
      );
    else
      $display(
          "%s: ring of 48 regions from 400000, %0d to %0d-cycle execution, warming up",
          test_name,
          execute,
          execute_max
      );

    // Warm up until no repair has come for 400 cycles
    warm_start = cycle;
    quiet_from = cycle;
    repairs = repairs_total();
    while (cycle - quiet_from < Quiet && cycle - warm_start < WarmLimit) begin
      @(posedge clk_i);
      if (repairs_total() != repairs) begin
        repairs = repairs_total();
        quiet_from = cycle;
      end
    end
    if (cycle - quiet_from < Quiet)
      tb_error($sformatf("warm-up: a repair in every 400 cycles for %0d cycles", WarmLimit));
    $display("%s: warm-up ends in cycle %0d, %0d repairs, %0d instructions retired", test_name,
             cycle, repairs, u_backend.retire_next);

    // CTRL must still hold its reset value
    apb_read(RegCtrl, ctrl);
    $display("%s: CTRL %08h", test_name, ctrl);
    if (ctrl != 32'h0000_005f) tb_error($sformatf("CTRL reads %08h, reset value 0000005f", ctrl));

    // Open the window: counters first, then the testbench's own counts
    window_start = cycle;
    fetched = u_icache.accepted;
    branches = u_backend.retired_branches;
    records = u_monitor.trained_records;
    repairs = repairs_total();
    unit_repairs = u_monitor.events_of("mispredict") + u_monitor.events_of("correction") +
        u_monitor.events_of("be_redirect");
    tagged_alt = dut.u_model_check.model.stat_tagged_alt;
    bim_writes = dut.u_model_check.model.stat_bim_writes;
    bim_moved = dut.u_model_check.model.stat_bim_moved;
    bim_errors = dut.u_model_check.model.errors[mbp_model_pkg::ChkBim];
    net_refusals = 0;
    refused = '{default: 0};
    fork
      read_load_counters(drops_before, commits_before, drops_read, commits_read);
      repeat (Window) begin
        @(posedge clk_i);
        net_refusals += $countones(dut.train_drop.valid);
        for (int q = 0; q < LoadQueues; q++) if (dut.train_drop.valid[q]) refused[q]++;
      end
    join

    // Close it the same way, so each counter spans the same number of cycles
    fetched = u_icache.accepted - fetched;
    branches = u_backend.retired_branches - branches;
    records = u_monitor.trained_records - records;
    window_repairs = repairs_total() - repairs;
    unit_repairs = u_monitor.events_of("mispredict") + u_monitor.events_of("correction") +
        u_monitor.events_of("be_redirect") - unit_repairs;
    tagged_alt = dut.u_model_check.model.stat_tagged_alt - tagged_alt;
    bim_writes = dut.u_model_check.model.stat_bim_writes - bim_writes;
    bim_moved = dut.u_model_check.model.stat_bim_moved - bim_moved;
    bim_errors = dut.u_model_check.model.errors[mbp_model_pkg::ChkBim] - bim_errors;
    drops_span = drops_read;
    commits_span = commits_read;
    read_load_counters(drops_after, commits_after, drops_read, commits_read);
    drops_span   = drops_read - drops_span;
    commits_span = commits_read - commits_span;
    load_watch   = 1'b0;
    if (drops_span != Window || commits_span != Window)
      tb_error($sformatf(
               "counter reads span %0d and %0d cycles, not %0d", drops_span, commits_span, Window));

    drops = longint'(drops_after - drops_before);
    commits = longint'(commits_after - commits_before);
    fetched_rate = real'(fetched) / real'(Window);
    committed_rate = real'(commits) / real'(Window);
    drop = (branches == 0) ? 100.0 : 100.0 * real'(drops) / real'(branches);
    queues = "";
    for (int q = 0; q < LoadQueues; q++)
      if (refused[q] != 0) queues = {queues, $sformatf(" %s %0d", load_queue_name(q), refused[q])};
    $display(
        "%s: %0d cycles from cycle %0d, %0d blocks fetched (%.3f per cycle), EVENT[11] %0d committed (%.3f per cycle)",
        test_name, Window, window_start, fetched, fetched_rate, commits, committed_rate);
    $display(
        "%s: %0d branches retired and trained (%0d records handed to training), EVENT[12] %0d refusals, %.3f%% per trained branch (target below 1%%), %0d on the train_drop net",
        test_name, branches, records, drops, drop, net_refusals);
    $display("%s: train_drop refusals by queue:%s", test_name, (queues == "") ? " none" : queues);
    $display(
        "%s: %0d repairs in the window (%0d mispredict, correction and redirect events), %0d with a tagged provider and a tagged alternate",
        test_name, window_repairs, unit_repairs, tagged_alt);
    $display(
        "%s: %0d bimodal writes checked by the model against the row as it stands, %0d of them on a row changed after the lookup, %0d off the model",
        test_name, bim_writes, bim_moved, bim_errors);
    $display(
        "%s: since reset, %0d cycles with fetch ready low, %0d blocks not decoded in the cycle after their transfer",
        test_name, load_ready_low, load_late_decodes);

    if (load_ready_low != 0 || load_late_decodes != 0)
      tb_error("the input left its terms: fetch not ready or a block decoded late");
    if (window_repairs != 0 || unit_repairs != 0)
      tb_error($sformatf("%0d repairs in the measured window", window_repairs + unit_repairs));
    if (committed_rate < 0.99 || fetched_rate < 0.99)
      tb_error($sformatf(
               "load below one block per cycle: %.3f fetched, %.3f committed",
               fetched_rate,
               committed_rate
               ));
    if (branches == 0) tb_error("no branch trained in the window");

    // Require bimodal writes on the shared rings, so the model's row check has work
    if (test_name == "load_shared_rings" && bim_writes == 0)
      tb_error("no bimodal write in the window");
    if ($test$plusargs("require_moved") && bim_moved == 0)
      tb_error("no bimodal write in the window met a row changed after its block's lookup");
    if (bim_errors != 0)
      tb_error($sformatf("%0d bimodal writes in the window differ from the model", bim_errors));

    // Require one branch per block on the shared rings, every block ending in a branch
    if (test_name == "load_shared_rings" && (branches < Window - Window / 100 ||
                                             branches > Window + Window / 100))
      tb_error($sformatf(
               "%0d branches trained in the window, %0d expected within 1%%", branches, Window));
    if (drop >= 1.0)
      tb_error($sformatf(
               "%.3f%% of the trained branches had an operation refused, target below 1%%", drop));
    drain();
  endtask

  // A loop branch that is taken at random from one history, so that its provider entry sits at
  // a saturated counter while an older instance that mispredicted still waits to train. The
  // held branch at the head of each block keeps the block from committing for 24 cycles, and the
  // younger instances predicted in that time read the counter from before the older one trained.
  // A second phase clears CTRL.TAGE_EN to reach the same case on the bimodal counter.
  task automatic test_filter_in_flight();
    int records;
    int unsigned tag_live;
    int unsigned bim_live;
    if (!$value$plusargs("records=%d", records)) records = 12000;
    fast_models();
    build_saturating_loop(90, 2 * records + 4000);
    u_backend.resolve_latency_at[label["hold"]] = 24;
    start_program(1'b0);

    // Run with every table
    $display("filter_in_flight: %0d instructions with the tagged tables", records);
    run_until(records, 400000);
    tag_live = dut.u_model_check.model.stat_tag_filtered_live;
    bim_live = dut.u_model_check.model.stat_bim_filtered_live;
    $display(
        "filter_in_flight: %0d tagged updates and %0d bimodal steps left out that the row as training reads it would still change, %0d mispredicts",
        tag_live, bim_live, u_backend.path_mispredicts);
    if (tag_live == 0)
      tb_error("filter_in_flight: no left-out tagged update met a counter that had moved");

    // Run on the bimodal table alone
    $display("filter_in_flight: %0d more instructions with CTRL.TAGE_EN clear", records);
    apb_write(RegCtrl, ctrl_with_pf(32'h0000_001d));
    run_until(2 * records, 400000);
    drain();
    bim_live = dut.u_model_check.model.stat_bim_filtered_live - bim_live;
    $display(
        "filter_in_flight: %0d bimodal steps left out that the row as training reads it would still change, %0d mispredicts in all",
        bim_live, u_backend.path_mispredicts);
    if (bim_live == 0)
      tb_error("filter_in_flight: no left-out bimodal step met a counter that had moved");
  endtask

  // Walked indirect exits: eight handlers behind one dispatch branch, each twice in a row, so
  // that the first visit overrides the micro-BTB's cached target and the second confirms it.
  // The handlers return through a shared chain of 12 jumps, which keeps training ahead of
  // prediction, so the FTQ has room, and every block of the loop fits in the micro-BTB.
  task automatic walked_bubbles();
    fast_models();
    build_dispatch(8, 1'b0, 12);
    for (int h = 0; h < 8; h++) begin
      indirect_order[label["dispatch"]].push_back(h);
      indirect_order[label["dispatch"]].push_back(h);
    end
    program_walk(ProgramBase, 50000);
    frozen = 1'b0;
    u_backend.retire_enable = 1'b1;
    start_program(1'b0);
    void'(vpc_checked());
    $display("bubbles: walked indirect exits, eight handlers each twice in a row, warming up");
    run_until(20000, 300000);
    bubble_measure = 1'b1;
    run_until(40000, 300000);
    bubble_measure = 1'b0;
    drain();
    vpc_figures();

    $display("bubbles: %0d walks met a full FTQ, whose cycles are not counted as bubbles",
             bubble_full_walks);
    $display(
        "bubbles: per walked indirect exit, by winning virtual slot: walks, bubbles, lookup repeats, decision cycle, walks above the requirement's rule, walks above the guide");
    for (int k = 0; k <= VpcSlots; k++) begin
      string name;
      name = (k == VpcSlots) ? "none" : $sformatf("%0d", k);
      for (int kind = 0; kind < 3; kind++) begin
        walk_bubbles_t w;
        w = walk_bubbles[k][kind];
        if (w.walks == 0) continue;
        $display(
            "bubbles: slot %4s %s: %5d walks %6.3f bubbles %6.3f repeats decided in %5.2f, %0d above the rule (worst +%0d), %0d above the guide",
            name,
            (kind == WalkConfirmed) ? "confirmed micro-BTB target" : (kind == WalkOverridden) ? "overridden target" : "confirmed BTB target",
            w.walks, real'(w.bubbles) / real'(w.walks), real'(w.replays) / real'(w.walks),
            real'(w.decision) / real'(w.walks), w.over, w.worst_over, w.over_guide);
      end
      if (walk_bubbles[k][WalkConfirmed].over != 0)
        tb_error($sformatf(
                 "bubbles: %0d walks confirming a micro-BTB target at slot %s cost more than their lookup repeats",
                 walk_bubbles[k][WalkConfirmed].over,
                 name
                 ));
      if (walk_bubbles[k][WalkOverridden].over != 0)
        tb_error($sformatf(
                 "bubbles: %0d overriding walks at slot %s cost more than the decision cycle minus one",
                 walk_bubbles[k][WalkOverridden].over,
                 name
                 ));
      if (k < VpcSlots && (walk_bubbles[k][WalkConfirmed].walks == 0 ||
                           walk_bubbles[k][WalkOverridden].walks == 0))
        tb_error($sformatf(
                 "bubbles: slot %0d has %0d confirming and %0d overriding walks, needs both",
                 k,
                 walk_bubbles[k][WalkConfirmed].walks,
                 walk_bubbles[k][WalkOverridden].walks
                 ));
    end
  endtask

  task automatic test_dr01();
    build_dr01(30000);
    u_backend.hook_pc = label["after"];
    u_backend.hook_every = 7;
    start_program(1'b0);
    run_until(25000, 200000);
    drain();
    $display(
        "dr01: %0d redirects after slot 0, %0d interrupted commits, %0d of them trained slot 0",
        u_backend.hook_fired, u_monitor.cut_commits, u_monitor.cut_trained);
    if (u_backend.hook_fired < 10) tb_error("dr01: too few mid-block redirects");
    if (u_monitor.cut_trained < u_backend.hook_fired - 2)
      tb_error("dr01: interrupted blocks did not train slot 0");
  endtask

  task automatic test_dr02();
    build_dr02(30000);
    u_backend.pair_mode = 1'b1;
    u_backend.wrong_flip_percent = 100;
    u_backend.late_resolve_percent = 60;
    u_decoder.stale_percent = 100;
    start_program(1'b0);
    run_until(25000, 200000);
    drain();
    $display("dr02: %0d same-cycle mispredict pairs, %0d late resolves beyond the exit",
             u_backend.same_cycle_pairs, u_backend.late_sent);
    if (u_backend.same_cycle_pairs < 4) tb_error("dr02: too few same-cycle pairs");
    if (u_backend.late_sent < 2) tb_error("dr02: too few late resolves");
  endtask

  // Read STATUS with the setup phase in the given cycle after reset and every third cycle on
  task automatic read_status_from(input longint first_setup, input int reads);
    logic [31:0] status;
    for (int k = 0; k < reads; k++) begin
      do @(negedge clk_i); while (cycle - reset_release < first_setup + 3 * k - 1);
      apb_read(RegStatus, status);
      $display("reset: STATUS %08h from the read set up in cycle %0d", status, first_setup + 3 * k);
    end
  endtask

  task automatic test_dr03();
    build_loops(40000);
    start_program(1'b1);
    run_until(5000, 50000);
    for (int r = 0; r < 3; r++) begin
      repeat ($urandom_range(300, 20)) @(posedge clk_i);
      apply_reset($urandom_range(5, 1), r != 1, next_record_pc(), next_record_pc());

      // Offer fetch ready from the release on when no redirect is held
      if (r == 1) u_icache.ready_q = 1'b1;

      // Set up reads in every cycle from 125 to 133 over the three resets
      read_status_from(125 + r, 3);
      run_until(u_backend.retire_next + 5000, 50000);
    end
    drain();
    $display(
        "dr03: %0d and %0d STATUS reads set up in cycles %0d and %0d, %0d quiet resets (%0d with fetch ready through the walk), %0d redirects held through the walk",
        status_reads_at_end[0], status_reads_at_end[1], LastInitSetup, LastInitSetup + 1,
        quiet_resets, quiet_ready_resets, held_resets);
    if (status_reads_at_end[0] == 0 || status_reads_at_end[1] == 0)
      tb_error("dr03: no STATUS read on one side of the walk's end");
    if (quiet_ready_resets == 0)
      tb_error("dr03: no reset without a redirect or flush and with fetch ready through the walk");
    if (held_resets == 0) tb_error("dr03: no redirect held through the walk");
  endtask

  task automatic test_dr04();
    build_dr04(24, 10000);
    for (int k = 0; k < 24; k++) chain_start.push_back(region(2 * k));
    start_program(1'b0);
    while (u_backend.retire_next < 8000) begin
      @(posedge clk_i);
      if (u_backend.redirect_q.valid && u_backend.redirect_q.flush == FlushFencei) begin
        foreach (chain_start[k]) chain_seen[chain_start[k]] = 1'b0;
        flush_epoch++;
      end
    end
    drain();
    $display("dr04: %0d FENCE.I redirects, %0d context flushes", flush_epoch, u_monitor.events_of(
             "context_flush"));
    if (flush_epoch < 3) tb_error("dr04: too few fences");
  endtask

  task automatic test_dr07();
    build_dr07(20000);
    u_backend.resolve_latency_at[label["branch"]] = 40;
    start_program(1'b0);
    run_until(15000, 200000);
    drain();
    $display("dr07: limit shown %0d times, %0d repairs after another wrong path skipped",
             ras_shown, ras_skipped);
    if (ras_shown < 1) tb_error("dr07: the wrong path never overwrote the caller's entry");
  endtask

  task automatic test_dr08();
    build_dr08(20000);
    u_monitor.watch_pc = label["branch"];
    start_program(1'b0);
    apb_write(RegCtrl, ctrl_with_pf(32'h0000_001d));
    run_until(15000, 200000);
    drain();
    $display(
        "dr08: branch trained %0d times (%0d steps left out by their metadata), %0d steps written in %0d writes, counter %0d, %0d writes off the model, %0d operations never written",
        u_monitor.watch_trained, u_monitor.watch_skipped, u_monitor.watch_steps,
        u_monitor.watch_writes, u_monitor.watch_written, u_monitor.watch_mismatches,
        u_monitor.watch_unwritten());
    if (u_monitor.watch_trained < 100) tb_error("dr08: too few trainings of the branch");
    if (u_monitor.watch_mismatches != 0)
      tb_error($sformatf(
               "dr08: %0d writes of the bimodal counter differ from the training model",
               u_monitor.watch_mismatches
               ));
    if (u_monitor.watch_unwritten() != 0)
      tb_error($sformatf(
               "dr08: %0d bimodal operations on the branch's row were never written",
               u_monitor.watch_unwritten()
               ));
  endtask

  // The model checks every bimodal write. A block whose first conditional left out its step
  // and whose operation linked behind an older one must leave that counter as the older one
  // wrote it.
  task automatic test_linked_left_out();
    int unsigned linked;
    build_linked_left_out(20000);
    start_program(1'b0);
    $display("linked_left_out: two conditionals in one region, running 15000 instructions");
    run_until(15000, 200000);
    drain();
    linked = dut.u_model_check.model.stat_bim_linked_left;
    $display(
        "linked_left_out: %0d linked bimodal operations with a left-out step that the row they took over would take, %0d linked in all",
        linked, dut.u_model_check.model.stat_bim_linked);
    if (linked == 0)
      tb_error("linked_left_out: no linked operation met a left-out step on a moved counter");
  endtask

  task automatic test_after_commit();
    build_dr01(30000);
    u_backend.hook_pc = region(2) - 4;
    u_backend.hook_every = 5;
    start_program(1'b0);
    run_until(25000, 200000);
    drain();
    $display("after_commit: %0d redirects right after a committed taken exit",
             u_backend.hook_fired);
    if (u_backend.hook_fired < 10) tb_error("after_commit: too few redirects");
  endtask

  // Count the corrections the decoder has sent
  function automatic longint corrections_total();
    longint total;
    total = 0;
    foreach (u_decoder.corrections[k]) total += u_decoder.corrections[k];
    return total;
  endfunction

  // Redirect after reset once corrections have added taken exits, before anything retires
  task automatic test_redirect_first();
    longint corrected;
    longint earlier;
    longint start;
    build_dr07(40000);
    start_program(1'b0);
    corrected = 0;
    for (int r = 0; r < 6; r++) begin
      if (r != 0) apply_reset($urandom_range(4, 1), 1'b0, next_record_pc(), next_record_pc());
      // Hold retirement until the decoder has corrected three blocks
      u_backend.retire_enable = 1'b0;
      earlier = corrections_total();
      start = cycle;
      while (corrections_total() < earlier + 3 && cycle - start < 2000) @(posedge clk_i);
      $display("redirect_first: round %0d, %0d corrections before the redirect in cycle %0d", r,
               corrections_total() - earlier, cycle);
      if (corrections_total() > earlier) corrected++;
      // Redirect, every second time into a new context, then retire again
      u_backend.redirect_new_context = r % 2 == 1;
      u_backend.redirect_request = 1'b1;
      while (u_backend.redirect_request) @(posedge clk_i);
      u_backend.retire_enable = 1'b1;
      u_backend.last_retire_cycle = cycle;
      run_until(u_backend.retire_next + 2000, 100000);
    end
    drain();
    $display("redirect_first: %0d redirects before the first retirement, %0d after corrections",
             u_backend.first_redirects, corrected);
    if (u_backend.first_redirects != 6 || corrected != 6)
      tb_error(
          "redirect_first: not every round redirected after corrections and before a retirement");
  endtask

  // Two new jumps in back-to-back blocks after a fence left one invalid way with old usefulness
  task automatic test_btb_merge();
    build_btb_merge(40, 30, 12000);
    u_backend.resolve_latency_at[label["slow"]] = 60;
    start_program(1'b0);
    run_until(10000, 200000);
    drain();
    $display("btb_merge: %0d BTB writes placed two entries in one way, %0d context flushes",
             dut.u_model_check.model.stat_btb_replaced, u_monitor.events_of("context_flush"));
    if (u_monitor.events_of("context_flush") == 0) tb_error("btb_merge: the fence flushed nothing");
    if (dut.u_model_check.model.stat_btb_replaced == 0)
      tb_error(
          "btb_merge: no write placed an entry in the way that its own earlier operation took");
  endtask

  task automatic test_straddle();
    build_straddle(30000);
    start_program(1'b0);
    run_until(25000, 200000);
    drain();
    $display("straddle: %0d straddling fetch targets", u_icache.straddles);
    if (u_icache.straddles < 50) tb_error("straddle: too few straddling blocks");
  endtask

  task automatic test_three();
    build_three(20000);
    start_program(1'b0);
    run_until(15000, 200000);
    drain();
    $display("three: %0d committed blocks trained three records", u_monitor.three_record_blocks);
    if (u_monitor.three_record_blocks < 1) tb_error("three: no block trained three records");
  endtask

  task automatic test_coroutine();
    build_coroutine(20000);
    start_program(1'b0);
    run_until(15000, 200000);
    drain();
    $display("coroutine: %0d mispredicts on the true path, %0d missed returns corrected",
             u_backend.path_mispredicts, u_decoder.corrections[CorrMissedRet]);
  endtask

  task automatic test_patch();
    build_patch(4000, 12000);
    u_backend.redirect_at_record = int'(label["patch_record"]);
    start_program(1'b0);
    run_until(11000, 200000);
    drain();
    $display("patch: %0d false hits and %0d wrong direct targets corrected",
             u_decoder.corrections[CorrFalseHit], u_decoder.corrections[CorrWrongTarget]);
    if (u_decoder.corrections[CorrFalseHit] == 0 || u_decoder.corrections[CorrWrongTarget] == 0)
      tb_error("patch: stale entries gave no false hit or no wrong direct target");
  endtask

  task automatic test_random();
    int records;
    int resets;
    int latency;
    if (!$value$plusargs("records=%d", records)) records = 15000;
    if (!$value$plusargs("resets=%d", resets)) resets = 2;
    if (!$value$plusargs("indirect_percent=%d", indirect_percent)) indirect_percent = 4;
    build_random(48, records + 10000);
    u_icache.stall_percent = 30;
    u_icache.latency = 1 + $urandom_range(2);

    // A long I-cache latency fills the FTQ behind the fetch-target port
    if ($value$plusargs("icache_latency=%d", latency)) u_icache.latency = latency;
    u_backend.resolve_min = 1;
    u_backend.resolve_max = 24;
    u_backend.trap_per_mille = 4;
    u_backend.asid_change_percent = 25;
    u_backend.flush_percent = 10;
    u_decoder.stale_percent = 50;
    u_backend.sparse_lanes = 1'b1;
    u_backend.redirect_resolve_percent = 50;
    start_program(1'b0);
    for (int r = 0; r < resets; r++) begin
      run_until((r + 1) * records / (resets + 1), 400000);
      apply_reset($urandom_range(4, 1), r % 2 == 0, next_record_pc(), next_record_pc());
    end
    run_until(records, 400000);
    drain();
    if (indirect_percent > 4) begin
      if (vpc_checked()) vpc_figures();
      $display(
          "random: %0d indirect mispredicts on the true path, %.2f per thousand instructions",
          u_backend.path_indirect_mispredicts,
          1000.0 * real'(u_backend.path_indirect_mispredicts) / real'(u_backend.retired_total));
    end
  endtask

  task automatic test_trace();
    string trace_file;
    string image_file;
    int records;
    int count;
    real drop;
    longint start_cycle;
    longint start_blocks;
    longint cycles;
    tb_icache_stats_t start_stats;
    if (!$value$plusargs("trace=%s", trace_file) || !$value$plusargs("image=%s", image_file)) begin
      tb_error("trace test needs +trace= and +image=");
      return;
    end
    count = load_trace(trace_file, image_file);
    if (count == 0) begin
      tb_error($sformatf("cannot read %s or %s", trace_file, image_file));
      return;
    end
    if (!$value$plusargs("records=%d", records) || records > count - 1) records = count - 1;
    $display("trace: %s, %0d records, image %0d bytes at %h", program_name, count,
             2 * image.size(), image_base);
    start_program(1'b0);
    dispatch_bubbles = $test$plusargs("dispatch_bubbles");
    if ($test$plusargs("vpc_off")) begin
      $display("trace: VPC off");
      apb_write(RegCtrl, ctrl_with_pf(CtrlNoVpc));
    end
    start_cycle  = cycle;
    start_blocks = u_icache.accepted;
    start_stats  = u_icache.stats;
    run_until(records, 40 * records);
    cycles = cycle - start_cycle;
    $display("trace: %s: %.3f fetch blocks per cycle, %.3f instructions per cycle over %0d cycles",
             program_name, real'(u_icache.accepted - start_blocks) / real'(cycles),
             real'(u_backend.retired_total) / real'(cycles), cycles);
    icache_figures(program_name, start_stats, cycles, u_icache.accepted - start_blocks,
                   u_backend.retired_total);
    dispatch_bubbles = 1'b0;
    drain();
    refusal_events();
    if ($test$plusargs("dispatch_bubbles")) report_dispatch_bubbles();
    $display(
        "trace: %s: %0d indirect mispredicts on the true path, %.2f per thousand instructions with VPC %s",
        program_name, u_backend.path_indirect_mispredicts,
        1000.0 * real'(u_backend.path_indirect_mispredicts) / real'(u_backend.retired_total),
        $test$plusargs("vpc_off") ? "off" : "on");
    drop = (u_monitor.trained_records == 0) ? 0.0 :
        100.0 * real'(u_monitor.events_of("train_drop")) / real'(u_monitor.trained_records);
    $display("trace: %s: %0d instructions in %0d cycles, %0d mispredicts on the true path",
             program_name, u_backend.retired_total, cycle, u_backend.path_mispredicts);
    $display(
        "trace: %s: %0d conditional mispredicts on the true path, %.3f per thousand instructions",
        program_name, u_backend.path_cond_mispredicts,
        1000.0 * real'(u_backend.path_cond_mispredicts) / real'(u_backend.retired_total));
    $display("trace: %s: %0d training drops for %0d trained records (%.3f%%, target below 1%%)",
             program_name, u_monitor.events_of("train_drop"), u_monitor.trained_records, drop);
    if ($test$plusargs("drop_target") && drop >= 1.0)
      tb_error($sformatf("%.3f%% of training updates dropped, target below 1%%", drop));
`ifndef MBP_GATE_NETLIST
    u_backlog.report(program_name);
`endif
    mp_figures();
  endtask


  // The FTQ refusal events are events 22 and 23 of a design that has them. Their registers are
  // held to the pulses seen since reset. The reference model keeps no count of FTQ events.
  task automatic refusal_events();
    logic [31:0] refuse;
    logic [31:0] refuse_train;
    logic [31:0] full_train;
    if (NumEvents < 24) begin
      $display(
          "trace: %s: ftq_refuse and ftq_refuse_train are not events of this design (%0d events), not reported",
          program_name, NumEvents);
      return;
    end
    apb_read(RegEvent + 12'(4 * 22), refuse);
    apb_read(RegEvent + 12'(4 * 23), refuse_train);
    $display("trace: %s: ftq_refuse %0d, ftq_refuse_train %0d", program_name, refuse, refuse_train);

    // Event 24 counts the refusals with the queue full and a committed block untrained
    if (NumEvents >= 25) begin
      apb_read(RegEvent + 12'(4 * 24), full_train);
      $display("trace: %s: ftq_full_train %0d", program_name, full_train);
      if (full_train != 32'(full_train_pulses))
        tb_error($sformatf(
                 "trace: ftq_full_train reads %0d, %0d pulses seen", full_train, full_train_pulses
                 ));
      if (full_train > refuse_train)
        tb_error($sformatf(
                 "trace: ftq_full_train %0d above ftq_refuse_train %0d", full_train, refuse_train));
    end
    if (refuse != 32'(refuse_pulses) || refuse_train != 32'(refuse_train_pulses))
      tb_error($sformatf(
               "trace: ftq_refuse and ftq_refuse_train read %0d and %0d, %0d and %0d pulses seen",
               refuse,
               refuse_train,
               refuse_pulses,
               refuse_train_pulses
               ));
    if (refuse_train > refuse)
      tb_error($sformatf("trace: ftq_refuse_train %0d above ftq_refuse %0d", refuse_train, refuse));
  endtask

  // ---------------------------------------------------------------------------
  // Merge-point tests
  // ---------------------------------------------------------------------------

  // Merge points found, hints sent and how many hinted merge points were right
  function automatic void mp_figures();
    real share;
    share = (hints_right + hints_wrong == 0) ? 0.0 :
            100.0 * real'(hints_right) / real'(hints_right + hints_wrong);
    $display("%s: %0d merges found, %0d episodes abandoned, %0d hints sent", test_name,
             u_monitor.events_of("merge_found"), u_monitor.events_of("episode_abandoned"),
             u_monitor.events_of("hint_sent"));
    $display("%s: %0d hinted branches retired, merge point right for %0d of %0d followed (%.1f%%)",
             test_name, hints_retired, hints_right, hints_right + hints_wrong, share);
    $display("%s: update list %0d allocations, %0d confidence rises, %0d falls, %0d drops",
             test_name, dut.u_model_check.model.mpp.stat_allocs, u_monitor.events_of("mp_conf_up"),
             u_monitor.events_of("mp_conf_down"), u_monitor.events_of("update_drop"));

    // Break the drops down by reason and hold the reasons to the unit's counts
    dut.u_model_check.model.mpp.print_drops(test_name);
    if (dut.u_model_check.model.mpp.drop_total() != u_monitor.events_of("update_drop"))
      tb_error($sformatf(
               "%s: the model gives reasons for %0d update-list drops, the unit counted %0d",
               test_name,
               dut.u_model_check.model.mpp.drop_total(),
               u_monitor.events_of(
                   "update_drop"
               )
               ));
  endfunction

  // Threshold 1.0 cycle makes every conditional slow, so medium confidence picks merge points
  task automatic mp_favour_merge();
    apb_write(RegLatency, 32'h0003_0010);
    apb_write(RegHint, 32'h0000_0000);
  endtask

  task automatic mp_require(input string what, input longint value, input longint least);
    $display("%s: %s %0d (at least %0d)", test_name, what, value, least);
    if (value < least) tb_error($sformatf("%s: %s %0d, below %0d", test_name, what, value, least));
  endtask

  // Inserts that replace an entry a hinted branch still waits on, and inserts that meet a
  // confidence update on one entry in one cycle
  task automatic test_mp_dr09();
    // Slow streams hold the correct path back, so it retires in full groups after the last
    // beat and the next instance of a branch retires right behind the merge of the last
    build_hammocks('{1, 2}, '{0, 0}, '{"", "TTN"}, 30000);
    fast_models();
    u_backend.stream_beat_gap = 20;
    start_program(1'b0);
    mp_favour_merge();
    run_until(25000, 200000);
    drain();
    mp_figures();
    mp_require("inserts into an entry that a sent hint used",
               dut.u_model_check.model.mpp.stat_insert_race, 1);
    mp_require("drops of generation-changed candidates",
               dut.u_model_check.model.mpp.stat_drops[mbp_model_pkg::DropCandGen], 1);
    mp_require("insert and confidence update on one entry in one cycle",
               dut.u_model_check.model.mpp.stat_drops[mbp_model_pkg::DropOutInsert], 1);
  endtask

  // Streams that break the port rule, and merges on short hammocks
  task automatic test_mp_dr10();
    build_hammocks('{1, 2, 1, 3, 2, 1, 4, 2}, '{0, 1, 2, 0, 0, 1, 0, 2},
                   '{"", "", "", "", "", "", "", ""}, 30000);
    u_backend.break_rule_percent = 30;
    u_backend.break_beat_gap = 8;
    u_backend.resolve_min = 6;
    u_backend.resolve_max = 16;
    start_program(1'b0);
    mp_favour_merge();
    run_until(25000, 200000);
    drain();
    mp_figures();
    mp_require("streams that broke the port rule", u_backend.broken_streams, 10);
    mp_require("episodes abandoned", u_monitor.events_of("episode_abandoned"), 10);
    mp_require("merges found", u_monitor.events_of("merge_found"), 50);
  endtask

  // An older branch mispredicts while the buffer still fills for a younger one
  task automatic test_mp_older();
    build_hammocks('{6, 3, 2, 4}, '{2, 0, 3, 0}, '{"", "", "", ""}, 30000);
    u_backend.resolve_latency_at[label["branch0"]] = 10;
    u_backend.resolve_latency_at[label["branch1"]] = 2;
    u_backend.resolve_latency_at[label["branch2"]] = 2;
    u_backend.resolve_latency_at[label["branch3"]] = 2;
    start_program(1'b0);
    mp_favour_merge();
    run_until(25000, 200000);
    drain();
    mp_figures();
    mp_require("older mispredicts while a younger episode filled",
               dut.u_model_check.model.mpp.stat_fill_older, 5);
  endtask

  // A merge at exactly the 100-instruction window, and hammocks one instruction longer
  task automatic test_mp_window();
    build_hammocks('{99, 100}, '{0, 0}, '{"", ""}, 40000);
    u_backend.resolve_latency_at[label["branch0"]] = 80;
    u_backend.resolve_latency_at[label["branch1"]] = 80;
    start_program(1'b0);
    mp_favour_merge();
    run_until(35000, 400000);
    drain();
    mp_figures();
    mp_require("merges at distance 100", dut.u_model_check.model.mpp.stat_window[0], 5);
    mp_require("episodes ended past the window", dut.u_model_check.model.mpp.stat_window[1], 5);
  endtask

  // ASID changes and fences while a stream is sent, an episode probes and the list holds entries
  task automatic test_mp_context();
    build_hammocks('{3, 2, 5, 1, 4, 2}, '{0, 3, 0, 2, 0, 1}, '{"", "", "", "", "", ""}, 40000);
    u_backend.trap_per_mille = 15;
    u_backend.trap_in_stream = 1'b1;
    u_backend.asid_change_percent = 50;
    u_backend.flush_percent = 40;
    start_program(1'b0);
    mp_favour_merge();
    run_until(35000, 400000);
    drain();
    mp_figures();
    mp_require("redirects while a stream was sent", u_backend.stream_traps, 5);
    mp_require("context flushes with a live episode", dut.u_model_check.model.mpp.stat_flush_live,
               3);
    mp_require("context flushes with live list entries",
               dut.u_model_check.model.mpp.stat_flush_list, 3);
  endtask

  // Every confidence and latency bucket under two threshold and weight settings, each with
  // UPDATE_MAX off and on
  task automatic test_mp_buckets();
    logic [31:0] settings[4] = '{32'h0002_0140, 32'h0004_01e0, 32'h0002_0140, 32'h0004_01e0};
    logic [31:0] controls[4] = '{32'h0000_001f, 32'h0000_001f, 32'h0000_003f, 32'h0000_003f};
    string patterns[$];
    int then_len[$];
    int else_len[$];
    string biased;
    biased = "";
    for (int i = 0; i < 97; i++) biased = {biased, ($urandom_range(9) == 0) ? "N" : "T"};
    for (int h = 0; h < 6; h++) begin
      then_len.push_back(2 + h % 3);
      else_len.push_back(h % 2);
      patterns.push_back((h / 2 == 0) ? "" : (h / 2 == 1) ? biased : "T");
    end
    build_hammocks(then_len, else_len, patterns, 90000);
    for (int h = 1; h < 6; h += 2)
      u_backend.resolve_latency_at[label[$sformatf("branch%0d", h)]] = 60;
    start_program(1'b0);
    foreach (settings[p]) begin
      int unsigned start_counts[3][2];
      int unsigned missing;
      apb_write(RegLatency, settings[p]);
      apb_write(RegCtrl, ctrl_with_pf(controls[p]));
      start_counts = dut.u_model_check.model.mpp.buckets;
      run_until((p + 1) * 20000, 400000);
      missing = 0;
      $display("%s: LATENCY %08h CTRL %08h: low %0d/%0d, medium %0d/%0d, high %0d/%0d (fast/slow)",
               test_name, settings[p], controls[p],
               dut.u_model_check.model.mpp.buckets[0][0] - start_counts[0][0],
               dut.u_model_check.model.mpp.buckets[0][1] - start_counts[0][1],
               dut.u_model_check.model.mpp.buckets[1][0] - start_counts[1][0],
               dut.u_model_check.model.mpp.buckets[1][1] - start_counts[1][1],
               dut.u_model_check.model.mpp.buckets[2][0] - start_counts[2][0],
               dut.u_model_check.model.mpp.buckets[2][1] - start_counts[2][1]);
      for (int c = 0; c < 3; c++)
      for (int l = 0; l < 2; l++)
      if (dut.u_model_check.model.mpp.buckets[c][l] == start_counts[c][l]) missing++;
      if (missing != 0)
        tb_error($sformatf(
                 "%s: %0d buckets not reached with LATENCY %08h CTRL %08h",
                 test_name,
                 missing,
                 settings[p],
                 controls[p]
                 ));
    end
    drain();
    mp_figures();
  endtask

  // Eight retirements per cycle with an episode probing and the update list full. The first
  // phase fills the table from long wrong paths. The second keeps 256 instructions in the
  // back end and resolves branches only in its oldest 224, so a branch resolves up to 28
  // cycles before it retires and its stream is short. The code is all 16-bit, so a fetch
  // block holds up to 16 instructions.
  task automatic test_mp_throughput();
    mbp_model_pkg::model_mpp m;
    longint start_cycle;
    longint start_retired;
    int unsigned start_eight;
    int unsigned start_probe;
    int unsigned start_full;
    int unsigned start_both;
    int unsigned start_abandoned;
    longint cycles;
    longint eight;
    longint both;
    int spacing;
    int taken_percent;
    int rob_limit;
    int window;
    int period;
    int branches;
    int reach;
    int filler;
    int latency;
    int sustained;
    logic rotation_mode;
    logic tage_on;
    // The rotation program is the default and runs on the bimodal table unless tage_on is
    // given. With rotation=0 the test runs overlapping branches taken at random, or once per
    // period, with TAGE on unless tage_off is given.
    if (!$value$plusargs("rotation=%d", branches)) branches = 36;
    rotation_mode = branches != 0;
    tage_on = rotation_mode ? $test$plusargs("tage_on") : !$test$plusargs("tage_off");
    if (!$value$plusargs("spacing=%d", spacing)) spacing = rotation_mode ? 4 : 14;
    if (!$value$plusargs("period=%d", period)) period = 0;
    if (!$value$plusargs("taken_percent=%d", taken_percent)) taken_percent = 4;
    if (!$value$plusargs("rob_limit=%d", rob_limit)) rob_limit = rotation_mode ? 200 : 256;
    if (!$value$plusargs("resolve_window=%d", window)) window = rotation_mode ? 120 : 224;
    if (!$value$plusargs("reach=%d", reach)) reach = rotation_mode ? 84 : 96;
    if (!$value$plusargs("filler=%d", filler)) filler = rotation_mode ? 150 : 0;
    if (!$value$plusargs("branch_latency=%d", latency)) latency = rotation_mode ? 1 : 0;
    if (!$value$plusargs("sustained=%d", sustained)) sustained = rotation_mode ? 400000 : 240000;
    if (rotation_mode)
      $display(
          "%s: %0d branches every %0d instructions taken one per pass in turn, reach %0d, %0d filler instructions, %s, %0d in the back end, resolves in the oldest %0d, %0d instructions sustained",
          test_name,
          branches,
          spacing,
          reach,
          filler,
          tage_on ? "TAGE on" : "bimodal table alone",
          rob_limit,
          window,
          sustained
      );
    else
      $display(
          "%s: branches every %0d instructions, %0d%% taken, period %0d, %0d in the back end, resolves in the oldest %0d",
          test_name,
          spacing,
          taken_percent,
          period,
          rob_limit,
          window
      );
    if (rotation_mode) build_rotation(branches, spacing, reach, sustained + 80000, filler);
    else build_overlap(64, spacing, 96, taken_percent, sustained + 80000, 1'b1, period);
    if (branches == 0) branches = 64;
    fast_models();

    // Fill the table: slow branches let the wrong path run past the merge
    for (int k = 0; k < branches; k++)
      u_backend.resolve_latency_at[label[$sformatf("branch%0d", k)]] = 16;
    start_program(1'b0);
    m = dut.u_model_check.model.mpp;
    mp_favour_merge();
    if (!tage_on) apb_write(RegCtrl, ctrl_with_pf(32'h0000_001d));
    run_until(60000, 400000);
    $display("%s: table filled after %0d cycles, %0d merges found", test_name, cycle,
             u_monitor.events_of("merge_found"));

    // Sustain eight retirements per cycle with the update list loaded
    u_backend.resolve_latency_at.delete();
    if (latency != 0)
      for (int k = 0; k < branches; k++)
        u_backend.resolve_latency_at[label[$sformatf("branch%0d", k)]] = latency;
    u_backend.rob_limit = rob_limit;
    u_backend.resolve_window = window;
    start_cycle = cycle;
    start_retired = u_backend.retired_total;
    start_eight = m.stat_eight_cycles;
    start_probe = m.stat_eight_probe;
    start_full = m.stat_eight_full;
    start_both = m.stat_eight_probe_full;
    start_abandoned = m.expected[mbp_model_pkg::EvAbandon];
    u_backend.short_retire = '{default: 0};
    u_backend.refetch_sum = 0;
    u_backend.refetch_count = 0;
    u_backend.refetch_max = 0;
    m.stat_eight_longest = 0;
    run_until(60000 + sustained, 4 * (60000 + sustained));
    cycles = cycle - start_cycle;
    eight  = m.stat_eight_cycles - start_eight;
    both   = m.stat_eight_probe_full - start_both;
    $display(
        "%s: sustained phase: %0d instructions in %0d cycles (%.3f per cycle), %0d cycles retired eight (%.3f)",
        test_name, u_backend.retired_total - start_retired, cycles,
        real'(u_backend.retired_total - start_retired) / real'(cycles), eight,
        real'(eight) / real'(cycles));
    $display("%s: sustained phase: longest run of cycles that each retired eight: %0d", test_name,
             m.stat_eight_longest);
    $display(
        "%s: sustained phase: cycles short of eight with the back end empty %0d, waiting on execution %0d, on a branch %0d, on a stream %0d, other %0d",
        test_name, u_backend.short_retire[0], u_backend.short_retire[1], u_backend.short_retire[2],
        u_backend.short_retire[3], u_backend.short_retire[4]);
    $display(
        "%s: sustained phase: %0d mispredicts on the true path, correct path dispatched %.1f cycles after the resolve on average, %0d at most",
        test_name, u_backend.refetch_count,
        (u_backend.refetch_count == 0) ? 0.0 : real'(u_backend.refetch_sum) / real'(u_backend.refetch_count),
        u_backend.refetch_max);
    $display(
        "%s: sustained phase: of the cycles that retired eight, %0d with an episode probing, %0d with the list full, %0d with both (%.3f)",
        test_name, m.stat_eight_probe - start_probe, m.stat_eight_full - start_full, both,
        (eight == 0) ? 0.0 : real'(both) / real'(eight));
    drain();
    mp_figures();
    $display("%s: whole run: %0d instructions in %0d cycles, %0d cycles retired eight", test_name,
             u_backend.retired_total, cycle, m.stat_eight_cycles);
    $display("%s: sustained phase: %0d episodes abandoned", test_name,
             m.expected[mbp_model_pkg::EvAbandon] - start_abandoned);
    mp_require(
        "cycles in the sustained phase that retired eight with an episode probing and the list full",
        both, 5000);
    mp_require("longest run of cycles that each retired eight", m.stat_eight_longest, 1000);
  endtask

  // Update-list occurrences above one per cycle for long enough that a debt of 255 pulses per
  // event would have lost some. Each ring of the overload program gives two used slots per
  // block on the bimodal table with its JRS entries still below 15. The events plusarg names
  // the events that must overflow such a debt, as a string of d (update_drop), u (up) and w
  // (down).
  task automatic test_mp_overload();
    mbp_model_pkg::model_mpp m;
    string names[3] = '{"update_drop", "mp_conf_up", "mp_conf_down"};
    string keys = "duw";
    string ring_names[3] = '{"long merges", "merges off the path", "right merges"};
    string events;
    string order;
    int kinds[$];
    int blocks;
    int tail;
    int sustained;
    int a_latency;
    int b_latency;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 48;
    if (!$value$plusargs("tail=%d", tail)) tail = 88;
    if (!$value$plusargs("sustained=%d", sustained)) sustained = 12;
    if (!$value$plusargs("a_latency=%d", a_latency)) a_latency = 40;
    if (!$value$plusargs("b_latency=%d", b_latency)) b_latency = 60;
    if (!$value$plusargs("rings=%s", order)) order = "012";
    if (!$value$plusargs("events=%s", events)) events = keys;
    for (int i = 0; i < order.len(); i++) kinds.push_back(order[i] - "0");
    build_overload(kinds, blocks, tail, sustained, 40000 * kinds.size());
    foreach (kinds[r])
      $display(
          "%s: ring %0d (%s): %0d blocks, %0d sustained passes from record %0d",
          test_name,
          r,
          ring_names[kinds[r]],
          blocks,
          sustained,
          overload_sustain_record[r]
      );
    $display(
        "%s: tail %0d instructions, A and B resolve %0d and %0d cycles after dispatch, %0d records",
        test_name, tail, a_latency, b_latency, overload_end_record);
    fast_models();
    foreach (label[name])
      if (name.substr(0, 0) == "b") u_backend.resolve_latency_at[label[name]] = b_latency;
      else if (name.substr(0, 0) == "c") u_backend.resolve_latency_at[label[name]] = 8;
      else u_backend.resolve_latency_at[label[name]] = a_latency;
    start_program(1'b0);
    m = dut.u_model_check.model.mpp;
    mp_favour_merge();
    apb_write(RegCtrl, ctrl_with_pf(32'h0000_001d));
    foreach (kinds[r]) begin
      longint start_cycle;
      longint start_count[3];
      longint start_mispredicts;
      longint cycles;
      run_until(overload_sustain_record[r], 40 * overload_end_record);

      // Resolve A and B together, so that each retire group starts with an A
      for (int k = 0; k < blocks; k++)
      u_backend.resolve_latency_at[label[$sformatf("b%0d_%0d", r, k)]] = a_latency;
      start_cycle = cycle;
      foreach (names[e]) start_count[e] = u_monitor.events_of(names[e]);
      start_mispredicts = u_monitor.events_of("mispredict");
      run_until(overload_leave_record[r], 40 * overload_end_record);
      cycles = cycle - start_cycle;
      $display(
          "%s: ring %0d sustained: %0d instructions in %0d cycles from cycle %0d, %0d mispredicts",
          test_name, r, overload_leave_record[r] - overload_sustain_record[r], cycles, start_cycle,
          u_monitor.events_of("mispredict") - start_mispredicts);
      foreach (names[e])
      $display(
          "%s: ring %0d sustained: %s %0d (%.3f per cycle)",
          test_name,
          r,
          names[e],
          u_monitor.events_of(
              names[e]
          ) - start_count[e],
          real'(u_monitor.events_of(
              names[e]
          ) - start_count[e]) / real'(cycles)
      );
    end
    run_until(overload_end_record, 40 * overload_end_record);
    drain();
    mp_figures();
    foreach (names[e]) begin
      bit wanted;
      wanted = 1'b0;
      for (int i = 0; i < events.len(); i++) if (events[i] == keys[e]) wanted = 1'b1;
      if (wanted)
        mp_require($sformatf("%s occurrences that a debt of 255 pulses would have lost", names[e]),
                   m.debt_lost[e], 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // VPC
  // ---------------------------------------------------------------------------

  // The VPC tests mean nothing without the model's walk and its checks
  function automatic logic vpc_checked();
    if (dut.u_model_check.model.enabled[mbp_model_pkg::ChkVpc]) return 1'b1;
    tb_error("the model's vpc group is off (+model_off_vpc)");
    return 1'b0;
  endfunction

  function automatic longint dispatch_mispredicts();
    if (!label.exists("dispatch")) return 0;
    return u_backend.path_repairs_at.exists(
        label["dispatch"]
    ) ? u_backend.path_repairs_at[label["dispatch"]] : 0;
  endfunction

  function automatic void vpc_figures();
    mbp_model_vpc_pkg::mbp_model_vpc m;
    longint late;
    longint queued;
    longint older_read;
    longint stolen;
    longint other_exit;
    longint unexplained;
    m = dut.u_model_check.vpc_model;
    $display(
        "%s: %0d walks, %0d overrides, %0d without a winner, %0d training walks, %0d new targets, %0d with all eight useful",
        test_name, m.stat_walk_blocks, m.stat_overrides, m.stat_fallbacks, m.stat_train_walks,
        m.stat_new_targets, m.stat_all_useful);
    $display(
        "%s: %0d mispredicts of the dispatch branch, %0d indirect mispredicts on the true path",
        test_name, dispatch_mispredicts(), u_backend.path_indirect_mispredicts);

    // Count the late walks by the cause the guide allows
    late = 0;
    queued = 0;
    older_read = 0;
    stolen = 0;
    other_exit = 0;
    unexplained = 0;
    foreach (m.over_bound[k, warm]) begin
      late += m.over_bound[k][warm];
      queued += m.over_queued[k][warm];
      older_read += m.over_older_read[k][warm];
      stolen += m.over_stolen[k][warm];
      other_exit += m.over_other_exit[k][warm];
      unexplained += m.over_unexplained[k][warm];
    end
    $display(
        "%s: %0d walks past the bound: %0d after waiting for an older walk, %0d after an older walk's read in the lookup cycle, %0d after a training steal on the pair, %0d after a micro-BTB entry with another exit, %0d with none of these",
        test_name, late, queued, older_read, stolen, other_exit, unexplained);
    $display(
        "%s: %0d walks waited for an older walk, %0d decided later than the guide's schedule from their start",
        test_name, m.stat_queued, m.stat_late_decisions);
  endfunction

  // Worst decision cycle per slot against ceil(k/2)+2, with and without a micro-BTB entry
  task automatic test_vpc_latency();
    mbp_model_vpc_pkg::mbp_model_vpc m;
    logic heavy;

    // Heavy training: a conditional in every handler, and training takes a bank after one cycle
    heavy = $test$plusargs("heavy_training");
    lookup_latency = 1'b1;
    fast_models();
    build_dispatch(8, heavy);
    dispatch_cycle(0, 0, 0, 7, 60000);
    start_program(1'b0);
    void'(vpc_checked());
    m = dut.u_model_check.vpc_model;
    if (heavy) begin
      apb_write(RegTrain, 32'h0000_0001);
      $display("vpc_latency: heavy training, a conditional in every handler, TRAIN.STARVE 1");
    end
    $display("vpc_latency: eight handlers in a fixed cycle, micro-BTB on");
    run_until(25000, 200000);
    $display("vpc_latency: micro-BTB off");
    apb_write(RegCtrl, ctrl_with_pf(CtrlNoUbtb));
    run_until(50000, 200000);
    drain();
    $display("vpc_latency: %0d lookup repeats, %0d training steals", u_monitor.events_of(
             "lookup_replay"), u_monitor.events_of("train_starve"));
    $display("vpc_latency: slot  bound  worst warm (walks)  worst cold (walks)");
    for (int k = 0; k < VpcSlots; k++) begin
      int bound;
      bound = (k + 2) / 2 + 2;
      $display("vpc_latency: %4d  %5d  %10d (%5d)  %10d (%5d)", k + 1, bound, m.worst_cycles[k][1],
               m.slot_walks[k][1], m.worst_cycles[k][0], m.slot_walks[k][0]);
      for (int warm = 0; warm < 2; warm++) begin
        if (m.slot_walks[k][warm] == 0)
          tb_error($sformatf(
                   "vpc_latency: no walk won at slot %0d %s a micro-BTB entry",
                   k + 1,
                   warm ? "with" : "without"
                   ));
        else if (m.worst_cycles[k][warm] > bound)
          tb_error($sformatf(
                   "vpc_latency: slot %0d decided in cycle %0d %s a micro-BTB entry, bound %0d",
                   k + 1,
                   m.worst_cycles[k][warm],
                   warm ? "with" : "without",
                   bound
                   ));
      end
    end
    report_lookup_latency();

    vpc_figures();
  endtask

  // Wait for the lookup of a block other than the dispatch block, which in the dispatch loop
  // is the block before it, then some cycles more
  task automatic wait_walk(input int delay);
    longint last;
    longint start;
    last  = other_lookup_at;
    start = cycle;
    while (other_lookup_at == last && cycle - start < 2000) @(posedge clk_i);
    if (other_lookup_at == last) tb_error("no lookup for 2000 cycles");
    repeat (delay) @(posedge clk_i);
  endtask

  // Stop retirement until training is idle, then redirect, so that the FTQ empties and
  // prediction runs ahead with walks while training has nothing to do. A flush then clears
  // at once. Without the redirect the FTQ stays full once commits stop, and no walk starts.
  task automatic wait_training_idle();
    longint start;
    u_backend.retire_enable = 1'b0;
    start = cycle;
    while (!dut.train_idle && cycle - start < 5000) @(posedge clk_i);
    if (!dut.train_idle) tb_error("training never went idle with retirement stopped");
    u_backend.redirect_wanted = 1'b1;
    u_backend.redirect_wanted_flush = FlushNone;
    start = cycle;
    while (!dut.ftq_enq_ready && cycle - start < 40) @(posedge clk_i);
  endtask

  // Send one event of a kind at a delay after a walk starts, then let the unit relearn
  task automatic walk_event(input int kind, input int delay);
    if (kind == 0) wait_training_idle();
    walk_event_kind = kind;
    wait_walk(delay);
    case (kind)
      0, 3: apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
      default: begin
        u_backend.redirect_wanted = 1'b1;
        u_backend.redirect_wanted_flush = (kind == 2) ? FlushSfence : FlushNone;
      end
    endcase
    repeat (40) @(posedge clk_i);
    walk_event_kind = -1;
    u_backend.retire_enable = 1'b1;
    u_backend.last_retire_cycle = cycle;
    run_until(u_backend.retire_next + ((kind == 1) ? 100 : 600), 100000);
  endtask

  // A flush clear, a restart, a restart with a flush and a hold in every cycle of a walk
  // A hold in the walk's lookup cycle stops the lookup, so a hold can meet a walk from its
  // cycle 2 on, and the clear that follows the hold from cycle 3. Events in the decision cycle
  // come after the FTQ write and are counted apart.
  task automatic test_vpc_walk_flush();
    mbp_model_vpc_pkg::mbp_model_vpc m;
    int longest;
    int missing;
    int first_cycle[4] = '{3, 1, 1, 2};
    // Place all eight targets once, then alternate between the two in slots 7 and 6, so every
    // walk reads all its pairs
    fast_models();
    build_dispatch(8);
    dispatch_cycle(8, 1, 1, 2, 400000);
    start_program(1'b0);
    void'(vpc_checked());
    m = dut.u_model_check.vpc_model;
    run_until(6000, 100000);
    longest = 0;
    for (int k = 0; k < VpcSlots; k++)
      for (int warm = 0; warm < 2; warm++)
        if (m.slot_walks[k][warm] != 0 && m.worst_cycles[k][warm] > longest)
          longest = m.worst_cycles[k][warm];
    if (longest > WalkCycles) longest = WalkCycles;
    $display("vpc_walk_flush: warm after %0d cycles, walks decide by cycle %0d", cycle, longest);

    // Sweep the delay from a walk's lookup until every cycle of the walk has met each kind
    for (int kind = 0; kind < 4; kind++) begin
      for (int pass = 0; pass < 12; pass++) begin
        missing = 0;
        for (int at = first_cycle[kind]; at < longest; at++)
        if (walk_event_hits[kind][at] == 0) missing++;
        if (missing == 0 && (kind != 0 || flush_clear_in_walk != 0)) break;
        for (int delay = 0; delay < 9; delay++) walk_event(kind, delay);
        $display("vpc_walk_flush: %s, pass %0d done in cycle %0d", WalkEventNames[kind], pass,
                 cycle);
      end
    end
    drain();
    vpc_figures();

    $display("vpc_walk_flush: event               walk cycle 1 to %0d", WalkCycles);
    for (int kind = 0; kind < WalkEventKinds; kind++) begin
      string line;
      line = "";
      for (int at = 1; at <= WalkCycles; at++)
      line = {line, $sformatf(" %4d", walk_event_hits[kind][at])};
      $display("vpc_walk_flush: %s:%s", WalkEventNames[kind], line);
    end
    for (int kind = 0; kind < WalkEventKinds; kind++)
      $display(
          "vpc_walk_flush: %s in the decision cycle of a walk (not counted): %0d",
          WalkEventNames[kind],
          walk_event_decided[kind]
      );
    $display("vpc_walk_flush: %0d table clears while vpc_active was set", flush_clear_in_walk);
    if (flush_clear_in_walk == 0)
      tb_error("vpc_walk_flush: no table clear while vpc_active was set");
    for (int kind = 0; kind < 4; kind++)
      for (int at = first_cycle[kind]; at < longest; at++)
        if (walk_event_hits[kind][at] == 0)
          tb_error($sformatf("vpc_walk_flush: no %s in walk cycle %0d", WalkEventNames[kind], at));
  endtask

  // A handler whose conditional alternates before its indirect jump, so that on every other
  // visit the micro-BTB gives the conditional exit with the walk bit set while the dispatch
  // walk runs, and the FTQ is full at some walked blocks
  task automatic test_vpc_queue();
    fast_models();
    lookup_latency = 1'b1;
    build_queued_walks(8, 60000);
    start_program(1'b0);
    void'(vpc_checked());
    $display(
        "vpc_queue: a conditional before the handler's indirect jump, taken on every other visit");
    run_until(30000, 300000);

    // Pause retirement now and then, so the FTQ fills while walks are in flight
    $display("vpc_queue: retirement paused for 500 cycles in every 900");
    while (u_backend.retire_next < 50000 && u_backend.retire_next < path_pc.size() - 1) begin
      u_backend.retire_enable = 1'b0;
      repeat (500) @(posedge clk_i);
      u_backend.retire_enable = 1'b1;
      u_backend.last_retire_cycle = cycle;
      repeat (400) @(posedge clk_i);
    end
    drain();
    vpc_figures();
    $display(
        "vpc_queue: %0d walks started, %0d not in the cycle after their lookup, %0d handler lookups held to the cycle after an older decision, %0d issued during a walk",
        queue_starts, queue_late_starts, queue_held, queue_busy_lookups);
    $display(
        "vpc_queue: %0d walks ended at s3 by another exit, %0d by a full FTQ, %0d decisions with the FTQ full",
        walks_dropped, walks_full, full_decisions);
    $display("vpc_queue: %0d dispatch blocks refused by a full FTQ at s3 and looked up again",
             walk_event_hits[4].sum());
    if (queue_held < 100)
      tb_error($sformatf(
               "vpc_queue: only %0d handler lookups held behind the dispatch walk", queue_held));
    if (walk_event_hits[4].sum() == 0)
      tb_error("vpc_queue: no dispatch block met a full FTQ at s3");
    report_lookup_latency();
  endtask

  // Entries written before their walk decides: the fetch port ready in front of them, repairs,
  // a full FTQ at s3 and at the decision, holds and table clears while they wait
  task automatic test_vpc_wait();
    mbp_model_vpc_pkg::mbp_model_vpc m;
    addr_t dispatch;

    // Place all eight targets, then take each of the targets in slots 7 and 6 twice in a row,
    // so that every walk decides late and half of them override
    fast_models();
    build_dispatch(8);
    dispatch = label["dispatch"];
    for (int h = 0; h < 8; h++) indirect_prefix[dispatch].push_back(h);
    indirect_order[dispatch] = '{1, 1, 2, 2};
    program_walk(ProgramBase, 400000);
    start_program(1'b0);
    void'(vpc_checked());
    m = dut.u_model_check.vpc_model;
    run_until(8000, 100000);
    $display(
        "vpc_wait: warm after %0d cycles, %0d entries waited, %0d cycles with the fetch port ready at a waiting entry",
        cycle, wait_entries, m.stat_ready_waits);

    // Back-end redirects at each delay after the dispatch lookup
    for (int pass = 0; pass < 4; pass++) begin
      for (int delay = 0; delay < 6; delay++) begin
        wait_walk(delay);
        u_backend.redirect_wanted = 1'b1;
        u_backend.redirect_wanted_flush = FlushNone;
        repeat (40) @(posedge clk_i);
        run_until(u_backend.retire_next + 100, 100000);
      end
      $display("vpc_wait: redirects, pass %0d done in cycle %0d, %0d met a waiting entry", pass,
               cycle, wait_redirects);
    end

    // Holds that start while the entry waits, with training busy so the clear comes later
    for (int pass = 0; pass < 4 && wait_hold_fins == 0; pass++) begin
      for (int delay = 0; delay < 6; delay++) begin
        wait_walk(delay);
        apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
        repeat (40) @(posedge clk_i);
        run_until(u_backend.retire_next + 600, 100000);
      end
      $display("vpc_wait: holds, pass %0d done in cycle %0d, %0d finalise writes during a hold",
               pass, cycle, wait_hold_fins);
    end

    // Table clears at once, with training idle, while the entry waits
    for (int pass = 0; pass < 4 && wait_drops == 0; pass++) begin
      for (int delay = 0; delay < 6; delay++) begin
        wait_training_idle();
        wait_walk(delay);
        apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
        repeat (40) @(posedge clk_i);
        u_backend.retire_enable = 1'b1;
        u_backend.last_retire_cycle = cycle;
        run_until(u_backend.retire_next + 600, 100000);
      end
      $display("vpc_wait: clears, pass %0d done in cycle %0d, %0d drops", pass, cycle, wait_drops);
    end

    // Pause retirement, so the FTQ fills under walked blocks
    for (int round = 0; round < 24; round++) begin
      u_backend.retire_enable = 1'b0;
      repeat (500) @(posedge clk_i);
      u_backend.retire_enable = 1'b1;
      u_backend.last_retire_cycle = cycle;
      repeat (400) @(posedge clk_i);
    end
    drain();
    vpc_figures();

    $display("vpc_wait: %0d entries waited for their walk, %0d finalised, %0d overrides, %0d drops",
             wait_entries, m.stat_fins, m.stat_fin_overrides, m.stat_fin_drops);
    $display("vpc_wait: %0d cycles with the fetch port ready at a waiting entry",
             m.stat_ready_waits);
    $display(
        "vpc_wait: while an entry waited: %0d back-end redirects, %0d mispredicting resolves, %0d corrections",
        wait_redirects, wait_resolves, wait_corrections);
    $display(
        "vpc_wait: %0d finalise writes with the FTQ full, %0d during a hold, %0d dispatch blocks refused by a full FTQ at s3",
        wait_full_fins, wait_hold_fins, walked_full_s3);
    if (wait_entries < 1000)
      tb_error($sformatf("vpc_wait: only %0d waiting entries", wait_entries));
    if (m.stat_fin_overrides == 0) tb_error("vpc_wait: no walk overrode a waiting entry");
    if (m.stat_ready_waits < 100)
      tb_error($sformatf(
               "vpc_wait: the fetch port was ready at a waiting entry in only %0d cycles",
               m.stat_ready_waits
               ));
    if (wait_redirects == 0) tb_error("vpc_wait: no back-end redirect while an entry waited");
    if (wait_full_fins == 0) tb_error("vpc_wait: no finalise write with the FTQ full");
    if (walked_full_s3 == 0) tb_error("vpc_wait: no dispatch block met a full FTQ at s3");
    if (wait_hold_fins == 0) tb_error("vpc_wait: no finalise write during a hold");
    if (wait_drops == 0) tb_error("vpc_wait: no table clear while an entry waited");
  endtask

  // Two back-to-back mispredicts of the dispatch branch to one new target
  task automatic test_vpc_dr05();
    int   visit;
    int   run;
    int   first_new;
    logic repaired  [int];
    fast_models();
    build_dispatch(2);
    dispatch_cycle(1, 400, 1, 1, 20000);
    u_backend.resolve_latency_at[label["dispatch"]] = 1;
    start_program(1'b0);
    void'(vpc_checked());
    run_until(15000, 200000);
    drain();

    // Visits of the dispatch branch from the first one to the new target
    visit = 0;
    first_new = -1;
    for (int i = 0; i < path_pc.size(); i++) begin
      if (path_pc[i] != label["dispatch"]) continue;
      if (visit == 400) first_new = i;
      visit++;
    end
    for (int j = 0; j < u_backend.path_repair_records[label["dispatch"]].size(); j++)
      repaired[u_backend.path_repair_records[label["dispatch"]][j]] = 1'b1;
    run = 0;
    for (int i = first_new; i >= 0 && i < path_pc.size(); i++) begin
      if (path_pc[i] != label["dispatch"]) continue;
      if (!repaired.exists(i)) break;
      run++;
    end
    vpc_figures();
    $display(
        "vpc_dr05: %0d back-to-back mispredicts of the dispatch branch to the new target, %0d vpc_new_target pulses",
        run, u_monitor.events_of("vpc_new_target"));
    if (run < 2) tb_error($sformatf("vpc_dr05: only %0d mispredicts to the new target", run));
    // The first target is the branch's own BTB entry, slot 0, so only the second is new
    if (u_monitor.events_of("vpc_new_target") != 1)
      tb_error($sformatf(
               "vpc_dr05: %0d new targets written for one new target",
               u_monitor.events_of(
                   "vpc_new_target"
               )
               ));
  endtask

  // History after walks that override and after the repairs that follow
  task automatic test_vpc_dr06();
    build_dispatch(6);
    program_walk(ProgramBase, 40000);
    start_program(1'b0);
    void'(vpc_checked());
    run_until(30000, 300000);
    drain();
    vpc_figures();
    $display("vpc_dr06: %0d history checks after repairs", u_monitor.history_checks);
    if (dut.u_model_check.vpc_model.stat_overrides < 50)
      tb_error("vpc_dr06: fewer than 50 walks overrode the first stage");
    if (dispatch_mispredicts() < 50)
      tb_error("vpc_dr06: fewer than 50 repairs of the dispatch branch");
  endtask

  // A ninth target arrives when all eight slots are useful
  task automatic test_vpc_all_useful();
    fast_models();
    build_dispatch(9);
    dispatch_cycle(8, 200, 0, 8, 40000);
    start_program(1'b0);
    void'(vpc_checked());
    run_until(30000, 300000);
    drain();
    vpc_figures();
    if (dut.u_model_check.vpc_model.stat_all_useful == 0)
      tb_error("vpc_all_useful: no new target found all eight slots useful");
  endtask

  // Context changes and flushes while virtual entries of the old context are live
  task automatic test_vpc_context();
    build_dispatch(4);
    program_walk(ProgramBase, 40000);
    u_backend.trap_per_mille = 15;
    u_backend.asid_change_percent = 60;
    u_backend.flush_percent = 40;
    start_program(1'b0);
    void'(vpc_checked());
    run_until(30000, 300000);
    drain();
    vpc_figures();
    $display(
        "vpc_context: %0d ASID changes with virtual entries written, %0d redirects and %0d flushes during a walk",
        asid_changes, walk_redirects, walk_flushes);
    if (asid_changes == 0)
      tb_error("vpc_context: no ASID change after a virtual entry was written");
    if (walk_flushes == 0) tb_error("vpc_context: no context flush arrived during a walk");
  endtask

  // Usefulness and row writes in the cycle a walk reads the same row
  task automatic test_vpc_same_cycle();
    build_dispatch(8);
    program_walk(ProgramBase, 40000);
    start_program(1'b0);
    void'(vpc_checked());
    run_until(30000, 300000);
    drain();
    vpc_figures();
    $display(
        "vpc_same_cycle: %0d usefulness writes to a set in the cycle a walk read it, %0d RAM writes in a bank a walk read",
        dut.u_model_check.vpc_model.stat_same_cycle, dut.u_model_check.vpc_model.stat_bank_writes);
    if (dut.u_model_check.vpc_model.stat_same_cycle == 0)
      tb_error("vpc_same_cycle: no write met a walk's read of its set");
  endtask

  // New virtual targets in full sets, some of whose usefulness an older walk has raised but not
  // yet written when the new target is handed to training
  task automatic test_vpc_shared_set();
    int records;
    if (!$value$plusargs("records=%d", records)) records = 3000;
    build_shared_sets(5, 12, records + 10000);
    start_program(1'b0);
    void'(vpc_checked());
    run_until(records, 300000);
    drain();
    vpc_figures();
    $display("vpc_shared_set: %0d new targets placed away from the least useful way of the flops",
             dut.u_model_check.vpc_model.stat_moved_victims);
    if (dut.u_model_check.vpc_model.stat_moved_victims == 0)
      tb_error("vpc_shared_set: no listed usefulness change moved the victim of a new target");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    reset_pc = pc_of(ProgramBase);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    u_monitor.verbose = $test$plusargs("verbose");
    u_icache.verbose  = u_monitor.verbose;
    u_backend.verbose = u_monitor.verbose;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test: %s", test_name);
    u_backend.hold_reset();
    u_decoder.hold_reset();
    u_icache.hold_reset();

    case (test_name)
      "straight": test_throughput("straight");
      "loops": test_throughput("loops");
      "dr11_branchy": test_throughput("branchy");
      "bubbles": test_bubbles();
      "bubbles_cond": test_bubbles_cond();
      "full_load": test_full_load();
      "full_load_skip": test_full_load_window();
      "load_shared_rings": test_full_load_window();
      "load": test_load();
      "filter_in_flight": test_filter_in_flight();
      "dr01_mid_redirect": test_dr01();
      "dr02_same_cycle": test_dr02();
      "dr03_reset": test_dr03();
      "dr04_fence": test_dr04();
      "dr07_ras_limit": test_dr07();
      "dr08_two_instances": test_dr08();
      "linked_left_out": test_linked_left_out();
      "after_commit": test_after_commit();
      "redirect_first": test_redirect_first();
      "btb_merge": test_btb_merge();
      "straddle": test_straddle();
      "three_branches": test_three();
      "coroutine": test_coroutine();
      "ras_chain": test_ras_chain();
      "patch": test_patch();
      "random": test_random();
      "trace": test_trace();
      "pf_gain": test_pf_gain();
      "vpc_latency": test_vpc_latency();
      "vpc_dr05": test_vpc_dr05();
      "vpc_dr06": test_vpc_dr06();
      "vpc_all_useful": test_vpc_all_useful();
      "vpc_context": test_vpc_context();
      "vpc_same_cycle": test_vpc_same_cycle();
      "vpc_shared_set": test_vpc_shared_set();
      "vpc_walk_flush": test_vpc_walk_flush();
      "vpc_queue": test_vpc_queue();
      "vpc_wait": test_vpc_wait();
      "vpc_cond_exit": test_vpc_cond_exit();
      "vpc_ubtb_write": test_vpc_ubtb_write();
      "vpc_stale_bit": test_vpc_stale_bit();
      "vpc_repair_wait": test_vpc_repair_wait();
      "vpc_flush_wait": test_vpc_flush_wait();
      "vpc_off_wait": test_vpc_off_wait();
      "meet_commit_repair": test_meet_commit_repair();
      "meet_repair_transfer": test_meet_repair_transfer();
      "meet_enables": test_meet_enables();
      "meet_starve": test_meet_starve();
      "meet_mpp_clear": test_meet_mpp_clear();
      "meet_flush_clear": test_meet_flush_clear();
      "meet_flush_episode": test_meet_flush_episode();
      "meet_vpc_write": test_meet_vpc_write();
      "meet_walk_end": test_meet_walk_end();
      "storm": test_storm();
      "mp_dr09": test_mp_dr09();
      "mp_dr10": test_mp_dr10();
      "mp_older": test_mp_older();
      "mp_window": test_mp_window();
      "mp_context": test_mp_context();
      "mp_buckets": test_mp_buckets();
      "mp_throughput": test_mp_throughput();
      "mp_overload": test_mp_overload();
      "mp_late_exit": test_mp_late_exit();
      "mp_late_start": test_mp_late_start();
      "pf_walk": test_pf_walk();
      "pf_repair": test_pf_repair();
      "pf_refusal": test_pf_refusal();
      "pf_registers": test_pf_registers();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase

    close_model();
    $display(
        "summary: %0d cycles, %0d retired, %0d fetch blocks (%0d dropped), %0d mispredicts on the true path, %0d on wrong paths",
        cycle, u_backend.retired_total, u_icache.accepted, u_icache.dropped,
        u_backend.path_mispredicts, u_backend.wrong_mispredicts);
    $display(
        "summary: corrections %0d missed jump, %0d missed return, %0d false hit, %0d wrong target, %0d under an older repair",
        u_decoder.corrections[0], u_decoder.corrections[1], u_decoder.corrections[2],
        u_decoder.corrections[3], u_decoder.stale_sent);
    $display(
        "summary: %0d redirects, %0d streams, %0d history checks (%0d superseded), %0d blocks committed, %0d records trained",
        u_backend.redirects, u_backend.streams, u_monitor.history_checks,
        u_monitor.history_superseded, u_monitor.committed_blocks, u_monitor.trained_records);
    $display(
        "summary: %0d restarts waited in s1 for a free FTQ entry, up to %0d cycles, %0d for a second flush clear, %0d for a flush requested after the repair",
        u_monitor.full_waits, u_monitor.full_wait_worst, u_monitor.second_clears,
        u_monitor.held_restarts);
    if (!icache_reported)
      icache_figures(test_name, '0, cycle, u_icache.accepted, u_backend.retired_total);
    pf_withdrawals();
    if (u_backend.retired_total == 0) tb_error("nothing retired");
    if (error_count == 0) begin
      $display("PASS: %s", test_name);
      $finish;
    end else begin
      $display("FAIL: %s: %s (%0d errors)", test_name, first_error, error_count);
      $fatal(1, "test failed");
    end
  end

  // Refuse prefetches in runs of 1 to +pf_refuse_run cycles, starting in +pf_refuse percent of
  // the cycles. The draws come from a generator of their own, so that the other models see the
  // same random sequence with and without refusals.
  initial begin
    if (!$value$plusargs("pf_refuse=%d", pf_refuse_percent)) pf_refuse_percent = 0;
    if (!$value$plusargs("pf_refuse_run=%d", pf_refuse_run) || pf_refuse_run == 0)
      pf_refuse_run = 1;
    pf_refuse_state = 32'h2545_f491;
    pf_refuse_left  = 0;
    if (pf_refuse_percent != 0)
      $display(
          "tb: prefetches refused from %0d%% of the cycles, in runs of up to %0d",
          pf_refuse_percent,
          pf_refuse_run
      );
  end

  always @(posedge clk_i) begin
    logic [31:0] next;
    next = pf_refuse_state;
    next ^= next << 13;
    next ^= next >> 17;
    next ^= next << 5;
    pf_refuse_state <= next;
    if (pf_refuse_left != 0) pf_refuse_left <= pf_refuse_left - 1;
    else if (next % 100 < pf_refuse_percent) pf_refuse_left <= 1 + (next >> 8) % pf_refuse_run;
  end

endmodule
