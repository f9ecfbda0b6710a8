// Wrong-path buffer

`include "mbp_assert.svh"

module mbp_wpb
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only MPP_EN is read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic flush_i,

    input mp_stream_t                    stream_i,
    input retire_t     [RetireWidth-1:0] retire_i,
    input ftq_squash_t                   squash_i,
    // Only valid and the pointer's index bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ftq_pf_enq_t                   enq_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output mp_insert_t insert_o,
    output events_t    events_o
);

  localparam int unsigned Lanes = RetireWidth;
  localparam int unsigned StepWidth = DistWidth + 1;

  typedef logic [StepWidth-1:0] step_t;
  typedef logic [$clog2(Lanes+1)-1:0] count_t;

  // Inputs, registered
  mp_stream_t                stream_q;
  retire_t    [   Lanes-1:0] retire_q;
  logic                      squash_hit_q;
  logic                      flush_q;
  logic                      mpp_en_q;
  logic                      enq_valid_q;
  ftq_idx_t                  enq_idx_q;

  // Retirement records
  logic                      last_valid_q;
  pc_t                       last_pc_q;
  ftq_idx_t                  last_idx_q;
  logic       [FtqDepth-1:0] committed_q;
  logic       [FtqDepth-1:0] committed_set;
  logic       [FtqDepth-1:0] committed_clear;
  logic                      last_clear;

  // Episode
  logic                      live_q;
  logic                      live_d;
  logic                      open_q;
  logic                      open_d;
  logic                      probing_q;
  logic                      probing_d;
  pc_t                       br_pc_q;
  ftq_idx_t                  ftq_idx_q;
  dist_t                     wrong_count_q;
  dist_t                     wrong_count_d;
  dist_t                     step_count_q;
  dist_t                     step_count_d;
  reg_vec_t                  wrong_regs_q;
  reg_vec_t                  wrong_regs_d;
  reg_vec_t                  correct_regs_q;
  reg_vec_t                  correct_regs_d;

  // Running union of wrong-path destinations by number, entry n for 1 to n
  reg_vec_t                  union_q             [1:MergeWindow-1];

  // Tag array ports
  logic                      port_capture;
  logic                      port_capture_q;
  pc_t        [   Lanes-1:0] port_pc_q;
  wpb_set_t   [   Lanes-1:0] port_set_q;
  wpb_sel_t   [   Lanes-1:0] port_sel_q;
  logic       [   Lanes-1:0] port_hit;
  dist_t      [   Lanes-1:0] port_num;
  logic       [   Lanes-1:0] capture;
  dist_t      [   Lanes-1:0] capture_num;
  logic                      tags_clear;

  // Cycle decisions
  logic                      squash_hit;
  logic                      squashed;
  logic                      alive;
  logic       [   Lanes-1:0] pc_match;
  logic       [   Lanes-1:0] branch_lane;
  logic       [   Lanes-1:0] wait_end;
  logic       [   Lanes-1:0] above_q;
  logic       [   Lanes-1:0] start_above_q;
  logic                      waited_out;
  logic                      waited_broken;
  logic       [   Lanes-1:0] younger;
  dist_t                     step_room;
  logic       [   Lanes-1:0] over;
  step_t      [   Lanes-1:0] step;
  logic       [   Lanes-1:0] stop;
  logic       [   Lanes-1:0] first_stop;
  reg_vec_t   [   Lanes-1:0] correct_before;
  logic                      stopped;
  logic                      abandon;
  logic                      merge;
  logic                      start_beat;
  logic                      start_new;
  logic                      start_retired;
  logic                      start_committed;
  logic       [   Lanes-1:0] start_branch_lane;
  logic       [   Lanes-1:0] start_younger;
  logic                      start_probing;
  logic                      start_waited_out;
  logic                      start_waited_broken;
  logic                      start_abandon;
  logic                      start_end;
  count_t                    start_steps;
  reg_vec_t                  start_regs;
  logic                      data_beat;
  logic                      capturing;
  dist_t                     room_q;
  dist_t                     room_d;
  count_t                    capture_count;
  count_t                    beat_count;
  reg_vec_t   [   Lanes-1:0] wrong_upto;
  reg_vec_t   [   Lanes-1:0] union_bank;

  // Merge on its way to the insert
  wpb_merge_t                merge_d;
  wpb_merge_t                merge_q;
  reg_vec_t                  merge_wrong_regs;
  mp_insert_t                insert_d;
  mp_insert_t                insert_q;
  events_t                   events_d;
  events_t                   events_q;

  function automatic logic squash_covers(input ftq_squash_t squash, input ftq_idx_t idx);
    ftq_idx_t offset;
    ftq_ptr_t span;
    offset = idx - squash.first[FtqIdxWidth-1:0];
    span   = squash.last - squash.first;
    return squash.valid && (ftq_ptr_t'(offset) < span);
  endfunction

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  // Compare the squash range with the tag that the next cycle's episode has,
  // one cycle ahead of the episode rules. Any start beat selects its own index,
  // because one that starts no episode leaves nothing to compare, and this keeps
  // the start rules off the squash input's path.
  assign squash_hit = squash_covers(
      squash_i, (stream_q.valid && stream_q.start) ? stream_q.ftq_idx : ftq_idx_q
  );

  // Compare the retire lanes with the branch PC of next cycle's episode, and
  // with the branch PC of next cycle's start beat, one cycle ahead of the end
  // rules that read them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q       <= '0;
      start_above_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        above_q[l] <= retire_i[l].pc > ((stream_q.valid && stream_q.start) ? stream_q.br_pc : br_pc_q);
        start_above_q[l] <= retire_i[l].pc > stream_i.br_pc;
      end
    end
  end

  // Register the ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      retire_q <= '0;
      squash_hit_q <= 1'b0;
      flush_q <= 1'b0;
      mpp_en_q <= 1'b0;
      enq_valid_q <= 1'b0;
      enq_idx_q <= '0;
    end else begin
      stream_q <= stream_i;
      retire_q <= retire_i;
      squash_hit_q <= squash_hit;
      flush_q <= flush_i;
      mpp_en_q <= cfg_i.mpp_en;
      enq_valid_q <= enq_i.valid;
      enq_idx_q <= enq_i.ptr[FtqIdxWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement records
  // ---------------------------------------------------------------------------

  // Find the record's entry in the enqueue report
  assign last_clear = enq_valid_q && last_idx_q == enq_idx_q;

  // Keep the youngest valid lane of the last cycle that retired anything.
  // An enqueue report of the record's entry drops the record, because the
  // entry then holds a new block, and a retirement in the same cycle wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_pc_q    <= '0;
      last_idx_q   <= '0;
    end else begin
      if (last_clear) last_valid_q <= 1'b0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (retire_q[l].valid) begin
          last_valid_q <= 1'b1;
          last_pc_q    <= retire_q[l].pc;
          last_idx_q   <= retire_q[l].ftq_idx;
        end
      end
    end
  end

  // Mark each entry whose block has committed until the FTQ reports it enqueued
  // again. A commit and an enqueue report of one entry never meet, and the
  // commit wins if they do, as the retirement does for the last retirement.
  always_comb begin
    committed_set   = '0;
    committed_clear = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (retire_q[l].valid && retire_q[l].last) committed_set[retire_q[l].ftq_idx] = 1'b1;
    end
    if (enq_valid_q) committed_clear[enq_idx_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else begin
      committed_q <= (committed_q & ~committed_clear) | committed_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag array
  // ---------------------------------------------------------------------------

  // Load the ports with the stream lanes when the stream will be open in the
  // next cycle, else with the retire lanes. An open stream turns every younger
  // retirement into an abandonment, so no probe is needed then. The choice
  // ignores the episode ending, because nothing is searched without one.
  assign port_capture = (stream_q.valid && stream_q.start) ? !stream_q.last
      : open_q && !(data_beat && stream_q.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_capture_q <= 1'b0;
      port_pc_q      <= '0;
      port_set_q     <= '0;
      port_sel_q     <= {Lanes{wpb_sel_t'(1)}};
    end else begin
      port_capture_q <= port_capture;
      for (int unsigned l = 0; l < Lanes; l++) begin
        port_pc_q[l] <= port_capture ? stream_i.insn[l].pc : retire_i[l].pc;
        port_set_q[l] <= wpb_set_of(port_capture ? stream_i.insn[l].pc : retire_i[l].pc);
        port_sel_q[l] <= wpb_sel_t'(1) << wpb_set_of(
            port_capture ? stream_i.insn[l].pc : retire_i[l].pc
        );
      end
    end
  end

  mbp_wpb_tags u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (tags_clear),
      .pc_i         (port_pc_q),
      .set_i        (port_set_q),
      .sel_i        (port_sel_q),
      .hit_o        (port_hit),
      .num_o        (port_num),
      .capture_i    (capture),
      .capture_num_i(capture_num)
  );

  // ---------------------------------------------------------------------------
  // Episode rules, in the order they apply within a cycle
  // ---------------------------------------------------------------------------

  // End on a flush, or on a squash of the branch's entry before it retired
  assign squashed = !probing_q && squash_hit_q;
  assign alive    = live_q && !flush_q && !squashed;

  // Classify the retire lanes. The window check compares each lane's count
  // of younger lanes with the steps left, so it does not wait for the step
  // number itself.
  assign step_room = dist_t'(MergeWindow) - step_count_q;

  always_comb begin
    logic   seen;
    count_t taken;
    seen  = probing_q;
    taken = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      pc_match[l] = retire_q[l].pc == br_pc_q;
      branch_lane[l] = alive && !seen && retire_q[l].valid && pc_match[l]
          && retire_q[l].ftq_idx == ftq_idx_q;
      younger[l] = alive && seen && retire_q[l].valid;
      wait_end[l] = alive && !seen && retire_q[l].valid && retire_q[l].last
          && retire_q[l].ftq_idx == ftq_idx_q && !pc_match[l];
      if (younger[l]) taken = taken + count_t'(1);
      over[l] = dist_t'(taken) > step_room;
      step[l] = step_t'(step_count_q) + step_t'(taken);
      seen    = seen || branch_lane[l];
    end
  end

  // End a waiting episode when its block commits ahead of the branch lane. A
  // branch lane behind such a lane still starts the younger lanes, and their
  // merge and abandon are masked at the end instead, to keep the end test off
  // the probe chain.
  assign waited_out = |wait_end;

  // Count the end only when the first such lane lies above the branch, so it
  // is a younger instruction of the block. A lane below the branch comes from
  // a block cut before it by a redirect, and ends the episode silently.
  always_comb begin
    logic found;
    found = 1'b0;
    waited_broken = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (wait_end[l] && !found) waited_broken = above_q[l];
      found = found || wait_end[l];
    end
  end

  // Stop at the first younger lane that abandons, ends or merges
  always_comb begin
    logic     found;
    reg_vec_t regs;
    found = 1'b0;
    regs  = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      stop[l] = younger[l] && (open_q || pc_match[l] || over[l] || port_hit[l]);
      first_stop[l] = stop[l] && !found;
      correct_before[l] = regs;
      if (younger[l]) regs = regs | dest_vec_of(retire_q[l].rd_valid, retire_q[l].rd);
      found = found || stop[l];
    end
  end

  assign stopped = |stop;
  assign abandon = stopped && open_q;

  // Take the merge from the first stopping lane. The payload is selected by
  // that lane alone and means nothing without the valid bit.
  always_comb begin
    merge   = 1'b0;
    merge_d = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (first_stop[l] && !open_q && !pc_match[l] && !over[l] && !waited_out) merge = 1'b1;
      if (first_stop[l]) begin
        merge_d.merge_pc     = merge_d.merge_pc | retire_q[l].pc;
        merge_d.wrong_num    = merge_d.wrong_num | port_num[l];
        merge_d.step         = merge_d.step | dist_t'(step[l]);
        merge_d.correct_regs = merge_d.correct_regs | correct_before[l];
      end
    end
    merge_d.correct_regs = merge_d.correct_regs | correct_regs_q;
    merge_d.br_pc        = br_pc_q;
    merge_d.valid        = merge && !flush_i;
  end

  // Classify a start beat by the records as they stood before its cycle
  assign start_beat = stream_q.valid && stream_q.start && !flush_q;
  assign start_new = start_beat && stream_q.cond && mpp_en_q;
  assign start_retired = last_valid_q && last_pc_q == stream_q.br_pc
      && last_idx_q == stream_q.ftq_idx;
  assign start_committed = !start_retired && committed_q[stream_q.ftq_idx];

  // Find the branch and its younger lanes among this cycle's retirements
  always_comb begin
    logic seen;
    logic waited;
    logic broken;
    seen        = start_retired;
    waited      = 1'b0;
    broken      = 1'b0;
    start_steps = '0;
    start_regs  = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      start_branch_lane[l] = !seen && retire_q[l].valid && retire_q[l].pc == stream_q.br_pc
          && retire_q[l].ftq_idx == stream_q.ftq_idx;
      start_younger[l] = seen && retire_q[l].valid;
      if (!seen && !waited && retire_q[l].valid && retire_q[l].last
          && retire_q[l].ftq_idx == stream_q.ftq_idx && !start_branch_lane[l]) begin
        waited = 1'b1;
        broken = start_above_q[l];
      end
      if (start_younger[l]) begin
        start_steps = start_steps + count_t'(1);
        start_regs  = start_regs | dest_vec_of(retire_q[l].rd_valid, retire_q[l].rd);
      end
      seen = seen || start_branch_lane[l];
    end
    start_probing    = start_retired || (|start_branch_lane);
    start_waited_out = !start_probing && waited;
    start_waited_broken = start_waited_out && broken;
  end

  // Younger lanes of the start cycle abandon while the stream is open. With
  // the stream closed they are probed against an empty tag array, so only
  // the branch PC again can end the episode.
  always_comb begin
    logic again;
    again = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (start_younger[l] && retire_q[l].pc == stream_q.br_pc) again = 1'b1;
    end
    start_abandon = start_committed || start_waited_broken || (!stream_q.last && (|start_younger));
    start_end = start_abandon || start_waited_out || again;
  end

  // Number the data beat on from the captured count. The beat is written
  // without waiting for this cycle's end rules. An episode that ends here
  // clears its tag array and counts, and a later episode rewrites every union
  // entry before it reads it.
  assign data_beat = stream_q.valid && !stream_q.start;
  assign capturing = live_q && open_q && data_beat;

  // Compare each lane's position in the beat with the room left in the
  // window, so no lane waits for the numbering of the lanes before it. The
  // room is kept in its own register beside the count to keep the
  // subtraction off the capture path.
  always_comb begin
    count_t   ahead;
    reg_vec_t regs;
    ahead         = '0;
    regs          = wrong_regs_q;
    capture_count = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      capture[l]     = capturing && stream_q.insn[l].valid && dist_t'(ahead) < room_q;
      capture_num[l] = wrong_count_q + dist_t'(ahead) + dist_t'(1);
      if (stream_q.insn[l].valid) ahead = ahead + count_t'(1);
      if (capture[l]) begin
        capture_count = capture_count + count_t'(1);
        regs          = regs | dest_vec_of(stream_q.insn[l].rd_valid, stream_q.insn[l].rd);
      end
      wrong_upto[l] = regs;
    end
    beat_count = ahead;
  end

  // Write each union entry from the lane whose number it holds. Numbers in one
  // beat are consecutive, so the lane of entry n depends only on n mod 8. The
  // enable counts every valid lane, because numbers past the window have no
  // entry.
  always_comb begin
    for (int unsigned b = 0; b < Lanes; b++) begin
      union_bank[b] = '0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (capture[l] && capture_num[l][2:0] == 3'(b))
          union_bank[b] = union_bank[b] | wrong_upto[l];
      end
    end
  end

  for (genvar n = 1; n < MergeWindow; n++) begin : g_union
    logic write;
    assign write = capturing && dist_t'(n) > wrong_count_q
        && dist_t'(n) <= wrong_count_q + dist_t'(beat_count);
    always_ff @(posedge clk_i) begin
      if (write) union_q[n] <= union_bank[n%Lanes];
    end
  end

  // Compute the next episode state. Counts and sets are cleared in the cycle
  // after an episode ends, like the tag array, and nothing reads them in
  // between.
  always_comb begin
    live_d         = alive && !stopped && !waited_out && !start_beat;
    open_d         = open_q && !(data_beat && stream_q.last);
    probing_d      = probing_q || (|branch_lane);
    wrong_count_d  = wrong_count_q + dist_t'(capture_count);
    room_d         = room_q - dist_t'(capture_count);
    wrong_regs_d   = wrong_upto[Lanes-1];
    step_count_d   = dist_t'(step[Lanes-1]);
    correct_regs_d = correct_regs_q;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (younger[l])
        correct_regs_d = correct_regs_d | dest_vec_of(retire_q[l].rd_valid, retire_q[l].rd);
    end
    if (start_new || !live_q) begin
      wrong_count_d  = '0;
      room_d         = dist_t'(MergeWindow);
      wrong_regs_d   = '0;
      step_count_d   = '0;
      correct_regs_d = '0;
    end
    if (start_new) begin
      live_d         = !start_end;
      open_d         = !start_end && !stream_q.last;
      probing_d      = !start_end && start_probing;
      step_count_d   = dist_t'(start_steps);
      correct_regs_d = start_regs;
    end else if (!live_d) begin
      open_d    = 1'b0;
      probing_d = 1'b0;
    end
  end

  // Empty the tag array at a start, and in the cycle after an episode ends
  // instead of the cycle itself, because nothing searches it in between and
  // the end rules are the slowest logic of the cycle.
  assign tags_clear = start_new || !live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= 1'b0;
      open_q         <= 1'b0;
      probing_q      <= 1'b0;
      wrong_count_q  <= '0;
      room_q         <= dist_t'(MergeWindow);
      wrong_regs_q   <= '0;
      step_count_q   <= '0;
      correct_regs_q <= '0;
    end else begin
      live_q         <= live_d;
      open_q         <= open_d;
      probing_q      <= probing_d;
      wrong_count_q  <= wrong_count_d;
      room_q         <= room_d;
      wrong_regs_q   <= wrong_regs_d;
      step_count_q   <= step_count_d;
      correct_regs_q <= correct_regs_d;
    end
  end

  // Hold the tag of a new episode
  always_ff @(posedge clk_i) begin
    if (start_new) begin
      br_pc_q   <= stream_q.br_pc;
      ftq_idx_q <= stream_q.ftq_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Insert
  // ---------------------------------------------------------------------------

  // Carry the merge to the union read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= '0;
    end else begin
      merge_q <= merge_d;
    end
  end

  // Read the wrong-path union before the merging instruction
  always_comb begin
    merge_wrong_regs = '0;
    for (int unsigned n = 1; n < MergeWindow; n++) begin
      if (merge_q.wrong_num == dist_t'(n + 1)) merge_wrong_regs = union_q[n];
    end
  end

  // Form the insert, dropped by a flush in its last cycle on the way
  always_comb begin
    insert_d.valid    = merge_q.valid && !flush_i;
    insert_d.br_pc    = merge_q.br_pc;
    insert_d.merge_pc = merge_q.merge_pc;
    insert_d.distance = merge_q.wrong_num > merge_q.step ? merge_q.wrong_num : merge_q.step;
    insert_d.reg_vec  = merge_wrong_regs | merge_q.correct_regs;
  end

  // Count merges with their insert
  always_comb begin
    events_d = '0;
    events_d.merge_found = insert_d.valid;
    events_d.episode_abandoned = (waited_out ? waited_broken : abandon)
        || (start_new && start_abandon);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q <= '0;
      events_q <= '0;
    end else begin
      insert_q <= insert_d;
      events_q <= events_d;
    end
  end

  assign insert_o = insert_q;
  assign events_o = events_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `MBP_ASSERT_INIT(LanesMatch, RetireWidth == WrongPathWidth)
  `MBP_ASSERT_INIT(UnionBanksAreLanes, Lanes == 8)
  `MBP_ASSERT_KNOWN(StreamValidKnown, stream_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(FlushKnown, flush_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(SquashValidKnown, squash_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(InsertValidKnown, insert_o.valid, clk_i, rst_ni)
  `MBP_ASSERT(InsertKnown, insert_o.valid |-> !$isunknown(insert_o), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(EventsKnown, events_o, clk_i, rst_ni)

  // One live misprediction owns the state: nothing is held without an
  // episode, the tag stays fixed while it lives, and a start empties the
  // tag array.
  `MBP_ASSERT_NEVER(StreamWithoutEpisode, !live_q && (open_q || probing_q), clk_i, rst_ni)
  `MBP_ASSERT(
      StateWithoutEpisode,
      !live_q && !start_new |=> wrong_count_q == '0 && step_count_q == '0 && wrong_regs_q == '0 && correct_regs_q == '0,
      clk_i, rst_ni)
  `MBP_ASSERT(TagHeldByEpisode, live_q && !start_new |=> !live_q || $stable({br_pc_q, ftq_idx_q}),
              clk_i, rst_ni)
  `MBP_ASSERT(StartEmptiesArray, start_new |=> u_tags.valid_q == '0, clk_i, rst_ni)
  `MBP_ASSERT(NoEntryWithoutEpisode, !live_q |=> u_tags.valid_q == '0, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(CaptureAndProbe, capturing && merge, clk_i, rst_ni)
  `MBP_ASSERT(PortsFollowStream, live_q |-> port_capture_q == open_q, clk_i, rst_ni)

  // Capture count and unions
  `MBP_ASSERT(CountInWindow, live_q |-> wrong_count_q <= dist_t'(MergeWindow), clk_i, rst_ni)
  `MBP_ASSERT(StepsInWindow, live_q |-> step_count_q <= dist_t'(MergeWindow), clk_i, rst_ni)
  `MBP_ASSERT(CountGrowsByBeat, live_q && !start_new && live_d |=> wrong_count_q >= $past
                                (wrong_count_q) && wrong_count_q <= $past(wrong_count_q)
                                + dist_t'(Lanes), clk_i, rst_ni)
  `MBP_ASSERT(CorrectUnionGrows, live_q && live_d && !start_new |=> ($past(correct_regs_q)
                                 & ~correct_regs_q) == '0, clk_i, rst_ni)
  `MBP_ASSERT(WrongUnionGrows, live_q && live_d && !start_new |=> ($past(wrong_regs_q)
                               & ~wrong_regs_q) == '0, clk_i, rst_ni)
  for (genvar n = 1; n + 1 < MergeWindow; n++) begin : g_union_check
    `MBP_ASSERT(UnionByNumberGrows,
                live_q && dist_t'(n + 1) <= wrong_count_q |-> (union_q[n] & ~union_q[n+1]) == '0,
                clk_i, rst_ni)
  end
  `MBP_ASSERT(
      InsertInWindow,
      insert_o.valid |-> insert_o.distance >= dist_t'(1) && insert_o.distance <= dist_t'(MergeWindow),
      clk_i, rst_ni)
  `MBP_ASSERT(MergeEndsEpisode, merge |=> !live_q || $past(start_new), clk_i, rst_ni)
  `MBP_ASSERT(MergeHasWrongNumber,
              merge |-> merge_d.wrong_num >= dist_t'(1) && merge_d.wrong_num <= wrong_count_q,
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // Count merges against episode starts
  logic merged_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_q <= 1'b0;
    end else if (start_new) begin
      merged_q <= 1'b0;
    end else if (merge) begin
      merged_q <= 1'b1;
    end
  end
  `MBP_ASSERT(OneMergePerEpisode, merge |-> !merged_q, clk_i, rst_ni)
`endif

  // Start cases and the waiting end. A waiting episode never waits for a
  // retirement that the records already hold.
  `MBP_ASSERT(CommittedStartEnds,
              start_new && start_committed |=> !live_q && events_q.episode_abandoned, clk_i, rst_ni)
  `MBP_ASSERT(RetiredStartProbes, start_new && start_retired && !start_end |=> live_q && probing_q,
              clk_i, rst_ni)
  `MBP_ASSERT(WaitingStartWaits,
              start_new && !start_probing && !start_end |=> live_q && !probing_q, clk_i, rst_ni)
  `MBP_ASSERT(WaitedOutEnds, waited_out |=> !live_q || $past(start_new), clk_i, rst_ni)
  `MBP_ASSERT(WaitedOutBrokenCounts, waited_broken |=> events_q.episode_abandoned, clk_i, rst_ni)
  `MBP_ASSERT(StartWaitedOutBrokenCounts,
              start_new && start_waited_broken |=> !live_q && events_q.episode_abandoned, clk_i,
              rst_ni)
  `MBP_ASSERT(StartCutBlockEnds, start_new && start_waited_out && !start_waited_broken |=> !live_q,
              clk_i, rst_ni)
  `MBP_ASSERT_NEVER(BrokenWithoutWait, waited_broken && !waited_out, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RoomMissesCount, room_q != dist_t'(MergeWindow) - wrong_count_q, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      WaitingOnLastRetirement,
      live_q && !probing_q && last_valid_q && last_pc_q == br_pc_q && last_idx_q == ftq_idx_q,
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(WaitingOnCommittedBlock, live_q && !probing_q && committed_q[ftq_idx_q], clk_i,
                    rst_ni)
`ifndef SYNTHESIS
  // Find retirements that meet the enqueue report
  logic retire_any;
  logic retire_enqueued;
  always_comb begin
    retire_any      = 1'b0;
    retire_enqueued = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      retire_any = retire_any || retire_q[l].valid;
      if (retire_q[l].valid && enq_valid_q && retire_q[l].ftq_idx == enq_idx_q)
        retire_enqueued = 1'b1;
    end
  end

  // A retirement never names the entry that the enqueue report of its cycle
  // names, so neither record sees a set and a clear of one entry together
  `MBP_ASSERT_NEVER(CommitMeetsEnqueue, |(committed_set & committed_clear), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RetireMeetsEnqueue, retire_enqueued, clk_i, rst_ni)
  `MBP_ASSERT(EnqueueDropsRecord, last_clear && !retire_any |=> !last_valid_q, clk_i, rst_ni)
  `MBP_COVER(RecordDropped, last_valid_q && last_clear && !retire_any, clk_i, rst_ni)
`endif

  `MBP_COVER(StartRetired, start_new && start_retired && !start_end, clk_i, rst_ni)
  `MBP_COVER(StartRetiredClosed, start_new && start_retired && stream_q.last && (|start_younger),
             clk_i, rst_ni)
  `MBP_COVER(StartCommitted, start_new && start_committed, clk_i, rst_ni)
  `MBP_COVER(StartWithBranch,
             start_new && !start_retired && !start_committed && (|start_branch_lane), clk_i, rst_ni)
  `MBP_COVER(StartWaiting, start_new && !start_probing && !start_committed && !start_end, clk_i,
             rst_ni)
  `MBP_COVER(StartWaitedOut, start_new && start_waited_out, clk_i, rst_ni)
  `MBP_COVER(WaitedOut, waited_out, clk_i, rst_ni)
  `MBP_COVER(WaitedOutBroken, waited_broken, clk_i, rst_ni)
  `MBP_COVER(WaitedOutCut, waited_out && !waited_broken, clk_i, rst_ni)
  `MBP_COVER(StartWaitedOutBroken, start_new && start_waited_broken, clk_i, rst_ni)
  `MBP_COVER(StartWaitedOutCut, start_new && start_waited_out && !start_waited_broken, clk_i,
             rst_ni)

  `MBP_COVER(MergeAtWindow, merge && merge_d.step == dist_t'(MergeWindow), clk_i, rst_ni)
  `MBP_COVER(WrongAtWindow, merge && merge_d.wrong_num == dist_t'(MergeWindow), clk_i, rst_ni)
  `MBP_COVER(Abandoned, events_d.episode_abandoned, clk_i, rst_ni)

endmodule
