// Slot formation from the BTB set

module mbp_fetch_s2
  import mbp_pkg::*;
(
    input pc_t        start_pc_i,
    input asid_t      asid_i,
    input priv_t      priv_i,
    // The usefulness counters are read by training only.
    /* verilator lint_off UNUSEDSIGNAL */
    input btb_set_t   btb_set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input bim_row_t   bim_row_i,
    input pc_t        ras_top_i,    // return-stack top ahead of the block
    input logic       ras_en_i,
    input logic       vpc_en_i,
    input logic       pred_hit_i,   // s1 used a micro-BTB shape
    input blk_shape_t pred_shape_i, // shape s1 used

    output ftq_rec_t    [NumSlots-1:0] slot_o,          // pred_taken is the bimodal direction
    output pc_t         [NumSlots-1:0] slot_target_o,
    output logic                       third_valid_o,
    output offset_t                    third_offset_o,
    output blk_shape_t                 shape_o,
    output logic                       split_o,         // ends just before a third branch
    output logic                       differs_o,       // shape_o differs from pred_shape_i
    output hist_exit_t                 hist_exit_o,
    output ras_action_t                ras_act_o,
    output logic        [ BtbWays-1:0] exit_sel_o,
    output logic        [ BtbWays-1:0] split_sel_o,
    output logic                       walk_o,          // an indirect jump or call can exit
    output logic                       walk_slot_o
);

  localparam offset_t LastOffset = offset_t'(RegionHalfwords - 1);

  region_t                                    region;
  region_t                                    next_region;
  logic        [BtbTagWidth-1:0]              tag;
  logic        [    BtbWays-1:0]              hit;
  logic        [    BtbWays-1:0]              taken;
  logic        [    BtbWays-1:0]              bim_taken;
  pc_t         [    BtbWays-1:0]              target;
  logic        [    BtbWays-1:0][BtbWays-1:0] precedes;
  logic        [    BtbWays-1:0][BtbWays-1:0] ahead;
  logic        [    BtbWays-1:0]              ahead_one;
  logic        [    BtbWays-1:0]              ahead_two;
  logic        [    BtbWays-1:0]              ahead_three;
  logic        [    BtbWays-1:0]              ahead_taken;
  logic        [    BtbWays-1:0][ NumSlots:0] rank_is;
  blk_shape_t  [    BtbWays-1:0]              exit_shape;
  blk_shape_t  [    BtbWays-1:0]              split_shape;
  blk_shape_t                                 fall_shape;
  ras_action_t [    BtbWays-1:0]              exit_act;
  ras_action_t                                fall_act;
  logic        [    BtbWays-1:0]              exit_differs;
  logic        [    BtbWays-1:0]              split_differs;
  logic                                       fall_sel;
  logic                                       no_exit;

  assign region      = region_of(start_pc_i);
  assign next_region = region + 1'b1;
  assign tag         = btb_tag_of(region);

  // Match each way and read its direction
  always_comb begin
    for (int w = 0; w < BtbWays; w++) begin
      hit[w] = btb_set_i.valid[w]
          && (btb_set_i.way[w].tag == tag)
          && (btb_set_i.way[w].asid == asid_i)
          && (btb_set_i.way[w].priv == priv_i)
          && (btb_set_i.way[w].btype != BrVirt)
          && (btb_set_i.way[w].offset >= offset_of(start_pc_i));

      // A cached shape holds the final TAGE outcome, which the bimodal counter would undo
      bim_taken[w] = (btb_set_i.way[w].btype != BrCond) || bim_row_i[btb_set_i.way[w].offset][1];
      if (pred_hit_i && (btb_set_i.way[w].btype == BrCond)) begin
        taken[w] = (pred_shape_i.exit_kind == ExitTaken)
            && (pred_shape_i.exit_offset == btb_set_i.way[w].offset);
      end else begin
        taken[w] = bim_taken[w];
      end

      // A cached indirect exit holds the last walk target, which s3 checks
      if (ras_en_i && (btb_set_i.way[w].btype inside {BrRet, BrCoret})) begin
        target[w] = ras_top_i;
      end else if (vpc_en_i && pred_hit_i && (btb_set_i.way[w].btype inside {BrInd, BrICall})
          && (pred_shape_i.exit_kind == ExitTaken)
          && (pred_shape_i.exit_type inside {BrInd, BrICall})
          && (pred_shape_i.exit_offset == btb_set_i.way[w].offset)) begin
        target[w] = pred_shape_i.target;
      end else begin
        target[w] = btb_set_i.way[w].target;
      end
    end
  end

  // Order the ways by offset, the lower way first on a tie
  always_comb begin
    for (int w = 0; w < BtbWays; w++) begin
      for (int v = 0; v < BtbWays; v++) begin
        if (v < w) begin
          precedes[w][v] = btb_set_i.way[v].offset <= btb_set_i.way[w].offset;
        end else if (v > w) begin
          precedes[w][v] = btb_set_i.way[v].offset < btb_set_i.way[w].offset;
        end else begin
          precedes[w][v] = 1'b0;
        end
        ahead[w][v] = hit[v] && precedes[w][v];
      end
    end
  end

  // Count the hits ahead of each way and look for a taken one
  always_comb begin
    for (int w = 0; w < BtbWays; w++) begin
      ahead_one[w]   = 1'b0;
      ahead_two[w]   = 1'b0;
      ahead_three[w] = 1'b0;
      ahead_taken[w] = 1'b0;
      for (int v = 0; v < BtbWays; v++) begin
        ahead_three[w] |= ahead_two[w] && ahead[w][v];
        ahead_two[w] |= ahead_one[w] && ahead[w][v];
        ahead_one[w] |= ahead[w][v];
        ahead_taken[w] |= ahead[w][v] && taken[v];
      end
      rank_is[w][0] = hit[w] && !ahead_one[w];
      rank_is[w][1] = hit[w] && ahead_one[w] && !ahead_two[w];
      rank_is[w][NumSlots] = hit[w] && ahead_two[w] && !ahead_three[w];
    end
  end

  // Select the exit way, or the third hit after two not-taken slots
  always_comb begin
    for (int w = 0; w < BtbWays; w++) begin
      exit_sel_o[w]  = (rank_is[w][0] || rank_is[w][1]) && taken[w] && !ahead_taken[w];
      split_sel_o[w] = rank_is[w][NumSlots] && !ahead_taken[w];
    end
    no_exit  = !(|exit_sel_o);
    fall_sel = no_exit && !(|split_sel_o);
  end

  // Form every candidate shape from the way fields alone
  always_comb begin
    for (int w = 0; w < BtbWays; w++) begin
      offset_t                 offset;
      logic    [OffsetWidth:0] link;
      offset                    = btb_set_i.way[w].offset;

      exit_shape[w]             = '0;
      exit_shape[w].exit_kind   = ExitTaken;
      exit_shape[w].exit_branch = 1'b1;
      exit_shape[w].exit_offset = offset;
      exit_shape[w].exit_type   = btb_set_i.way[w].btype;
      exit_shape[w].exit_rvc    = btb_set_i.way[w].rvc;
      exit_shape[w].target      = target[w];
      if (btb_set_i.way[w].rvc) begin
        exit_shape[w].end_offset = offset;
      end else if (offset == LastOffset) begin
        exit_shape[w].end_offset = offset;
        exit_shape[w].straddle   = 1'b1;
      end else begin
        exit_shape[w].end_offset = offset + 1'b1;
      end

      split_shape[w]            = '0;
      split_shape[w].exit_kind  = ExitFall;
      split_shape[w].end_offset = offset - 1'b1;
      split_shape[w].target     = {region, offset};

      // Add the link offset to the halfword only and take the next region on a carry
      link                      = {1'b0, offset} + (OffsetWidth + 1)'(btb_set_i.way[w].rvc ? 1 : 2);
      exit_act[w].op            = ras_op_of(btb_set_i.way[w].btype);
      exit_act[w].push_addr     = {link[OffsetWidth] ? next_region : region, link[OffsetWidth-1:0]};

      exit_differs[w]           = exit_shape[w] != pred_shape_i;
      split_differs[w]          = split_shape[w] != pred_shape_i;
    end

    fall_shape            = '0;
    fall_shape.exit_kind  = ExitFall;
    fall_shape.end_offset = LastOffset;
    fall_shape.target     = region_base(next_region);
    fall_act              = '0;
    fall_act.push_addr    = {region, offset_t'(2)};
  end

  // Mux the chosen candidate with one-hot selects
  always_comb begin
    shape_o   = fall_sel ? fall_shape : '0;
    ras_act_o = no_exit ? fall_act : '0;
    differs_o = fall_sel && (fall_shape != pred_shape_i);
    for (int w = 0; w < BtbWays; w++) begin
      shape_o |= exit_sel_o[w] ? exit_shape[w] : '0;
      shape_o |= split_sel_o[w] ? split_shape[w] : '0;
      ras_act_o |= exit_sel_o[w] ? exit_act[w] : '0;
      differs_o |= (exit_sel_o[w] && exit_differs[w]) || (split_sel_o[w] && split_differs[w]);
    end
    split_o = |split_sel_o;

    hist_exit_o.taken = !no_exit;
    hist_exit_o.br_pc = {region, shape_o.exit_offset};
    hist_exit_o.target = shape_o.target;
  end

  // Find an indirect slot that can be the exit straight from the way ranks, beside the slot mux
  always_comb begin
    logic [BtbWays-1:0] indirect;
    logic               first_cond;
    logic               first_indirect;
    logic               second_indirect;
    first_cond      = 1'b0;
    first_indirect  = 1'b0;
    second_indirect = 1'b0;
    for (int w = 0; w < BtbWays; w++) begin
      indirect[w] = btb_set_i.way[w].btype inside {BrInd, BrICall};
      first_cond |= rank_is[w][0] && (btb_set_i.way[w].btype == BrCond);
      first_indirect |= rank_is[w][0] && indirect[w];
      second_indirect |= rank_is[w][1] && indirect[w];
    end
    walk_o      = first_indirect || (first_cond && second_indirect);
    walk_slot_o = !first_indirect;
  end

  // Take the first two hits as slots
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      slot_o[k]        = '0;
      slot_target_o[k] = '0;
      for (int w = 0; w < BtbWays; w++) begin
        if (rank_is[w][k]) begin
          slot_o[k].valid      = 1'b1;
          slot_o[k].offset     = btb_set_i.way[w].offset;
          slot_o[k].btype      = btb_set_i.way[w].btype;
          slot_o[k].rvc        = btb_set_i.way[w].rvc;
          slot_o[k].pred_taken = bim_taken[w];
          slot_o[k].btb_hit    = 1'b1;
          slot_o[k].btb_way    = BtbWayWidth'(w);
          slot_target_o[k]     = target[w];
        end
      end
    end
  end

  // Note the third hit, where a block with two not-taken slots ends
  always_comb begin
    third_offset_o = '0;
    third_valid_o  = 1'b0;
    for (int w = 0; w < BtbWays; w++) begin
      if (rank_is[w][NumSlots]) third_offset_o = btb_set_i.way[w].offset;
      third_valid_o |= rank_is[w][NumSlots];
    end
  end

endmodule
