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

  // Work out the action of the cycle from the ports, restore first
  logic        active;
  ras_ptr_t    base;
  ras_action_t act;
  ras_ptr_t    tos_next;

  always_comb begin
    active   = restore_i.valid || upd_i.valid;
    base     = restore_i.valid ? restore_i.ckpt.tos : ckpt_o.tos;
    act      = restore_i.valid ? restore_i.act : upd_i.act;
    tos_next = base;
    if (active && act.op == RasPush) tos_next = base + ras_ptr_t'(1);
    if (active && act.op == RasPop) tos_next = base - ras_ptr_t'(1);
  end

  // Keep a copy of every entry from the same rules
  pc_t shadow_q[RasDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush_i) begin
      for (int i = 0; i < RasDepth; i++) shadow_q[i] <= '0;
    end else begin
      if (restore_i.valid) shadow_q[base] <= restore_i.ckpt.top;
      if (active && act.op == RasPopPush) shadow_q[base] <= act.push_addr;
      if (active && act.op == RasPush) shadow_q[base+ras_ptr_t'(1)] <= act.push_addr;
    end
  end

  PointerStep_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> ckpt_o.tos == $past(
      tos_next
  ))
  else $error("assertion PointerStep_A failed");

  LastInFirstOut_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_o.top == shadow_q[ckpt_o.tos])
  else $error("assertion LastInFirstOut_A failed");

  FlushClears_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> ckpt_o == '0)
  else $error("assertion FlushClears_A failed");

endmodule
