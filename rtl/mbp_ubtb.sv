// Micro-BTB

module mbp_ubtb
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Lookup at s1
    input  pc_t        lookup_pc_i,
    output logic       hit_o,
    output blk_shape_t shape_o,

    // Update at s3
    input logic       wr_valid_i,
    input pc_t        wr_pc_i,
    input blk_shape_t wr_shape_i
);

  `include "mbp_assert.svh"

  logic       [ UbtbEntries-1:0] valid_q;
  logic       [ UbtbEntries-1:0] valid_d;
  pc_t        [ UbtbEntries-1:0] tag_q;
  blk_shape_t [ UbtbEntries-1:0] shape_q;
  logic       [UbtbIdxWidth-1:0] victim_q;
  logic       [UbtbIdxWidth-1:0] victim_d;

  logic       [ UbtbEntries-1:0] lookup_match;
  logic       [ UbtbEntries-1:0] write_match;
  logic       [ UbtbEntries-1:0] write_sel;
  logic       [UbtbIdxWidth-1:0] free_idx;
  logic                          free_found;
  logic                          use_victim;

  // Match the start PC
  always_comb begin
    for (int i = 0; i < UbtbEntries; i++) begin
      lookup_match[i] = valid_q[i] && (tag_q[i] == lookup_pc_i);
      write_match[i]  = valid_q[i] && (tag_q[i] == wr_pc_i);
    end
  end

  // Read out the matching shape
  always_comb begin
    shape_o = '0;
    for (int i = 0; i < UbtbEntries; i++) begin
      shape_o |= lookup_match[i] ? shape_q[i] : '0;
    end
  end

  assign hit_o = |lookup_match;

  // Find the lowest invalid entry
  always_comb begin
    free_idx   = '0;
    free_found = 1'b0;
    for (int i = UbtbEntries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_idx   = UbtbIdxWidth'(i);
        free_found = 1'b1;
      end
    end
  end

  // Overwrite a hit in place, else allocate
  always_comb begin
    use_victim = 1'b0;
    if (|write_match) begin
      write_sel = write_match;
    end else if (free_found) begin
      write_sel = UbtbEntries'(1) << free_idx;
    end else begin
      write_sel  = UbtbEntries'(1) << victim_q;
      use_victim = 1'b1;
    end
    if (!wr_valid_i || flush_i) begin
      write_sel  = '0;
      use_victim = 1'b0;
    end
  end

  // Update valid bits and the victim pointer
  always_comb begin
    valid_d  = flush_i ? '0 : (valid_q | write_sel);
    victim_d = use_victim ? victim_q + 1'b1 : victim_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      valid_q  <= valid_d;
      victim_q <= victim_d;
    end
  end

  // Write tag and shape
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < UbtbEntries; i++) begin
      if (write_sel[i]) begin
        tag_q[i]   <= wr_pc_i;
        shape_q[i] <= wr_shape_i;
      end
    end
  end

  `MBP_ASSERT(LookupOneMatch, $onehot0(lookup_match), clk_i, rst_ni)
  `MBP_ASSERT(WriteOneMatch, $onehot0(write_match), clk_i, rst_ni)
  `MBP_ASSERT(WriteOneEntry, $onehot0(write_sel), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(HitKnown, hit_o, clk_i, rst_ni)

endmodule
