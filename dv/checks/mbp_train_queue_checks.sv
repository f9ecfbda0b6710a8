// Training queue checks

module mbp_train_queue_checks
  import mbp_train_pkg::*;
#(
    parameter int unsigned Depth = TrainQueueDepth
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     ins_valid_i,
    input logic                     ins_drop_o,
    input logic                     apply_valid_o,
    input logic         [Depth-1:0] valid_q,
    input entry_state_e             state_q      [Depth]
);

  // Count accepted and applied operations
  longint unsigned accepted_q;
  longint unsigned applied_q;
  longint unsigned unapplied;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 0;
      applied_q  <= 0;
    end else begin
      accepted_q <= accepted_q + longint'(ins_valid_i && !ins_drop_o);
      applied_q  <= applied_q + longint'(apply_valid_o);
    end
  end

  always_comb begin
    unapplied = 0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && state_q[i] != EntryHeld) unapplied++;
    end
  end

  // Hold every accepted operation until its one apply
  ApplyOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepted_q - applied_q == unapplied)
  else $error("assertion ApplyOnce_A failed");

endmodule
