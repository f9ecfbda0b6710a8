// Wrong-path buffer checks

module mbp_wpb_checks
  import mbp_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       live_q,
    input logic       start_new,
    input logic       merge,
    input dist_t      wrong_count_q,
    input mp_insert_t insert_o
);

  // Count merges since the episode started
  logic merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) merged_q <= 1'b0;
    else merged_q <= start_new ? 1'b0 : (merged_q || merge);
  end

  CountInWindow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_count_q <= dist_t'(MergeWindow))
  else $error("assertion CountInWindow_A failed");

  MergeFromEpisode_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge |-> live_q && !merged_q)
  else $error("assertion MergeFromEpisode_A failed");

  InsertPerMerge_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge && !flush_i ##1 !flush_i |=> insert_o.valid)
  else $error("assertion InsertPerMerge_A failed");

  InsertFromMerge_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_o.valid |-> $past(
      merge && !flush_i, 2
  ) && $past(
      !flush_i
  ))
  else $error("assertion InsertFromMerge_A failed");

endmodule
