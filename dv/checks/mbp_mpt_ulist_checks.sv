// Update list checks

module mbp_mpt_ulist_checks
  import mbp_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 flush_i,
    input mpt_alloc_t   [ UpdateListAllocs-1:0] alloc_i,
    input logic         [ UpdateListAllocs-1:0] alloc_taken_o,
    input mp_meta_t     [UpdateListEntries-1:0] target_o,
    input logic         [UpdateListEntries-1:0] target_live_i,
    input mpt_outcome_t [UpdateListEntries-1:0] outcome_o
);

  // Collect the entry state at the ports
  logic        [UpdateListEntries-1:0] used;
  int unsigned                         free_count;
  int unsigned                         valid_ports;

  always_comb begin
    free_count  = 0;
    valid_ports = 0;
    for (int e = 0; e < UpdateListEntries; e++) begin
      used[e] = target_o[e].used;
      if (!used[e]) free_count++;
    end
    for (int k = 0; k < UpdateListAllocs; k++) begin
      if (alloc_i[k].valid) valid_ports++;
    end
  end

  TakeAllRoom_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      alloc_taken_o
  ) == (valid_ports < free_count ? valid_ports : free_count))
  else $error("assertion TakeAllRoom_A failed");

  NewEntriesTaken_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> $countones(
      used & ~$past(used)
  ) == $past(
      $countones(alloc_taken_o)
  ))
  else $error("assertion NewEntriesTaken_A failed");

  FlushEmpties_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> used == '0)
  else $error("assertion FlushEmpties_A failed");

  for (genvar k = 0; k < UpdateListAllocs; k++) begin : g_port
    TakenValid_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_taken_o[k] |-> alloc_i[k].valid)
    else $error("assertion TakenValid_A failed");
    if (k > 0) begin : g_order
      TakenInOrder_A :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          alloc_taken_o[k] |-> alloc_taken_o[k-1])
      else $error("assertion TakenInOrder_A failed");
    end
  end

  for (genvar e = 0; e < UpdateListEntries; e++) begin : g_entry
    OutcomeFreesLive_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) outcome_o[e].valid |-> $past(
        used[e]
    ) && !used[e])
    else $error("assertion OutcomeFreesLive_A failed");
    KeptUntilOutcome_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        used[e] && target_live_i[e] && !flush_i |=> used[e] || outcome_o[e].valid)
    else $error("assertion KeptUntilOutcome_A failed");
    RemovedWithoutOutcome_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        used[e] && !target_live_i[e] |=> !used[e] && !outcome_o[e].valid)
    else $error("assertion RemovedWithoutOutcome_A failed");
  end

endmodule
