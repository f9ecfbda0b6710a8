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

  localparam int unsigned Hold = RasHoldCycles;

  typedef struct packed {
    logic     valid;
    ras_ptr_t index;
    pc_t      data;
  } held_t;

  pc_t                 entry_q [RasDepth];
  ras_ptr_t            tos_q;
  ras_ptr_t            tos_d;
  pc_t                 top_q;
  pc_t                 top_d;

  // Writes of the last Hold cycles, newest first, and the entry below the top at the start of
  // each of those cycles
  held_t    [Hold-1:0] held_q;
  held_t    [Hold-1:0] held_d;
  pc_t      [Hold-1:0] below_q;

  // Restore kinds
  logic                restart;
  logic                rewind;
  ras_age_t            age;

  assign restart = restore_i.valid && (restore_i.age == '0);
  assign rewind  = restore_i.valid && (restore_i.age != '0);
  assign age     = restore_i.age;

  // Action on a base pointer, from the restore or the update
  logic     active;
  ras_ptr_t base;
  ras_op_e  op;
  pc_t      push_addr;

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

  // Read an entry through the held writes, newest first
  function automatic pc_t read_entry(input ras_ptr_t index);
    pc_t result;
    result = entry_q[index];
    for (int j = Hold - 1; j >= 0; j--) begin
      if (held_q[j].valid && (held_q[j].index == index)) result = held_q[j].data;
    end
    return result;
  endfunction

  pc_t below_tos;
  pc_t below_restart;
  pc_t top_seen;

  assign below_tos     = read_entry(tos_q - ras_ptr_t'(1));
  assign below_restart = read_entry(restore_i.ckpt.tos - ras_ptr_t'(1));
  assign top_seen      = read_entry(tos_q);

  // Drop the held writes that a rewind takes back
  logic [Hold-1:0] drop;

  always_comb begin
    for (int j = 0; j < Hold; j++) drop[j] = rewind && (ras_age_t'(j) < age);
  end

  // A restart writes its top entry straight into the stack and cancels the older held writes of
  // that entry, so that none of them lands on it later.
  pc_t restart_data;

  assign restart_data = (op == RasPopPush) ? push_addr : restore_i.ckpt.top;

  logic [Hold-1:0] keep;

  always_comb begin
    for (int j = 0; j < Hold; j++) begin
      keep[j] = held_q[j].valid && !drop[j] && !(restart && (held_q[j].index == base));
    end
  end

  // Hold the new write and move the others down by one
  always_comb begin
    held_d[0].valid = active && ((op == RasPush) || ((op == RasPopPush) && !restart));
    held_d[0].index = (op == RasPush) ? base + ras_ptr_t'(1) : base;
    held_d[0].data  = push_addr;
    for (int j = 1; j < Hold; j++) begin
      held_d[j]       = held_q[j-1];
      held_d[j].valid = keep[j-1];
    end
  end

  // Pick the kept entry of the rewind's age. An age past the hold never comes (assertion
  // RewindWithinHold) and takes the oldest entry, so the read never leaves the array.
  pc_t below_rewind;

  always_comb begin
    below_rewind = below_q[Hold-1];
    for (int j = 0; j < Hold - 1; j++) begin
      if (age == ras_age_t'(j + 1)) below_rewind = below_q[j];
    end
  end

  // Pointer and top entry of the next cycle. A rewind takes the entry below its checkpoint's top
  // from the history, because its held writes are gone by then.
  always_comb begin
    tos_d = tos_q;
    top_d = top_q;
    if (active) begin
      tos_d = base;
      case (op)
        RasPush: begin
          tos_d = base + ras_ptr_t'(1);
          top_d = push_addr;
        end
        RasPop: begin
          tos_d = base - ras_ptr_t'(1);
          if (rewind) top_d = below_rewind;
          else if (restart) top_d = below_restart;
          else top_d = below_tos;
        end
        RasPopPush: top_d = push_addr;
        default: top_d = restore_i.valid ? restore_i.ckpt.top : top_q;
      endcase
    end
  end

  // Pointer, top entry, held writes and history. The top is kept in its own register, so the
  // checkpoint leaves the unit straight from flops instead of through the read of the stack.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tos_q <= '0;
      top_q <= '0;
      for (int j = 0; j < Hold; j++) begin
        held_q[j]  <= '0;
        below_q[j] <= '0;
      end
    end else if (flush_i) begin
      tos_q <= '0;
      top_q <= '0;
      for (int j = 0; j < Hold; j++) begin
        held_q[j]  <= '0;
        below_q[j] <= '0;
      end
    end else begin
      tos_q      <= tos_d;
      top_q      <= top_d;
      held_q     <= held_d;
      below_q[0] <= below_tos;
      for (int j = 1; j < Hold; j++) below_q[j] <= below_q[j-1];
    end
  end

  // Move the oldest held write into the stack
  logic     retire;
  ras_ptr_t retire_index;
  pc_t      retire_data;

  assign retire       = keep[Hold-1];
  assign retire_index = held_q[Hold-1].index;
  assign retire_data  = held_q[Hold-1].data;

  // Entries, cleared by reset and by a context flush
  for (genvar i = 0; i < RasDepth; i++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[i] <= '0;
      end else if (flush_i) begin
        entry_q[i] <= '0;
      end else if (restart && base == ras_ptr_t'(i)) begin
        entry_q[i] <= restart_data;
      end else if (retire && retire_index == ras_ptr_t'(i)) begin
        entry_q[i] <= retire_data;
      end
    end
  end

  assign ckpt_o.tos = tos_q;
  assign ckpt_o.top = top_q;

  // Checks
  `MBP_ASSERT_INIT(DepthMatchesPointer, RasDepth == 2 ** RasPtrWidth)
  `MBP_ASSERT_INIT(AgeFitsHold, Hold < 2 ** RasAgeWidth)
  `MBP_ASSERT_KNOWN(FlushKnown, flush_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(UpdValidKnown, upd_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(RestoreValidKnown, restore_i.valid, clk_i, rst_ni)
  `MBP_ASSERT(UpdActKnown, upd_i.valid |-> !$isunknown(upd_i.act), clk_i, rst_ni)
  `MBP_ASSERT(RestoreKnown, restore_i.valid |-> !$isunknown({restore_i.age, restore_i.ckpt,
                                                             restore_i.act}), clk_i, rst_ni)
  `MBP_ASSERT(RewindWithinHold, rewind |-> age <= ras_age_t'(Hold), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(CheckpointKnown, ckpt_o, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RestartAndRetireCollide, restart && retire && retire_index == base, clk_i,
                    rst_ni)
  `MBP_ASSERT(FlushClears, flush_i |=> ckpt_o == '0, clk_i, rst_ni)
  `MBP_ASSERT(TopMatchesStack, top_q == top_seen, clk_i, rst_ni)
`ifndef SYNTHESIS
  // Keep the checkpoints of the last Hold cycles, which a rewind must name
  ras_ckpt_t [Hold-1:0] ckpt_seen_q;

  always_ff @(posedge clk_i) begin
    ckpt_seen_q[0] <= ckpt_o;
    for (int j = 1; j < Hold; j++) ckpt_seen_q[j] <= ckpt_seen_q[j-1];
  end

  `MBP_ASSERT(RewindNamesCheckpoint, rewind |-> restore_i.ckpt == ckpt_seen_q[age-ras_age_t'(1)],
              clk_i, rst_ni)
`endif

  `MBP_COVER(
      PushWraps,
      upd_i.valid && !restore_i.valid && upd_i.act.op == RasPush && tos_q == ras_ptr_t'(RasDepth - 1),
      clk_i, rst_ni)

  // Cover a rewind that takes back a push, at each reach
  logic [Hold-1:0] drops_push;

  always_comb begin
    for (int j = 0; j < Hold; j++) begin
      drops_push[j] = drop[j] && held_q[j].valid && (held_q[j].index == restore_i.ckpt.tos + 1'b1);
    end
  end

  `MBP_COVER(DropsPushAfterOne, rewind && age == ras_age_t'(1) && drops_push[0], clk_i, rst_ni)
  `MBP_COVER(DropsPushAfterTwo, rewind && age == ras_age_t'(2) && |drops_push, clk_i, rst_ni)
  `MBP_COVER(DropsPushFromWalk, rewind && age > ras_age_t'(2) && |drops_push, clk_i, rst_ni)
  `MBP_COVER(DropsPushAtLimit, rewind && age == ras_age_t'(Hold) && drops_push[Hold-1], clk_i,
             rst_ni)

endmodule
