// FTQ proof harness

module mbp_ftq_fv
  import mbp_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter bit Fair = 1'b0,
    parameter int unsigned FetchBound = 4,
    parameter int unsigned TrainBound = 4
) (
    input logic clk_i,

    input cfg_t                            cfg_i,
    input logic                            init_busy_i,
    input ftq_enq_t                        enq_i,
    input logic                            enq_wait_i,
    input ftq_fin_t                        fin_i,
    input logic                            fetch_ready_i,
    input predecode_t                      predecode_i,
    input resolve_t     [ResolveWidth-1:0] resolve_i,
    input retire_t      [ RetireWidth-1:0] retire_i,
    input be_redirect_t                    be_redirect_i,
    input logic                            commit_ready_i
);

  localparam int unsigned IdxWidth = $clog2(Depth);
  localparam int unsigned PtrWidth = IdxWidth + 1;
  localparam int unsigned NumRequests = ResolveWidth + 1;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  // Position of an entry behind a pointer, modulo the depth
  function automatic ptr_t age_of(input idx_t idx, input ptr_t base);
    idx_t age;
    age = idx - base[IdxWidth-1:0];
    return ptr_t'(age);
  endfunction

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // Queue under proof
  logic                         enq_ready;
  ftq_idx_t                     enq_idx;
  logic                         fetch_valid;
  fetch_target_t                fetch;
  mp_hint_t      [NumSlots-1:0] hint;
  restart_t                     restart;
  logic                         commit_valid;
  ftq_commit_t                  commit;
  logic                         commit_pending;
  ftq_squash_t                  squash;
  ftq_pf_enq_t                  pf_enq;
  ftq_ptr_t                     enq_ptr;
  ftq_ptr_t                     fetch_ptr;
  logic                         flush_req;
  events_t                      events;

  mbp_ftq #(
      .Depth(Depth)
  ) u_ftq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .init_busy_i     (init_busy_i),
      .enq_i           (enq_i),
      .enq_ready_o     (enq_ready),
      .enq_idx_o       (enq_idx),
      .enq_wait_i      (enq_wait_i),
      .fin_i           (fin_i),
      .fetch_valid_o   (fetch_valid),
      .fetch_ready_i   (fetch_ready_i),
      .fetch_o         (fetch),
      .hint_o          (hint),
      .predecode_i     (predecode_i),
      .resolve_i       (resolve_i),
      .retire_i        (retire_i),
      .be_redirect_i   (be_redirect_i),
      .restart_o       (restart),
      .commit_valid_o  (commit_valid),
      .commit_o        (commit),
      .commit_ready_i  (commit_ready_i),
      .commit_pending_o(commit_pending),
      .squash_o        (squash),
      .pf_enq_o        (pf_enq),
      .enq_ptr_o       (enq_ptr),
      .fetch_ptr_o     (fetch_ptr),
      .flush_req_o     (flush_req),
      .events_o        (events)
  );

  // Name the transfers
  logic enq_fire;
  logic fetch_fire;
  logic train_fire;
  logic cut;
  ptr_t squash_first;
  ptr_t squash_last;

  assign enq_fire = enq_i.valid && enq_ready;
  assign fetch_fire = fetch_valid && fetch_ready_i;
  assign train_fire = commit_valid && commit_ready_i;
  assign squash_first = ptr_t'(squash.first);
  assign squash_last = ptr_t'(squash.last);

  // The cut of a back-end redirect commits a block without a retirement
  assign cut = u_ftq.cut;

  // Count block ends in retire order
  ptr_t [RetireWidth-1:0] retire_before;
  ptr_t                   retire_commits;
  logic                   retire_any;
  logic                   retire_last_done;

  always_comb begin
    retire_commits = '0;
    retire_any = 1'b0;
    retire_last_done = 1'b0;
    for (int lane = 0; lane < RetireWidth; lane++) begin
      retire_before[lane] = retire_commits;
      if (retire_i[lane].valid) begin
        retire_any = 1'b1;
        retire_last_done = retire_i[lane].last;
        if (retire_i[lane].last) retire_commits = retire_commits + ptr_t'(1);
      end
    end
  end

  // Follow the queue from the transfers alone
  ptr_t             enq_q;
  ptr_t             fetch_q;
  ptr_t             commit_q;
  ptr_t             train_q;
  ptr_t             enq_d;
  ptr_t             fetch_d;
  ptr_t             commit_d;
  ptr_t             train_d;
  logic             last_valid_q;
  logic             last_done_q;
  logic             held;
  ptr_t             tail;
  logic [Depth-1:0] doomed_q;
  logic [Depth-1:0] doomed_d;
  logic [Depth-1:0] fetched;

  assign held = last_valid_q && last_done_q && train_q == commit_q;
  assign tail = held ? commit_q - ptr_t'(1) : train_q;

  assign commit_d = commit_q + retire_commits + ptr_t'(cut);
  assign train_d = train_q + ptr_t'(train_fire);
  // Follow the entry that waits for its walk. A finalise write that overrides removes the
  // entries behind it, and a drop removes the entry too.
  logic wait_q;
  ptr_t wait_ptr_q;
  logic removal;
  ptr_t removal_ptr;

  assign removal = wait_q && !squash.valid && ((fin_i.valid && fin_i.redirect) || fin_i.drop);
  assign removal_ptr = fin_i.drop ? wait_ptr_q : wait_ptr_q + ptr_t'(1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q     <= 1'b0;
      wait_ptr_q <= '0;
    end else if (squash.valid || (wait_q && (fin_i.valid || fin_i.drop))) begin
      wait_q <= 1'b0;
    end else if (enq_fire && enq_wait_i) begin
      wait_q     <= 1'b1;
      wait_ptr_q <= enq_q;
    end
  end

  // The fetch generator removes entries in no cycle of its own write, and writes a second
  // waiting entry only after the first is finalised
  always_comb begin
    if (rst_ni) begin
      RemovalAlone_M : assume (!(enq_i.valid && (fin_i.drop || (fin_i.valid && fin_i.redirect))));
      OneWaiting_M : assume (!(enq_i.valid && enq_wait_i && wait_q));
    end
  end

  assign enq_d   = squash.valid ? squash_first : removal ? removal_ptr : enq_q + ptr_t'(enq_fire);
  assign fetch_d = squash.valid ? squash_first : fetch_q + ptr_t'(fetch_fire);

  // Find the blocks that a request of this cycle dooms. Everything younger than a mispredicted
  // or corrected branch is on the wrong path, and so is every uncommitted block at a redirect.
  ptr_t [NumRequests-1:0] request_age;
  logic [NumRequests-1:0] request_live;
  ptr_t                   retire_limit;

  always_comb begin
    for (int r = 0; r < NumRequests; r++) begin
      idx_t idx;
      logic valid;
      if (r < ResolveWidth) begin
        idx   = idx_t'(resolve_i[r].ftq_idx);
        valid = resolve_i[r].valid && resolve_i[r].mispredict;
      end else begin
        idx   = idx_t'(predecode_i.ftq_idx);
        valid = predecode_i.valid;
      end
      request_age[r]  = age_of(idx, commit_q);
      request_live[r] = valid && request_age[r] < fetch_q - commit_q;
    end

    retire_limit = ptr_t'(Depth);
    for (int r = 0; r < NumRequests; r++) begin
      if (request_live[r] && request_age[r] < retire_limit) retire_limit = request_age[r];
    end

    doomed_d = doomed_q;
    for (int e = 0; e < Depth; e++) begin
      ptr_t age;
      age = age_of(idx_t'(e), commit_q);
      fetched[e] = age < fetch_q - commit_q;
      if (age < enq_q - commit_q) begin
        if (be_redirect_i.valid) doomed_d[e] = 1'b1;
        for (int r = 0; r < NumRequests; r++) begin
          if (request_live[r] && age > request_age[r]) doomed_d[e] = 1'b1;
        end
      end
    end
    if (enq_fire) doomed_d[enq_q[IdxWidth-1:0]] = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enq_q        <= '0;
      fetch_q      <= '0;
      commit_q     <= '0;
      train_q      <= '0;
      last_valid_q <= 1'b0;
      last_done_q  <= 1'b0;
      doomed_q     <= '0;
    end else begin
      enq_q    <= enq_d;
      fetch_q  <= fetch_d;
      commit_q <= commit_d;
      train_q  <= train_d;
      doomed_q <= doomed_d;
      if (cut) begin
        last_done_q <= 1'b1;
      end else if (retire_any) begin
        last_valid_q <= 1'b1;
        last_done_q  <= retire_last_done;
      end
    end
  end

  // Follow the copy for the prefetch unit: the block accepted in the cycle before, unless that
  // cycle removed it
  logic  pf_valid_q;
  ptr_t  pf_ptr_q;
  pc_t   pf_pc_q;
  logic  pf_straddle_q;
  asid_t pf_asid_q;
  priv_t pf_priv_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) pf_valid_q <= 1'b0;
    else pf_valid_q <= enq_fire && !squash.valid && !removal;
    pf_ptr_q      <= enq_q;
    pf_pc_q       <= enq_i.block.start_pc;
    pf_straddle_q <= enq_i.block.straddle;
    pf_asid_q     <= enq_i.block.asid;
    pf_priv_q     <= enq_i.block.priv;
  end

  // Retire fetched blocks in order, never one on the wrong path
  for (genvar lane = 0; lane < RetireWidth; lane++) begin : g_retire
    ptr_t position;

    assign position = commit_q + retire_before[lane];

    always_comb begin
      if (rst_ni && retire_i[lane].valid) begin
        RetireInOrder_M : assume (idx_t'(retire_i[lane].ftq_idx) == position[IdxWidth-1:0]);
        RetireFetched_M : assume (retire_before[lane] < fetch_q - commit_q);
        RetireRightPath_M :
        assume (!doomed_q[position[IdxWidth-1:0]] && retire_before[lane] <= retire_limit);
      end
    end
  end

  // Keep the pointers in order: train, commit, fetch, enqueue
  PointerOrder_A :
  assert property (@(posedge clk_i) !rst_ni ||
      (commit_q - train_q <= fetch_q - train_q && fetch_q - train_q <= enq_q - train_q &&
       enq_q - train_q <= ptr_t'(Depth) && enq_q - tail <= ptr_t'(Depth)));

  // Move the queue's own pointers exactly by the transfers
  PointersMatch_A :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_ftq.enq_ptr_q == enq_q && u_ftq.fetch_ptr_q == fetch_q &&
       u_ftq.commit_ptr_q == commit_q && u_ftq.train_ptr == train_q));

  // Keep one waiting entry, unsent and live, and never send it
  WaitMatch_A :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_ftq.wait_valid_q == wait_q && (!wait_q || u_ftq.wait_ptr_q == wait_ptr_q)));

  WaitUnsent_A :
  assert property (@(posedge clk_i) !rst_ni || !wait_q ||
      (wait_ptr_q - train_q >= fetch_q - train_q && wait_ptr_q - train_q < enq_q - train_q));

  SendFinal_A :
  assert property (@(posedge clk_i) !rst_ni || !fetch_fire || !wait_q || fetch_q != wait_ptr_q);

  // Enqueue only into a free entry, never the one kept for the last retirement
  EnqueueFree_A :
  assert property (@(posedge clk_i) !rst_ni || !enq_fire ||
      (idx_t'(enq_idx) == enq_q[IdxWidth-1:0] && enq_q - tail < ptr_t'(Depth)));

  // Fetch each block once, in order
  FetchOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !fetch_fire ||
      (idx_t'(fetch.ftq_idx) == fetch_q[IdxWidth-1:0] && fetch_q != enq_q));

  // Cut only a fetched, uncommitted block
  CutLive_A :
  assert property (@(posedge clk_i) !rst_ni || !cut || commit_q != fetch_q);

  LastBlockLive_A :
  assert property (@(posedge clk_i) !rst_ni || !last_valid_q || last_done_q || commit_q != fetch_q);

  // Train each committed block once, in order
  TrainOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !train_fire ||
      (idx_t'(commit.idx) == train_q[IdxWidth-1:0] && train_q != commit_q));

  // Squash from a fetched block to the enqueue pointer, never a committed block
  SquashRange_A :
  assert property (@(posedge clk_i) !rst_ni || !squash.valid ||
      (squash_last == enq_q && squash_first - train_q >= commit_d - train_q &&
       squash_first - train_q <= fetch_q - train_q));

  // Write a repaired entry only while it is owned, and never under a fetch or commit read
  WriteOwned_A :
  assert property (@(posedge clk_i) !rst_ni || !u_ftq.upd_valid || (age_of(
      u_ftq.upd_idx, train_q
  ) < enq_q - train_q && !fetch_valid && !u_ftq.reader_re));

  // Match the full flag, the last retirement and the commit output to the followed state
  FullMatch_A :
  assert property (@(posedge clk_i) !rst_ni || u_ftq.full_q == (enq_q - tail == ptr_t'(Depth)));

  LastMatch_A :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_ftq.last_valid_q == last_valid_q && u_ftq.last_done_q == last_done_q));

  CommitMatch_A :
  assert property (@(posedge clk_i) !rst_ni || !commit_valid ||
      (idx_t'(commit.idx) == train_q[IdxWidth-1:0] && train_q != commit_q));

  // Hold fetch and the commit reader while an entry write is pending
  WriteHolds_A :
  assert property (@(posedge clk_i) !rst_ni || !u_ftq.u_repair.upd_valid_q ||
      u_ftq.u_repair.restart_valid_q);

  // Doom every fetched block younger than a registered request on a live block
  for (genvar c = 0; c < NumRequests; c++) begin : g_request
    logic [Depth-1:0] younger;
    ptr_t             age;

    assign age = age_of(u_ftq.u_repair.cand_idx[c], commit_q);

    for (genvar e = 0; e < Depth; e++) begin : g_entry
      assign younger[e] = fetched[e] && age_of(idx_t'(e), commit_q) > age;
    end

    RequestDooms_A :
    assert property (@(posedge clk_i) !rst_ni || !u_ftq.u_repair.open_q[c] ||
        !u_ftq.u_repair.cand_valid[c] || age >= fetch_q - commit_q || (doomed_q | ~younger) == '1);
  end

  // Doom every fetched block while a redirect waits
  RedirectDooms_A :
  assert property (@(posedge clk_i) !rst_ni || !u_ftq.u_repair.redirect_q.valid ||
      (doomed_q | ~fetched) == '1);

  // Show the prefetch unit the followed pointers, and each accepted block one cycle later
  PfPointersMatch_A :
  assert property (@(posedge clk_i) !rst_ni ||
      (ptr_t'(enq_ptr) == enq_q && ptr_t'(fetch_ptr) == fetch_q));

  PfCopyMatch_A :
  assert property (@(posedge clk_i) !rst_ni ||
      (pf_enq.valid == pf_valid_q && (!pf_valid_q ||
       (ptr_t'(pf_enq.ptr) == pf_ptr_q && pf_enq.start_pc == pf_pc_q &&
        pf_enq.straddle == pf_straddle_q && pf_enq.asid == pf_asid_q &&
        pf_enq.priv == pf_priv_q))));

  PfCopyUnsent_A :
  assert property (@(posedge clk_i) !rst_ni || !pf_enq.valid ||
      ptr_t'(pf_enq.ptr) - fetch_q < enq_q - fetch_q);

  // Serve every block with a quiet back end and bound the waits
  if (Fair) begin : g_fair
    logic [3:0] fetch_wait_q;
    logic [3:0] train_wait_q;

    always_comb begin
      if (rst_ni) begin
        FairReady_M : assume (fetch_ready_i && commit_ready_i && !init_busy_i);
        FairQuiet_M : assume (!be_redirect_i.valid && !predecode_i.valid);
        FairFinal_M : assume (!wait_q || fin_i.valid || fin_i.drop);
        FairResolve_M :
        assume (!(resolve_i[0].valid && resolve_i[0].mispredict) &&
                !(resolve_i[1].valid && resolve_i[1].mispredict));
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fetch_wait_q <= '0;
        train_wait_q <= '0;
      end else begin
        if (fetch_fire || fetch_q == enq_q) fetch_wait_q <= '0;
        else if (fetch_wait_q != '1) fetch_wait_q <= fetch_wait_q + 4'd1;
        if (train_fire || train_q == commit_q) train_wait_q <= '0;
        else if (train_wait_q != '1) train_wait_q <= train_wait_q + 4'd1;
      end
    end

    // Fetch the oldest unfetched block, and train the oldest committed one, within the bound
    FetchInBound_A :
    assert property (@(posedge clk_i) !rst_ni || fetch_wait_q < 4'(FetchBound));

    TrainInBound_A :
    assert property (@(posedge clk_i) !rst_ni || train_wait_q < 4'(TrainBound));
  end

endmodule
