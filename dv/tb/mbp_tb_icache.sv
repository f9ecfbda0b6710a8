// I-cache model

module mbp_tb_icache
  import mbp_pkg::*;
  import mbp_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          fetch_valid_i,
    input  fetch_target_t fetch_i,
    output logic          fetch_ready_o,

    input  logic      pf_valid_i,
    input  prefetch_t pf_i,
    input  logic      pf_hold_i,
    output logic      pf_ready_o
);

  localparam int Sets = 64;
  localparam int Ways = 8;

  // Settings
  logic        verbose = 1'b0;
  int unsigned stall_percent = 0;
  int unsigned latency = 2;
  int unsigned depth = 6;
  logic        tags_on = 1'b0;
  int unsigned miss_latency = 20;
  int unsigned miss_registers = 4;
  int unsigned pf_ready_percent = 100;

  // Blocks in flight and blocks ready for the decoder
  tb_block_t   pending                [   $];
  longint      pending_ready          [   $];
  tb_block_t   ready                  [   $];
  longint      next_seq = 1;

  // What the next fetch target must be
  logic        expect_valid;
  logic        expect_idx_valid;
  ftq_idx_t    expect_idx;
  logic        expect_pc_valid;
  pc_t         expect_pc;
  asid_t       expect_asid;
  priv_t       expect_priv;

  // A missed-return correction leaves the restart PC to the return stack
  logic        want_restart_pc;
  logic        restart_pc_valid;
  addr_t       restart_pc;

  // Counters
  longint      accepted = 0;
  longint      dropped = 0;
  longint      straddles = 0;

  // Tags of 64 sets of 8 ways. A tag holds the line address alone, because every context
  // runs from the same program image.
  line_t       tag                    [Sets] [Ways];
  logic        tag_valid              [Sets] [Ways];
  logic        tag_prefetched         [Sets] [Ways];
  longint      tag_used               [Sets] [Ways];

  // Miss registers, shared by fetch and prefetch
  typedef struct {
    line_t  line;
    longint fill_at;
    logic   prefetch;
  } miss_t;

  miss_t misses[$];

  tb_icache_stats_t stats = '0;

  // Pulses for the cover points, one cycle long after the edge that counts them
  logic pf_fill_pulse = 1'b0;
  logic pf_used_pulse = 1'b0;

  logic ready_q = 1'b0;
  logic lines_ready = 1'b1;
  logic pf_ready_q = 1'b0;
  assign fetch_ready_o = ready_q && lines_ready;
  assign pf_ready_o = pf_ready_q;

  initial begin
    tags_on = $test$plusargs("ic_tags");
    void'($value$plusargs("ic_miss_latency=%d", miss_latency));
    void'($value$plusargs("ic_mshrs=%d", miss_registers));
    void'($value$plusargs("pf_ready_percent=%d", pf_ready_percent));
    if (miss_registers == 0) miss_registers = 1;
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        tag[s][w] = '0;
        tag_valid[s][w] = 1'b0;
        tag_prefetched[s][w] = 1'b0;
        tag_used[s][w] = 0;
      end
    end
    if (tags_on)
      $display(
          "icache model: 32 KiB, 8 ways, 64-byte lines, miss latency %0d cycles, %0d miss registers",
          miss_latency,
          miss_registers
      );
    if (pf_ready_percent < 100)
      $display("icache model: prefetch ready in %0d%% of cycles", pf_ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Tags and miss registers
  // ---------------------------------------------------------------------------

  function automatic int set_of(input line_t line);
    return int'(line[5:0]);
  endfunction

  function automatic int way_of(input line_t line);
    int s;
    s = set_of(line);
    for (int w = 0; w < Ways; w++) if (tag_valid[s][w] && tag[s][w] == line) return w;
    return -1;
  endfunction

  function automatic logic in_flight(input line_t line);
    foreach (misses[i]) if (misses[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic known(input line_t line);
    return way_of(line) >= 0 || in_flight(line);
  endfunction

  // A block needs its own line, and a straddling exit in the upper half of the line also
  // needs the next one
  function automatic line_t first_line(input fetch_target_t ft);
    return ft.start_pc[PcWidth-1:5];
  endfunction

  function automatic logic needs_second(input fetch_target_t ft);
    return ft.straddle && ft.start_pc[4];
  endfunction

  function automatic logic lines_present(input fetch_target_t ft);
    if (way_of(first_line(ft)) < 0) return 1'b0;
    if (needs_second(ft) && way_of(first_line(ft) + 1'b1) < 0) return 1'b0;
    return 1'b1;
  endfunction

  // Lines of the head block that still need a miss register
  function automatic int lines_to_fetch(input fetch_target_t ft);
    int count;
    count = known(first_line(ft)) ? 0 : 1;
    if (needs_second(ft) && !known(first_line(ft) + 1'b1)) count++;
    return count;
  endfunction

  function automatic void touch(input line_t line);
    int s;
    int w;
    s = set_of(line);
    w = way_of(line);
    if (w < 0) begin
      tb_error($sformatf("fetch took line %h, which the I-cache does not hold", line));
      return;
    end
    tag_used[s][w] = cycle;
    if (tag_prefetched[s][w]) begin
      tag_prefetched[s][w] = 1'b0;
      stats.pf_used++;
      pf_used_pulse = 1'b1;
    end
  endfunction

  // Place a filled line in an invalid way or over the least recently used one
  function automatic void fill(input miss_t m);
    int s;
    int victim;
    s = set_of(m.line);
    victim = 0;
    for (int w = 0; w < Ways; w++) begin
      if (!tag_valid[s][w]) begin
        victim = w;
        break;
      end
      if (tag_used[s][w] < tag_used[s][victim]) victim = w;
    end
    if (tag_valid[s][victim] && tag_prefetched[s][victim]) stats.pf_unused++;
    tag[s][victim] = m.line;
    tag_valid[s][victim] = 1'b1;
    tag_prefetched[s][victim] = m.prefetch;
    tag_used[s][victim] = cycle;
  endfunction

  function automatic void start_miss(input line_t line, input logic prefetch);
    miss_t m;
    m.line = line;
    m.fill_at = cycle + longint'(miss_latency);
    m.prefetch = prefetch;
    misses.push_back(m);
  endfunction

  // ---------------------------------------------------------------------------
  // Prefetch port rules
  // ---------------------------------------------------------------------------

  localparam int WithdrawKinds = 5;
  localparam string WithdrawNames[WithdrawKinds] = '{
      "fetch transfer",
      "squash",
      "walk removal",
      "context flush",
      "PF_EN clear"
  };

  // Request that waited in the cycle before, and the causes that must withdraw it now
  logic                          pf_wait_q = 1'b0;
  prefetch_t                     pf_q;
  logic      [WithdrawKinds-1:0] pf_causes_q = '0;

  // CTRL.PF_EN as the register bus wrote it
  logic                          pf_en_q = 1'b1;

  // Order and cycle of the FTQ writes, the entry waiting for its walk, and an overriding
  // walk decision of the cycle before
  longint                        entry_seq            [     FtqDepth];
  longint                        entry_written_at     [     FtqDepth];
  longint                        enq_count = 0;
  ftq_idx_t                      wait_idx = '0;
  logic                          wait_open = 1'b0;
  logic                          walk_remove_q = 1'b0;
  longint                        walk_seq_q = 0;

  // Withdrawals, and how many of them each cause met
  longint                        withdrawals = 0;
  longint                        withdrawn            [WithdrawKinds] = '{default: 0};

  a_pf_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pf_valid_i)
  else tb_error("prefetch request offered during reset");

  function automatic void reset_port();
    pf_wait_q = 1'b0;
    pf_causes_q = '0;
    pf_en_q = 1'b1;
    walk_remove_q = 1'b0;
    wait_open = 1'b0;
  endfunction

  function automatic logic squashed(input ftq_squash_t sq, input ftq_idx_t idx);
    ftq_ptr_t span;
    ftq_idx_t offset;
    span   = sq.last - sq.first;
    offset = idx - sq.first[FtqIdxWidth-1:0];
    return sq.valid && FtqPtrWidth'(offset) < span;
  endfunction

  function automatic string cause_name(input logic [WithdrawKinds-1:0] causes);
    for (int k = 0; k < WithdrawKinds; k++) if (causes[k]) return WithdrawNames[k];
    return "none";
  endfunction

  // Follow the FTQ and the register bus in the cycle before this edge, and hold the request
  // that waited in the cycle before to the withdrawal rules
  task automatic follow_port(input logic enq_fire, input ftq_idx_t enq_idx, input logic enq_wait,
                             input ftq_fin_t fin, input ftq_squash_t sq, input logic flush,
                             input apb_req_t apb, input apb_rsp_t rsp);
    logic                     same;
    logic [WithdrawKinds-1:0] causes;

    // The request of the cycle before stays, or falls for a cause seen in its cycle
    if (pf_wait_q) begin
      same = pf_valid_i && pf_i == pf_q;
      if (same && pf_causes_q != '0)
        tb_error($sformatf(
                 "prefetch of line %h for entry %0d still offered after a %s in cycle %0d",
                 pf_q.line,
                 pf_q.ftq_idx,
                 cause_name(
                     pf_causes_q
                 ),
                 cycle - 2
                 ));
      else if (!same && pf_valid_i)
        tb_error($sformatf(
                 "prefetch of line %h for entry %0d replaced by line %h for entry %0d without ready",
                 pf_q.line,
                 pf_q.ftq_idx,
                 pf_i.line,
                 pf_i.ftq_idx
                 ));
      else if (!same && pf_causes_q == '0)
        tb_error($sformatf(
                 "prefetch of line %h for entry %0d withdrawn in cycle %0d without a cause",
                 pf_q.line,
                 pf_q.ftq_idx,
                 cycle - 1
                 ));
      else if (!same) begin
        withdrawals++;
        for (int k = 0; k < WithdrawKinds; k++) if (pf_causes_q[k]) withdrawn[k]++;
      end
    end

    // A new request names a block written at least four cycles before
    if (pf_valid_i && !(pf_wait_q && pf_i == pf_q) &&
        cycle - 1 - entry_written_at[pf_i.ftq_idx] < 4)
      tb_error($sformatf(
               "prefetch for entry %0d in cycle %0d, %0d cycles after its FTQ write",
               pf_i.ftq_idx,
               cycle - 1,
               cycle - 1 - entry_written_at[pf_i.ftq_idx]
               ));

    // Find the causes that withdraw a waiting request from the next cycle
    causes = '0;
    if (pf_valid_i && !pf_ready_o) begin
      causes[0] = fetch_valid_i && fetch_ready_o && fetch_i.ftq_idx == pf_i.ftq_idx;
      causes[1] = squashed(sq, pf_i.ftq_idx);
      causes[2] = walk_remove_q && entry_seq[pf_i.ftq_idx] > walk_seq_q;
      causes[3] = flush;
      causes[4] = !pf_en_q;
    end
    pf_wait_q     = pf_valid_i && !pf_ready_o;
    pf_q          = pf_i;
    pf_causes_q   = causes;

    // An overriding walk decision reaches the prefetch unit one cycle late. The FTQ ignores
    // a decision while no entry waits and in the cycle of a squash.
    walk_remove_q = wait_open && fin.valid === 1'b1 && fin.redirect === 1'b1 && !sq.valid;
    walk_seq_q    = entry_seq[wait_idx];
    if (fin.valid === 1'b1 || fin.drop === 1'b1 || sq.valid || flush) wait_open = 1'b0;

    if (enq_fire) begin
      entry_seq[enq_idx] = ++enq_count;
      entry_written_at[enq_idx] = cycle - 1;
      if (enq_wait === 1'b1) begin
        wait_idx  = enq_idx;
        wait_open = 1'b1;
      end
    end

    // A write of CTRL acts from the next cycle
    if (apb.psel && apb.penable && rsp.pready && apb.pwrite && apb.paddr == '0 && apb.pstrb[0] &&
        !rsp.pslverr)
      pf_en_q = apb.pwdata[6];
  endtask

  // Decide both ready inputs in mid-cycle, once the payloads of the cycle have settled. A
  // demand miss of the head block has first claim on the free miss registers.
  always @(negedge clk_i) begin
    int free;
    lines_ready = !tags_on || !fetch_valid_i || lines_present(fetch_i);
    free = int'(miss_registers) - misses.size();
    if (tags_on && fetch_valid_i) free -= lines_to_fetch(fetch_i);
    pf_ready_q = rst_ni && (!tags_on || !pf_valid_i || known(pf_i.line) || free > 0);
    if (pf_ready_percent < 100 && $urandom_range(99) >= pf_ready_percent) pf_ready_q = 1'b0;
    if (pf_hold_i) pf_ready_q = 1'b0;
  end

  // Fill the lines whose latency has passed, count the stall, start the head block's misses
  // and take the prefetch request of the cycle. Call after sample, so that the lines a fetch
  // took are the most recently used when a fill picks its victim.
  task automatic tick();
    while (misses.size() != 0 && misses[0].fill_at <= cycle) fill(misses.pop_front());
    if (!tags_on) begin
      if (pf_valid_i && pf_ready_o) stats.pf_taken++;
      return;
    end

    if (fetch_valid_i && !lines_ready) stats.stall_cycles++;
    if (fetch_valid_i) begin
      line_t head;
      head = first_line(fetch_i);
      if (!known(head) && misses.size() < miss_registers) begin
        start_miss(head, 1'b0);
        stats.demand_misses++;
      end
      if (needs_second(fetch_i) && !known(head + 1'b1) && misses.size() < miss_registers) begin
        start_miss(head + 1'b1, 1'b0);
        stats.demand_misses++;
      end
    end

    if (pf_valid_i && pf_ready_o) begin
      stats.pf_taken++;
      if (!known(pf_i.line)) begin
        if (misses.size() >= miss_registers)
          tb_error($sformatf("prefetch of line %h taken with no free miss register", pf_i.line));
        start_miss(pf_i.line, 1'b1);
        stats.pf_fills++;
        pf_fill_pulse = 1'b1;
      end
    end
  endtask

  function automatic void reset_state(input pc_t start_pc);
    pending.delete();
    pending_ready.delete();
    ready.delete();
    expect_valid = 1'b1;
    expect_idx_valid = 1'b0;
    expect_pc_valid = 1'b1;
    expect_pc = start_pc;
    expect_asid = '0;
    expect_priv = 2'd3;
    want_restart_pc = 1'b0;
    restart_pc_valid = 1'b0;
    reset_port();
  endfunction

  // Set what must follow a repair or redirect
  function automatic void expect_next(input logic idx_valid, input ftq_idx_t idx,
                                      input logic pc_valid, input addr_t pc);
    expect_valid = 1'b1;
    expect_idx_valid = idx_valid;
    expect_idx = idx;
    expect_pc_valid = pc_valid;
    expect_pc = pc_of(pc);
    want_restart_pc = !pc_valid;
    restart_pc_valid = 1'b0;
  endfunction

  function automatic void expect_context(input asid_t asid, input priv_t priv);
    expect_asid = asid;
    expect_priv = priv;
  endfunction

  // Drop every block younger than the squash point
  function automatic void squash(input tb_squash_t sq);
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (sq.all || pending[i].seq > sq.block_seq) begin
        pending.delete(i);
        pending_ready.delete(i);
      end
    end
    for (int i = ready.size() - 1; i >= 0; i--) begin
      if (sq.all || ready[i].seq > sq.block_seq) ready.delete(i);
    end
  endfunction

  // Check the shape of a fetch target on its own
  function automatic void check_shape(input fetch_target_t ft);
    offset_t start;
    addr_t   fall;
    start = ft.start_pc[OffsetWidth-1:0];
    if (ft.end_offset < start)
      tb_error($sformatf(
               "fetch %0d: end offset %0d before start offset %0d", ft.ftq_idx, ft.end_offset, start
               ));
    if (!(ft.exit_kind inside {ExitTaken, ExitFall}))
      tb_error($sformatf("fetch %0d: exit kind %0d", ft.ftq_idx, ft.exit_kind));
    if (ft.exit_kind == ExitTaken) begin
      if (ft.exit_offset < start || ft.exit_offset > ft.end_offset)
        tb_error($sformatf(
                 "fetch %0d: taken exit at %0d outside %0d..%0d",
                 ft.ftq_idx,
                 ft.exit_offset,
                 start,
                 ft.end_offset
                 ));
      if (ft.exit_slot == RecNone)
        tb_error($sformatf("fetch %0d: taken exit without a slot", ft.ftq_idx));
      if (ft.straddle && !(ft.exit_offset == 15 && ft.end_offset == 15))
        tb_error($sformatf("fetch %0d: straddle set with exit at %0d", ft.ftq_idx, ft.exit_offset));
    end else begin
      fall = region_address(ft.start_pc) + 2 * (addr_t'(ft.end_offset) + 1);
      if (byte_address(ft.target) != fall)
        tb_error($sformatf(
                 "fetch %0d: fall-through target %h, block ends at %h",
                 ft.ftq_idx,
                 byte_address(
                     ft.target
                 ),
                 fall
                 ));
      if (ft.straddle) tb_error($sformatf("fetch %0d: straddle on a fall-through", ft.ftq_idx));
    end
  endfunction

  // Take a transfer seen at this edge, or drop it when a repair in its cycle squashed it
  task automatic sample (output logic took, output tb_block_t block);
    addr_t base;
    took = 1'b0;
    block = '0;
    pf_fill_pulse = 1'b0;
    pf_used_pulse = 1'b0;
    if (!(fetch_valid_i && fetch_ready_o)) return;
    if (tags_on) begin
      touch(first_line(fetch_i));
      if (needs_second(fetch_i)) touch(first_line(fetch_i) + 1'b1);
    end
    if (repair_cycle == cycle - 1) begin
      dropped++;
      return;
    end

    // Check order and continuity
    if (expect_valid && expect_idx_valid && fetch_i.ftq_idx != expect_idx)
      tb_error($sformatf("fetch index %0d, expected %0d", fetch_i.ftq_idx, expect_idx));
    if (expect_valid && expect_pc_valid && fetch_i.start_pc != expect_pc)
      tb_error($sformatf(
               "fetch %0d starts at %h, expected %h",
               fetch_i.ftq_idx,
               byte_address(
                   fetch_i.start_pc
               ),
               byte_address(
                   expect_pc
               )
               ));
    if (fetch_i.asid != expect_asid || fetch_i.priv != expect_priv)
      tb_error($sformatf(
               "fetch %0d: ASID %0h privilege %0d, expected %0h and %0d",
               fetch_i.ftq_idx,
               fetch_i.asid,
               fetch_i.priv,
               expect_asid,
               expect_priv
               ));
    check_shape(fetch_i);
    if (want_restart_pc) begin
      restart_pc_valid = 1'b1;
      restart_pc = byte_address(fetch_i.start_pc);
      want_restart_pc = 1'b0;
    end
    expect_valid = 1'b1;
    expect_idx_valid = 1'b1;
    expect_idx = fetch_i.ftq_idx + 1'b1;
    expect_pc_valid = 1'b1;
    expect_pc = fetch_i.target;

    if (verbose)
      $display(
          "fetch: cycle %0d idx %0d start %h end %0d exit %0d at %0d slot %0d target %h%s",
          cycle - 1,
          fetch_i.ftq_idx,
          byte_address(
              fetch_i.start_pc
          ),
          fetch_i.end_offset,
          fetch_i.exit_kind,
          fetch_i.exit_offset,
          fetch_i.exit_slot,
          byte_address(
              fetch_i.target
          ),
          fetch_i.straddle ? " straddle" : ""
      );

    // Read the region and, for a straddling exit, the next region's first halfword
    block.seq = next_seq++;
    block.ft = fetch_i;
    base = region_address(fetch_i.start_pc);
    for (int h = 0; h < RegionHalfwords; h++) block.hw[h] = image_hw(base + 2 * addr_t'(h));
    block.hw[RegionHalfwords] = fetch_i.straddle ? image_hw(base + 32) : 16'h0;
    pending.push_back(block);
    pending_ready.push_back(cycle + longint'(latency));
    accepted++;
    if (fetch_i.straddle) straddles++;
    took = 1'b1;
  endtask

  // Move blocks whose latency has passed and choose the next ready
  task automatic step();
    while (pending.size() != 0 && pending_ready[0] <= cycle) begin
      ready.push_back(pending.pop_front());
      void'(pending_ready.pop_front());
    end
    ready_q <= (pending.size() + ready.size() < depth) && !(stall_percent != 0 && $urandom_range(
        99
    ) < stall_percent);
  endtask

  task automatic hold_reset();
    ready_q <= 1'b0;
  endtask

endmodule
