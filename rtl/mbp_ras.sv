// Return stack

`include "mbp_assert.svh"

module mbp_ras
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    input ras_upd_t     upd_i,
    input ras_restore_t restore_i,

    output ras_ckpt_t ckpt_o
);

  typedef logic [RasPtrWidth-1:0] ras_ptr_t;

  pc_t      entry_q    [RasDepth];
  ras_ptr_t tos_q;
  ras_ptr_t tos_d;
  pc_t      top_q;
  pc_t      top_d;

  // Action on a base pointer, from the restore or the update
  logic     active;
  ras_ptr_t base;
  ras_op_e  op;
  pc_t      push_addr;

  // Entry writes, at most two in one cycle
  logic     top_write;
  ras_ptr_t top_index;
  pc_t      top_data;
  logic     push_write;
  ras_ptr_t push_index;

  // Select the action, restore first
  always_comb begin
    if (restore_i.valid) begin
      active    = 1'b1;
      base      = restore_i.ckpt.tos;
      op        = restore_i.act.op;
      push_addr = restore_i.act.push_addr;
    end else begin
      active    = upd_i.valid;
      base      = tos_q;
      op        = upd_i.act.op;
      push_addr = upd_i.act.push_addr;
    end
  end

  // Apply the action to the pointer and the entries. A restore rewrites the
  // top entry first, and a coroutine overwrites that same entry.
  always_comb begin
    tos_d      = tos_q;
    top_write  = restore_i.valid;
    top_index  = base;
    top_data   = restore_i.ckpt.top;
    push_write = 1'b0;
    push_index = base + ras_ptr_t'(1);
    if (active) begin
      tos_d = base;
      case (op)
        RasPush: begin
          tos_d      = base + ras_ptr_t'(1);
          push_write = 1'b1;
        end
        RasPop: begin
          tos_d = base - ras_ptr_t'(1);
        end
        RasPopPush: begin
          top_write = 1'b1;
          top_data  = push_addr;
        end
        default: ;
      endcase
    end
  end

  // Find the next top entry. Only a pop reads the stack, and only the entry below the base,
  // because every other action writes the entry that becomes the top.
  pc_t below_tos;
  pc_t below_restore;

  assign below_tos = entry_q[tos_q-ras_ptr_t'(1)];
  assign below_restore = entry_q[restore_i.ckpt.tos-ras_ptr_t'(1)];

  always_comb begin
    top_d = top_q;
    if (active) begin
      case (op)
        RasPush:    top_d = push_addr;
        RasPop:     top_d = restore_i.valid ? below_restore : below_tos;
        RasPopPush: top_d = push_addr;
        default:    top_d = restore_i.valid ? restore_i.ckpt.top : top_q;
      endcase
    end
  end

  // Pointer and top entry. The top is kept in its own register, so the checkpoint leaves the
  // unit straight from flops instead of through the read of the stack.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tos_q <= '0;
      top_q <= '0;
    end else if (flush_i) begin
      tos_q <= '0;
      top_q <= '0;
    end else begin
      tos_q <= tos_d;
      top_q <= top_d;
    end
  end

  // Entries, cleared by reset and by a context flush
  for (genvar i = 0; i < RasDepth; i++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[i] <= '0;
      end else if (flush_i) begin
        entry_q[i] <= '0;
      end else if (push_write && push_index == ras_ptr_t'(i)) begin
        entry_q[i] <= push_addr;
      end else if (top_write && top_index == ras_ptr_t'(i)) begin
        entry_q[i] <= top_data;
      end
    end
  end

  assign ckpt_o.tos = tos_q;
  assign ckpt_o.top = top_q;

  // Checks
  `MBP_ASSERT_INIT(DepthMatchesPointer, RasDepth == 2 ** RasPtrWidth)
  `MBP_ASSERT_KNOWN(FlushKnown, flush_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(UpdValidKnown, upd_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(RestoreValidKnown, restore_i.valid, clk_i, rst_ni)
  `MBP_ASSERT(UpdActKnown, upd_i.valid |-> !$isunknown(upd_i.act), clk_i, rst_ni)
  `MBP_ASSERT(RestoreKnown, restore_i.valid |-> !$isunknown({restore_i.ckpt, restore_i.act}),
              clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(CheckpointKnown, ckpt_o, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TwoWritesCollide, push_write && top_write && push_index == top_index, clk_i,
                    rst_ni)
  `MBP_ASSERT(FlushClears, flush_i |=> ckpt_o == '0, clk_i, rst_ni)
  `MBP_ASSERT(TopMatchesStack, top_q == entry_q[tos_q], clk_i, rst_ni)
  `MBP_COVER(
      PushWraps,
      upd_i.valid && !restore_i.valid && upd_i.act.op == RasPush && tos_q == ras_ptr_t'(RasDepth - 1),
      clk_i, rst_ni)

endmodule
