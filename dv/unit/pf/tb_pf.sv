// Prefetch unit testbench

module tb_pf;
  import mbp_pkg::*;

  localparam int unsigned PtrRing = 2 * FtqDepth;
  localparam int unsigned ReportEvery = 5000;

  typedef struct packed {
    line_t line;
    asid_t asid;
    priv_t priv;
  } tagged_line_t;

  typedef struct {
    pc_t         start_pc;
    logic        straddle;
    asid_t       asid;
    priv_t       priv;
    int unsigned serial;
  } block_t;

  typedef struct {
    line_t line;
    logic  second;
    asid_t asid;
    priv_t priv;
  } copy_t;

  typedef enum int {
    WalkNone,
    WalkConfirm,
    WalkOverride,
    WalkDrop
  } walk_e;

  // Ports
  logic        clk;
  logic        rst_n;
  cfg_t        cfg;
  logic        flush;
  ftq_pf_enq_t enq;
  ftq_ptr_t    enq_ptr;
  ftq_ptr_t    fetch_ptr;
  logic        fetch_valid;
  logic        fetch_ready;
  ftq_squash_t squash;
  logic        pf_valid;
  logic        pf_ready;
  prefetch_t   pf;
  events_t     events;

  int unsigned cyc;
  int unsigned num_cycles;
  int unsigned watchdog_cycles;
  int unsigned checks;

  mbp_pf dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .flush_i      (flush),
      .enq_i        (enq),
      .enq_ptr_i    (enq_ptr),
      .fetch_ptr_i  (fetch_ptr),
      .fetch_valid_i(fetch_valid),
      .fetch_ready_i(fetch_ready),
      .squash_i     (squash),
      .pf_valid_o   (pf_valid),
      .pf_ready_i   (pf_ready),
      .pf_o         (pf),
      .events_o     (events)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    if (cyc > watchdog_cycles) begin
      $display("FAIL: watchdog expired after %0d cycles", cyc);
      $fatal(1);
    end
  end

  function automatic int unsigned wrap(input int value);
    return int'((value % int'(PtrRing) + int'(PtrRing)) % int'(PtrRing));
  endfunction

  function automatic int unsigned ahead(input int unsigned x, input int unsigned first);
    return wrap(int'(x) - int'(first));
  endfunction

  function automatic line_t line_of(input pc_t pc);
    return pc[PcWidth-1-:LineWidth];
  endfunction

  // ---------------------------------------------------------------------------
  // FTQ side, driven as the FTQ would
  // ---------------------------------------------------------------------------

  int unsigned f_enq;
  int unsigned f_fetch;
  int unsigned f_tail;
  bit          f_wait_valid;
  int unsigned f_wait_ptr;
  int unsigned f_refuse;
  int unsigned f_serial;
  block_t      f_block          [FtqDepth];
  ftq_pf_enq_t f_copy_q;

  // Context of new blocks and the registers
  asid_t       ctx_asid;
  priv_t       ctx_priv;
  bit          cfg_pf_en;
  int unsigned cfg_pf_dist;

  // Plan for the coming cycle, filled by a directed case or at random
  bit          plan_enq;
  pc_t         plan_pc;
  bit          plan_straddle;
  bit          plan_wait;
  bit          plan_stall;
  bit          plan_fetch_ready;
  bit          plan_squash;
  int unsigned plan_squash_back;
  walk_e       plan_walk;
  bit          plan_flush;
  bit          plan_pf_ready;
  int unsigned plan_retire;

  // Decisions of the current cycle
  bit          d_accept;
  bit          d_squash;
  int unsigned d_squash_first;
  walk_e       d_walk;

  task automatic plan_idle();
    plan_enq         = 1'b0;
    plan_pc          = '0;
    plan_straddle    = 1'b0;
    plan_wait        = 1'b0;
    plan_stall       = 1'b1;
    plan_fetch_ready = 1'b0;
    plan_squash      = 1'b0;
    plan_squash_back = 0;
    plan_walk        = WalkNone;
    plan_flush       = 1'b0;
    plan_pf_ready    = 1'b0;
    plan_retire      = 0;
  endtask

  task automatic ftq_reset();
    f_enq        = 0;
    f_fetch      = 0;
    f_tail       = 0;
    f_wait_valid = 1'b0;
    f_wait_ptr   = 0;
    f_refuse     = 0;
    f_copy_q     = '0;
  endtask

  // Turn the plan into legal port values for this cycle
  task automatic drive();
    bit full;
    bit removes;
    d_squash = plan_squash && f_fetch != f_tail;
    d_squash_first = f_fetch;
    if (d_squash)
      d_squash_first = wrap(int'(f_fetch) - int'(plan_squash_back % ahead(f_fetch, f_tail)));
    d_walk       = (f_wait_valid && !d_squash) ? plan_walk : WalkNone;
    removes      = d_walk == WalkOverride || d_walk == WalkDrop;
    full         = ahead(f_enq, f_tail) == FtqDepth;
    d_accept     = plan_enq && !d_squash && !removes && !full && f_refuse == 0;

    cfg          = '0;
    cfg.pf_en    = cfg_pf_en;
    cfg.pf_dist  = cfg_pf_dist[PfDistWidth-1:0];
    flush        = plan_flush;
    enq          = f_copy_q;
    enq_ptr      = ftq_ptr_t'(f_enq);
    fetch_ptr    = ftq_ptr_t'(f_fetch);
    fetch_valid  = f_fetch != f_enq && !(f_wait_valid && f_fetch == f_wait_ptr) && !plan_stall;
    fetch_ready  = plan_fetch_ready;
    squash       = '0;
    squash.valid = d_squash;
    squash.first = ftq_ptr_t'(d_squash_first);
    squash.last  = ftq_ptr_t'(f_enq);
    pf_ready     = plan_pf_ready;
  endtask

  // Move the FTQ pointers at the clock edge
  task automatic ftq_advance();
    bit fire;
    fire = fetch_valid && fetch_ready;
    f_copy_q = '0;
    if (d_accept) begin
      f_serial++;
      f_block[f_enq%FtqDepth].start_pc = plan_pc;
      f_block[f_enq%FtqDepth].straddle = plan_straddle;
      f_block[f_enq%FtqDepth].asid = ctx_asid;
      f_block[f_enq%FtqDepth].priv = ctx_priv;
      f_block[f_enq%FtqDepth].serial = f_serial;
      f_copy_q.valid = 1'b1;
      f_copy_q.ptr = ftq_ptr_t'(f_enq);
      f_copy_q.start_pc = plan_pc;
      f_copy_q.straddle = plan_straddle;
      f_copy_q.asid = ctx_asid;
      f_copy_q.priv = ctx_priv;
    end
    if (d_squash) begin
      f_enq        = d_squash_first;
      f_fetch      = d_squash_first;
      f_wait_valid = 1'b0;
      f_refuse     = $urandom_range(0, 2);
    end else begin
      if (d_walk == WalkOverride) f_enq = wrap(int'(f_wait_ptr) + 1);
      else if (d_walk == WalkDrop) f_enq = f_wait_ptr;
      else if (d_accept) f_enq = wrap(int'(f_enq) + 1);
      if (d_walk != WalkNone) f_wait_valid = 1'b0;
      if (d_accept && plan_wait && d_walk == WalkNone && !f_wait_valid) begin
        f_wait_valid = 1'b1;
        f_wait_ptr   = int'(f_copy_q.ptr);
      end
      if (fire) f_fetch = wrap(int'(f_fetch) + 1);
      if (f_refuse > 0) f_refuse--;
    end
    if (plan_retire > ahead(f_fetch, f_tail)) f_tail = f_fetch;
    else f_tail = wrap(int'(f_tail) + int'(plan_retire));
  endtask

  // ---------------------------------------------------------------------------
  // Model of the prefetch rules
  // ---------------------------------------------------------------------------

  copy_t        m_copy             [       FtqDepth];
  int unsigned  m_scan;
  bit           m_load_valid;
  int unsigned  m_load_ptr;
  bit           m_load_upper;
  copy_t        m_load_word;
  bit           m_out_valid;
  tagged_line_t m_out_line;
  int unsigned  m_out_ptr;
  bit           m_filter_valid     [PfFilterEntries];
  tagged_line_t m_filter_line      [PfFilterEntries];
  int unsigned  m_filter_next;
  events_t      m_events;
  int unsigned  m_prev_bound;

  // Scenario counts
  int unsigned  n_offered;
  int unsigned  n_taken;
  int unsigned  n_filter_entry;
  int unsigned  n_filter_request;
  int unsigned  n_second;
  int unsigned  n_dist_stop;
  int unsigned  n_wrap;
  int unsigned  n_full;
  int unsigned  n_empty;
  int unsigned  n_withdraw_fetch;
  int unsigned  n_withdraw_squash;
  int unsigned  n_withdraw_walk;
  int unsigned  n_withdraw_flush;
  int unsigned  n_withdraw_disable;
  int unsigned  n_dropped_reads;

  // Lines already offered, by block serial and line
  int unsigned  offered            [longint];

  task automatic model_reset();
    m_scan        = 0;
    m_load_valid  = 1'b0;
    m_load_ptr    = 0;
    m_load_upper  = 1'b0;
    m_out_valid   = 1'b0;
    m_out_ptr     = 0;
    m_filter_next = 0;
    m_events      = '0;
    m_prev_bound  = 0;
    for (int i = 0; i < PfFilterEntries; i++) m_filter_valid[i] = 1'b0;
  endtask

  // Apply the inputs of one cycle to the model
  task automatic model_cycle();
    int unsigned  first;
    int unsigned  bound;
    bit           enabled;
    bit           taken;
    bit           out_live;
    bit           withdrawn;
    bit           out_free;
    bit           load_empty;
    bit           load_out;
    tagged_line_t line;
    bit           hit_entry;
    bit           hit_request;
    bit           written;
    int unsigned  limit;
    bit           read;
    int unsigned  step;
    bit           next_out_valid;
    tagged_line_t next_out_line;
    int unsigned  next_out_ptr;

    first = squash.valid ? int'(squash.first) :
        wrap(int'(fetch_ptr) + int'(fetch_valid && fetch_ready));
    bound = squash.valid ? int'(squash.first) : int'(enq_ptr);
    enabled = cfg.pf_en && !flush;

    // Output register
    taken = m_out_valid && pf_ready;
    out_live = m_out_valid && enabled && ahead(m_out_ptr, first) < ahead(bound, first);
    withdrawn = m_out_valid && !pf_ready && !out_live;
    out_free = !m_out_valid || taken;
    next_out_valid = out_live && !pf_ready;
    next_out_line = m_out_line;
    next_out_ptr = m_out_ptr;

    if (withdrawn) begin
      if (flush) n_withdraw_flush++;
      else if (!cfg.pf_en) n_withdraw_disable++;
      else if (squash.valid) n_withdraw_squash++;
      else if (m_out_ptr == int'(fetch_ptr) && fetch_valid && fetch_ready) n_withdraw_fetch++;
      else n_withdraw_walk++;
    end

    // Load stage
    m_events   = '0;
    load_empty = !m_load_valid;
    load_out   = 1'b0;
    if (m_load_valid) begin
      if (!(enabled && ahead(m_load_ptr, first) < ahead(bound, first))) begin
        load_empty = 1'b1;
        n_dropped_reads++;
      end else if (out_free) begin
        line.line   = m_load_word.line + line_t'(m_load_upper);
        line.asid   = m_load_word.asid;
        line.priv   = m_load_word.priv;
        hit_request = m_out_valid && m_out_line == line;
        hit_entry   = 1'b0;
        for (int i = 0; i < PfFilterEntries; i++) begin
          if (m_filter_valid[i] && m_filter_line[i] == line) hit_entry = 1'b1;
        end
        if (hit_entry) n_filter_entry++;
        if (hit_request) n_filter_request++;
        if (hit_entry || hit_request) begin
          m_events.pf_filtered = 1'b1;
        end else begin
          load_out       = 1'b1;
          next_out_valid = 1'b1;
          next_out_line  = line;
          next_out_ptr   = m_load_ptr;
          if (m_load_upper) n_second++;
        end
        if (m_load_word.second && !m_load_upper) m_load_upper = 1'b1;
        else load_empty = 1'b1;
      end
    end
    if (load_empty) m_load_valid = 1'b0;

    // Scan
    limit = (cfg.pf_dist == 0) ? 1 : int'(cfg.pf_dist);
    written = enq.valid && enq.ptr[FtqIdxWidth-1:0] == ftq_idx_t'(m_scan % FtqDepth);
    read = 1'b0;
    if (enabled && ahead(m_scan, first) < ahead(bound, first) && !written && load_empty) begin
      if (ahead(m_scan, first) < limit) read = 1'b1;
      else n_dist_stop++;
    end
    if (read) begin
      if (m_scan % FtqDepth == FtqDepth - 1) n_wrap++;
      m_load_valid = 1'b1;
      m_load_ptr   = m_scan;
      m_load_upper = 1'b0;
      m_load_word  = m_copy[m_scan%FtqDepth];
    end
    step = wrap(int'(m_scan) + int'(read));
    if (!cfg.pf_en) m_scan = first;
    else if (ahead(step, first) > FtqDepth) m_scan = first;
    else if (ahead(step, first) > ahead(bound, first)) m_scan = bound;
    else m_scan = step;

    // Copy write
    if (enq.valid) begin
      m_copy[enq.ptr[FtqIdxWidth-1:0]].line   = line_of(enq.start_pc);
      m_copy[enq.ptr[FtqIdxWidth-1:0]].second = enq.straddle && enq.start_pc[OffsetWidth];
      m_copy[enq.ptr[FtqIdxWidth-1:0]].asid   = enq.asid;
      m_copy[enq.ptr[FtqIdxWidth-1:0]].priv   = enq.priv;
    end

    // Filter
    if (flush || !cfg.pf_en) begin
      for (int i = 0; i < PfFilterEntries; i++) m_filter_valid[i] = 1'b0;
      m_filter_next = 0;
    end else if (taken) begin
      m_filter_valid[m_filter_next] = 1'b1;
      m_filter_line[m_filter_next]  = m_out_line;
      m_filter_next                 = (m_filter_next + 1) % PfFilterEntries;
    end

    m_events.pf_taken     = taken;
    m_events.pf_withdrawn = withdrawn;
    m_events.pf_waiting   = m_out_valid && !pf_ready;
    if (taken) n_taken++;
    if (load_out) n_offered++;

    m_out_valid  = next_out_valid;
    m_out_line   = next_out_line;
    m_out_ptr    = next_out_ptr;
    m_prev_bound = bound;
  endtask

  // ---------------------------------------------------------------------------
  // Checks after each clock edge
  // ---------------------------------------------------------------------------

  task automatic fail(input string what);
    $display("FAIL: cycle %0d: %s", cyc, what);
    $fatal(1);
  endtask

  bit        last_valid;
  prefetch_t last_pf;

  task automatic check_outputs();
    block_t blk;
    line_t  expect_line;
    bit     upper;
    longint key;
    checks++;
    if (pf_valid !== m_out_valid) begin
      fail($sformatf("pf_valid_o %b, model %b", pf_valid, m_out_valid));
    end
    if (events !== m_events) begin
      fail($sformatf("events_o %h, model %h", events, m_events));
    end
    if (!pf_valid) begin
      last_valid = 1'b0;
      return;
    end
    if (pf.line !== m_out_line.line || pf.asid !== m_out_line.asid || pf.priv !== m_out_line.priv
        || pf.ftq_idx !== ftq_idx_t'(m_out_ptr % FtqDepth)) begin
      fail($sformatf(
           "request line %h asid %h priv %0d entry %0d, model %h %h %0d %0d",
           pf.line,
           pf.asid,
           pf.priv,
           pf.ftq_idx,
           m_out_line.line,
           m_out_line.asid,
           m_out_line.priv,
           m_out_ptr % FtqDepth
           ));
    end

    // The entry lies in the window and holds the block whose line is asked for
    if (ahead(m_out_ptr, f_fetch) >= ahead(m_prev_bound, f_fetch)) begin
      fail($sformatf(
           "request for entry %0d outside fetch %0d to %0d", m_out_ptr, f_fetch, m_prev_bound));
    end
    blk = f_block[pf.ftq_idx];
    expect_line = line_of(blk.start_pc);
    upper = pf.line != expect_line;
    if (upper && !(blk.straddle && blk.start_pc[OffsetWidth] && pf.line == expect_line + 1)) begin
      fail($sformatf(
           "request line %h does not belong to the block at entry %0d (line %h)",
           pf.line,
           pf.ftq_idx,
           expect_line
           ));
    end
    if (pf.asid !== blk.asid || pf.priv !== blk.priv) begin
      fail($sformatf("request context %h/%0d, block %h/%0d", pf.asid, pf.priv, blk.asid, blk.priv));
    end

    // Each line of a block is offered once
    if (!last_valid || pf !== last_pf) begin
      key = longint'(blk.serial) * 2 + longint'(upper);
      if (offered.exists(key)) begin
        fail($sformatf(
             "line %h of block %0d offered twice, first in cycle %0d",
             pf.line,
             blk.serial,
             offered[key]
             ));
      end
      offered[key] = cyc;
    end
    last_valid = 1'b1;
    last_pf    = pf;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  task automatic cycle();
    drive();
    if (ahead(f_enq, f_tail) == FtqDepth) n_full++;
    if (f_enq == f_fetch) n_empty++;
    @(posedge clk);
    #1;
    if (rst_n) model_cycle();

    // A scan that PF_EN restarts begins at the fetch pointer and may offer a line again
    if (!cfg.pf_en) offered.delete();
    ftq_advance();
    cyc++;
    check_outputs();
  endtask

  task automatic cycles(input int unsigned n);
    repeat (n) begin
      cycle();
      plan_idle();
    end
  endtask

  task automatic reset_unit();
    plan_idle();
    ftq_reset();
    drive();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    last_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // Start PCs: line number, bit 5 and offset
  function automatic pc_t pc_at(input line_t line, input bit upper, input int unsigned offset = 0);
    return {line, upper, offset_t'(offset)};
  endfunction

  localparam line_t LineBase = 42'h2aa_5555_0000;

  task automatic enqueue(input pc_t pc, input bit straddle = 1'b0, input bit wait_walk = 1'b0);
    plan_enq      = 1'b1;
    plan_pc       = pc;
    plan_straddle = straddle;
    plan_wait     = wait_walk;
  endtask

  task automatic expect_request(input string what, input line_t line, input int unsigned ptr);
    if (!pf_valid || pf.line !== line || pf.ftq_idx !== ftq_idx_t'(ptr % FtqDepth)) begin
      fail($sformatf(
           "%s: request valid %b line %h entry %0d, expected line %h entry %0d",
           what,
           pf_valid,
           pf.line,
           pf.ftq_idx,
           line,
           ptr % FtqDepth
           ));
    end
  endtask

  task automatic expect_idle(input string what);
    if (pf_valid) fail($sformatf("%s: unexpected request for line %h", what, pf.line));
  endtask

  // Fetch and retire every block, so that the next case starts empty
  task automatic drain();
    plan_idle();
    if (f_wait_valid) begin
      plan_walk = WalkConfirm;
      cycle();
    end
    while (f_fetch != f_enq) begin
      plan_idle();
      plan_stall       = 1'b0;
      plan_fetch_ready = 1'b1;
      plan_pf_ready    = 1'b1;
      cycle();
    end
    plan_idle();
    plan_retire = FtqDepth;
    cycle();
    cycles(4);
  endtask

  task automatic directed();
    int unsigned start;
    int unsigned count;

    // Latency: the copy arrives one cycle after the FTQ write, and the request
    // three cycles after that
    cfg_pf_en = 1'b1;
    cfg_pf_dist = 32;
    start = f_enq;
    enqueue(pc_at(LineBase, 1'b0, 3));
    cycle();
    plan_idle();
    cycle();
    if (!enq.valid) fail("latency: no copy write in the cycle after the FTQ write");
    cycles(1);
    expect_idle("latency, two cycles after the copy");
    cycles(1);
    expect_request("latency, three cycles after the copy", LineBase, start);
    plan_pf_ready = 1'b1;
    cycle();
    cycles(1);
    expect_idle("latency, after the transfer");
    drain();
    $display("tb_pf: request three cycles after the copy write");

    // Straddle: only a block in the upper half of its line needs the next one
    start = f_enq;
    enqueue(pc_at(LineBase + 8, 1'b1, 15), 1'b1);
    cycle();
    enqueue(pc_at(LineBase + 16, 1'b0, 15), 1'b1);
    cycle();
    plan_idle();
    cycles(3);
    expect_request("straddle, first line", LineBase + 8, start);
    plan_pf_ready = 1'b1;
    cycle();
    expect_request("straddle, second line", LineBase + 9, start);
    plan_pf_ready = 1'b1;
    cycle();
    expect_request("straddle in the lower half", LineBase + 16, start + 1);
    plan_pf_ready = 1'b1;
    cycle();
    expect_idle("straddle in the lower half has no second line");
    drain();
    $display("tb_pf: straddling block asks for two lines with one entry");

    // Filter: a line taken before is dropped, another context is not
    count = n_filter_entry;
    start = f_enq;
    enqueue(pc_at(LineBase + 32, 1'b0, 0));
    cycle();
    plan_idle();
    cycles(3);
    expect_request("filter, first block", LineBase + 32, start);
    plan_pf_ready = 1'b1;
    cycle();
    enqueue(pc_at(LineBase + 32, 1'b1, 2));
    cycle();
    ctx_asid = ctx_asid + 1;
    enqueue(pc_at(LineBase + 32, 1'b1, 4));
    cycle();
    plan_idle();
    cycles(3);
    if (n_filter_entry != count + 1) fail("filter: the repeated line was not dropped");
    expect_request("filter, new context", LineBase + 32, start + 2);
    plan_pf_ready = 1'b1;
    cycle();
    drain();
    $display("tb_pf: filter drops a taken line and keeps one of a new context");

    // Withdrawal by fetch transfer, squash, walk removal, flush and PF_EN
    for (int unsigned reason = 0; reason < 5; reason++) begin
      // A squash needs a block that was sent
      if (reason == 1) begin
        enqueue(pc_at(LineBase + 60, 1'b0, 0));
        cycle();
        plan_idle();
        plan_stall = 1'b0;
        plan_fetch_ready = 1'b1;
        cycle();
        plan_idle();
      end
      start = f_enq;
      enqueue(pc_at(LineBase + 64 + reason, 1'b0, 0), 1'b0, reason == 2);
      cycle();
      enqueue(pc_at(LineBase + 72 + reason, 1'b0, 0));
      cycle();
      plan_idle();
      cycles(3);
      expect_request("withdrawal, waiting request", LineBase + 64 + reason, start);
      case (reason)
        0: begin
          plan_stall = 1'b0;
          plan_fetch_ready = 1'b1;
        end
        1: plan_squash = 1'b1;
        2: plan_walk = WalkDrop;
        3: plan_flush = 1'b1;
        default: cfg_pf_en = 1'b0;
      endcase
      cycle();
      plan_idle();
      if (reason == 2) begin
        expect_request("walk removal, one cycle after the decision", LineBase + 64 + reason, start);
        cycle();
      end
      if (pf_valid && pf.ftq_idx == ftq_idx_t'(start % FtqDepth)) begin
        fail($sformatf("withdrawal %0d: request still valid", reason));
      end
      if (!events.pf_withdrawn) fail($sformatf("withdrawal %0d: pf_withdrawn not counted", reason));
      cfg_pf_en = 1'b1;
      drain();
    end
    $display("tb_pf: withdrawn for each of the five reasons");

    // Empty FTQ with fetch ready: the block leaves before its copy is read
    count = n_offered;
    enqueue(pc_at(LineBase + 96, 1'b0, 0));
    plan_stall = 1'b0;
    plan_fetch_ready = 1'b1;
    cycle();
    repeat (6) begin
      plan_idle();
      plan_stall = 1'b0;
      plan_fetch_ready = 1'b1;
      cycle();
    end
    if (n_offered != count) fail("empty FTQ: a request was made for a fetched block");
    drain();
    $display("tb_pf: a block fetched at once gets no request");

    // PF.DIST of 0 reads only the entry at the fetch pointer
    cfg_pf_dist = 0;
    count = n_offered;
    for (int unsigned i = 0; i < 4; i++) begin
      enqueue(pc_at(LineBase + 128 + i, 1'b0, 0));
      cycle();
    end
    plan_idle();
    repeat (10) begin
      plan_pf_ready = 1'b1;
      cycle();
    end
    if (n_offered != count + 1) fail("PF.DIST 0: more than the fetch entry was offered");
    cfg_pf_dist = 32;
    drain();
    $display("tb_pf: PF.DIST of 0 acts as 1");

    // Full queue: the scan stops PF.DIST entries ahead
    cfg_pf_dist = 5;
    count = n_offered;
    while (ahead(
        f_enq, f_tail
    ) < FtqDepth) begin
      enqueue(pc_at(LineBase + 256 + f_enq, 1'b0, 0));
      plan_pf_ready = 1'b1;
      cycle();
    end
    plan_idle();
    repeat (20) begin
      plan_pf_ready = 1'b1;
      cycle();
    end
    if (n_offered != count + 5) fail($sformatf("full queue: %0d offered", n_offered - count));
    cfg_pf_dist = 32;
    drain();
    $display("tb_pf: full queue scanned up to PF.DIST entries");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  int unsigned k_enq;
  int unsigned k_fetch;
  int unsigned k_stall;
  int unsigned k_pf_ready;
  int unsigned k_squash;
  int unsigned k_walk;
  int unsigned k_flush;
  int unsigned k_retire;
  int unsigned k_straddle;
  int unsigned k_lines;
  line_t       k_line_base;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic new_phase();
    k_enq       = $urandom_range(20, 100);
    k_fetch     = $urandom_range(0, 100);
    k_stall     = $urandom_range(0, 60);
    k_pf_ready  = chance(20) ? 100 : $urandom_range(0, 100);
    k_squash    = chance(50) ? 0 : $urandom_range(1, 4);
    k_walk      = $urandom_range(0, 30);
    k_flush     = chance(70) ? 0 : 1;
    k_retire    = $urandom_range(0, 100);
    k_straddle  = $urandom_range(0, 60);
    k_lines     = chance(30) ? 4 : $urandom_range(8, 200);
    k_line_base = chance(10) ? '1 - line_t'(2) : {$urandom, $urandom} & {LineWidth{1'b1}};
    if (chance(30)) cfg_pf_dist = chance(30) ? $urandom_range(0, 2) : $urandom_range(0, 127);
    if (chance(10)) ctx_asid = asid_t'($urandom_range(0, 3));
    if (chance(10)) ctx_priv = priv_t'($urandom_range(0, 3));
  endtask

  task automatic random_plan();
    plan_idle();
    plan_enq = chance(k_enq);
    plan_pc = pc_at(
        k_line_base + line_t'($urandom_range(
            0, k_lines - 1
        )),
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 15)
    );
    plan_straddle = chance(k_straddle);
    plan_wait = chance(k_walk);
    plan_stall = chance(k_stall);
    plan_fetch_ready = chance(k_fetch);
    plan_squash = chance(k_squash);
    plan_squash_back = $urandom_range(0, 40);
    plan_walk = chance(30) ? walk_e'($urandom_range(1, 3)) : WalkNone;
    plan_flush = k_flush != 0 && chance(1);
    plan_pf_ready = chance(k_pf_ready);
    plan_retire = chance(k_retire) ? $urandom_range(1, 3) : 0;
    if (cfg_pf_en && $urandom_range(0, 999) < 3) cfg_pf_en = 1'b0;
    else if (!cfg_pf_en && chance(5)) cfg_pf_en = 1'b1;
    if (chance(1)) cfg_pf_dist = $urandom_range(0, 127);
  endtask

  task automatic random_run(input int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (i % 400 == 0) new_phase();
      if (i == n / 2) begin
        reset_unit();
        $display("tb_pf: reset in mid-traffic at cycle %0d", cyc);
      end
      random_plan();
      cycle();
      if ((i + 1) % ReportEvery == 0) begin
        $display("tb_pf: %0d random cycles, %0d offered, %0d taken, %0d filtered", i + 1,
                 n_offered, n_taken, n_filter_entry + n_filter_request);
      end
    end
  endtask

  task automatic require(input string what, input int unsigned count);
    $display("tb_pf:   %s: %0d", what, count);
    if (count == 0) fail($sformatf("the run never reached: %s", what));
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 20000;
    watchdog_cycles = num_cycles + 5000;
    cyc = 0;
    checks = 0;
    f_serial = 0;
    ctx_asid = asid_t'(1);
    ctx_priv = priv_t'(3);
    cfg_pf_en = 1'b1;
    cfg_pf_dist = 32;

    // Reset from the start state
    reset_unit();
    $display("tb_pf: reset done");

    directed();

    random_run(num_cycles);
    cfg_pf_en = 1'b1;
    drain();

    $display("tb_pf: scenarios reached");
    require("requests loaded", n_offered);
    require("requests taken", n_taken);
    require("filter hit on an entry", n_filter_entry);
    require("filter hit on the request", n_filter_request);
    require("second line offered", n_second);
    require("scan stopped by PF.DIST", n_dist_stop);
    require("scan read of entry 127", n_wrap);
    require("cycles with the FTQ full", n_full);
    require("cycles with the FTQ empty", n_empty);
    require("withdrawn by fetch transfer", n_withdraw_fetch);
    require("withdrawn by squash", n_withdraw_squash);
    require("withdrawn by walk removal", n_withdraw_walk);
    require("withdrawn by flush", n_withdraw_flush);
    require("withdrawn by PF_EN clear", n_withdraw_disable);
    require("reads dropped in the load stage", n_dropped_reads);
    $display("tb_pf: %0d cycles, %0d checks", cyc, checks);
    $display("PASS");
    $finish;
  end

endmodule
