// Global and path history

`include "mbp_assert.svh"

module mbp_hist
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input hist_upd_t     upd_i,
    input hist_restore_t restore_i,

    output hist_ckpt_t ckpt_o
);

  // Every taken exit appends two bits, so the pointer is always even and the
  // ring is kept and addressed as 2-bit words.
  localparam int unsigned GhistWords = GhistBits / 2;
  localparam int unsigned WordPtrWidth = GhistPtrWidth - 1;
  localparam int unsigned WindowBits = tage_hist_len(NumTagged - 1);

  // Taken exits in flight: the FTQ and the three prediction stages
  localparam int unsigned SpeculativeExits = FtqDepth + 3;

  typedef logic [WordPtrWidth-1:0] word_ptr_t;

  logic      [GhistBits-1:0] ring_q;
  word_ptr_t                 word_ptr_q;
  word_ptr_t                 word_ptr_d;
  logic      [PathWidth-1:0] path_q;
  logic      [PathWidth-1:0] path_d;

  logic                      upd_taken;
  logic                      restore_taken;
  word_ptr_t                 restore_word;
  logic      [          1:0] upd_footprint;
  logic      [          1:0] restore_footprint;

  word_ptr_t                 base_word;
  logic      [PathWidth-1:0] base_path;
  logic                      append;
  logic      [          1:0] append_footprint;
  logic                      append_path_bit;

  // Decode the two exits
  assign upd_taken = upd_i.valid && upd_i.exit.taken;
  assign restore_taken = restore_i.valid && restore_i.exit.taken;
  assign restore_word = restore_i.ckpt.ptr[GhistPtrWidth-1:1];
  assign upd_footprint = footprint(upd_i.exit.br_pc, upd_i.exit.target);
  assign restore_footprint = footprint(restore_i.exit.br_pc, restore_i.exit.target);

  // Choose the base state and the append, restore first
  always_comb begin
    if (restore_i.valid) begin
      base_word = restore_word;
      base_path = restore_i.ckpt.path;
      append = restore_taken;
      append_footprint = restore_footprint;
      append_path_bit = path_bit(restore_i.exit.br_pc);
    end else begin
      base_word = word_ptr_q;
      base_path = path_q;
      append = upd_taken;
      append_footprint = upd_footprint;
      append_path_bit = path_bit(upd_i.exit.br_pc);
    end
  end

  // Advance pointer and path
  assign word_ptr_d = append ? base_word + word_ptr_t'(1) : base_word;
  assign path_d = append ? {base_path[PathWidth-2:0], append_path_bit} : base_path;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_ptr_q <= '0;
      path_q <= '0;
    end else begin
      word_ptr_q <= word_ptr_d;
      path_q <= path_d;
    end
  end

  // Write the footprint at the pointer, older bit first. The ring is reset so
  // that the first 640 bits after reset read as zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q <= '0;
    end else if (append) begin
      ring_q[{base_word, 1'b0}+:2] <= {append_footprint[0], append_footprint[1]};
    end
  end

  assign ckpt_o.ptr  = {word_ptr_q, 1'b0};
  assign ckpt_o.path = path_q;

  // Folded registers per tagged table
  for (genvar t = 0; t < NumTagged; t++) begin : g_table
    localparam int unsigned Length = tage_hist_len(t);
    localparam int unsigned TagWidth = tage_tag_width(t);

    logic [  GhistWords-1:0] first_leave;
    logic [  GhistWords-1:0] second_leave;
    logic [             1:0] upd_leave;
    logic [             1:0] restore_leave;
    logic [TageSetWidth-1:0] fold_idx;
    logic [    TagWidth-1:0] fold_tag0;
    logic [    TagWidth-2:0] fold_tag1;

    // Rotate the ring by the window length, so the word pointer selects the
    // leaving bits (ring[ptr-Length] and ring[ptr-Length+1]) with no subtract.
    for (genvar m = 0; m < GhistWords; m++) begin : g_word
      assign first_leave[m]  = ring_q[(2*m+GhistBits-Length)%GhistBits];
      assign second_leave[m] = ring_q[(2*m+GhistBits-Length+1)%GhistBits];
    end

    // Read the leaving bits twice. The update reads at the register pointer,
    // so it never waits for the late restore valid or checkpoint.
    assign upd_leave = {first_leave[word_ptr_q], second_leave[word_ptr_q]};
    assign restore_leave = {first_leave[restore_word], second_leave[restore_word]};

    mbp_hist_fold #(
        .Length(Length),
        .Width (TageSetWidth)
    ) u_fold_idx (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .upd_i              (upd_taken),
        .upd_footprint_i    (upd_footprint),
        .upd_leave_i        (upd_leave),
        .restore_i          (restore_i.valid),
        .restore_taken_i    (restore_i.exit.taken),
        .restore_fold_i     (restore_i.ckpt.fold_idx[t]),
        .restore_footprint_i(restore_footprint),
        .restore_leave_i    (restore_leave),
        .fold_o             (fold_idx)
    );

    mbp_hist_fold #(
        .Length(Length),
        .Width (TagWidth)
    ) u_fold_tag0 (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .upd_i              (upd_taken),
        .upd_footprint_i    (upd_footprint),
        .upd_leave_i        (upd_leave),
        .restore_i          (restore_i.valid),
        .restore_taken_i    (restore_i.exit.taken),
        .restore_fold_i     (restore_i.ckpt.fold_tag0[t][TagWidth-1:0]),
        .restore_footprint_i(restore_footprint),
        .restore_leave_i    (restore_leave),
        .fold_o             (fold_tag0)
    );

    mbp_hist_fold #(
        .Length(Length),
        .Width (TagWidth - 1)
    ) u_fold_tag1 (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .upd_i              (upd_taken),
        .upd_footprint_i    (upd_footprint),
        .upd_leave_i        (upd_leave),
        .restore_i          (restore_i.valid),
        .restore_taken_i    (restore_i.exit.taken),
        .restore_fold_i     (restore_i.ckpt.fold_tag1[t][TagWidth-2:0]),
        .restore_footprint_i(restore_footprint),
        .restore_leave_i    (restore_leave),
        .fold_o             (fold_tag1)
    );

    assign ckpt_o.fold_idx[t] = fold_idx;
    assign ckpt_o.fold_tag0[t][TagWidth-1:0] = fold_tag0;
    assign ckpt_o.fold_tag1[t][TagWidth-2:0] = fold_tag1;

    // Pad the shorter tag folds with zeros
    if (TagWidth < TageTagMaxWidth) begin : g_pad
      assign ckpt_o.fold_tag0[t][TageTagMaxWidth-1:TagWidth]   = '0;
      assign ckpt_o.fold_tag1[t][TageTagMaxWidth-2:TagWidth-1] = '0;

      `MBP_ASSERT(RestoreTag0Padded,
                  restore_i.valid |-> restore_i.ckpt.fold_tag0[t][TageTagMaxWidth-1:TagWidth] == '0,
                  clk_i, rst_ni)
      `MBP_ASSERT(
          RestoreTag1Padded,
          restore_i.valid |-> restore_i.ckpt.fold_tag1[t][TageTagMaxWidth-2:TagWidth-1] == '0,
          clk_i, rst_ni)
    end
  end

  // Checks
  `MBP_ASSERT_INIT(RingHoldsLiveBits, GhistBits >= WindowBits + 2 * SpeculativeExits)
  `MBP_ASSERT_KNOWN(UpdValidKnown, upd_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(RestoreValidKnown, restore_i.valid, clk_i, rst_ni)
  `MBP_ASSERT(UpdExitKnown, upd_i.valid |-> !$isunknown(upd_i.exit), clk_i, rst_ni)
  `MBP_ASSERT(RestoreKnown, restore_i.valid |-> !$isunknown({restore_i.ckpt, restore_i.exit}),
              clk_i, rst_ni)
  `MBP_ASSERT(RestorePtrEven, restore_i.valid |-> !restore_i.ckpt.ptr[0], clk_i, rst_ni)

