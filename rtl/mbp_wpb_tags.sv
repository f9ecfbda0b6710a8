// Wrong-path buffer tag array

`include "mbp_assert.svh"

module mbp_wpb_tags
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    // Search, one port per lane
    input  pc_t      [WrongPathWidth-1:0] pc_i,
    input  wpb_set_t [WrongPathWidth-1:0] set_i,
    input  wpb_sel_t [WrongPathWidth-1:0] sel_i,  // set_i decoded
    output logic     [WrongPathWidth-1:0] hit_o,
    output dist_t    [WrongPathWidth-1:0] num_o,

    // Capture of the searched lanes
    input logic  [WrongPathWidth-1:0] capture_i,
    input dist_t [WrongPathWidth-1:0] capture_num_i
);

  localparam int unsigned Lanes = WrongPathWidth;

  typedef logic [WpbWayWidth-1:0] way_t;
  typedef logic [$clog2(Lanes)-1:0] rank_t;

  logic       [WpbSets-1:0][    WpbWays-1:0] valid_q;
  logic       [WpbSets-1:0][    WpbWays-1:0] valid_d;
  wpb_entry_t                                entry_q   [WpbSets][WpbWays];
  way_t       [WpbSets-1:0]                  ptr_q;
  way_t       [WpbSets-1:0]                  ptr_d;

  logic       [  Lanes-1:0][    WpbWays-1:0] row_valid;
  wpb_entry_t [  Lanes-1:0][    WpbWays-1:0] row;
  way_t       [  Lanes-1:0]                  row_ptr;
  wpb_set_t   [  Lanes-1:0]                  set;
  logic       [  Lanes-1:0][WpbTagWidth-1:0] tag;
  logic       [  Lanes-1:0][    WpbWays-1:0] hit_way;
  logic       [  Lanes-1:0]                  duplicate;
  logic       [  Lanes-1:0]                  insert;
  logic       [  Lanes-1:0]                  keep;
  way_t       [  Lanes-1:0]                  way;

  // Read every lane's set through its decoded select, which loads each
  // select bit far less than an encoded set index would
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      row_valid[l] = '0;
      row[l]       = '0;
      row_ptr[l]   = '0;
      for (int unsigned s = 0; s < WpbSets; s++) begin
        if (sel_i[l][s]) begin
          row_valid[l] = row_valid[l] | valid_q[s];
          for (int unsigned k = 0; k < WpbWays; k++) row[l][k] = row[l][k] | entry_q[s][k];
          row_ptr[l] = row_ptr[l] | ptr_q[s];
        end
      end
    end
  end

  // Compare every lane with the four ways of its set
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      set[l]   = set_i[l];
      tag[l]   = pc_i[l][PcWidth-1:WpbSetWidth];
      hit_o[l] = 1'b0;
      num_o[l] = '0;
      for (int unsigned k = 0; k < WpbWays; k++) begin
        hit_way[l][k] = row_valid[l][k] && row[l][k].tag == tag[l];
        if (hit_way[l][k]) begin
          hit_o[l] = 1'b1;
          num_o[l] = num_o[l] | row[l][k].num;
        end
      end
    end
  end

  // Find duplicates of earlier lanes in the same beat
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      duplicate[l] = 1'b0;
      for (int unsigned m = 0; m < l; m++) begin
        if (capture_i[m] && pc_i[m] == pc_i[l]) duplicate[l] = 1'b1;
      end
      insert[l] = capture_i[l] && !duplicate[l] && !hit_o[l];
    end
  end

  // Rank the inserts of each set in lane order. A set that receives more
  // than four in one beat keeps the last four, as inserting them one by one
  // would.
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      rank_t earlier;
      rank_t later;
      earlier = '0;
      later   = '0;
      for (int unsigned m = 0; m < Lanes; m++) begin
        if (insert[m] && set[m] == set[l]) begin
          if (m < l) earlier = earlier + rank_t'(1);
          if (m > l) later = later + rank_t'(1);
        end
      end
      way[l]  = row_ptr[l] + way_t'(earlier);
      keep[l] = later < rank_t'(WpbWays);
    end
  end

  // Advance each set's fill pointer past its inserts
  always_comb begin
    for (int unsigned s = 0; s < WpbSets; s++) begin
      ptr_d[s] = ptr_q[s];
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (insert[l] && sel_i[l][s]) ptr_d[s] = ptr_d[s] + way_t'(1);
      end
    end
  end

  // Set valid bits of written entries
  always_comb begin
    valid_d = valid_q;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (insert[l] && keep[l]) valid_d[set[l]][way[l]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ptr_q   <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      ptr_q   <= '0;
    end else begin
      valid_q <= valid_d;
      ptr_q   <= ptr_d;
    end
  end

  // Write entries, at most one lane each
  for (genvar s = 0; s < WpbSets; s++) begin : g_set
    for (genvar k = 0; k < WpbWays; k++) begin : g_way
      logic       write;
      wpb_entry_t data;

      always_comb begin
        write = 1'b0;
        data  = '0;
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (insert[l] && keep[l] && sel_i[l][s] && way[l] == way_t'(k)) begin
            write = 1'b1;
            data  = data | wpb_entry_t'{tag: tag[l], num: capture_num_i[l]};
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (write) entry_q[s][k] <= data;
      end
    end
  end

  // Checks
  `MBP_ASSERT_INIT(SetsMatchWidth, WpbSets == 2 ** WpbSetWidth)
  `MBP_ASSERT_INIT(WaysMatchWidth, WpbWays == 2 ** WpbWayWidth)
  `MBP_ASSERT_KNOWN(ClearKnown, clear_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(CaptureKnown, capture_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(HitKnown, hit_o, clk_i, rst_ni)
  `MBP_ASSERT(ClearWins, clear_i |=> valid_q == '0 && ptr_q == '0, clk_i, rst_ni)
  for (genvar l = 0; l < Lanes; l++) begin : g_lane_check
    `MBP_ASSERT(SetOfPc, set_i[l] == wpb_set_of(pc_i[l]) && sel_i[l] == wpb_sel_t'(1) << set_i[l],
                clk_i, rst_ni)
    `MBP_ASSERT(
        CaptureNumberInWindow,
        capture_i[l] |-> capture_num_i[l] >= dist_t'(1) && capture_num_i[l] <= dist_t'(MergeWindow),
        clk_i, rst_ni)
    `MBP_ASSERT(HitOneWay, $onehot0(hit_way[l]), clk_i, rst_ni)
  end
  `MBP_COVER(SetOverflowsInOneBeat, |(insert & ~keep), clk_i, rst_ni)

endmodule
