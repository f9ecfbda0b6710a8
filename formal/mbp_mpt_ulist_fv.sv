// Update list proof harness

module mbp_mpt_ulist_fv
  import mbp_pkg::*;
#(
    parameter bit Fair = 1'b0,
    parameter int unsigned DecideBound = 16
) (
    input logic clk_i,

    input logic                               flush_i,
    input mpt_alloc_t [ UpdateListAllocs-1:0] alloc_i,
    input mpt_lane_t  [      RetireWidth-1:0] group_i,
    input logic       [UpdateListEntries-1:0] target_live_i
);

  localparam int unsigned CountWidth = $clog2(UpdateListEntries + 1);
  localparam int unsigned AgeWidth = 5;

  typedef logic [MptSetWidth+MptWayWidth+MptGenWidth-1:0] place_t;
  typedef logic [CountWidth-1:0] count_t;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // List under proof
  logic         [ UpdateListAllocs-1:0] alloc_taken;
  mp_meta_t     [UpdateListEntries-1:0] target;
  mpt_outcome_t [UpdateListEntries-1:0] outcome;

  mbp_mpt_ulist u_ulist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .alloc_i      (alloc_i),
      .group_i      (group_i),
      .alloc_taken_o(alloc_taken),
      .target_o     (target),
      .target_live_i(target_live_i),
      .outcome_o    (outcome)
  );

  // Collect the entry state at the ports
  logic   [UpdateListEntries-1:0] used;
  logic   [UpdateListEntries-1:0] decided;
  place_t [UpdateListEntries-1:0] entry_place;
  place_t [ UpdateListAllocs-1:0] alloc_place;
  count_t                         free_count;
  count_t                         valid_ports;
  count_t                         taken_ports;

  always_comb begin
    free_count  = '0;
    valid_ports = '0;
    taken_ports = '0;
    for (int unsigned e = 0; e < UpdateListEntries; e++) begin
      used[e]        = target[e].used;
      decided[e]     = outcome[e].valid;
      entry_place[e] = {target[e].set, target[e].way, target[e].gen};
      free_count     = free_count + count_t'(!used[e]);
    end
    for (int unsigned k = 0; k < UpdateListAllocs; k++) begin
      alloc_place[k] = {alloc_i[k].set, alloc_i[k].way, alloc_i[k].gen};
      valid_ports    = valid_ports + count_t'(alloc_i[k].valid);
      taken_ports    = taken_ports + count_t'(alloc_taken[k]);
    end
  end

  // Remember the previous cycle
  logic   [UpdateListEntries-1:0] used_q;
  logic   [ UpdateListAllocs-1:0] taken_q;
  place_t [ UpdateListAllocs-1:0] place_q;
  logic                           flush_q;
  logic   [UpdateListEntries-1:0] live_q;
  count_t                         taken_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q        <= '0;
      taken_q       <= '0;
      place_q       <= '0;
      flush_q       <= 1'b0;
      live_q        <= '0;
      taken_count_q <= '0;
    end else begin
      used_q        <= used;
      taken_q       <= alloc_taken;
      place_q       <= alloc_place;
      flush_q       <= flush_i;
      live_q        <= target_live_i;
      taken_count_q <= taken_ports;
    end
  end

  // Count the new entries of each port
  logic   [UpdateListEntries-1:0] fresh;
  count_t                         fresh_count;
  count_t [ UpdateListAllocs-1:0] port_entries;

  always_comb begin
    fresh       = used & ~used_q;
    fresh_count = '0;
    for (int unsigned e = 0; e < UpdateListEntries; e++) begin
      fresh_count = fresh_count + count_t'(fresh[e]);
    end
    for (int unsigned k = 0; k < UpdateListAllocs; k++) begin
      port_entries[k] = '0;
      for (int unsigned e = 0; e < UpdateListEntries; e++) begin
        port_entries[k] = port_entries[k] + count_t'(fresh[e] && entry_place[e] == place_q[k]);
      end
    end
  end

  // Follow the producer's port rules, and tell the ports apart by their
  // table place so that each new entry names its port
  for (genvar k = 0; k < UpdateListAllocs; k++) begin : g_port_rules
    if (k > 0) begin : g_order
      always_comb begin
        if (rst_ni) begin
          PortsInOrder_M : assume (!alloc_i[k].valid || alloc_i[k-1].valid);
          LanesInOrder_M : assume (!alloc_i[k].valid || alloc_i[k].lane > alloc_i[k-1].lane);
        end
      end
    end
    always_comb begin
      if (rst_ni) begin
        DistanceInWindow_M :
        assume (!alloc_i[k].valid || alloc_i[k].distance <= dist_t'(MergeWindow));
      end
    end
    for (genvar j = 0; j < k; j++) begin : g_pair
      always_comb begin
        if (rst_ni) PlacesDiffer_M : assume (!alloc_i[k].valid || alloc_place[k] != alloc_place[j]);
      end
    end
  end

  // Free only a live entry, through its outcome or when its way was written
  for (genvar e = 0; e < UpdateListEntries; e++) begin : g_entry
    OutcomeFreesLive_A :
    assert property (@(posedge clk_i) !rst_ni || !decided[e] || (used_q[e] && !used[e]));
    KeptUntilOutcome_A :
    assert property (@(posedge clk_i) !rst_ni || flush_q || !used_q[e] || !live_q[e] || used[e] ||
        decided[e]);
    RemovedWithoutOutcome_A :
    assert property (@(posedge clk_i) !rst_ni || !used_q[e] || live_q[e] ||
        (!used[e] && !decided[e]));
  end

  // Take ports in order, as many as there is room for
  for (genvar k = 0; k < UpdateListAllocs; k++) begin : g_port
    TakenValid_A :
    assert property (@(posedge clk_i) !rst_ni || !alloc_taken[k] || alloc_i[k].valid);
    if (k > 0) begin : g_order
      TakenInOrder_A :
      assert property (@(posedge clk_i) !rst_ni || !alloc_taken[k] || alloc_taken[k-1]);
    end
    OnePortOneEntry_A :
    assert property (@(posedge clk_i) !rst_ni || flush_q || !taken_q[k] ||
        port_entries[k] == count_t'(1));
  end

  TakeAllRoom_A :
  assert property (@(posedge clk_i) !rst_ni ||
      taken_ports == (valid_ports < free_count ? valid_ports : free_count));

  // Make exactly one entry per taken port
  NewEntriesTaken_A :
  assert property (@(posedge clk_i) !rst_ni || flush_q || fresh_count == taken_count_q);

  // Empty the list on a flush
  FlushEmpties_A :
  assert property (@(posedge clk_i) !rst_ni || !flush_q || (used == '0 && decided == '0));

  // Decide every entry within the bound while full groups retire
  if (Fair) begin : g_progress
    logic [UpdateListEntries-1:0][AgeWidth-1:0] age_q;
    logic [RetireWidth-1:0] group_valid;

    for (genvar l = 0; l < RetireWidth; l++) begin : g_lane
      assign group_valid[l] = group_i[l].valid;
    end

    always_comb begin
      if (rst_ni) begin
        NoFlush_M : assume (!flush_i);
        FullGroup_M : assume (&group_valid);
      end
    end

    for (genvar e = 0; e < UpdateListEntries; e++) begin : g_age
      always_ff @(posedge clk_i) begin
        if (!rst_ni || !used[e]) age_q[e] <= '0;
        else if (age_q[e] != '1) age_q[e] <= age_q[e] + AgeWidth'(1);
      end
      DecideInBound_A :
      assert property (@(posedge clk_i) !rst_ni || age_q[e] < AgeWidth'(DecideBound));
    end
  end

endmodule
