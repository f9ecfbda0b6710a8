// Wrong-path buffer proof harness

module mbp_wpb_fv
  import mbp_pkg::*;
(
    input logic clk_i,

    input cfg_t                          cfg_i,
    input logic                          flush_i,
    input mp_stream_t                    stream_i,
    input retire_t     [RetireWidth-1:0] retire_i,
    input ftq_squash_t                   squash_i,
    input ftq_pf_enq_t                   enq_i
);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // Buffer under proof
  mp_insert_t insert;
  events_t    events;

  mbp_wpb u_wpb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (cfg_i),
      .flush_i (flush_i),
      .stream_i(stream_i),
      .retire_i(retire_i),
      .squash_i(squash_i),
      .enq_i   (enq_i),
      .insert_o(insert),
      .events_o(events)
  );

  // Episode state inside the buffer
  logic  live;
  logic  open;
  logic  probing;
  logic  start_new;
  logic  merge;
  dist_t wrong_count;
  dist_t step_count;

  assign live        = u_wpb.live_q;
  assign open        = u_wpb.open_q;
  assign probing     = u_wpb.probing_q;
  assign start_new   = u_wpb.start_new;
  assign merge       = u_wpb.merge;
  assign wrong_count = u_wpb.wrong_count_q;
  assign step_count  = u_wpb.step_count_q;

  // Count merges since the episode started, and carry each merge to its insert
  logic merged_q;
  logic merge_q;
  logic merge_qq;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      merged_q <= 1'b0;
      merge_q  <= 1'b0;
      merge_qq <= 1'b0;
    end else begin
      merged_q <= start_new ? 1'b0 : (merged_q || merge);
      merge_q  <= merge && !flush_i;
      merge_qq <= merge_q && !flush_i;
    end
  end

  // Hold state only for one live episode
  OneEpisode_A :
  assert property (@(posedge clk_i) !rst_ni || live || (!open && !probing));

  // Keep the captured count and the steps inside the window
  CountInWindow_A :
  assert property (@(posedge clk_i) !rst_ni || wrong_count <= dist_t'(MergeWindow));
  StepsInWindow_A :
  assert property (@(posedge clk_i) !rst_ni || !live || step_count <= dist_t'(MergeWindow));

  // Merge only from a live, probing episode, and at most once per episode
  MergeFromEpisode_A :
  assert property (@(posedge clk_i) !rst_ni || !merge || (live && !open));
  OneMergePerEpisode_A :
  assert property (@(posedge clk_i) !rst_ni || !merge || !merged_q);

  // End the episode with its merge, which carries the proof above by induction
  MergeEndsEpisode_A :
  assert property (@(posedge clk_i) !rst_ni || !merged_q || !live);

  // Never wait for a branch that the retirement records show as retired
  WaitingNotRetired_A :
  assert property (@(posedge clk_i) !rst_ni || !live || probing || !(u_wpb.last_valid_q
      && u_wpb.last_pc_q == u_wpb.br_pc_q && u_wpb.last_idx_q == u_wpb.ftq_idx_q));
  WaitingNotCommitted_A :
  assert property (@(posedge clk_i) !rst_ni || !live || probing
      || !u_wpb.committed_q[u_wpb.ftq_idx_q]);

  // Keep the room register equal to the window less the count
  RoomTracksCount_A :
  assert property (@(posedge clk_i) !rst_ni
      || u_wpb.room_q == dist_t'(MergeWindow) - u_wpb.wrong_count_q);

  // Find the first lane that ends a waiting episode, and the start cycle's
  // first committing lane, each compared with its branch PC here
  logic wait_above;
  logic start_wait_above;

  always_comb begin
    logic found;
    logic start_found;
    found            = 1'b0;
    start_found      = 1'b0;
    wait_above       = 1'b0;
    start_wait_above = 1'b0;
    for (int unsigned l = 0; l < RetireWidth; l++) begin
      if (u_wpb.wait_end[l] && !found) wait_above = u_wpb.retire_q[l].pc > u_wpb.br_pc_q;
      found = found || u_wpb.wait_end[l];
      if (!start_found && u_wpb.retire_q[l].valid && u_wpb.retire_q[l].last
          && u_wpb.retire_q[l].ftq_idx == u_wpb.stream_q.ftq_idx) begin
        start_wait_above = u_wpb.retire_q[l].pc > u_wpb.stream_q.br_pc;
        start_found = 1'b1;
      end
    end
  end

  // Keep every lane's registered compare equal to the compare it stands for,
  // which lets induction close on the two properties below
  for (genvar l = 0; l < RetireWidth; l++) begin : g_above
    AboveTracksBranch_A :
    assert property (@(posedge clk_i) !rst_ni || !live
        || u_wpb.above_q[l] == (u_wpb.retire_q[l].pc > u_wpb.br_pc_q));
    StartAboveTracksBeat_A :
    assert property (@(posedge clk_i) !rst_ni
        || u_wpb.start_above_q[l] == (u_wpb.retire_q[l].pc > u_wpb.stream_q.br_pc));
  end

  // Count a waiting end only above the branch PC, in a later cycle and in the
  // start cycle, so the registered compares match the lanes they stand for
  WaitEndCountsAbove_A :
  assert property (@(posedge clk_i) !rst_ni || !u_wpb.waited_out
      || u_wpb.waited_broken == wait_above);
  StartWaitEndCountsAbove_A :
  assert property (@(posedge clk_i) !rst_ni || !(start_new && u_wpb.start_waited_out)
      || u_wpb.start_waited_broken == start_wait_above);

  // Send exactly one insert for each merge that no flush drops
  InsertPerMerge_A :
  assert property (@(posedge clk_i) !rst_ni || insert.valid == merge_qq);

endmodule
