// FTQ checks

module mbp_ftq_checks
  import mbp_pkg::*;
#(
    parameter int unsigned Depth = FtqDepth,
    localparam int unsigned IdxWidth = $clog2(Depth),
    localparam int unsigned PtrWidth = IdxWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                            enq_fire,
    input ftq_enq_t                        enq_i,
    input ftq_idx_t                        enq_idx_o,
    input logic                            fetch_valid_o,
    input logic                            fetch_fire,
    input fetch_target_t                   fetch_o,
    input retire_t       [RetireWidth-1:0] retire_i,
    input logic                            cut,
    input logic                            commit_valid_o,
    input logic                            commit_ready_i,
    input ftq_commit_t                     commit_o,
    input ftq_squash_t                     squash_o,
    input ftq_pf_enq_t                     pf_enq_o,
    input ftq_ptr_t                        enq_ptr_o,
    input ftq_ptr_t                        fetch_ptr_o,
    input logic                            fin_remove,
    input logic          [   PtrWidth-1:0] fin_ptr,
    input logic                            wait_valid_q,
    input logic          [   PtrWidth-1:0] wait_ptr_q,
    input logic                            upd_valid,
    input logic          [   IdxWidth-1:0] upd_idx,
    input logic                            reader_re,
    input logic                            full_q,
    input logic                            last_valid_q,
    input logic                            last_done_q,
    input logic          [   PtrWidth-1:0] enq_ptr_q,
    input logic          [   PtrWidth-1:0] fetch_ptr_q,
    input logic          [   PtrWidth-1:0] commit_ptr_q,
    input logic          [   PtrWidth-1:0] train_ptr
);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  function automatic ptr_t age_of(input idx_t idx, input ptr_t base);
    idx_t age;
    age = idx - base[IdxWidth-1:0];
    return ptr_t'(age);
  endfunction

  // Count block ends in retire order
  ptr_t retire_commits;
  logic retire_any;
  logic retire_last_done;

  always_comb begin
    retire_commits = '0;
    retire_any = 1'b0;
    retire_last_done = 1'b0;
    for (int lane = 0; lane < RetireWidth; lane++) begin
      if (retire_i[lane].valid) begin
        retire_any = 1'b1;
        retire_last_done = retire_i[lane].last;
        if (retire_i[lane].last) retire_commits = retire_commits + ptr_t'(1);
      end
    end
  end

  // Follow the queue from the transfers alone
  ptr_t enq_q;
  ptr_t fetch_q;
  ptr_t commit_q;
  ptr_t train_q;
  ptr_t commit_d;
  logic seen_valid_q;
  logic seen_done_q;
  logic held;
  ptr_t tail;
  logic train_fire;
  ptr_t squash_first;
  ptr_t squash_last;

  assign train_fire = commit_valid_o && commit_ready_i;
  assign squash_first = ptr_t'(squash_o.first);
  assign squash_last = ptr_t'(squash_o.last);
  assign held = seen_valid_q && seen_done_q && train_q == commit_q;
  assign tail = held ? commit_q - ptr_t'(1) : train_q;
  assign commit_d = commit_q + retire_commits + ptr_t'(cut);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_q        <= '0;
      fetch_q      <= '0;
      commit_q     <= '0;
      train_q      <= '0;
      seen_valid_q <= 1'b0;
      seen_done_q  <= 1'b0;
    end else begin
      enq_q    <= squash_o.valid ? squash_first : fin_remove ? fin_ptr : enq_q + ptr_t'(enq_fire);
      fetch_q  <= squash_o.valid ? squash_first : fetch_q + ptr_t'(fetch_fire);
      commit_q <= commit_d;
      train_q  <= train_q + ptr_t'(train_fire);
      if (cut) begin
        seen_done_q <= 1'b1;
      end else if (retire_any) begin
        seen_valid_q <= 1'b1;
        seen_done_q  <= retire_last_done;
      end
    end
  end

  // Keep the pointers in order: train, commit, fetch, enqueue
  PointerOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_q - train_q <= fetch_q - train_q && fetch_q - train_q <= enq_q - train_q &&
      enq_q - train_q <= ptr_t'(Depth) && enq_q - tail <= ptr_t'(Depth))
  else $error("assertion PointerOrder_A failed");

  // Move the queue's own pointers exactly by the transfers
  PointersMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_ptr_q == enq_q && fetch_ptr_q == fetch_q && commit_ptr_q == commit_q &&
      train_ptr == train_q)
  else $error("assertion PointersMatch_A failed");

  // Enqueue only into a free entry, never the one kept for the last retirement
  EnqueueFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_fire |-> idx_t'(enq_idx_o) == enq_q[IdxWidth-1:0] && enq_q - tail < ptr_t'(Depth))
  else $error("assertion EnqueueFree_A failed");

  // Fetch each block once, in order
  FetchOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_fire |-> idx_t'(fetch_o.ftq_idx) == fetch_q[IdxWidth-1:0] && fetch_q != enq_q)
  else $error("assertion FetchOnce_A failed");

  // Cut only a fetched, uncommitted block
  CutLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut |-> commit_q != fetch_q)
  else $error("assertion CutLive_A failed");

  LastBlockLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seen_valid_q && !seen_done_q |-> commit_q != fetch_q)
  else $error("assertion LastBlockLive_A failed");

  // Train each committed block once, in order
  TrainOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_fire |-> idx_t'(commit_o.idx) == train_q[IdxWidth-1:0] && train_q != commit_q)
  else $error("assertion TrainOnce_A failed");

  // Squash from a fetched block to the enqueue pointer, never a committed block
  SquashRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      squash_o.valid |-> squash_last == enq_q && squash_first - train_q >= commit_d - train_q &&
      squash_first - train_q <= fetch_q - train_q)
  else $error("assertion SquashRange_A failed");

  // Remove only unsent entries when a walk overrides or a flush drops its waiting entry
  RemoveUnsent_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_remove |-> !squash_o.valid && !enq_fire && fin_ptr - train_q >= fetch_q - train_q &&
      fin_ptr - train_q <= enq_q - train_q)
  else $error("assertion RemoveUnsent_A failed");

  // Never send an entry that waits for its walk
  SendFinal_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_fire |-> !(wait_valid_q && wait_ptr_q == fetch_q))
  else $error("assertion SendFinal_A failed");

  // Write a repaired entry only while it is owned, and never under a fetch or commit read
  WriteOwned_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid |-> age_of(
      upd_idx, train_q
  ) < enq_q - train_q && !fetch_valid_o && !reader_re)
  else $error("assertion WriteOwned_A failed");

  // Match the full flag, the last retirement and the commit output to the followed state
  FullMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q == (enq_q - tail == ptr_t'(Depth)))
  else $error("assertion FullMatch_A failed");

  LastMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_valid_q == seen_valid_q && last_done_q == seen_done_q)
  else $error("assertion LastMatch_A failed");

  // Show the prefetch unit the followed pointers, and each accepted block one cycle later
  PfPointersMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_t'(enq_ptr_o) == enq_q && ptr_t'(fetch_ptr_o) == fetch_q)
  else $error("assertion PfPointersMatch_A failed");

  PfCopyMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_fire && !squash_o.valid && !fin_remove |=> pf_enq_o.valid &&
      ptr_t'(pf_enq_o.ptr) == $past(
      enq_q
  ) && pf_enq_o.start_pc == $past(
      enq_i.block.start_pc
  ) && pf_enq_o.straddle == $past(
      enq_i.block.straddle
  ) && pf_enq_o.asid == $past(
      enq_i.block.asid
  ) && pf_enq_o.priv == $past(
      enq_i.block.priv
  ))
  else $error("assertion PfCopyMatch_A failed");

  PfCopyOnlyAccepted_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enq_fire && !squash_o.valid && !fin_remove) |=> !pf_enq_o.valid)
  else $error("assertion PfCopyOnlyAccepted_A failed");

  PfCopyUnsent_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pf_enq_o.valid |-> ptr_t'(pf_enq_o.ptr) - fetch_q < enq_q - fetch_q)
  else $error("assertion PfCopyUnsent_A failed");

  CommitMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_o |-> idx_t'(commit_o.idx) == train_q[IdxWidth-1:0] && train_q != commit_q)
  else $error("assertion CommitMatch_A failed");

endmodule
