// Slot formation from the BTB set

module mbp_fetch_s2
  import mbp_pkg::*;
(
    input pc_t      start_pc_i,
    input asid_t    asid_i,
    input priv_t    priv_i,
    // The usefulness counters are read by training only.
    /* verilator lint_off UNUSEDSIGNAL */
    input btb_set_t btb_set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input bim_row_t bim_row_i,
    input pc_t      ras_top_i,   // return-stack top ahead the block
    input logic     ras_en_i,

    output ftq_rec_t [NumSlots-1:0] slot_o,         // pred_taken is the bimodal direction
    output pc_t      [NumSlots-1:0] slot_target_o,
    output logic                    third_valid_o,
    output offset_t                 third_offset_o
);

  localparam int unsigned RankWidth = $clog2(BtbWays);

  region_t                                  region;
  logic    [BtbTagWidth-1:0]                tag;
  logic    [    BtbWays-1:0]                hit;
  logic    [    BtbWays-1:0]                taken;
  pc_t     [    BtbWays-1:0]                target;
  logic    [    BtbWays-1:0][  BtbWays-1:0] ahead;
  logic    [    BtbWays-1:0][RankWidth-1:0] rank;
  logic    [    BtbWays-1:0]                third_sel;

  assign region = region_of(start_pc_i);
  assign tag    = btb_tag_of(region);

  // Match each way and read its direction
  always_comb begin
    for (int w = 0; w < BtbWays; w++) begin
      hit[w] = btb_set_i.valid[w]
          && (btb_set_i.way[w].tag == tag)
          && (btb_set_i.way[w].asid == asid_i)
          && (btb_set_i.way[w].priv == priv_i)
          && (btb_set_i.way[w].btype != BrVirt)
          && (btb_set_i.way[w].offset >= offset_of(start_pc_i));
      taken[w] = (btb_set_i.way[w].btype != BrCond) || bim_row_i[btb_set_i.way[w].offset][1];
      if (ras_en_i && (btb_set_i.way[w].btype inside {BrRet, BrCoret})) begin
        target[w] = ras_top_i;
      end else begin
        target[w] = btb_set_i.way[w].target;
      end
    end
  end

  // Order the hits by offset, the lower way first on a tie
  always_comb begin
    for (int w = 0; w < BtbWays; w++) begin
      for (int v = 0; v < BtbWays; v++) begin
        if (v < w) begin
          ahead[w][v] = hit[v] && (btb_set_i.way[v].offset <= btb_set_i.way[w].offset);
        end else if (v > w) begin
          ahead[w][v] = hit[v] && (btb_set_i.way[v].offset < btb_set_i.way[w].offset);
        end else begin
          ahead[w][v] = 1'b0;
        end
      end
    end
    for (int w = 0; w < BtbWays; w++) begin
      rank[w] = '0;
      for (int v = 0; v < BtbWays; v++) begin
        rank[w] += RankWidth'(ahead[w][v]);
      end
    end
  end

  // Take the first two hits as slots
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      slot_o[k]        = '0;
      slot_target_o[k] = '0;
      for (int w = 0; w < BtbWays; w++) begin
        if (hit[w] && (rank[w] == RankWidth'(k))) begin
          slot_o[k].valid      = 1'b1;
          slot_o[k].offset     = btb_set_i.way[w].offset;
          slot_o[k].btype      = btb_set_i.way[w].btype;
          slot_o[k].rvc        = btb_set_i.way[w].rvc;
          slot_o[k].pred_taken = taken[w];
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
    for (int w = 0; w < BtbWays; w++) begin
      third_sel[w] = hit[w] && (rank[w] == RankWidth'(NumSlots));
      if (third_sel[w]) third_offset_o = btb_set_i.way[w].offset;
    end
    third_valid_o = |third_sel;
  end

endmodule
