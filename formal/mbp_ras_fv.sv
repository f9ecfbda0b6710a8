// Return stack proof harness

module mbp_ras_fv
  import mbp_pkg::*;
(
    input logic clk_i,

    input logic                           flush_i,
    input ras_upd_t                       upd_i,
    input ras_restore_t                   restore_i,
    input logic         [RasPtrWidth-1:0] watch_i
);

  typedef logic [RasPtrWidth-1:0] ras_ptr_t;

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

  // Watch one entry, any of them, for the whole run
  ras_ptr_t watch_q;

  always_ff @(posedge clk_i) watch_q <= watch_i;

  WatchStable_M :
  assume property (@(posedge clk_i) !rst_ni || watch_i == watch_q);

  // Expected pointer and watched entry, now and at the start of the last Hold cycles
  ras_ptr_t            tos_q;
  pc_t                 entry_q;
  ras_ptr_t [Hold-1:0] past_tos_q;
  pc_t      [Hold-1:0] past_entry_q;
  pc_t      [Hold-1:0] past_top_q;

  // Restores of the last Hold cycles and their reach, 0 for a restart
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

  // Name a legal checkpoint on every rewind
  RewindReach_M :
  assume property (@(posedge clk_i) !rst_ni || !rewind || (age <= ras_age_t'(Hold) && reach_fits(
      age
  )));
  RewindCheckpoint_M :
  assume property (@(posedge clk_i) !rst_ni || !rewind ||
      (restore_i.ckpt.tos == past_tos_q[age-1] && restore_i.ckpt.top == past_top_q[age-1]));

  // Work out the next pointer and watched entry
  ras_ptr_t    tos_base;
  pc_t         entry_base;
  ras_action_t act;
  logic        active;
  ras_ptr_t    tos_next;
  pc_t         entry_next;

  always_comb begin
    tos_base   = tos_q;
    entry_base = entry_q;
    if (rewind) begin
      tos_base   = past_tos_q[age-1];
      entry_base = past_entry_q[age-1];
    end else if (restart) begin
      tos_base = restore_i.ckpt.tos;
      if (restore_i.ckpt.tos == watch_q) entry_base = restore_i.ckpt.top;
    end
    active     = restore_i.valid || upd_i.valid;
    act        = restore_i.valid ? restore_i.act : upd_i.act;
    tos_next   = tos_base;
    entry_next = entry_base;
    if (active) begin
      case (act.op)
        RasPush: begin
          tos_next = tos_base + ras_ptr_t'(1);
          if (tos_next == watch_q) entry_next = act.push_addr;
        end
        RasPop: tos_next = tos_base - ras_ptr_t'(1);
        RasPopPush: if (tos_base == watch_q) entry_next = act.push_addr;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      tos_q   <= '0;
      entry_q <= '0;
      for (int j = 0; j < Hold; j++) begin
        past_tos_q[j]     <= '0;
        past_entry_q[j]   <= '0;
        past_top_q[j]     <= '0;
        past_restore_q[j] <= 1'b0;
        past_age_q[j]     <= '0;
      end
      if (flush_i) begin
        past_restore_q[0] <= 1'b1;
        past_age_q[0]     <= '0;
      end
    end else begin
      tos_q             <= tos_next;
      entry_q           <= entry_next;
      past_tos_q[0]     <= tos_q;
      past_entry_q[0]   <= entry_q;
      past_top_q[0]     <= ckpt.top;
      past_restore_q[0] <= restore_i.valid;
      past_age_q[0]     <= age;
      for (int j = 1; j < Hold; j++) begin
        past_tos_q[j]     <= past_tos_q[j-1];
        past_entry_q[j]   <= past_entry_q[j-1];
        past_top_q[j]     <= past_top_q[j-1];
        past_restore_q[j] <= past_restore_q[j-1];
        past_age_q[j]     <= past_age_q[j-1];
      end
    end
  end

  // Read the watched entry through the held writes from slot k on
  pc_t  [Hold:0] seen;
  logic [Hold:0] fits;

  always_comb begin
    for (int k = 0; k <= Hold; k++) begin
      seen[k] = u_ras.entry_q[watch_q];
      for (int j = Hold - 1; j >= k; j--) begin
        if (u_ras.held_q[j].valid && u_ras.held_q[j].index == watch_q)
          seen[k] = u_ras.held_q[j].data;
      end
      fits[k] = reach_fits(k);
    end
  end

  // Move the pointer by the action, modulo the depth
  PointerStep_A :
  assert property (@(posedge clk_i) !rst_ni || ckpt.tos == tos_q);

  // Show the watched entry as the top whenever the pointer is at it
  TopEntry_A :
  assert property (@(posedge clk_i) !rst_ni || ckpt.tos != watch_q || ckpt.top == entry_q);

  // Read the watched entry as expected through the held writes
  SeenEntry_A :
  assert property (@(posedge clk_i) !rst_ni || seen[0] == entry_q);

  // Return every entry to its state at the start of any cycle that a rewind can reach
  for (genvar k = 1; k <= Hold; k++) begin : g_reach
    ReachEntry_A :
    assert property (@(posedge clk_i) !rst_ni || !fits[k] || seen[k] == past_entry_q[k-1]);

    BelowEntry_A :
    assert property (@(posedge clk_i) !rst_ni || past_tos_q[k-1] - ras_ptr_t'(1) != watch_q ||
        u_ras.below_q[k-1] == past_entry_q[k-1]);

    PastTop_A :
    assert property (@(posedge clk_i) !rst_ni || past_tos_q[k-1] != watch_q ||
        past_top_q[k-1] == past_entry_q[k-1]);
  end

  // Clear pointer and entries on a flush
  FlushClears_A :
  assert property (@(posedge clk_i) !rst_ni || !$past(flush_i) || ckpt == '0);

endmodule
