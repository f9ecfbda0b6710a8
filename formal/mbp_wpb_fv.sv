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

  // Send exactly one insert for each merge that no flush drops
  InsertPerMerge_A :
  assert property (@(posedge clk_i) !rst_ni || insert.valid == merge_qq);

endmodule
