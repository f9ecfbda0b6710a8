// Return stack proof harness

module mbp_ras_fv
  import mbp_pkg::*;
(
    input logic clk_i,

    input logic                               flush_i,
    input ras_upd_t                           upd_i,
    input ras_restore_t                       restore_i,
    input logic         [    RasPtrWidth-1:0] watch_i,
    input logic         [$clog2(PcWidth)-1:0] bit_i
);

  typedef logic [RasPtrWidth-1:0] ras_ptr_t;
  typedef logic [$clog2(PcWidth)-1:0] bit_index_t;

  localparam int unsigned Hold = RasHoldCycles;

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

  // Watch one entry and one data bit, any of them, for the whole run. Every data bit of the stack
  // moves on its own and no control depends on data, so the model keeps only the watched bit.
  ras_ptr_t   watch_q;
  bit_index_t bit_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
    bit_q   <= bit_i;
  end

  WatchStable_M :
  assume property (@(posedge clk_i) !rst_ni || (watch_i == watch_q && bit_i == bit_q));
  BitInRange_M :
  assume property (@(posedge clk_i) bit_i < bit_index_t'(PcWidth));

  // Reference pointer and watched bit, now and at the start of the last Hold cycles
  ras_ptr_t            tos_q;
  logic                entry_q;
  ras_ptr_t [Hold-1:0] past_tos_q;
  logic     [Hold-1:0] past_entry_q;
  logic     [Hold-1:0] past_top_q;

  // Restores of the last Hold cycles and their reach, 0 for a restart or flush
  logic     [Hold-1:0] past_restore_q;
  ras_age_t [Hold-1:0] past_age_q;

  logic                rewind;
  logic                restart;
  ras_age_t            age;

  assign rewind  = restore_i.valid && (restore_i.age != '0);
  assign restart = restore_i.valid && (restore_i.age == '0);
  assign age     = restore_i.age;

  // A reach of k leaves every earlier restore of its window inside it, as the pipeline does
  function automatic logic reach_fits(input int unsigned k);
    logic fits;
    fits = 1'b1;
    for (int unsigned d = 1; d <= Hold; d++) begin
      if (d <= k && past_restore_q[d-1]) begin
        if (past_age_q[d-1] == '0 || k < d + past_age_q[d-1]) fits = 1'b0;
      end
    end
    return fits;
  endfunction

  // Name the checkpoint of the rewind's age
  RewindReach_M :
  assume property (@(posedge clk_i) !rst_ni || !rewind || (age <= ras_age_t'(Hold) && reach_fits(
      age
  )));
  RewindCheckpoint_M :
  assume property (@(posedge clk_i) !rst_ni || !rewind ||
      (restore_i.ckpt.tos == past_tos_q[age-1] && restore_i.ckpt.top[bit_q] == past_top_q[age-1]));

  // Step the reference stack
  ras_ptr_t    tos_base;
  logic        entry_base;
  ras_action_t act;
  logic        active;
  ras_ptr_t    tos_next;
  logic        entry_next;

  always_comb begin
    tos_base   = tos_q;
    entry_base = entry_q;
    if (rewind) begin
      tos_base   = past_tos_q[age-1];
      entry_base = past_entry_q[age-1];
    end else if (restart) begin
      tos_base = restore_i.ckpt.tos;
      if (restore_i.ckpt.tos == watch_q) entry_base = restore_i.ckpt.top[bit_q];
    end
    active     = restore_i.valid || upd_i.valid;
    act        = restore_i.valid ? restore_i.act : upd_i.act;
    tos_next   = tos_base;
    entry_next = entry_base;
    if (active) begin
      case (act.op)
        RasPush: begin
          tos_next = tos_base + ras_ptr_t'(1);
          if (tos_next == watch_q) entry_next = act.push_addr[bit_q];
        end
        RasPop: tos_next = tos_base - ras_ptr_t'(1);
        RasPopPush: if (tos_base == watch_q) entry_next = act.push_addr[bit_q];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      tos_q          <= '0;
      entry_q        <= 1'b0;
      past_tos_q     <= '0;
      past_entry_q   <= '0;
      past_top_q     <= '0;
      past_restore_q <= '0;
      past_age_q     <= '0;
      if (flush_i) past_restore_q[0] <= 1'b1;
    end else begin
      tos_q          <= tos_next;
      entry_q        <= entry_next;
      past_tos_q     <= {past_tos_q[Hold-2:0], tos_q};
      past_entry_q   <= {past_entry_q[Hold-2:0], entry_q};
      past_top_q     <= {past_top_q[Hold-2:0], ckpt.top[bit_q]};
      past_restore_q <= {past_restore_q[Hold-2:0], restore_i.valid};
      past_age_q     <= {past_age_q[Hold-2:0], age};
    end
  end

  // Read the watched bit through the held writes from slot k on
  logic [Hold:0] seen;
  logic [Hold:0] fits;

  always_comb begin
    for (int k = 0; k <= Hold; k++) begin
      seen[k] = u_ras.entry_q[watch_q][bit_q];
      for (int j = Hold - 1; j >= k; j--) begin
        if (u_ras.held_q[j].valid && u_ras.held_q[j].index == watch_q)
          seen[k] = u_ras.held_q[j].data[bit_q];
      end
      fits[k] = reach_fits(k);
    end
  end

  // Match the reference pointer
  PointerStep_A :
  assert property (@(posedge clk_i) !rst_ni || ckpt.tos == tos_q);

  // Match the top register whenever the pointer is at the watched entry
  TopEntry_A :
  assert property (@(posedge clk_i) !rst_ni || ckpt.tos != watch_q || ckpt.top[bit_q] == entry_q);

  // Match the watched entry through the held writes
  SeenEntry_A :
  assert property (@(posedge clk_i) !rst_ni || seen[0] == entry_q);

  // Read the entry below the top for a pop, from the update or from an FTQ restart
  PopRead_A :
  assert property (@(posedge clk_i) !rst_ni || tos_q - ras_ptr_t'(1) != watch_q ||
      u_ras.below_tos[bit_q] == entry_q);
  RestartPopRead_A :
  assert property (@(posedge clk_i) !rst_ni || !restart ||
      restore_i.ckpt.tos - ras_ptr_t'(1) != watch_q || u_ras.below_restart[bit_q] == entry_q);

  // Keep the state of every cycle that a rewind can reach
  for (genvar k = 1; k <= Hold; k++) begin : g_reach
    ReachEntry_A :
    assert property (@(posedge clk_i) !rst_ni || !fits[k] || seen[k] == past_entry_q[k-1]);

    BelowEntry_A :
    assert property (@(posedge clk_i) !rst_ni || past_tos_q[k-1] - ras_ptr_t'(1) != watch_q ||
        u_ras.below_q[k-1][bit_q] == past_entry_q[k-1]);

    PastTop_A :
    assert property (@(posedge clk_i) !rst_ni || past_tos_q[k-1] != watch_q ||
        past_top_q[k-1] == past_entry_q[k-1]);
  end

  // Clear pointer and top on a flush
  FlushClears_A :
  assert property (@(posedge clk_i) !rst_ni || !$past(flush_i) || ckpt == '0);

endmodule
