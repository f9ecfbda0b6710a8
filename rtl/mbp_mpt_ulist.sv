// Merge-point update list

`include "mbp_assert.svh"

module mbp_mpt_ulist
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    // Allocations and the retire group they come from
    input  mpt_alloc_t [UpdateListAllocs-1:0] alloc_i,
    input  mpt_lane_t  [     RetireWidth-1:0] group_i,
    output logic       [UpdateListAllocs-1:0] alloc_taken_o,

    // Table way of each entry, and whether it is still unwritten since the entry's lookup
    output mp_meta_t [UpdateListEntries-1:0] target_o,
    input  logic     [UpdateListEntries-1:0] target_live_i,

    // Outcomes found in the previous cycle, one per entry
    output mpt_outcome_t [UpdateListEntries-1:0] outcome_o
);

  localparam int unsigned PortWidth = $clog2(UpdateListAllocs);

  typedef logic [MptListIdxWidth:0] ulist_count_t;
  typedef logic [MptLaneWidth:0] lane_count_t;
  typedef logic [PortWidth-1:0] port_idx_t;
  typedef logic [$bits(dist_t):0] limit_t;

  logic             [UpdateListEntries-1:0] valid_q;
  logic             [UpdateListEntries-1:0] valid_d;
  mpt_ulist_entry_t [UpdateListEntries-1:0] entry_q;
  mpt_ulist_entry_t [UpdateListEntries-1:0] entry_d;
  mpt_lane_t        [      RetireWidth-1:0] group_q;
  lane_count_t      [      RetireWidth-1:0] group_position_d;
  lane_count_t      [      RetireWidth-1:0] group_position_q;
  mpt_outcome_t     [UpdateListEntries-1:0] outcome_q;
  mpt_outcome_t     [UpdateListEntries-1:0] outcome_d;

  // Allocation into free entries
  logic             [UpdateListEntries-1:0] free;
  ulist_count_t     [UpdateListEntries-1:0] free_rank;
  ulist_count_t                             free_count;
  logic             [UpdateListEntries-1:0] take;
  port_idx_t        [UpdateListEntries-1:0] take_port;

  // Counting
  logic             [UpdateListEntries-1:0] done;
  logic             [UpdateListEntries-1:0] right;
  lane_count_t      [UpdateListEntries-1:0] counted_total;

  // Rank the free entries, lowest first. An entry decided in this cycle is not free until the
  // next, which keeps the decision off the allocation path.
  always_comb begin
    free_count = '0;
    for (int unsigned e = 0; e < UpdateListEntries; e++) begin
      free[e]      = !valid_q[e];
      free_rank[e] = free_count;
      free_count   = free_count + ulist_count_t'(free[e]);
    end
  end

  // Give port k the k-th free entry
  always_comb begin
    for (int unsigned e = 0; e < UpdateListEntries; e++) begin
      take_port[e] = port_idx_t'(free_rank[e]);
      take[e] = free[e] && free_rank[e] < ulist_count_t'(UpdateListAllocs)
          && alloc_i[take_port[e]].valid;
    end
    for (int unsigned k = 0; k < UpdateListAllocs; k++) begin
      alloc_taken_o[k] = alloc_i[k].valid && free_count > ulist_count_t'(k);
    end
  end

  // Number the valid lanes of each group before it is counted
  always_comb begin
    lane_count_t seen;
    seen = '0;
    for (int unsigned l = 0; l < RetireWidth; l++) begin
      seen = seen + lane_count_t'(group_i[l].valid);
      group_position_d[l] = seen;
    end
  end

  // Count the group of the previous cycle and find each entry's outcome. A lane's retirement
  // number is its shared position less the valid lanes the entry skips, so the distance is
  // raised by the skipped lanes instead and the compare needs no count of its own. The skipped
  // lanes are counted when the entry is allocated, which keeps the count off this path.
  for (genvar e = 0; e < UpdateListEntries; e++) begin : g_count
    logic   [RetireWidth-1:0] counted;
    logic   [RetireWidth-1:0] hit;
    logic   [RetireWidth-1:0] miss;
    logic   [RetireWidth-1:0] stray_write;
    limit_t                   limit;

    always_comb begin
      limit = limit_t'(entry_q[e].left) + limit_t'(entry_q[e].skipped);
      for (int unsigned l = 0; l < RetireWidth; l++) begin
        counted[l] = group_q[l].valid && !entry_q[e].skip[l];
        stray_write[l] = group_q[l].rd_valid && group_q[l].rd != '0
            && !entry_q[e].reg_vec[group_q[l].rd];
        hit[l] = counted[l] && group_q[l].pc == entry_q[e].merge_pc
            && limit_t'(group_position_q[l]) <= limit;
        miss[l] = counted[l] && !hit[l]
            && (stray_write[l] || limit_t'(group_position_q[l]) >= limit);
      end
      counted_total[e] = group_position_q[RetireWidth-1] - entry_q[e].skipped;
    end

    // Take the first lane that decides. An entry whose way was written decides nothing.
    always_comb begin
      done[e]  = 1'b0;
      right[e] = 1'b0;
      for (int l = RetireWidth - 1; l >= 0; l--) begin
        if (hit[l] || miss[l]) begin
          done[e]  = valid_q[e] && target_live_i[e];
          right[e] = hit[l];
        end
      end
    end
  end

  // Free the decided and removed entries and fill free ones from their ports
  always_comb begin
    valid_d   = valid_q;
    entry_d   = entry_q;
    outcome_d = '0;
    for (int unsigned e = 0; e < UpdateListEntries; e++) begin
      outcome_d[e].valid = done[e];
      outcome_d[e].right = right[e];
      outcome_d[e].set   = entry_q[e].set;
      outcome_d[e].way   = entry_q[e].way;
      outcome_d[e].gen   = entry_q[e].gen;
      if (valid_q[e]) begin
        entry_d[e].left    = entry_q[e].left - dist_t'(counted_total[e]);
        entry_d[e].skip    = '0;
        entry_d[e].skipped = '0;
        if (done[e] || !target_live_i[e]) valid_d[e] = 1'b0;
      end else if (take[e]) begin
        valid_d[e]          = 1'b1;
        entry_d[e].merge_pc = alloc_i[take_port[e]].merge_pc;
        entry_d[e].left     = alloc_i[take_port[e]].distance;
        entry_d[e].reg_vec  = alloc_i[take_port[e]].reg_vec;
        entry_d[e].set      = alloc_i[take_port[e]].set;
        entry_d[e].way      = alloc_i[take_port[e]].way;
        entry_d[e].gen      = alloc_i[take_port[e]].gen;
        entry_d[e].skip     = '0;
        entry_d[e].skipped  = group_position_d[alloc_i[take_port[e]].lane];
        for (int unsigned l = 0; l < RetireWidth; l++) begin
          entry_d[e].skip[l] = l <= alloc_i[take_port[e]].lane;
        end
      end
    end
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q          <= '0;
      entry_q          <= '0;
      group_q          <= '0;
      group_position_q <= '0;
      outcome_q        <= '0;
    end else if (flush_i) begin
      valid_q          <= '0;
      group_q          <= '0;
      group_position_q <= '0;
      outcome_q        <= '0;
    end else begin
      valid_q          <= valid_d;
      entry_q          <= entry_d;
      group_q          <= group_i;
      group_position_q <= group_position_d;
      outcome_q        <= outcome_d;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < UpdateListEntries; e++) begin
      target_o[e].used = valid_q[e];
      target_o[e].set  = entry_q[e].set;
      target_o[e].way  = entry_q[e].way;
      target_o[e].gen  = entry_q[e].gen;
    end
  end

  assign outcome_o = outcome_q;

  // Checks
  ulist_count_t occupancy_q;
  ulist_count_t occupancy_d;

  always_comb begin
    occupancy_d = occupancy_q;
    for (int unsigned e = 0; e < UpdateListEntries; e++) begin
      occupancy_d = occupancy_d + ulist_count_t'(take[e])
          - ulist_count_t'(valid_q[e] && (done[e] || !target_live_i[e]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) occupancy_q <= '0;
    else if (flush_i) occupancy_q <= '0;
    else occupancy_q <= occupancy_d;
  end

  `MBP_ASSERT_INIT(EntriesMatchIndex, UpdateListEntries == 2 ** MptListIdxWidth)
  `MBP_ASSERT_INIT(LanesMatchIndex, RetireWidth == 2 ** MptLaneWidth)
  `MBP_ASSERT_KNOWN(FlushKnown, flush_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(ValidKnown, valid_q, clk_i, rst_ni)
  `MBP_ASSERT(OccupancyMatchesValid, occupancy_q == ulist_count_t'($countones(valid_q)), clk_i,
              rst_ni)
  `MBP_ASSERT_NEVER(TakeLiveEntry, |(take & valid_q), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(OutcomeOfFreeEntry, |(done & ~valid_q), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(OutcomeOfWrittenWay, |(done & ~target_live_i), clk_i, rst_ni)
  `MBP_ASSERT(TakenMatchesEntries, $countones(alloc_taken_o) == $countones(take), clk_i, rst_ni)

  // Ports come in lane order, one lane each, and each port fills at most one entry
  for (genvar k = 0; k < UpdateListAllocs; k++) begin : g_port_check
    logic [UpdateListEntries-1:0] filled_by;
    for (genvar e = 0; e < UpdateListEntries; e++) begin : g_entry
      assign filled_by[e] = take[e] && take_port[e] == port_idx_t'(k);
    end
    `MBP_ASSERT_KNOWN(AllocValidKnown, alloc_i[k].valid, clk_i, rst_ni)
    `MBP_ASSERT(OneEntryPerPort, $onehot0(filled_by), clk_i, rst_ni)
    `MBP_ASSERT(TakenPortFilled, alloc_taken_o[k] == (filled_by != '0), clk_i, rst_ni)
    if (k > 0) begin : g_order
      `MBP_ASSERT_NEVER(PortsOutOfOrder, alloc_i[k].valid && !alloc_i[k-1].valid, clk_i, rst_ni)
      `MBP_ASSERT_NEVER(LanesOutOfOrder, alloc_i[k].valid && alloc_i[k].lane <= alloc_i[k-1].lane,
                        clk_i, rst_ni)
    end
  end

  `MBP_COVER(ListFull, &valid_q, clk_i, rst_ni)
  `MBP_COVER(FourTaken, $countones(take) == UpdateListAllocs, clk_i, rst_ni)
  `MBP_COVER(EightOutcomes, &done, clk_i, rst_ni)
  `MBP_COVER(TakenAndDecidedTogether, |(take) && |(done), clk_i, rst_ni)
  `MBP_COVER(EntryRemoved, |(valid_q & ~target_live_i), clk_i, rst_ni)

endmodule
