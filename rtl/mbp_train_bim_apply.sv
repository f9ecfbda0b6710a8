// Bimodal row update

module mbp_train_bim_apply
  import mbp_pkg::*;
  import mbp_train_pkg::*;
(
    input  bim_op_t                 op_i,
    input  bim_row_t                row_i,
    output bim_row_t                row_o,
    output logic     [NumParts-1:0] changed_o
);

  // Step each trained counter toward its outcome
  always_comb begin
    row_o = row_i;
    for (int unsigned h = 0; h < RegionHalfwords; h++) begin
      if (op_i.mask[h]) begin
        if (op_i.taken[h] && row_i[h] != '1) row_o[h] = row_i[h] + BimCtrWidth'(1);
        if (!op_i.taken[h] && row_i[h] != '0) row_o[h] = row_i[h] - BimCtrWidth'(1);
      end
    end
  end

  assign changed_o[PartRam]  = row_o != row_i;
  assign changed_o[PartFlop] = 1'b0;

endmodule
