// Return stack proof harness

module mbp_ras_fv
  import mbp_pkg::*;
(
    input logic clk_i,

    input logic         flush_i,
    input ras_upd_t     upd_i,
    input ras_restore_t restore_i,
    input logic         watch_i
);

  typedef logic [RasPtrWidth-1:0] ras_ptr_t;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // Stack under proof
  ras_ckpt_t ckpt;

  mbp_ras u_ras (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .upd_i    (upd_i),
      .restore_i(restore_i),
      .ckpt_o   (ckpt)
  );

  // Work out the action of the cycle from the ports, restore first
  logic        active;
  ras_ptr_t    base;
  ras_action_t act;
  ras_ptr_t    tos_next;
  logic        push_write;
  logic        top_write;
  pc_t         top_data;

  always_comb begin
    active   = restore_i.valid || upd_i.valid;
    base     = restore_i.valid ? restore_i.ckpt.tos : ckpt.tos;
    act      = restore_i.valid ? restore_i.act : upd_i.act;
    tos_next = base;
    if (active && act.op == RasPush) tos_next = base + ras_ptr_t'(1);
    if (active && act.op == RasPop) tos_next = base - ras_ptr_t'(1);
    push_write = active && act.op == RasPush;
    top_write  = restore_i.valid || (active && act.op == RasPopPush);
    top_data   = (active && act.op == RasPopPush) ? act.push_addr : restore_i.ckpt.top;
  end

  // Expect the pointer and the top entry of the next cycle
  logic     flush_q;
  logic     active_q;
  ras_ptr_t tos_q;
  logic     top_known_q;
  pc_t      top_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q     <= 1'b0;
      active_q    <= 1'b0;
      tos_q       <= '0;
      top_known_q <= 1'b0;
      top_q       <= '0;
    end else begin
      flush_q     <= flush_i;
      active_q    <= active;
      tos_q       <= active ? tos_next : ckpt.tos;
      top_known_q <= !(active && act.op == RasPop);
      top_q       <= push_write ? act.push_addr : top_write ? top_data : ckpt.top;
    end
  end

  // Follow one pushed address until its entry is written again
  logic     watch_valid_q;
  ras_ptr_t watch_ptr_q;
  pc_t      watch_addr_q;
  logic     watch_hit;

  assign watch_hit = (push_write && base + ras_ptr_t'(1) == watch_ptr_q) ||
      (top_write && base == watch_ptr_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      watch_valid_q <= 1'b0;
      watch_ptr_q   <= '0;
      watch_addr_q  <= '0;
    end else if (push_write && watch_i) begin
      watch_valid_q <= 1'b1;
      watch_ptr_q   <= base + ras_ptr_t'(1);
      watch_addr_q  <= act.push_addr;
    end else if (watch_hit) begin
      watch_valid_q <= 1'b0;
    end
  end

  // Move the pointer by the action, modulo the depth
  PointerStep_A :
  assert property (@(posedge clk_i) !rst_ni || flush_q || ckpt.tos == tos_q);

  // Show the pushed, restored or kept top entry
  TopEntry_A :
  assert property (@(posedge clk_i) !rst_ni || flush_q || !top_known_q || ckpt.top == top_q);

  // Clear pointer and entries on a flush
  FlushClears_A :
  assert property (@(posedge clk_i) !rst_ni || !flush_q || ckpt == '0);

  // Return a pushed address whenever the pointer comes back to its entry
  LastInFirstOut_A :
  assert property (@(posedge clk_i) !rst_ni || !watch_valid_q ||
      ckpt.tos != watch_ptr_q || ckpt.top == watch_addr_q);

  // Keep the entry for induction
  WatchedEntry_A :
  assert property (@(posedge clk_i) !rst_ni || !watch_valid_q ||
      u_ras.entry_q[watch_ptr_q] == watch_addr_q);

endmodule
