// FTQ commit reader

`include "mbp_assert.svh"

module mbp_ftq_reader
  import mbp_pkg::*;
#(
    parameter int unsigned Depth = FtqDepth,
    localparam int unsigned IdxWidth = $clog2(Depth),
    localparam int unsigned PtrWidth = IdxWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue state
    input  ftq_block_t        [     Depth-1:0] blocks_i,
    input  ftq_resolve_info_t [NumRecords-1:0] info_i,
    input  logic              [  PtrWidth-1:0] commit_ptr_i,
    input  logic                               stall_i,
    output logic              [  PtrWidth-1:0] train_ptr_o,

    // Metadata and checkpoint reads
    output logic                     re_o,
    output logic      [IdxWidth-1:0] raddr_o,
    input  ftq_meta_t                meta_i,
    input  ckpt_t                    ckpt_i,
    input  logic                     ckpt_taken_i,

    // Committed blocks to training
    output logic        commit_valid_o,
    output ftq_commit_t commit_o,
    input  logic        commit_ready_i
);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  ptr_t                               train_ptr_q;
  ptr_t                               issue_ptr;
  logic                               out_valid_q;
  idx_t                               out_idx_q;
  ftq_block_t                         out_block_q;
  ftq_resolve_info_t [NumRecords-1:0] out_info_q;
  ckpt_t                              copy_q;
  logic                               copy_valid_q;
  logic                               accept;
  logic                               keep_copy;

  // Read the next committed entry while the output is free or leaving
  assign accept = out_valid_q && commit_ready_i;
  assign issue_ptr = train_ptr_q + ptr_t'(out_valid_q);
  assign re_o = !stall_i && issue_ptr != commit_ptr_i && (!out_valid_q || commit_ready_i);
  assign raddr_o = issue_ptr[IdxWidth-1:0];

  // Copy the checkpoint word when a repair takes the read port under a
  // stalled output, because the RAM output would change during the transfer.
  assign keep_copy = ckpt_taken_i && out_valid_q && !commit_ready_i && !copy_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_ptr_q  <= '0;
      out_valid_q  <= 1'b0;
      copy_valid_q <= 1'b0;
    end else begin
      train_ptr_q <= train_ptr_q + ptr_t'(accept);
      out_valid_q <= re_o || (out_valid_q && !commit_ready_i);
      if (re_o) copy_valid_q <= 1'b0;
      else if (keep_copy) copy_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_o) begin
      out_idx_q   <= raddr_o;
      out_block_q <= blocks_i[raddr_o];
      out_info_q  <= info_i;
    end
    if (keep_copy) copy_q <= ckpt_i;
  end

  assign train_ptr_o = train_ptr_q;
  assign commit_valid_o = out_valid_q;
  assign commit_o.idx = ftq_idx_t'(out_idx_q);
  assign commit_o.block = out_block_q;
  assign commit_o.meta = meta_i;
  assign commit_o.ckpt = copy_valid_q ? copy_q : ckpt_i;
  assign commit_o.resolve = out_info_q;

  // Checks
  `MBP_ASSERT_NEVER(ReadBeyondCommit_A, re_o && issue_ptr == commit_ptr_i, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(ReadPortShared_A, re_o && ckpt_taken_i, clk_i, rst_ni)
  `MBP_ASSERT(CommitHeld_A, commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable
                            (commit_o), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(CommitValidKnown_A, commit_valid_o, clk_i, rst_ni)

endmodule
