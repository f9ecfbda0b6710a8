// Training queue checks

module mbp_train_queue_checks
  import mbp_pkg::*;
  import mbp_train_pkg::*;
#(
    parameter int unsigned Depth = TrainQueueDepth,
    localparam int unsigned IdxWidth = $clog2(Depth)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   ins_valid_i,
    input logic                                   ins_drop_o,
    input logic                                   apply_valid_o,
    input logic         [   Depth-1:0]            give_up,
    input logic         [   Depth-1:0]            valid_q,
    input entry_state_e                           state_q      [Depth],
    input logic         [   Depth-1:0]            chained_q,
    input logic         [   Depth-1:0]            succ_q,
    input logic         [   Depth-1:0]            superseded,
    input bank_t                                  bank_q       [Depth],
    input logic         [   Depth-1:0]            hurry_read,
    input logic         [   Depth-1:0][Depth-1:0] older_q,
    input logic         [   Depth-1:0]            hurry_write,
    input logic                                   wr_valid_o,
    input logic                                   plan_valid_q,
    input logic         [IdxWidth-1:0]            plan_idx_q,
    input bank_t                                  plan_bank_q,
    input logic                                   wplan_valid_q,
    input logic         [IdxWidth-1:0]            wplan_idx_q
);

  // Count accepted, applied and given-up operations
  longint unsigned accepted_q;
  longint unsigned applied_q;
  longint unsigned given_up_q;
  longint unsigned unapplied;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 0;
      applied_q  <= 0;
      given_up_q <= 0;
    end else begin
      accepted_q <= accepted_q + longint'(ins_valid_i && !ins_drop_o);
      applied_q  <= applied_q + longint'(apply_valid_o);
      given_up_q <= given_up_q + longint'($countones(give_up));
    end
  end

  always_comb begin
    unapplied = 0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && state_q[i] != EntryHeld) unapplied++;
    end
  end

  // Hold every accepted operation until it is applied or gives up its read, exactly once. An
  // operation that gave up holds its row without an apply, so a later apply of it breaks the count.
  ApplyOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accepted_q - applied_q - given_up_q == unapplied)
  else $error("assertion ApplyOnce_A failed");

  // Give up only the read of a waiting operation that links behind no other, and write an
  // operation that gave up exactly once before it leaves, unless a later one took it over
  for (genvar i = 0; i < Depth; i++) begin : g_give_up
    logic given_q;
    logic taken_q;
    logic wrote_q;
    logic rewrote_q;
    logic wrote_now;

    assign wrote_now = wr_valid_o && wplan_valid_q && wplan_idx_q == IdxWidth'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni || !valid_q[i]) begin
        given_q   <= 1'b0;
        taken_q   <= 1'b0;
        wrote_q   <= 1'b0;
        rewrote_q <= 1'b0;
      end else begin
        if (give_up[i]) given_q <= 1'b1;
        if (given_q && (succ_q[i] || superseded[i])) taken_q <= 1'b1;
        if (given_q && wrote_now) begin
          wrote_q <= 1'b1;
          if (wrote_q) rewrote_q <= 1'b1;
        end
      end
    end

    GiveUpWaiting_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) give_up[i] |->
        valid_q[i] && state_q[i] == EntryWait && !chained_q[i])
    else $error("assertion GiveUpWaiting_A failed for entry %0d", i);

    GivenUpWrite_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q[i] && given_q |->
        (wrote_q || taken_q) && !rewrote_q)
    else $error("assertion GivenUpWrite_A failed for entry %0d", i);
  end

  // Note the hurried reads of the cycle before and their ages
  logic [Depth-1:0]            hurry_read_q;
  logic [Depth-1:0][Depth-1:0] older_before_q;

  always_ff @(posedge clk_i) begin
    hurry_read_q   <= hurry_read;
    older_before_q <= older_q;
  end

  // Choose a hurried operation for the next cycle unless it was served in this one, and keep
  // reads out of a hurried write's bank. Of two hurried reads, as a cancelled read at the limit
  // and the oldest waiting operation can be, the older is chosen.
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    logic waits;
    logic holds_write;
    logic older_hurried_chosen;

    assign waits = valid_q[i] && state_q[i] == EntryWait && !chained_q[i];
    assign holds_write = valid_q[i] && state_q[i] == EntryHeld && !succ_q[i];
    assign older_hurried_chosen = hurry_read_q[plan_idx_q] && older_before_q[plan_idx_q][i];

    HurriedRead_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hurry_read[i] |=>
        !waits || (plan_valid_q && (plan_idx_q == IdxWidth'(i) || older_hurried_chosen)))
    else $error("assertion HurriedRead_A failed for entry %0d", i);

    HurriedWrite_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hurry_write[i] |=>
        !holds_write || (wplan_valid_q && wplan_idx_q == IdxWidth'(i) &&
        !(plan_valid_q && plan_bank_q == bank_q[i])))
    else $error("assertion HurriedWrite_A failed for entry %0d", i);
  end

endmodule
