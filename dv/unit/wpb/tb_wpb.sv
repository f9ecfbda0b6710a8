// Wrong-path buffer testbench

module tb_wpb;
  import mbp_pkg::*;

  localparam int unsigned InsertDelay = 3;
  localparam int unsigned AbandonDelay = 2;

  logic                          clk;
  logic                          rst_n;
  cfg_t                          cfg;
  logic                          flush;
  mp_stream_t                    stream;
  retire_t     [RetireWidth-1:0] retire;
  ftq_squash_t                   squash;
  ftq_pf_enq_t                   enq;
  mp_insert_t                    insert;
  events_t                       events;

  int unsigned                   cyc;
  int unsigned                   watchdog_cycles;
  int unsigned                   random_cycles;
  int unsigned                   checks;

  mbp_wpb dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (cfg),
      .flush_i (flush),
      .stream_i(stream),
      .retire_i(retire),
      .squash_i(squash),
      .enq_i   (enq),
      .insert_o(insert),
      .events_o(events)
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

  // ---------------------------------------------------------------------------
  // Behavioural model of the guide's rules
  // ---------------------------------------------------------------------------

  typedef struct {
    pc_t         pc;
    int unsigned num;
  } tag_t;

  typedef struct {
    int unsigned due;
    mp_insert_t  ins;
  } pending_t;

  bit          m_live;
  bit          m_open;
  bit          m_probing;
  pc_t         m_br_pc;
  ftq_idx_t    m_idx;
  int unsigned m_wrong;
  int unsigned m_steps;
  reg_vec_t    m_wrong_regs;
  reg_vec_t    m_correct_regs;
  reg_vec_t    m_union            [MergeWindow+1];
  tag_t        m_set              [      WpbSets] [$];
  pending_t    m_pending          [            $];
  bit          m_last_valid;
  pc_t         m_last_pc;
  ftq_idx_t    m_last_idx;
  bit          m_committed        [     FtqDepth];
  int unsigned m_abandon_due      [            $];

  // Statistics
  int unsigned n_starts;
  int unsigned n_merges;
  int unsigned n_abandons;
  int unsigned n_start_retired;
  int unsigned n_start_committed;
  int unsigned n_start_branch;
  int unsigned n_start_waiting;
  int unsigned n_wait_ends;
  int unsigned n_cut_ends;
  int unsigned n_record_drops;
  int unsigned n_squash_ends;
  int unsigned n_flush_ends;
  int unsigned n_again_ends;
  int unsigned n_window_ends;
  int unsigned n_evictions;
  int unsigned n_cancelled;
  int unsigned n_steps;
  int unsigned n_step_cycles;
  int unsigned n_full_step_cycles;
  int unsigned max_distance;
  int unsigned n_merge_at_window;
  int unsigned n_wrong_at_window;

  // Observed outputs
  mp_insert_t  seen_inserts       [            $];
  int unsigned seen_abandons;

  function automatic bit covers(input ftq_squash_t s, input ftq_idx_t idx);
    int unsigned offset;
    int unsigned span;
    offset = (int'(idx) - int'(s.first[FtqIdxWidth-1:0]) + FtqDepth) % FtqDepth;
    span   = (int'(s.last) - int'(s.first) + 2 * FtqDepth) % (2 * FtqDepth);
    return s.valid && offset < span;
  endfunction

  function automatic reg_vec_t dest(input logic rd_valid, input reg_idx_t rd);
    reg_vec_t v;
    v = '0;
    if (rd_valid && rd != 0) v[rd] = 1'b1;
    return v;
  endfunction

  function automatic int lookup(input pc_t pc);
    int unsigned s;
    s = wpb_set_of(pc);
    foreach (m_set[s][k]) if (m_set[s][k].pc == pc) return int'(m_set[s][k].num);
    return -1;
  endfunction

  task automatic model_end();
    m_live         = 0;
    m_open         = 0;
    m_probing      = 0;
    m_wrong        = 0;
    m_steps        = 0;
    m_wrong_regs   = '0;
    m_correct_regs = '0;
    for (int s = 0; s < WpbSets; s++) m_set[s].delete();
  endtask

  task automatic model_reset();
    model_end();
    m_last_valid = 0;
    m_last_pc    = '0;
    m_last_idx   = '0;
    foreach (m_committed[e]) m_committed[e] = 0;
    m_pending.delete();
    m_abandon_due.delete();
  endtask

  // Keep the last retirement and the commit bits, whatever the episode does
  task automatic model_records();
    if (enq.valid) begin
      m_committed[enq.ptr[FtqIdxWidth-1:0]] = 0;
      if (m_last_valid && m_last_idx == enq.ptr[FtqIdxWidth-1:0]) begin
        m_last_valid = 0;
        n_record_drops++;
      end
    end
    for (int l = 0; l < RetireWidth; l++) begin
      if (!retire[l].valid) continue;
      m_last_valid = 1;
      m_last_pc    = retire[l].pc;
      m_last_idx   = retire[l].ftq_idx;
      if (retire[l].last) m_committed[retire[l].ftq_idx] = 1;
    end
  endtask

  // Apply the inputs of cycle t in the order the guide gives
  task automatic model_cycle(input int unsigned t);
    model_rules(t);
    model_records();
  endtask

  task automatic model_rules(input int unsigned t);
    bit abandon;
    int unsigned stepped;
    abandon = 0;

    // Flush
    if (flush) begin
      if (m_live) n_flush_ends++;
      model_end();
      while (m_pending.size() > 0 && m_pending[$].due > t) begin
        void'(m_pending.pop_back());
        n_cancelled++;
      end
      return;
    end

    // Squash of the branch's entry before it retired
    if (m_live && !m_probing && covers(squash, m_idx)) begin
      n_squash_ends++;
      model_end();
    end

    // Retirements in lane order
    stepped = 0;
    for (int l = 0; l < RetireWidth && m_live; l++) begin
      int w;
      int unsigned c;
      if (!retire[l].valid) continue;
      if (!m_probing) begin
        if (retire[l].pc == m_br_pc && retire[l].ftq_idx == m_idx) begin
          m_probing = 1;
        end else if (retire[l].last && retire[l].ftq_idx == m_idx) begin
          if (retire[l].pc > m_br_pc) begin
            abandon = 1;
            n_wait_ends++;
          end else begin
            n_cut_ends++;
          end
          model_end();
          break;
        end
        continue;
      end
      c = m_steps + 1;
      stepped++;
      if (m_open) begin
        abandon = 1;
        model_end();
        break;
      end
      if (retire[l].pc == m_br_pc) begin
        n_again_ends++;
        model_end();
        break;
      end
      if (c > MergeWindow) begin
        n_window_ends++;
        model_end();
        break;
      end
      w = lookup(retire[l].pc);
      if (w > 0) begin
        pending_t p;
        p.due = t + InsertDelay;
        p.ins.valid = 1'b1;
        p.ins.br_pc = m_br_pc;
        p.ins.merge_pc = retire[l].pc;
        p.ins.distance = dist_t'((w > int'(c)) ? w : c);
        p.ins.reg_vec = m_union[w-1] | m_correct_regs;
        m_pending.push_back(p);
        n_merges++;
        if (p.ins.distance > max_distance) max_distance = p.ins.distance;
        if (c == MergeWindow) n_merge_at_window++;
        if (w == MergeWindow) n_wrong_at_window++;
        model_end();
        break;
      end
      m_steps = c;
      m_correct_regs |= dest(retire[l].rd_valid, retire[l].rd);
    end
    if (stepped > 0) begin
      n_steps += stepped;
      n_step_cycles++;
      if (stepped == RetireWidth) n_full_step_cycles++;
    end

    // Start beat, classified by the records before this cycle
    if (stream.valid && stream.start) begin
      int branch_lane;
      bit block_last;
      bit block_above;
      branch_lane = -1;
      block_last  = 0;
      block_above = 0;
      for (int l = RetireWidth - 1; l >= 0; l--) begin
        if (retire[l].valid && retire[l].pc == stream.br_pc && retire[l].ftq_idx == stream.ftq_idx)
          branch_lane = l;
        if (retire[l].valid && retire[l].last && retire[l].ftq_idx == stream.ftq_idx) begin
          block_last  = 1;
          block_above = retire[l].pc > stream.br_pc;
        end
      end
      model_end();
      if (stream.cond && cfg.mpp_en) begin
        int first_younger;
        first_younger = -1;
        m_live = 1;
        m_open = !stream.last;
        m_br_pc = stream.br_pc;
        m_idx = stream.ftq_idx;
        n_starts++;
        if (m_last_valid && m_last_pc == stream.br_pc && m_last_idx == stream.ftq_idx) begin
          n_start_retired++;
          first_younger = 0;
        end else if (m_committed[stream.ftq_idx]) begin
          n_start_committed++;
          abandon = 1;
          model_end();
        end else if (branch_lane >= 0) begin
          n_start_branch++;
          first_younger = branch_lane + 1;
        end else begin
          n_start_waiting++;
          if (block_last && block_above) begin
            n_wait_ends++;
            abandon = 1;
            model_end();
          end else if (block_last) begin
            n_cut_ends++;
            model_end();
          end
        end

        // Younger lanes of the start cycle, against an empty tag array
        if (first_younger >= 0) begin
          m_probing = 1;
          for (int l = first_younger; l < RetireWidth; l++) begin
            if (!retire[l].valid) continue;
            if (m_open) begin
              abandon = 1;
              model_end();
              break;
            end
            if (retire[l].pc == m_br_pc) begin
              n_again_ends++;
              model_end();
              break;
            end
            m_steps++;
            m_correct_regs |= dest(retire[l].rd_valid, retire[l].rd);
          end
        end
      end
    end else if (stream.valid && m_live && m_open) begin
      // Data beat. Presence is judged on the array as the cycle starts.
      bit present[WrongPathWidth];
      bit seen[pc_t];
      for (int l = 0; l < WrongPathWidth; l++) present[l] = lookup(stream.insn[l].pc) >= 0;
      for (int l = 0; l < WrongPathWidth; l++) begin
        pc_t pc;
        if (!stream.insn[l].valid || m_wrong >= MergeWindow) continue;
        pc = stream.insn[l].pc;
        m_wrong++;
        m_wrong_regs |= dest(stream.insn[l].rd_valid, stream.insn[l].rd);
        m_union[m_wrong] = m_wrong_regs;
        if (!seen.exists(pc)) begin
          seen[pc] = 1;
          if (!present[l]) begin
            int unsigned s;
            tag_t e;
            s = wpb_set_of(pc);
            e.pc = pc;
            e.num = m_wrong;
            m_set[s].push_back(e);
            if (m_set[s].size() > WpbWays) begin
              void'(m_set[s].pop_front());
              n_evictions++;
            end
          end
        end
      end
      if (stream.last) m_open = 0;
    end

    if (abandon) begin
      m_abandon_due.push_back(t + AbandonDelay);
      n_abandons++;
    end
  endtask

  // Compare the outputs of cycle t with the model
  task automatic check_outputs(input int unsigned t);
    mp_insert_t expected;
    bit         expect_abandon;
    events_t    expected_events;
    expected = '0;
    if (m_pending.size() > 0 && m_pending[0].due == t) expected = m_pending.pop_front().ins;
    expect_abandon = m_abandon_due.size() > 0 && m_abandon_due[0] == t;
    if (expect_abandon) void'(m_abandon_due.pop_front());
    expected_events = '0;
    expected_events.merge_found = expected.valid;
    expected_events.episode_abandoned = expect_abandon;
    checks++;
    if (insert.valid !== expected.valid || (expected.valid && insert !== expected)) begin
      $display("FAIL: cycle %0d: insert valid %b br %h merge %h dist %0d regs %h", t, insert.valid,
               insert.br_pc, insert.merge_pc, insert.distance, insert.reg_vec);
      $display("FAIL: cycle %0d: expected valid %b br %h merge %h dist %0d regs %h", t,
               expected.valid, expected.br_pc, expected.merge_pc, expected.distance,
               expected.reg_vec);
      $fatal(1);
    end
    if (events !== expected_events) begin
      $display("FAIL: cycle %0d: events %b, expected %b", t, events, expected_events);
      $fatal(1);
    end
    if (insert.valid) seen_inserts.push_back(insert);
    if (events.episode_abandoned) seen_abandons++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic idle();
    flush  = 1'b0;
    stream = '0;
    retire = '0;
    squash = '0;
    enq    = '0;
  endtask

  // End the cycle: the unit samples, the model follows, outputs are checked
  task automatic step();
    @(posedge clk);
    #1;
    if (rst_n) model_cycle(cyc);
    cyc++;
    check_outputs(cyc);
    idle();
  endtask

  task automatic steps(input int unsigned n);
    repeat (n) step();
  endtask

  task automatic start_beat(input pc_t br_pc, input ftq_idx_t idx, input logic cond = 1'b1,
                            input logic last = 1'b0);
    stream.valid   = 1'b1;
    stream.start   = 1'b1;
    stream.last    = last;
    stream.br_pc   = br_pc;
    stream.ftq_idx = idx;
    stream.cond    = cond;
  endtask

  task automatic data_lane(input int unsigned l, input pc_t pc, input int rd = -1);
    stream.valid = 1'b1;
    stream.start = 1'b0;
    stream.insn[l].valid = 1'b1;
    stream.insn[l].pc = pc;
    stream.insn[l].rd_valid = rd >= 0;
    stream.insn[l].rd = reg_idx_t'(rd >= 0 ? rd : 0);
  endtask

  task automatic retire_lane(input int unsigned l, input pc_t pc, input ftq_idx_t idx = '0,
                             input int rd = -1, input logic last = 1'b0);
    retire[l].valid = 1'b1;
    retire[l].last = last;
    retire[l].pc = pc;
    retire[l].ftq_idx = idx;
    retire[l].rd_valid = rd >= 0;
    retire[l].rd = reg_idx_t'(rd >= 0 ? rd : 0);
  endtask

  // Send n wrong-path instructions, eight per beat, the last one closing the stream
  task automatic wrong_path(input pc_t base, input int unsigned n, input bit close = 1'b1);
    for (int unsigned i = 0; i < n; i += WrongPathWidth) begin
      for (int unsigned l = 0; l < WrongPathWidth && i + l < n; l++) begin
        data_lane(l, base + pc_t'(2 * (i + l)), int'((i + l) % 64));
      end
      stream.last = close && (i + WrongPathWidth >= n);
      step();
    end
  endtask

  task automatic enq_report(input ftq_idx_t idx);
    enq.valid = 1'b1;
    enq.ptr   = {1'b0, idx};
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    model_reset();
    idle();
    @(posedge clk);
    #1;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Directed expectations on top of the model comparison
  task automatic expect_inserts(input string what, input int unsigned n);
    if (seen_inserts.size() != n) begin
      $display("FAIL: %s: %0d inserts, expected %0d", what, seen_inserts.size(), n);
      $fatal(1);
    end
  endtask

  task automatic expect_next_merge(input string what, input pc_t br_pc, input pc_t merge_pc,
                                   input int unsigned distance, input reg_vec_t regs);
    mp_insert_t got;
    if (seen_inserts.size() == 0) begin
      $display("FAIL: %s: no insert", what);
      $fatal(1);
    end
    got = seen_inserts.pop_front();
    if (got.br_pc !== br_pc || got.merge_pc !== merge_pc || got.distance !== dist_t'(distance)
        || got.reg_vec !== regs) begin
      $display("FAIL: %s: insert br %h merge %h dist %0d regs %h", what, got.br_pc, got.merge_pc,
               got.distance, got.reg_vec);
      $display("FAIL: %s: expected br %h merge %h dist %0d regs %h", what, br_pc, merge_pc,
               distance, regs);
      $fatal(1);
    end
  endtask

  task automatic expect_merge(input string what, input pc_t br_pc, input pc_t merge_pc,
                              input int unsigned distance, input reg_vec_t regs);
    expect_inserts(what, 1);
    expect_next_merge(what, br_pc, merge_pc, distance, regs);
  endtask

  task automatic expect_abandons(input string what, input int unsigned n);
    if (seen_abandons != n) begin
      $display("FAIL: %s: %0d abandoned episodes, expected %0d", what, seen_abandons, n);
      $fatal(1);
    end
  endtask

  task automatic begin_case();
    steps(InsertDelay + 1);
    seen_inserts.delete();
    seen_abandons = 0;
  endtask

  task automatic end_case(input string name);
    steps(InsertDelay + 1);
    $display("tb_wpb: %s passed", name);
  endtask

  // Branch, wrong-path and correct-path addresses that share no PC
  localparam pc_t BranchPc = 47'h0000_1000_0000;
  localparam pc_t WrongBase = 47'h0000_2000_0000;
  localparam pc_t CorrectBase = 47'h0000_3000_0000;

  `include "tb_wpb_cases.svh"

endmodule
