// Return stack checks

module mbp_ras_checks
  import mbp_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         flush_i,
    input ras_upd_t     upd_i,
    input ras_restore_t restore_i,
    input ras_ckpt_t    ckpt_o
);

  typedef logic [RasPtrWidth-1:0] ras_ptr_t;

  localparam int unsigned Hold = RasHoldCycles;

  typedef struct packed {
    ras_ptr_t                             tos;
    pc_t                                  top;
    logic [RasDepth-1:0][$bits(pc_t)-1:0] entry;
  } stack_t;

  // Work out the action of the cycle from the ports, restore first
  logic        active;
  logic        rewind;
  ras_action_t act;

  assign active = restore_i.valid || upd_i.valid;
  assign rewind = restore_i.valid && (restore_i.age != '0);
  assign act    = restore_i.valid ? restore_i.act : upd_i.act;

  // Keep a copy of the whole stack and of its state at the start of the last Hold cycles
  stack_t shadow_q;
  stack_t shadow_d;
  stack_t past_q[Hold];

  always_comb begin
    shadow_d = shadow_q;
    if (rewind) begin
      shadow_d = past_q[restore_i.age-1];
    end else if (restore_i.valid) begin
      shadow_d.tos = restore_i.ckpt.tos;
      shadow_d.top = restore_i.ckpt.top;
      shadow_d.entry[restore_i.ckpt.tos] = restore_i.ckpt.top;
    end
    if (active) begin
      case (act.op)
        RasPush: begin
          shadow_d.tos = shadow_d.tos + ras_ptr_t'(1);
          shadow_d.entry[shadow_d.tos] = act.push_addr;
          shadow_d.top = act.push_addr;
        end
        RasPop: begin
          shadow_d.tos = shadow_d.tos - ras_ptr_t'(1);
          shadow_d.top = shadow_d.entry[shadow_d.tos];
        end
        RasPopPush: begin
          shadow_d.entry[shadow_d.tos] = act.push_addr;
          shadow_d.top = act.push_addr;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush_i) begin
      shadow_q <= '0;
      for (int j = 0; j < Hold; j++) past_q[j] <= '0;
    end else begin
      shadow_q  <= shadow_d;
      past_q[0] <= shadow_q;
      for (int j = 1; j < Hold; j++) past_q[j] <= past_q[j-1];
    end
  end

  // Note the last restore, to check that a rewind either reaches past its window or stays
  // after it, as the pipeline guarantees by squashing every younger block
  int unsigned since_q;
  int unsigned last_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush_i) begin
      since_q    <= Hold + 1;
      last_age_q <= 0;
    end else if (restore_i.valid) begin
      since_q    <= 1;
      last_age_q <= restore_i.age;
    end else if (since_q <= Hold) begin
      since_q <= since_q + 1;
    end
  end

  RewindNests_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewind |->
      (restore_i.age < since_q) || ((last_age_q != 0) && (restore_i.age >= since_q + last_age_q)))
  else $error("assertion RewindNests_A failed");

  RewindCheckpoint_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewind |->
      (restore_i.age <= Hold) && (restore_i.ckpt.tos == past_q[restore_i.age-1].tos)
      && (restore_i.ckpt.top == past_q[restore_i.age-1].top))
  else $error("assertion RewindCheckpoint_A failed");

  PointerStep_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> ckpt_o.tos == $past(
      shadow_d.tos
  ))
  else $error("assertion PointerStep_A failed");

  LastInFirstOut_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_o.top == shadow_q.entry[ckpt_o.tos]
                   && ckpt_o.tos == shadow_q.tos)
  else $error("assertion LastInFirstOut_A failed");

  FlushClears_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> ckpt_o == '0)
  else $error("assertion FlushClears_A failed");

endmodule
