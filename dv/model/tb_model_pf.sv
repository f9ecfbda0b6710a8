// Prefetch model self-test

module tb_model_pf;
  import mbp_pkg::*;
  import mbp_model_pkg::*;

  localparam logic [47:0] NoLine = 48'h0;

  mbp_model                       model;
  pf_cycle_t                      stim;

  // Pointers of the FTQ that the sequences play
  ftq_ptr_t                       enq_ptr;
  ftq_ptr_t                       fetch_ptr;
  asid_t                          asid;
  priv_t                          priv;

  // Occurrences the sequences expect, fed back as events_o two cycles later
  logic            [PfEvents-1:0] expected_events[       $];
  longint unsigned                expected_counts[PfEvents];
  int unsigned                    ticks;

  function automatic prefetch_t request(logic [47:0] addr, int unsigned idx);
    prefetch_t r;
    r.line    = line_t'(addr >> 6);
    r.asid    = asid;
    r.priv    = priv;
    r.ftq_idx = ftq_idx_t'(idx);
    return r;
  endfunction

  // Step the model one cycle with the port as the specification gives it. Marks: f for a
  // filtered line, w for a withdrawal in this cycle.
  function automatic void tick(logic want_valid, logic [47:0] addr = NoLine, int unsigned idx = 0,
                               string marks = "", logic [PfEvents-1:0] flip = '0);
    events_t                  seen_events;
    logic      [PfEvents-1:0] now;
    logic      [PfEvents-1:0] due;
    prefetch_t                want;
    want = want_valid ? request(addr, idx) : '0;
    now = '0;
    now[PfEvents-1-PfTaken] = want_valid && stim.ready;
    now[PfEvents-1-PfWaiting] = want_valid && !stim.ready;
    foreach (marks[i]) begin
      if (marks[i] == "f") now[PfEvents-1-PfFiltered] = 1'b1;
      if (marks[i] == "w") now[PfEvents-1-PfWithdrawn] = 1'b1;
    end
    for (int e = 0; e < PfEvents; e++) expected_counts[e] += now[PfEvents-1-e];
    due = (expected_events.size() == 2) ? expected_events.pop_front() : '0;
    expected_events.push_back(now);
    due ^= flip;
    seen_events = '0;
    {seen_events.pf_taken, seen_events.pf_filtered, seen_events.pf_withdrawn,
     seen_events.pf_waiting} = due;

    model.cycle++;
    ticks++;
    model.pf.step(stim, want_valid, want, seen_events);

    // Drop the one-cycle inputs
    if (stim.enq_fire) enq_ptr++;
    if (stim.fetch_fire) fetch_ptr++;
    if (stim.squash.valid) begin
      enq_ptr   = stim.squash.first;
      fetch_ptr = stim.squash.first;
    end
    stim.flush        = 1'b0;
    stim.squash       = '0;
    stim.fetch_fire   = 1'b0;
    stim.enq_fire     = 1'b0;
    stim.enq_wait     = 1'b0;
    stim.fin_redirect = 1'b0;
    stim.fin_drop     = 1'b0;
    stim.apb          = '0;
  endfunction

  function automatic void idle(int unsigned cycles);
    repeat (cycles) tick(1'b0);
  endfunction

  // Offer a block to the FTQ in the next cycle
  function automatic void enqueue(logic [47:0] addr, logic straddle = 1'b0, logic walk = 1'b0);
    stim.enq_fire      = 1'b1;
    stim.enq_idx_known = 1'b1;
    stim.enq_idx       = ftq_idx_t'(enq_ptr);
    stim.enq_pc        = pc_t'(addr >> 1);
    stim.enq_straddle  = straddle;
    stim.enq_asid      = asid;
    stim.enq_priv      = priv;
    stim.enq_wait      = walk;
  endfunction

  function automatic void fetch();
    stim.fetch_fire = 1'b1;
    stim.fetch_idx  = ftq_idx_t'(fetch_ptr);
  endfunction

  // Register write phases
  function automatic void bus_setup(logic [ApbAddrWidth-1:0] addr, logic [31:0] data);
    stim.apb        = '0;
    stim.apb.psel   = 1'b1;
    stim.apb.pwrite = 1'b1;
    stim.apb.paddr  = addr;
    stim.apb.pwdata = data;
    stim.apb.pstrb  = '1;
  endfunction

  function automatic void bus_access(logic [ApbAddrWidth-1:0] addr, logic [31:0] data);
    bus_setup(addr, data);
    stim.apb.penable = 1'b1;
  endfunction

  int unsigned failures;

  function automatic void expect_errors(string what, int unsigned want);
    if (model.error_total != want) begin
      $display("FAIL: %s: %0d model errors, expected %0d", what, model.error_total, want);
      failures++;
    end else begin
      $display("tb: %s done after %0d cycles, %0d model errors", what, ticks, model.error_total);
    end
  endfunction

  initial begin
    int unsigned errors_before;
    failures    = 0;
    ticks       = 0;
    model       = new();
    enq_ptr     = '0;
    fetch_ptr   = '0;
    asid        = '0;
    priv        = 2'd3;
    stim        = '0;
    stim.pready = 1'b1;
    stim.ready  = 1'b1;
    foreach (expected_counts[e]) expected_counts[e] = 0;

    // Empty FTQ
    idle(5);
    expect_errors("empty FTQ", 0);

    // One line: copy write, read, load stage, then the port
    enqueue(48'h1000);
    idle(4);
    tick(1'b1, 48'h1000, 0);
    tick(1'b0);
    expect_errors("single line", 0);

    // Straddle in the upper half: the first line is in the filter, the second is offered
    enqueue(48'h1020, 1'b1);
    tick(1'b0);
    idle(2);
    tick(1'b0, NoLine, 0, "f");
    tick(1'b0);
    tick(1'b1, 48'h1040, 1);
    tick(1'b0);

    // Straddle in the upper half with both lines new, back to back
    enqueue(48'h10a0, 1'b1);
    tick(1'b0);
    idle(3);
    tick(1'b1, 48'h1080, 2);
    tick(1'b1, 48'h10c0, 2);
    tick(1'b0);

    // Straddle in the lower half needs one line
    enqueue(48'h1100, 1'b1);
    tick(1'b0);
    idle(3);
    tick(1'b1, 48'h1100, 3);
    tick(1'b0);
    expect_errors("straddle at a line boundary", 0);

    // Filter hit, then the same line under another ASID
    enqueue(48'h1010);
    tick(1'b0);
    idle(2);
    tick(1'b0, NoLine, 0, "f");
    asid = 16'h0005;
    enqueue(48'h1010);
    tick(1'b0);
    idle(3);
    tick(1'b1, 48'h1010, 5);
    asid = '0;

    // Filter hit against a request that waits in the output register
    stim.ready = 1'b0;
    enqueue(48'h2000);
    tick(1'b0);
    enqueue(48'h2010);
    tick(1'b0);
    idle(2);
    tick(1'b1, 48'h2000, 6);
    tick(1'b1, 48'h2000, 6);
    stim.ready = 1'b1;
    tick(1'b1, 48'h2000, 6, "f");
    tick(1'b0);
    expect_errors("filter hit", 0);

    // Withdrawal by the fetch-target transfer of the request's block
    for (int i = 0; i < 8; i++) begin
      fetch();
      tick(1'b0);
    end
    stim.ready = 1'b0;
    enqueue(48'h3000);
    tick(1'b0);
    idle(3);
    tick(1'b1, 48'h3000, 8);
    tick(1'b1, 48'h3000, 8);
    fetch();
    tick(1'b1, 48'h3000, 8, "w");
    tick(1'b0);
    expect_errors("withdrawal by fetch", 0);

    // Squash: the request and the read in flight go, the scan restarts at the squash point
    enqueue(48'h3040);
    tick(1'b0);
    enqueue(48'h3080);
    tick(1'b0);
    idle(2);
    tick(1'b1, 48'h3040, 9);
    stim.squash.valid = 1'b1;
    stim.squash.first = fetch_ptr;
    tick(1'b1, 48'h3040, 9, "w");
    tick(1'b0);
    stim.ready = 1'b1;
    enqueue(48'h4000);
    tick(1'b0);
    idle(3);
    tick(1'b1, 48'h4000, 9);
    tick(1'b0);
    expect_errors("squash", 0);

    // Walk removal: the request behind the waiting entry goes in the second cycle
    fetch();
    enqueue(48'h5000, 1'b0, 1'b1);
    tick(1'b0);
    enqueue(48'h5040);
    tick(1'b0);
    idle(2);
    tick(1'b1, 48'h5000, 10);
    stim.ready = 1'b0;
    tick(1'b1, 48'h5040, 11);
    stim.fin_redirect = 1'b1;
    tick(1'b1, 48'h5040, 11);
    enq_ptr = 8'd11;
    tick(1'b1, 48'h5040, 11, "w");
    tick(1'b0);
    expect_errors("walk removal", 0);

    // PF_EN clear withdraws and empties the filter, and the scan restarts at fetch
    enqueue(48'h6000);
    tick(1'b0);
    idle(3);
    bus_setup(PfRegCtrl, 32'h0000_001f);
    tick(1'b1, 48'h6000, 11);
    bus_access(PfRegCtrl, 32'h0000_001f);
    tick(1'b1, 48'h6000, 11);
    tick(1'b1, 48'h6000, 11, "w");
    bus_setup(PfRegCtrl, 32'h0000_005f);
    tick(1'b0);
    bus_access(PfRegCtrl, 32'h0000_005f);
    tick(1'b0);
    idle(2);
    stim.ready = 1'b1;
    tick(1'b1, 48'h5000, 10);
    tick(1'b1, 48'h6000, 11);
    tick(1'b0);
    expect_errors("PF_EN clear", 0);

    // Context flush withdraws, and the scan does not go back
    stim.ready = 1'b0;
    enqueue(48'h7000);
    tick(1'b0);
    idle(3);
    tick(1'b1, 48'h7000, 12);
    stim.flush = 1'b1;
    tick(1'b1, 48'h7000, 12, "w");
    idle(3);
    expect_errors("context flush", 0);

    // Pointer wrap: run the FTQ up to entry 126 of the second pass with PF_EN clear
    stim.ready = 1'b1;
    for (int i = 0; i < 3; i++) begin
      fetch();
      tick(1'b0);
    end
    bus_setup(PfRegCtrl, 32'h0000_001f);
    tick(1'b0);
    bus_access(PfRegCtrl, 32'h0000_001f);
    tick(1'b0);
    while (enq_ptr != 8'd254) begin
      enqueue(48'h10_0000 + 48'(enq_ptr) * 64);
      if (fetch_ptr != enq_ptr) fetch();
      tick(1'b0);
    end
    fetch();
    tick(1'b0);
    bus_setup(PfRegCtrl, 32'h0000_005f);
    tick(1'b0);
    bus_access(PfRegCtrl, 32'h0000_005f);
    tick(1'b0);
    enqueue(48'h20_0000);
    tick(1'b0);
    enqueue(48'h20_0040);
    tick(1'b0);
    enqueue(48'h20_0080);
    tick(1'b0);
    enqueue(48'h20_00c0);
    tick(1'b0);
    tick(1'b1, 48'h20_0000, 126);
    tick(1'b1, 48'h20_0040, 127);
    tick(1'b1, 48'h20_0080, 0);
    tick(1'b1, 48'h20_00c0, 1);
    tick(1'b0);
    expect_errors("pointer wrap", 0);

    // PF.DIST of 2 holds the scan until fetch comes within two entries
    bus_setup(PfRegDist, 32'd2);
    tick(1'b0);
    bus_access(PfRegDist, 32'd2);
    tick(1'b0);
    enqueue(48'h30_0000);
    tick(1'b0);
    enqueue(48'h30_0040);
    tick(1'b0);
    tick(1'b0);
    fetch();
    tick(1'b0);
    fetch();
    tick(1'b0);
    fetch();
    tick(1'b0);
    tick(1'b0);
    tick(1'b1, 48'h30_0000, 2);
    fetch();
    tick(1'b0);
    tick(1'b0);
    tick(1'b1, 48'h30_0040, 3);
    tick(1'b0);
    expect_errors("PF.DIST", 0);

    // The port stays low for a cycle after a withdrawal, with the next line waiting behind it
    bus_setup(PfRegDist, 32'd32);
    tick(1'b0);
    bus_access(PfRegDist, 32'd32);
    tick(1'b0);
    stim.ready = 1'b0;
    enqueue(48'h40_0000);
    tick(1'b0);
    enqueue(48'h40_0040);
    tick(1'b0);
    idle(2);
    tick(1'b1, 48'h40_0000, 4);
    fetch();
    tick(1'b1, 48'h40_0000, 4);
    fetch();
    tick(1'b1, 48'h40_0000, 4);
    fetch();
    tick(1'b1, 48'h40_0000, 4, "w");
    tick(1'b0);
    stim.ready = 1'b1;
    tick(1'b1, 48'h40_0040, 5);
    tick(1'b0);
    expect_errors("no request in the cycle after a withdrawal", 0);

    // Event totals
    for (int e = 0; e < PfEvents; e++) begin
      $display("tb: %s %0d, the model counted %0d", pf_event_name(e), expected_counts[e],
               model.pf.counted[e]);
      if (model.pf.counted[e] != expected_counts[e]) begin
        $display("FAIL: %s count differs", pf_event_name(e));
        failures++;
      end
    end

    // The checks must fail on a wrong event bit and on a wrong request
    errors_before = model.error_total;
    tick(1'b0, NoLine, 0, "", 4'b0010);
    expect_errors("wrong pf_withdrawn bit reported", errors_before + 1);
    errors_before = model.error_total;
    tick(1'b1, 48'h30_0040, 3);
    expect_errors("request that the model does not expect reported", errors_before + 1);

    model.pf.summary();
    if (failures != 0) begin
      $display("FAIL: %0d checks of the prefetch model failed", failures);
      $fatal(1, "tb_model_pf failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
