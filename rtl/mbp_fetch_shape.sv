// Fetch block shape from its slots

module mbp_fetch_shape
  import mbp_pkg::*;
(
    input pc_t                     start_pc_i,
    input ftq_rec_t [NumSlots-1:0] slot_i,         // pred_taken is the direction to use
    input pc_t      [NumSlots-1:0] slot_target_i,
    input logic                    third_valid_i,
    input offset_t                 third_offset_i,

    output blk_shape_t shape_o,
    output exit_rec_e  exit_rec_o,
    output logic       split_o      // ends just before a third branch
);

  region_t region;
  logic    [NumSlots-1:0] slot_taken;
  logic    exit_valid;
  logic    exit_slot;

  assign region = region_of(start_pc_i);

  // Pick the first taken slot
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      slot_taken[k] = slot_i[k].valid && slot_i[k].pred_taken;
    end
    exit_valid = |slot_taken;
    exit_slot  = !slot_taken[0];
  end

  // Form the shape
  always_comb begin
    shape_o    = '0;
    exit_rec_o = RecNone;
    split_o    = 1'b0;
    if (exit_valid) begin
      shape_o.exit_kind   = ExitTaken;
      shape_o.exit_branch = 1'b1;
      shape_o.exit_offset = slot_i[exit_slot].offset;
      shape_o.exit_type   = slot_i[exit_slot].btype;
      shape_o.exit_rvc    = slot_i[exit_slot].rvc;
      shape_o.target      = slot_target_i[exit_slot];
      exit_rec_o          = exit_slot ? RecSlot1 : RecSlot0;

      // A 32-bit exit in the last halfword straddles into the next region
      if (slot_i[exit_slot].rvc) begin
        shape_o.end_offset = slot_i[exit_slot].offset;
      end else if (slot_i[exit_slot].offset == offset_t'(RegionHalfwords - 1)) begin
        shape_o.end_offset = slot_i[exit_slot].offset;
        shape_o.straddle   = 1'b1;
      end else begin
        shape_o.end_offset = slot_i[exit_slot].offset + 1'b1;
      end
    end else if (third_valid_i && slot_i[1].valid) begin
      shape_o.exit_kind  = ExitFall;
      shape_o.end_offset = third_offset_i - 1'b1;
      shape_o.target     = {region, third_offset_i};
      split_o            = 1'b1;
    end else begin
      shape_o.exit_kind  = ExitFall;
      shape_o.end_offset = offset_t'(RegionHalfwords - 1);
      shape_o.target     = region_base(region + 1'b1);
    end
  end

endmodule
