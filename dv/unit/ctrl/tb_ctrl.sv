// Control unit directed testbench

module tb_ctrl;
  import mbp_pkg::*;

  localparam int unsigned NumSources = UnitEventSources;
  localparam int unsigned PfSource = 5;
  localparam int unsigned PfCycles = 400;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned EventCycles = 3000;
  localparam int unsigned OverloadCycles = 4000;

  // Register map and reset values
  localparam logic [11:0] AddrCtrl = 12'h000;
  localparam logic [11:0] AddrLatency = 12'h004;
  localparam logic [11:0] AddrHint = 12'h008;
  localparam logic [11:0] AddrTrain = 12'h00C;
  localparam logic [11:0] AddrStatus = 12'h010;
  localparam logic [11:0] AddrPf = 12'h014;
  localparam logic [11:0] AddrUnmapped = 12'h018;
  localparam logic [11:0] AddrCounter0 = 12'h100;
  localparam logic [31:0] ResetCtrl = 32'h0000_005F;
  localparam logic [31:0] ResetLatency = 32'h0003_0280;
  localparam logic [31:0] ResetHint = 32'h0000_0004;
  localparam logic [31:0] ResetTrain = 32'h0000_0010;
  localparam logic [31:0] ResetPf = 32'h0000_0020;
  localparam int unsigned ContextFlushCounter = 10;
  localparam int unsigned TrainDropCounter = 12;
  localparam int unsigned UpdateDropCounter = 19;
  localparam int unsigned ConfUpCounter = 20;
  localparam int unsigned ConfDownCounter = 21;
  localparam int unsigned FullTrainCounter = 24;
  localparam int unsigned PfTakenCounter = 25;
  localparam int unsigned PfFilteredCounter = 26;
  localparam int unsigned PfWithdrawnCounter = 27;
  localparam int unsigned PfWaitingCounter = 28;

  logic                             clk;
  logic                             rst_n;
  apb_req_t                         apb_req;
  apb_rsp_t                         apb_rsp;
  cfg_t                             cfg;
  logic                             init_busy;
  logic                             flush_req;
  logic                             commit_pending;
  logic                             train_idle;
  logic                             pred_hold;
  logic                             flush;
  events_t         [NumSources-1:0] unit_events;
  event_counts_t                    counts;
  events_t                          events;

  int unsigned                      cycle;
  int unsigned                      checks;
  longint unsigned                  expected_count [NumEvents];

  mbp_ctrl dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .apb_i           (apb_req),
      .apb_o           (apb_rsp),
      .cfg_o           (cfg),
      .init_busy_i     (init_busy),
      .flush_req_i     (flush_req),
      .commit_pending_i(commit_pending),
      .train_idle_i    (train_idle),
      .pred_hold_o     (pred_hold),
      .flush_o         (flush),
      .unit_events_i   (unit_events),
      .event_counts_i  (counts),
      .events_o        (events)
  );

  // Clock and watchdog
  `include "mbp_tb_clock.svh"

  task automatic fail(input string why);
    $display("FAIL: %s (cycle %0d)", why, cycle);
    $fatal(1);
  endtask

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] expected);
    checks++;
    if (got !== expected) begin
      fail($sformatf("%s: got %h, expected %h", what, got, expected));
    end
  endtask

  // APB transfer: setup phase, then one access phase that must complete
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata,
                              output logic error);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = data;
    apb_req.pstrb = strb;
    apb_req.pprot = 3'($urandom());
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    if (apb_rsp.pready !== 1'b1) fail($sformatf("pready low in access to %h", addr));
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input logic expect_error);
    logic [31:0] rdata;
    logic        error;
    apb_transfer(1'b1, addr, data, strb, rdata, error);
    check($sformatf("pslverr of write to %h", addr), 32'(error), 32'(expect_error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata,
                          input logic expect_error);
    logic error;
    apb_transfer(1'b0, addr, '0, '0, rdata, error);
    check($sformatf("pslverr of read from %h", addr), 32'(error), 32'(expect_error));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    read_reg(addr, rdata, 1'b0);
    check($sformatf("register %h", addr), rdata, expected);
  endtask

  task automatic expect_cfg(input string what, input logic [31:0] ctrl, input logic [31:0] latency,
                            input logic [31:0] hint, input logic [31:0] train,
                            input logic [31:0] pf);
    check({what, " ubtb_en"}, 32'(cfg.ubtb_en), 32'(ctrl[0]));
    check({what, " tage_en"}, 32'(cfg.tage_en), 32'(ctrl[1]));
    check({what, " vpc_en"}, 32'(cfg.vpc_en), 32'(ctrl[2]));
    check({what, " ras_en"}, 32'(cfg.ras_en), 32'(ctrl[3]));
    check({what, " mpp_en"}, 32'(cfg.mpp_en), 32'(ctrl[4]));
    check({what, " update_max"}, 32'(cfg.update_max), 32'(ctrl[5]));
    check({what, " pf_en"}, 32'(cfg.pf_en), 32'(ctrl[6]));
    check({what, " pf_dist"}, 32'(cfg.pf_dist), 32'(pf[6:0]));
    check({what, " lat_threshold"}, 32'(cfg.lat_threshold), 32'(latency[11:0]));
    check({what, " lat_weight"}, 32'(cfg.lat_weight), 32'(latency[19:16]));
    check({what, " hint_conf"}, 32'(cfg.hint_conf), 32'(hint[2:0]));
    check({what, " starve_limit"}, 32'(cfg.starve_limit), 32'(train[7:0]));
  endtask

  task automatic expect_reset_values(input string what);
    expect_reg(AddrCtrl, ResetCtrl);
    expect_reg(AddrLatency, ResetLatency);
    expect_reg(AddrHint, ResetHint);
    expect_reg(AddrTrain, ResetTrain);
    expect_reg(AddrPf, ResetPf);
    expect_cfg(what, ResetCtrl, ResetLatency, ResetHint, ResetTrain, ResetPf);
    for (int unsigned i = 0; i < NumEvents; i++) begin
      expect_reg(AddrCounter0 + 12'(4 * i), '0);
    end
  endtask

  task automatic expect_counters();
    for (int unsigned i = 0; i < NumEvents; i++) begin
      expect_reg(AddrCounter0 + 12'(4 * i), 32'(expected_count[i]));
    end
  endtask

  // Random event bits for every source. The counted events come only as counts.
  function automatic events_t random_events(input int unsigned percent);
    events_t bits;
    for (int unsigned b = 0; b < NumEvents; b++) bits[b] = ($urandom_range(99) < percent);
    bits.train_drop   = 1'b0;
    bits.update_drop  = 1'b0;
    bits.mp_conf_up   = 1'b0;
    bits.mp_conf_down = 1'b0;
    return bits;
  endfunction

  // Drive one cycle of events and counts, check the events output of the previous cycle and
  // add the expected counts
  task automatic event_cycle(input int unsigned percent, input bit heavy, inout events_t previous);
    events_t merged;
    merged = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      unit_events[s] = random_events(percent);
      merged = merged | unit_events[s];
    end
    if (heavy) begin
      counts.train_drop   = TrainDropWidth'($urandom_range(NumTagged + 2, 2));
      counts.update_drop  = MptDropWidth'($urandom_range(2 * RetireWidth, RetireWidth));
      counts.mp_conf_up   = MptCountWidth'($urandom_range(UpdateListEntries, 4));
      counts.mp_conf_down = MptCountWidth'($urandom_range(UpdateListEntries, 1));
    end else begin
      counts.train_drop = ($urandom_range(3) == 0) ?
          TrainDropWidth'($urandom_range(NumTagged + 2)) : '0;
      counts.update_drop = ($urandom_range(3) == 0) ? MptDropWidth'($urandom_range(16)) : '0;
      counts.mp_conf_up = ($urandom_range(3) == 0) ? MptCountWidth'($urandom_range(8)) : '0;
      counts.mp_conf_down = ($urandom_range(3) == 0) ? MptCountWidth'($urandom_range(8)) : '0;
    end
    merged.train_drop   = counts.train_drop != '0;
    merged.update_drop  = counts.update_drop != '0;
    merged.mp_conf_up   = counts.mp_conf_up != '0;
    merged.mp_conf_down = counts.mp_conf_down != '0;
    #1;
    check("events of the previous cycle", 32'(events), 32'(previous));
    previous = merged;
    for (int unsigned i = 0; i < NumEvents; i++) begin
      if (merged[NumEvents-1-i]) expected_count[i]++;
    end
    expected_count[TrainDropCounter] += counts.train_drop - int'(merged.train_drop);
    expected_count[UpdateDropCounter] += counts.update_drop - int'(merged.update_drop);
    expected_count[ConfUpCounter] += counts.mp_conf_up - int'(merged.mp_conf_up);
    expected_count[ConfDownCounter] += counts.mp_conf_down - int'(merged.mp_conf_down);
    @(negedge clk);
  endtask

  // Flush sequence with the drain held for the given cycles. A second request
  // arrives during the drain and must join the first flush.
  task automatic flush_sequence(input bit software, input int unsigned pending_cycles,
                                input int unsigned busy_cycles);
    logic [31:0] rdata;
    commit_pending = 1'b1;
    train_idle = 1'b0;
    if (software) begin
      write_reg(AddrCtrl, 32'h0000_0100, 4'b0010, 1'b0);
    end else begin
      flush_req = 1'b1;
      @(negedge clk);
      flush_req = 1'b0;
    end
    check("hold after request", 32'(pred_hold), 1);
    check("no flush before drain", 32'(flush), 0);

    for (int unsigned n = 0; n < pending_cycles; n++) begin
      flush_req = (n == 1);
      @(negedge clk);
      check("hold while commits pend", 32'(pred_hold), 1);
      check("no flush while commits pend", 32'(flush), 0);
    end
    flush_req = 1'b0;
    commit_pending = 1'b0;
    for (int unsigned n = 0; n < busy_cycles; n++) begin
      @(negedge clk);
      check("hold while training busy", 32'(pred_hold), 1);
      check("no flush while training busy", 32'(flush), 0);
    end
    read_reg(AddrStatus, rdata, 1'b0);
    check("status shows the flush", rdata & 32'h2, 32'h2);

    // Drained: the flush follows one cycle later, then hold is released
    train_idle = 1'b1;
    @(negedge clk);
    check("flush pulse", 32'(flush), 1);
    check("hold during flush", 32'(pred_hold), 1);
    expected_count[ContextFlushCounter]++;
    // A request in the flush cycle starts a flush of its own after this one
    flush_req = 1'b1;
    commit_pending = 1'b1;
    @(negedge clk);
    flush_req = 1'b0;
    check("flush event a cycle later", 32'(events.context_flush), 1);
    check("flush lasts one cycle", 32'(flush), 0);
    check("hold kept for the second request", 32'(pred_hold), 1);
    repeat (2) begin
      @(negedge clk);
      check("second flush waits for commits", 32'(flush), 0);
      check("hold while the second drain runs", 32'(pred_hold), 1);
    end
    commit_pending = 1'b0;
    @(negedge clk);
    check("second flush pulse", 32'(flush), 1);
    expected_count[ContextFlushCounter]++;
    @(negedge clk);
    check("second flush lasts one cycle", 32'(flush), 0);
    check("hold released", 32'(pred_hold), 0);
    repeat (3) begin
      @(negedge clk);
      check("merged requests start nothing more", 32'(pred_hold), 0);
    end
  endtask

  initial begin
    logic            [31:0] rdata;
    events_t                previous;
    events_t                pf_bits;
    longint unsigned        pf_before[4];
    int unsigned            pf_added [4];

    cycle = 0;
    checks = 0;
    apb_req = '0;
    init_busy = 1'b1;
    flush_req = 1'b0;
    commit_pending = 1'b0;
    train_idle = 1'b1;
    unit_events = '0;
    counts = '0;
    for (int unsigned i = 0; i < NumEvents; i++) expected_count[i] = 0;

    // Reset from the random start state, with requests that must be ignored
    rst_n = 1'b0;
    flush_req = 1'b1;
    unit_events[0] = '1;
    counts = '1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = AddrHint;
    apb_req.pstrb = 4'hf;
    apb_req.pwdata = '0;
    repeat (3) begin
      @(negedge clk);
      check("pready low in reset", 32'(apb_rsp.pready), 0);
      check("no hold in reset", 32'(pred_hold), 0);
    end
    apb_req = '0;
    flush_req = 1'b0;
    unit_events = '0;
    counts = '0;
    rst_n = 1'b1;

    // First cycle after reset carries a setup phase
    expect_reset_values("reset");
    $display("tb_ctrl: reset values");

    // Status follows the initialization walk
    expect_reg(AddrStatus, 32'h1);
    init_busy = 1'b0;
    expect_reg(AddrStatus, 32'h0);
    $display("tb_ctrl: status");

    // Full writes and read back
    write_reg(AddrCtrl, 32'hffff_ffea, 4'hf, 1'b0);
    check("sw flush bit written with other bits", 32'(pred_hold), 1);
    @(negedge clk);
    check("flush from full CTRL write", 32'(flush), 1);
    expected_count[ContextFlushCounter]++;
    @(negedge clk);
    check("flush from full CTRL write done", 32'(pred_hold), 0);
    write_reg(AddrLatency, 32'hfffa_f123, 4'hf, 1'b0);
    write_reg(AddrHint, 32'hffff_fffa, 4'hf, 1'b0);
    write_reg(AddrTrain, 32'hffff_ff5a, 4'hf, 1'b0);
    write_reg(AddrPf, 32'hffff_ff85, 4'hf, 1'b0);
    expect_reg(AddrCtrl, 32'h0000_006a);
    expect_reg(AddrLatency, 32'h000a_0123);
    expect_reg(AddrHint, 32'h0000_0002);
    expect_reg(AddrTrain, 32'h0000_005a);
    expect_reg(AddrPf, 32'h0000_0005);
    expect_cfg("write", 32'h6a, 32'h000a_0123, 32'h2, 32'h5a, 32'h05);

    // Byte strobes
    write_reg(AddrLatency, 32'h0005_0456, 4'b0100, 1'b0);
    expect_reg(AddrLatency, 32'h0005_0123);
    write_reg(AddrLatency, 32'h0000_0a77, 4'b0001, 1'b0);
    expect_reg(AddrLatency, 32'h0005_0177);
    write_reg(AddrLatency, 32'h0000_0c00, 4'b0010, 1'b0);
    expect_reg(AddrLatency, 32'h0005_0c77);
    write_reg(AddrCtrl, 32'h0000_0015, 4'b0000, 1'b0);
    expect_reg(AddrCtrl, 32'h0000_006a);
    write_reg(AddrCtrl, 32'h0000_0115, 4'b0001, 1'b0);
    expect_reg(AddrCtrl, 32'h0000_0015);
    check("sw flush needs its byte strobe", 32'(pred_hold), 0);
    write_reg(AddrTrain, 32'h0000_0033, 4'b1110, 1'b0);
    expect_reg(AddrTrain, 32'h0000_005a);
    write_reg(AddrPf, 32'h0000_0033, 4'b1110, 1'b0);
    expect_reg(AddrPf, 32'h0000_0005);
    write_reg(AddrPf, 32'h0000_1b3c, 4'b0001, 1'b0);
    expect_reg(AddrPf, 32'h0000_003c);
    expect_cfg("strobes", 32'h15, 32'h0005_0c77, 32'h2, 32'h5a, 32'h3c);
    $display("tb_ctrl: read, write and byte strobes");

    // PF_EN alone, and the ends of PF.DIST, which is stored as written
    write_reg(AddrCtrl, 32'h0000_0040, 4'b0001, 1'b0);
    expect_reg(AddrCtrl, 32'h0000_0040);
    check("pf_en set alone", 32'(cfg.pf_en), 1);
    check("other enables clear", 32'(cfg.ubtb_en | cfg.tage_en | cfg.vpc_en | cfg.mpp_en), 0);
    write_reg(AddrCtrl, 32'h0000_0015, 4'b0001, 1'b0);
    check("pf_en cleared", 32'(cfg.pf_en), 0);
    write_reg(AddrPf, 32'h0000_0000, 4'hf, 1'b0);
    expect_reg(AddrPf, 32'h0000_0000);
    check("pf_dist zero", 32'(cfg.pf_dist), 0);
    write_reg(AddrPf, 32'h0000_00ff, 4'hf, 1'b0);
    expect_reg(AddrPf, 32'h0000_007f);
    check("pf_dist largest", 32'(cfg.pf_dist), 32'h7f);
    write_reg(AddrPf, 32'h0000_003c, 4'hf, 1'b0);
    expect_cfg("prefetch fields", 32'h15, 32'h0005_0c77, 32'h2, 32'h5a, 32'h3c);
    $display("tb_ctrl: prefetch enable and distance");

    // Errors change nothing
    write_reg(AddrUnmapped, '1, 4'hf, 1'b1);
    write_reg(12'h015, '1, 4'hf, 1'b1);
    write_reg(12'h0fc, '1, 4'hf, 1'b1);
    write_reg(AddrCounter0 + 12'(4 * NumEvents), '1, 4'hf, 1'b1);
    write_reg(12'h200, '1, 4'hf, 1'b1);
    write_reg(12'hffc, '1, 4'hf, 1'b1);
    write_reg(12'h001, '1, 4'hf, 1'b1);
    write_reg(12'h102, '1, 4'hf, 1'b1);
    write_reg(AddrStatus, '1, 4'hf, 1'b1);
    write_reg(AddrCounter0, '1, 4'hf, 1'b1);
    write_reg(AddrCounter0 + 12'(4 * (NumEvents - 1)), '1, 4'hf, 1'b1);
    read_reg(AddrUnmapped, rdata, 1'b1);
    read_reg(12'h174, rdata, 1'b1);
    read_reg(AddrCounter0 + 12'(4 * NumEvents), rdata, 1'b1);
    read_reg(12'h803, rdata, 1'b1);
    read_reg(AddrCounter0 + 12'(4 * (NumEvents - 1)), rdata, 1'b0);
    expect_reg(AddrCtrl, 32'h0000_0015);
    expect_reg(AddrLatency, 32'h0005_0c77);
    expect_reg(AddrHint, 32'h0000_0002);
    expect_reg(AddrTrain, 32'h0000_005a);
    expect_reg(AddrPf, 32'h0000_003c);
    check("no flush from errors", 32'(pred_hold), 0);
    expect_counters();
    $display("tb_ctrl: pslverr on unmapped addresses and read-only writes");

    // Event counters and the event OR
    previous = '0;
    for (int unsigned n = 0; n < EventCycles; n++) event_cycle(15, 1'b0, previous);
    // Counter 0 is the first field of events_t
    unit_events = '0;
    counts = '0;
    unit_events[2].block_enq = 1'b1;
    unit_events[1].ftq_full_train = 1'b1;
    unit_events[PfSource].pf_waiting = 1'b1;
    expected_count[0]++;
    expected_count[FullTrainCounter]++;
    expected_count[NumEvents-1]++;
    @(negedge clk);
    unit_events = '0;
    // Counters take the event one cycle after it arrives
    @(negedge clk);
    expect_counters();
    $display("tb_ctrl: %0d cycles of events counted", EventCycles);

    // Drive the prefetch events from their own source and read them at their fixed addresses
    previous = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      pf_before[k] = expected_count[PfTakenCounter+k];
      pf_added[k]  = 0;
    end
    for (int unsigned n = 0; n < PfCycles; n++) begin
      pf_bits = '0;
      pf_bits.pf_taken = $urandom_range(1);
      pf_bits.pf_filtered = $urandom_range(2) == 0;
      pf_bits.pf_withdrawn = $urandom_range(3) == 0;
      pf_bits.pf_waiting = $urandom_range(1);
      unit_events = '0;
      unit_events[PfSource] = pf_bits;
      #1;
      check("prefetch events of the previous cycle", 32'(events), 32'(previous));
      previous = pf_bits;
      pf_added[0] += pf_bits.pf_taken;
      pf_added[1] += pf_bits.pf_filtered;
      pf_added[2] += pf_bits.pf_withdrawn;
      pf_added[3] += pf_bits.pf_waiting;
      @(negedge clk);
    end
    unit_events = '0;
    #1;
    check("last prefetch events", 32'(events), 32'(previous));
    @(negedge clk);
    expect_reg(12'h164, 32'(pf_before[0] + pf_added[0]));
    expect_reg(12'h168, 32'(pf_before[1] + pf_added[1]));
    expect_reg(12'h16C, 32'(pf_before[2] + pf_added[2]));
    expect_reg(12'h170, 32'(pf_before[3] + pf_added[3]));
    for (int unsigned k = 0; k < 4; k++) expected_count[PfTakenCounter+k] += pf_added[k];
    expect_counters();
    if (pf_added[2] == 0 || pf_added[2] == PfCycles) fail("the prefetch events were not mixed");
    $display("tb_ctrl: prefetch events %0d taken, %0d filtered, %0d withdrawn, %0d waiting",
             pf_added[0], pf_added[1], pf_added[2], pf_added[3]);

    // Hold the counted events far above one per cycle, where pulses owed one per cycle would
    // have fallen behind without bound, and check every counter
    previous = '0;
    for (int unsigned n = 0; n < OverloadCycles; n++) event_cycle(50, 1'b1, previous);
    unit_events = '0;
    counts = '0;
    @(negedge clk);
    expect_counters();
    $display(
        "tb_ctrl: overload of %0d cycles: %0d training drops, %0d drops, %0d rises, %0d falls counted exactly",
        OverloadCycles, expected_count[TrainDropCounter], expected_count[UpdateDropCounter],
        expected_count[ConfUpCounter], expected_count[ConfDownCounter]);
    if (expected_count[UpdateDropCounter] < 2 * OverloadCycles) fail("the overload was too light");
    if (expected_count[TrainDropCounter] < 2 * OverloadCycles)
      fail("the training drop overload was too light");

    // Flush sequences
    flush_sequence(1'b0, 5, 3);
    flush_sequence(1'b1, 2, 0);
    flush_sequence(1'b0, 0, 4);
    expect_counters();
    $display("tb_ctrl: flush sequences");

    // Reset in mid-traffic, during a write access and a flush drain
    write_reg(AddrHint, 32'h1, 4'hf, 1'b0);
    commit_pending = 1'b1;
    flush_req = 1'b1;
    @(negedge clk);
    flush_req = 1'b0;
    unit_events[1] = '1;
    counts = '1;
    apb_req.psel = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = AddrTrain;
    apb_req.pwdata = 32'h77;
    apb_req.pstrb = 4'hf;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #2 rst_n = 1'b0;
    @(negedge clk);
    check("hold cleared by reset", 32'(pred_hold), 0);
    apb_req = '0;
    unit_events = '0;
    counts = '0;
    commit_pending = 1'b0;
    rst_n = 1'b1;
    for (int unsigned i = 0; i < NumEvents; i++) expected_count[i] = 0;
    expect_reset_values("reset in mid-traffic");
    check("no flush after reset", 32'(pred_hold), 0);
    $display("tb_ctrl: reset in mid-traffic");

    $display("tb_ctrl: %0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
