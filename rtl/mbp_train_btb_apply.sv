// Main BTB set update

module mbp_train_btb_apply
  import mbp_pkg::*;
  import mbp_train_pkg::*;
(
    input  btb_op_t                 op_i,
    input  btb_set_t                row_i,
    output btb_set_t                row_o,
    output logic     [NumParts-1:0] changed_o
);

  localparam logic [BtbUsefulWidth-1:0] UsefulMax = '1;
  localparam logic [BtbUsefulWidth-1:0] UsefulTrained = BtbUsefulWidth'(1);

  logic                   virt;
  logic                   walk;
  logic [    BtbWays-1:0] match;
  logic                   hit;
  logic [BtbWayWidth-1:0] hit_way;
  logic                   differs;
  logic                   any_invalid;
  logic [BtbWayWidth-1:0] invalid_way;
  logic [BtbWayWidth-1:0] useful_way;
  logic [BtbWayWidth-1:0] victim;

  // Match tag, context and offset, and a virtual entry only for virtual slots 1 to 7
  assign walk = op_i.kind != BtbOpRecord;
  assign virt = walk && op_i.slot != '0;

  always_comb begin
    for (int unsigned w = 0; w < BtbWays; w++) begin
      match[w] = row_i.valid[w] && row_i.way[w].tag == op_i.tag &&
          row_i.way[w].asid == op_i.asid && row_i.way[w].priv == op_i.priv &&
          row_i.way[w].offset == op_i.offset && ((row_i.way[w].btype == BrVirt) == virt);
    end
  end

  always_comb begin
    hit_way = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (match[w]) hit_way = BtbWayWidth'(w);
    end
  end

  assign hit = |match;
  assign differs = row_i.way[hit_way].btype != op_i.btype || row_i.way[hit_way].rvc != op_i.rvc ||
      row_i.way[hit_way].target != op_i.target;

  // Victim: lowest invalid way, else lowest usefulness with the lowest index
  always_comb begin
    any_invalid = 1'b0;
    invalid_way = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (!row_i.valid[w]) begin
        any_invalid = 1'b1;
        invalid_way = BtbWayWidth'(w);
      end
    end
    useful_way = '0;
    for (int unsigned w = 1; w < BtbWays; w++) begin
      if (row_i.useful[w] < row_i.useful[useful_way]) useful_way = BtbWayWidth'(w);
    end
  end

  assign victim = any_invalid ? invalid_way : useful_way;

  logic holds_target;

  assign holds_target = hit && row_i.way[hit_way].target == op_i.target;

  // Write the entry fields through one path, since a replacement writes them as a record does
  logic write_entry;
  logic place;

  assign write_entry = walk ? op_i.kind == BtbOpReplace : !op_i.invalidate;
  assign place = write_entry && !hit;

  always_comb begin
    row_o = row_i;
    if (!walk && op_i.invalidate && hit) row_o.valid[hit_way] = 1'b0;
    if (write_entry && hit && differs) begin
      row_o.way[hit_way].btype  = op_i.btype;
      row_o.way[hit_way].rvc    = op_i.rvc;
      row_o.way[hit_way].target = op_i.target;
    end
    if (place) begin
      row_o.way[victim].tag    = op_i.tag;
      row_o.way[victim].asid   = op_i.asid;
      row_o.way[victim].priv   = op_i.priv;
      row_o.way[victim].offset = op_i.offset;
      row_o.way[victim].btype  = op_i.btype;
      row_o.way[victim].rvc    = op_i.rvc;
      row_o.way[victim].target = op_i.target;
      row_o.valid[victim]      = 1'b1;
    end

    // Step usefulness, or set it for a placed or replaced entry
    case (op_i.kind)
      BtbOpRaise: begin
        if (holds_target && row_i.useful[hit_way] != UsefulMax) begin
          row_o.useful[hit_way] = row_i.useful[hit_way] + BtbUsefulWidth'(1);
        end
      end
      BtbOpDecay: begin
        if (hit && row_i.useful[hit_way] != '0) begin
          row_o.useful[hit_way] = row_i.useful[hit_way] - BtbUsefulWidth'(1);
        end
      end
      BtbOpReplace: row_o.useful[hit?hit_way : victim] = UsefulTrained;
      BtbOpRecord: if (place) row_o.useful[victim] = '0;
      default: ;
    endcase
  end

  // Decide what changed from the row as read, not by comparing rows, to keep the path short.
  // Placing a new entry always changes the set, because no way matched it.
  always_comb begin
    changed_o = '0;
    case (op_i.kind)
      BtbOpRecord: begin
        changed_o[PartRam]  = op_i.invalidate ? hit : (!hit || differs);
        changed_o[PartFlop] = !op_i.invalidate && !hit && row_i.useful[victim] != '0;
      end
      BtbOpRaise: changed_o[PartFlop] = holds_target && row_i.useful[hit_way] != UsefulMax;
      BtbOpDecay: changed_o[PartFlop] = hit && row_i.useful[hit_way] != '0;
      BtbOpReplace: begin
        changed_o[PartRam]  = !hit || differs;
        changed_o[PartFlop] = row_i.useful[hit?hit_way : victim] != UsefulTrained;
      end
      default: ;
    endcase
  end

endmodule
