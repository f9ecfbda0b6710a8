// Tagged-table set update

module mbp_train_tag_apply
  import mbp_pkg::*;
  import mbp_train_pkg::*;
(
    input  tag_op_t                 op_i,
    input  tag_row_t                row_i,
    output tag_row_t                row_o,
    output logic     [NumParts-1:0] changed_o
);

  localparam logic [TageCtrWidth-1:0] CtrMax = '1;
  localparam logic [TageUsefulWidth-1:0] UsefulMax = '1;
  localparam logic [TageCtrWidth-1:0] AllocTaken = TageCtrWidth'(4);
  localparam logic [TageCtrWidth-1:0] AllocNotTaken = TageCtrWidth'(3);

  // Find the lowest way that already holds the allocated tag
  logic [TageWays-1:0] alloc_held;
  logic [TageWays-1:0] alloc_target;

  always_comb begin
    alloc_held = '0;
    for (int w = TageWays - 1; w >= 0; w--) begin
      if (row_i.data[w].tag == op_i.alloc_tag) alloc_held = TageWays'(1 << w);
    end
  end

  assign alloc_target = alloc_held != '0 ? alloc_held : op_i.alloc_way;

  always_comb begin
    row_o = row_i;

    // Update each provider entry found in the row as read
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic                found;
      logic [TageWays-1:0] way;
      found = 1'b0;
      way   = '0;
      for (int unsigned w = 0; w < TageWays; w++) begin
        if (!found && row_i.data[w].tag == op_i.prov[s].tag) begin
          found  = 1'b1;
          way[w] = 1'b1;
        end
      end
      for (int unsigned w = 0; w < TageWays; w++) begin
        if (op_i.prov[s].valid && way[w]) begin
          if (op_i.prov[s].taken && row_o.data[w].ctr != CtrMax) begin
            row_o.data[w].ctr = row_o.data[w].ctr + TageCtrWidth'(1);
          end
          if (!op_i.prov[s].taken && row_o.data[w].ctr != '0) begin
            row_o.data[w].ctr = row_o.data[w].ctr - TageCtrWidth'(1);
          end
          if (op_i.prov[s].useful_up && row_o.useful[w] != UsefulMax) begin
            row_o.useful[w] = row_o.useful[w] + TageUsefulWidth'(1);
          end
          if (op_i.prov[s].useful_down && row_o.useful[w] != '0) begin
            row_o.useful[w] = row_o.useful[w] - TageUsefulWidth'(1);
          end
        end
      end
    end

    // Allocate into the way that already holds the tag, else into the chosen way
    for (int unsigned w = 0; w < TageWays; w++) begin
      if (op_i.alloc && alloc_target[w]) begin
        row_o.data[w].tag = op_i.alloc_tag;
        row_o.data[w].ctr = op_i.alloc_taken ? AllocTaken : AllocNotTaken;
        row_o.useful[w]   = '0;
      end
    end
  end

  assign changed_o[PartRam]  = row_o.data != row_i.data;
  assign changed_o[PartFlop] = row_o.useful != row_i.useful;

endmodule
