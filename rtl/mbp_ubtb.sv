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
    output logic       walk_o,

    // Update at s3
    input logic       wr_valid_i,
    input pc_t        wr_pc_i,
    input blk_shape_t wr_shape_i,
    input logic       wr_walk_i
);

  `include "mbp_assert.svh"

  logic       [ UbtbEntries-1:0] valid_q;
  logic       [ UbtbEntries-1:0] valid_d;
  pc_t        [ UbtbEntries-1:0] tag_q;
  blk_shape_t [ UbtbEntries-1:0] shape_q;
  logic       [ UbtbEntries-1:0] walk_q;
  logic       [UbtbIdxWidth-1:0] victim_q;
  logic       [UbtbIdxWidth-1:0] victim_d;

  // Write request, applied in the next cycle
  logic                          pend_valid_q;
  pc_t                           pend_pc_q;
  blk_shape_t                    pend_shape_q;
  logic                          pend_walk_q;

  logic       [ UbtbEntries-1:0] lookup_match;
  logic       [ UbtbEntries-1:0] write_match;
  logic       [ UbtbEntries-1:0] write_sel;
  logic       [UbtbIdxWidth-1:0] free_idx;
  logic                          free_found;
  logic                          use_victim;
  logic                          table_hit;
  logic                          table_walk;
  blk_shape_t                    table_shape;
  logic                          pend_hit;

  // Match the start PC
  always_comb begin
    for (int i = 0; i < UbtbEntries; i++) begin
      lookup_match[i] = valid_q[i] && (tag_q[i] == lookup_pc_i);
      write_match[i]  = valid_q[i] && (tag_q[i] == pend_pc_q);
    end
  end

  // Read out the matching entry
  always_comb begin
    table_shape = '0;
    table_walk  = 1'b0;
    for (int i = 0; i < UbtbEntries; i++) begin
      table_shape |= lookup_match[i] ? shape_q[i] : '0;
      table_walk |= lookup_match[i] && walk_q[i];
    end
  end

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

  // Overwrite a hit in place, else allocate. A write in the clear cycle keeps its pointer
  // advance, so the pointer moves as if the write had landed before the clear.
  always_comb begin
    use_victim = pend_valid_q && !(|write_match) && !free_found;
    if (|write_match) begin
      write_sel = write_match;
    end else if (free_found) begin
      write_sel = UbtbEntries'(1) << free_idx;
    end else begin
      write_sel = UbtbEntries'(1) << victim_q;
    end
    if (!pend_valid_q || flush_i) write_sel = '0;
  end

  // Bypass the pending write to a lookup of its start PC. An entry that the write replaces through
  // the pointer still hits in the apply cycle, which keeps the search off the lookup path.
  assign table_hit = |lookup_match;
  assign pend_hit  = pend_valid_q && (pend_pc_q == lookup_pc_i);

  assign hit_o     = pend_hit || table_hit;
  assign shape_o   = pend_hit ? pend_shape_q : table_shape;
  assign walk_o    = pend_hit ? pend_walk_q : table_walk;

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

  // Register the write request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= wr_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pend_pc_q    <= wr_pc_i;
    pend_shape_q <= wr_shape_i;
    pend_walk_q  <= wr_walk_i;
  end

  // Write tag, shape and walk bit
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < UbtbEntries; i++) begin
      if (write_sel[i]) begin
        tag_q[i]   <= pend_pc_q;
        shape_q[i] <= pend_shape_q;
        walk_q[i]  <= pend_walk_q;
      end
    end
  end

  `MBP_ASSERT(LookupOneMatch, $onehot0(lookup_match), clk_i, rst_ni)
  `MBP_ASSERT(WriteOneMatch, $onehot0(write_match), clk_i, rst_ni)
  `MBP_ASSERT(WriteOneEntry, $onehot0(write_sel), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(WriteInClear, wr_valid_i && flush_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(HitKnown, hit_o, clk_i, rst_ni)

endmodule
