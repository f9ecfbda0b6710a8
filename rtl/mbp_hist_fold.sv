// Folded history register

`include "mbp_assert.svh"

module mbp_hist_fold #(
    parameter int unsigned Length = 5,
    parameter int unsigned Width  = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // Taken exit on the current value
    input logic       upd_i,
    input logic [1:0] upd_footprint_i,
    input logic [1:0] upd_leave_i,

    // Checkpoint load, with its exit when taken
    input logic             restore_i,
    input logic             restore_taken_i,
    input logic [Width-1:0] restore_fold_i,
    input logic [      1:0] restore_footprint_i,
    input logic [      1:0] restore_leave_i,

    output logic [Width-1:0] fold_o
);

  // Bit positions where the two leaving bits are cancelled
  localparam int unsigned FirstLeavePos = (Length + 1) % Width;
  localparam int unsigned SecondLeavePos = Length % Width;

  logic [Width-1:0] fold_q;
  logic [Width-1:0] fold_d;
  logic [Width-1:0] upd_fold;
  logic [Width-1:0] restore_fold;

  // Append two bits. leave[1] is h[Length-1], pushed out by footprint[1], and
  // leave[0] is h[Length-2], pushed out by footprint[0].
  function automatic logic [Width-1:0] append(input logic [Width-1:0] fold,
                                              input logic [1:0] footprint, input logic [1:0] leave);
    logic [Width-1:0] rotated;
    rotated = {fold[Width-3:0], fold[Width-1:Width-2]};
    return rotated ^ Width'(footprint) ^ (Width'(leave[1]) << FirstLeavePos)
        ^ (Width'(leave[0]) << SecondLeavePos);
  endfunction

  assign upd_fold = append(fold_q, upd_footprint_i, upd_leave_i);
  assign restore_fold = restore_taken_i ? append(
      restore_fold_i, restore_footprint_i, restore_leave_i
  ) : restore_fold_i;

  // Select next value, restore first
  always_comb begin
    fold_d = fold_q;
    if (restore_i) begin
      fold_d = restore_fold;
    end else if (upd_i) begin
      fold_d = upd_fold;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= '0;
    end else begin
      fold_q <= fold_d;
    end
  end

  assign fold_o = fold_q;

  // Checks
  `MBP_ASSERT_INIT(WidthFitsRotation, Width >= 3)
  `MBP_ASSERT_INIT(LengthCoversPair, Length >= 2)
  `MBP_ASSERT_KNOWN(FoldKnown, fold_q, clk_i, rst_ni)

endmodule