`ifndef SYNTHESIS
  // Newest history bits in order, history_window[0] being the newest. The
  // testbench compares against it, and the check below recomputes every fold
  // from it by definition.
  logic [WindowBits-1:0] history_window;
  logic                  folds_match;

  always_comb begin
    logic [GhistPtrWidth-1:0] position;
    for (int unsigned i = 0; i < WindowBits; i++) begin
      position = {word_ptr_q, 1'b0} - GhistPtrWidth'(i + 1);
      history_window[i] = ring_q[position];
    end
  end

  function automatic logic [TageTagMaxWidth-1:0] window_fold(input int unsigned length,
                                                             input int unsigned width);
    logic [TageTagMaxWidth-1:0] fold;
    fold = '0;
    for (int unsigned i = 0; i < length; i++) begin
      fold[i%width] ^= history_window[i];
    end
    return fold;
  endfunction

  always_comb begin
    folds_match = 1'b1;
    for (int unsigned t = 0; t < NumTagged; t++) begin
      if (TageTagMaxWidth'(ckpt_o.fold_idx[t]) != window_fold(
              tage_hist_len(t), TageSetWidth
          ) || ckpt_o.fold_tag0[t] != window_fold(
              tage_hist_len(t), tage_tag_width(t)
          ) || TageTagMaxWidth'(ckpt_o.fold_tag1[t]) != window_fold(
              tage_hist_len(t), tage_tag_width(t) - 1
          )) begin
        folds_match = 1'b0;
      end
    end
  end

  // A restore to a checkpoint whose window the ring no longer holds fails here
  `MBP_ASSERT(FoldsMatchWindow, folds_match, clk_i, rst_ni)
`endif

endmodule
