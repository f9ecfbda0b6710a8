// Back-end model

module mbp_tb_backend
  import mbp_pkg::*;
  import mbp_tb_pkg::*;
(
    output resolve_t     [ResolveWidth-1:0] resolve_o,
    output retire_t      [ RetireWidth-1:0] retire_o,
    output mp_stream_t                      mp_stream_o,
    output be_redirect_t                    be_redirect_o
);

  // Settings
  logic                            verbose = 1'b0;
  int unsigned                     dispatch_width = 16;
  int unsigned                     retire_width = RetireWidth;
  int unsigned                     resolve_min = 2;
  int unsigned                     resolve_max = 12;
  int unsigned                     execute_min = 1;
  int unsigned                     execute_max = 3;
  int unsigned                     wrong_flip_percent = 20;
  int unsigned                     trap_per_mille = 0;
  int unsigned                     asid_change_percent = 0;
  int unsigned                     flush_percent = 0;
  int unsigned                     redirect_resolve_percent = 0;
  int unsigned                     late_resolve_percent = 0;
  logic                            pair_mode = 1'b0;
  logic                            retire_enable = 1'b1;
  logic                            sparse_lanes = 1'b0;
  int unsigned                     rob_limit = RobDepth;

  // Share of the rightly predicted true-path branches that are resolved. The others retire
  // without a resolve, which the ports allow.
  int unsigned                     right_resolve_percent = 100;
  longint                          right_unresolved = 0;

  // Cycles that retired fewer than eight, by what stopped them: empty, not executed,
  // unresolved branch, open stream, other
  longint                          short_retire                      [     5] = '{default: 0};

  // Cycles from a true-path mispredict to the dispatch of its correct path
  longint                          refetch_from = -1;
  longint                          refetch_sum = 0;
  longint                          refetch_count = 0;
  longint                          refetch_max = 0;
  int unsigned                     resolve_window = 0;
  int                              resolve_latency_at                [addr_t];

  // Cycles from one data beat to the next. Streams that break the second port rule on
  // purpose use their own gap and let younger instructions retire before the last beat.
  int unsigned                     stream_beat_gap = 1;
  int unsigned                     break_rule_percent = 0;
  int unsigned                     break_beat_gap = 3;
  logic                            stream_breaks = 1'b0;
  longint                          next_beat_cycle = 0;
  longint                          broken_streams = 0;

  // Start beats held back from the resolve, by a random delay of up to start_delay_max cycles
  // or until the cycle after the branch retired. Under start_after_retire the branch retires
  // alone, and only once the three instructions behind it could retire.
  int unsigned                     start_delay_max = 0;
  logic                            start_after_retire = 1'b0;
  logic                            start_waits = 1'b0;
  longint                          start_at = 0;
  longint                          branch_retired_at = -1;
  longint                          younger_retired_at = -1;
  mp_stream_t                      start_now = '0;

  // Start beats as sent, by when they came: before the branch retired, in its cycle, after
  // it, after a younger retirement in an earlier cycle. The testbench takes the kinds in
  // order from start_log.
  longint                          start_counts                      [     4] = '{default: 0};
  int                              start_log                         [     $];

  // Traps and redirects may also come while a stream is still being sent
  logic                            trap_in_stream = 1'b0;
  longint                          stream_traps = 0;

  // A mispredicted branch at the head of the ROB that ends its block as fetched is resolved in
  // the cycle it retires, in this share of the cases where it is ready. A branch inside its
  // block is left alone, because its retirement would name an end that the block has not yet.
  int unsigned                     head_resolve_percent = 0;
  longint                          head_resolves = 0;
  logic                            head_redirect_due = 1'b0;

  // Redirect requested by the test for the next step, with its flush kind
  logic                            redirect_wanted = 1'b0;
  flush_kind_e                     redirect_wanted_flush = FlushNone;

  // Redirect right after an instruction at a PC retires, on every n-th retirement
  addr_t                           hook_pc = '1;
  int                              redirect_at_record = -1;
  logic                            record_redirect_now;
  int unsigned                     hook_every = 1;
  int unsigned                     hook_seen = 0;
  int unsigned                     hook_fired = 0;

  // Redirect once in the next cycle on request of the test, also before anything retired
  logic                            redirect_request = 1'b0;
  logic                            redirect_new_context = 1'b0;
  int unsigned                     first_redirects = 0;

  // Instructions from the decoder and the reorder buffer
  tb_insn_t                        in_q                              [     $];
  tb_insn_t                        rob                               [     $];
  longint                          next_id = 1;

  // Position on the true path
  logic                            on_path;
  int                              path_next;
  int                              retire_next;
  int                              epoch_record;
  int                              epoch_taken;

  // Last retired instruction
  logic                            last_valid;
  ftq_idx_t                        last_idx;
  offset_t                         last_offset;
  logic                            last_last;

  // Wrong-path stream
  mp_stream_t                      beats                             [     $];
  longint                          stream_id;
  longint                          stream_done;

  // Context
  asid_t                           asid;
  priv_t                           priv;

  // Squash records for the port-rule check
  longint                          kill_cycle                        [     $];
  longint                          kill_max_id                       [     $];
  longint                          kill_seq                          [     $];
  offset_t                         kill_offset                       [     $];
  logic                            kill_all                          [     $];

  // Late resolve sent on purpose against the first port rule
  resolve_t                        late;
  longint                          late_cycle = -1;

  // Results of the current step for the other models
  tb_squash_t                      squash_now;
  tb_restart_t                     restart_now;
  tb_restart_t                     late_checks                       [     $];
  tb_insn_t                        stale                             [     $];
  tb_insn_t                        retired_now                       [     $];
  logic                            cut_now;
  ftq_idx_t                        cut_idx;
  offset_t                         cut_offset;
  logic                            pair_toggle = 1'b0;

  // Counters
  longint                          retired_total = 0;
  longint                          retired_branches = 0;
  longint                          path_mispredicts = 0;
  longint                          path_indirect_mispredicts = 0;
  longint                          path_cond_mispredicts = 0;
  longint                          wrong_mispredicts = 0;
  longint                          redirects = 0;
  longint                          same_cycle_pairs = 0;
  longint                          late_sent = 0;
  longint                          streams = 0;
  longint                          last_retire_cycle = 0;
  longint                          walk_end = 0;
  int                              path_repairs_at                   [addr_t];
  int                              path_repair_records               [addr_t]                 [$];

  resolve_t     [ResolveWidth-1:0] resolve_q;
  retire_t      [ RetireWidth-1:0] retire_q;
  mp_stream_t                      stream_q;
  be_redirect_t                    redirect_q;

  assign resolve_o = resolve_q;
  assign retire_o = retire_q;
  assign mp_stream_o = stream_q;
  assign be_redirect_o = redirect_q;

  function automatic void reset_state(input int record);
    in_q.delete();
    rob.delete();
    beats.delete();
    start_now   = '0;
    start_waits = 1'b0;
    start_log.delete();
    stream_done = -1;
    stale.delete();
    on_path = 1'b1;
    path_next = record;
    retire_next = record;
    epoch_record = record;
    epoch_taken = (record > 0) ? taken_after[record-1] : 0;
    last_valid = 1'b0;
    asid = '0;
    priv = 2'd3;
    late_cycle = -1;
    kill_cycle.delete();
    kill_max_id.delete();
    kill_seq.delete();
    kill_offset.delete();
    kill_all.delete();
  endfunction

  function automatic int taken_before(input int record);
    return (record > epoch_record) ? taken_after[record-1] : epoch_taken;
  endfunction

  // Port rule: nothing squashed in an earlier cycle is sent
  function automatic void check_live(input tb_insn_t x, input string port);
    for (int k = 0; k < kill_cycle.size(); k++) begin
      if (kill_cycle[k] < cycle && x.id <= kill_max_id[k] &&
          (kill_all[k] || x.block_seq > kill_seq[k] ||
           (x.block_seq == kill_seq[k] && x.offset > kill_offset[k])))
        tb_error($sformatf(
                 "port rule: %s carries %h squashed in cycle %0d", port, x.pc, kill_cycle[k]));
    end
  endfunction

  function automatic void note_kill(input logic all, input longint seq, input offset_t offset);
    kill_cycle.push_back(cycle);
    kill_max_id.push_back(next_id - 1);
    kill_seq.push_back(seq);
    kill_offset.push_back(offset);
    kill_all.push_back(all);
    while (kill_cycle.size() > 16) begin
      void'(kill_cycle.pop_front());
      void'(kill_max_id.pop_front());
      void'(kill_seq.pop_front());
      void'(kill_offset.pop_front());
      void'(kill_all.pop_front());
    end
  endfunction

  // The block's shape is wrong at a branch predicted in the wrong direction, or taken to the wrong target
  function automatic logic shape_wrong(input tb_insn_t x);
    return x.pred_taken != x.taken || (x.taken && x.pred_next != x.next);
  endfunction

  // Assign each new instruction its place on or off the true path and its outcome
  function automatic void dispatch_one(input tb_insn_t x);
    logic flip;
    x.id = next_id++;
    x.rd_valid = x.dec.rd_valid;
    x.rd = x.dec.rd;
    if (on_path && path_next < path_pc.size() - 1) begin
      if (x.pc != path_pc[path_next])
        tb_error($sformatf(
                 "fetched %h where the true path has %h and nothing mispredicted",
                 x.pc,
                 path_pc[path_next]
                 ));
      x.on_path = 1'b1;
      x.tidx = path_next;
      if (refetch_from >= 0) begin
        refetch_sum += cycle - refetch_from;
        refetch_count++;
        if (cycle - refetch_from > refetch_max) refetch_max = cycle - refetch_from;
        refetch_from = -1;
      end
      x.next = path_pc[path_next+1];
      x.taken = record_taken(path_next);
      x.rd_valid = path_rd[path_next] >= 0;
      x.rd = reg_idx_t'(path_rd[path_next] < 0 ? 0 : path_rd[path_next]);
      path_next++;
      if (x.dec.branch) begin
        x.mispredict = shape_wrong(x);
        if (!x.mispredict && right_resolve_percent < 100 && $urandom_range(
                99
            ) >= right_resolve_percent) begin
          x.resolved = 1'b1;
          right_unresolved++;
        end
      end else if (x.pred_next != x.next) begin
        x.mispredict = 1'b1;
        tb_error($sformatf(
                 "%h is no branch but its block leaves the true path to %h", x.pc, x.pred_next));
      end
      if (x.mispredict) on_path = 1'b0;

      // A correction on the true path restores the committed history
      if (x.corrected && x.pred_next == x.next) begin
        tb_restart_t check;
        check = '0;
        check.valid = 1'b1;
        check.request = x.corr_cycle;
        check.pc = x.next;
        check.check_history = 1'b1;
        check.taken = taken_after[x.tidx];
        check.first = epoch_taken;
        check.timed = 1'b1;
        late_checks.push_back(check);
      end
    end else begin
      x.on_path = 1'b0;
      x.tidx = -1;
      x.next = x.pred_next;
      if (x.dec.branch && x.dec.btype == BrCond) begin
        flip = $urandom_range(99) < wrong_flip_percent;
        x.taken = (x.pred_next != x.pc + addr_t'(x.len)) ^ flip;
        x.next = x.taken ? x.dec.target : x.pc + addr_t'(x.len);
      end else if (x.dec.branch && x.dec.direct) begin
        x.taken = 1'b1;
        x.next  = x.dec.target;
      end else if (x.dec.branch) begin
        x.taken = 1'b1;
      end else begin
        x.next = x.pc + addr_t'(x.len);
      end
      x.mispredict = x.dec.branch && shape_wrong(x);
    end
    if (verbose)
      $display(
          "dispatch: cycle %0d %h idx %0d offset %0d last %0d pred %h next %h%s%s",
          cycle,
          x.pc,
          x.ftq_idx,
          x.offset,
          x.last,
          x.pred_next,
          x.next,
          x.on_path ? "" : " wrong path",
          x.mispredict ? " mispredict" : ""
      );
    if (x.dec.branch)
      x.ready_cycle = cycle + (resolve_latency_at.exists(
          x.pc
      ) ? resolve_latency_at[x.pc] : $urandom_range(
          resolve_max, resolve_min
      ));
    else x.ready_cycle = cycle + $urandom_range(execute_max, execute_min);
    rob.push_back(x);
  endfunction

  function automatic resolve_t resolve_of(input tb_insn_t x);
    resolve_t r;
    r = '0;
    r.valid = 1'b1;
    r.ftq_idx = x.ftq_idx;
    r.offset = x.offset;
    r.br_type = x.dec.btype;
    r.rvc = x.len == 2;
    r.taken = x.taken;
    r.target = pc_of(x.dec.direct ? x.dec.target : x.next);
    r.mispredict = x.mispredict;
    return r;
  endfunction

  // Squash everything younger than rob[keep] and return the wrong-path instructions
  function automatic void squash_after(input int keep, ref tb_insn_t killed[$]);
    tb_insn_t x;
    x = rob[keep];
    killed.delete();
    while (rob.size() > keep + 1) killed.push_back(rob.pop_back());
    killed.reverse();
    for (int i = in_q.size() - 1; i >= 0; i--) begin
      if (in_q[i].block_seq > x.block_seq ||
          (in_q[i].block_seq == x.block_seq && in_q[i].offset > x.offset))
        in_q.delete(i);
    end

    // A start beat that still waits names a branch squashed now, which no port may carry later
    if (beats.size() != 0 && beats[0].start)
      foreach (killed[k]) if (killed[k].id == stream_id) beats.delete();
    squash_now = '{valid: 1'b1, all: 1'b0, block_seq: x.block_seq, offset: x.offset};
    note_kill(1'b0, x.block_seq, x.offset);
    repair_cycle = cycle;
  endfunction

  // Queue the start beat now and the wrong-path beats after it
  function automatic void start_stream(input tb_insn_t x, ref tb_insn_t killed[$]);
    mp_stream_t beat;
    int count;

    // Close a start beat that still waits, so that nothing younger retires into its stream
    if (beats.size() != 0 && beats[0].start) begin
      start_now = beats[0];
      start_now.last = 1'b1;
      note_start();
    end
    beats.delete();
    count = (killed.size() > StreamLimit) ? StreamLimit : killed.size();
    beat = '0;
    beat.valid = 1'b1;
    beat.start = 1'b1;
    beat.last = count == 0;
    beat.br_pc = pc_of(x.pc);
    beat.ftq_idx = x.ftq_idx;
    beat.cond = x.dec.btype == BrCond;
    beats.push_back(beat);
    for (int i = 0; i < count; i += WrongPathWidth) begin
      beat = '0;
      beat.valid = 1'b1;
      for (int j = 0; j < WrongPathWidth && i + j < count; j++) begin
        beat.insn[j].valid = 1'b1;
        beat.insn[j].pc = pc_of(killed[i+j].pc);
        beat.insn[j].rd_valid = killed[i+j].dec.rd_valid;
        beat.insn[j].rd = killed[i+j].dec.rd;
        check_live(killed[i+j], "wrong-path stream");
      end
      beat.last = i + WrongPathWidth >= count;
      beats.push_back(beat);
    end
    stream_id = x.id;
    streams++;
    branch_retired_at = -1;
    younger_retired_at = -1;
    start_at = cycle;
    if (start_delay_max != 0) start_at += $urandom_range(start_delay_max);
    start_waits = start_after_retire && x.on_path;
    stream_breaks = count != 0 && break_rule_percent != 0 &&
        $urandom_range(99) < break_rule_percent;
    if (stream_breaks) broken_streams++;

    // Hold a broken stream's start beat past the refetch, so that younger instructions can
    // retire before it
    if (stream_breaks && start_delay_max != 0) start_at += $urandom_range(2 * start_delay_max);
    next_beat_cycle = cycle;
  endfunction

  function automatic void note_start();
    int kind;
    kind = (branch_retired_at < 0) ? 0 :
        (younger_retired_at >= 0 && younger_retired_at < cycle) ? 3 :
        (branch_retired_at == cycle) ? 1 : 2;
    start_counts[kind]++;
    start_log.push_back(kind);
    if (start_log.size() > 1024) void'(start_log.pop_front());
  endfunction

  // The first count instructions behind the head could retire now
  function automatic logic behind_ready(input int count);
    if (rob.size() <= count) return 1'b0;
    for (int i = 1; i <= count; i++)
    if (rob[i].ready_cycle > cycle || (rob[i].dec.branch && !rob[i].resolved)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic eligible(input int i);
    tb_insn_t x;
    x = rob[i];
    if (resolve_window != 0 && i >= resolve_window) return 1'b0;
    return x.dec.branch && !x.resolved && x.pred_known && x.ready_cycle <= cycle;
  endfunction

  // A mispredicting branch waits for a partner in its block when pairs are wanted
  function automatic logic wait_for_pair(input int i);
    if (!pair_mode || !rob[i].mispredict) return 1'b0;
    foreach (rob[j]) begin
      if (j != i && rob[j].block_seq == rob[i].block_seq && rob[j].dec.branch &&
          !rob[j].resolved && !eligible(
              j
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pick up to two branches to resolve, out of order
  function automatic void pick_resolves(ref int picked[$]);
    int ready[$];
    picked.delete();
    foreach (rob[i]) if (eligible(i) && !wait_for_pair(i)) ready.push_back(i);
    if (ready.size() == 0) return;
    if (pair_mode) begin
      foreach (ready[a]) begin
        for (int b = a + 1; b < ready.size(); b++) begin
          if (rob[ready[a]].block_seq == rob[ready[b]].block_seq &&
              (rob[ready[a]].mispredict || rob[ready[b]].mispredict)) begin
            pair_toggle = !pair_toggle;
            picked.push_back(pair_toggle ? ready[b] : ready[a]);
            picked.push_back(pair_toggle ? ready[a] : ready[b]);
            if (rob[ready[a]].mispredict && rob[ready[b]].mispredict) same_cycle_pairs++;
            return;
          end
        end
      end
    end
    ready.shuffle();
    picked.push_back(ready[0]);
    if (ready.size() > 1) picked.push_back(ready[1]);
  endfunction

  // Redirect after the last retirement, squashing everything in flight
  function automatic void redirect(ref be_redirect_t r, input flush_kind_e flush,
                                   input logic new_context);
    addr_t pc;
    pc = path_pc[retire_next];
    if (new_context) begin
      asid = asid_t'($urandom);
      if ($urandom_range(1)) priv = ($urandom_range(1)) ? 2'd1 : 2'd3;
    end
    r = '0;
    r.valid = 1'b1;
    r.pc = pc_of(pc);
    r.asid = asid;
    r.priv = priv;
    r.flush = flush;

    stale.delete();
    foreach (rob[i]) begin
      if (stale.size() < ResolveWidth && rob[i].dec.branch && !rob[i].resolved)
        stale.push_back(rob[i]);
    end
    rob.delete();
    in_q.delete();

    // The redirect squashes nothing that retired, so a start beat that waits for its retired
    // branch still goes out, closing its stream
    if (beats.size() != 0 && beats[0].start && branch_retired_at >= 0) begin
      start_now = beats[0];
      start_now.last = 1'b1;
      note_start();
    end
    beats.delete();
    on_path = 1'b1;
    path_next = retire_next;
    squash_now = '{valid: 1'b1, all: 1'b1, block_seq: 0, offset: '0};
    note_kill(1'b1, 0, '0);
    repair_cycle = cycle;
    redirects++;

    restart_now = '0;
    restart_now.valid = 1'b1;
    restart_now.request = cycle;
    restart_now.idx_valid = last_valid;
    restart_now.idx = last_idx + 1'b1;
    restart_now.pc_valid = 1'b1;
    restart_now.pc = pc;
    restart_now.check_history = 1'b1;
    restart_now.taken = taken_before(retire_next);
    restart_now.first = epoch_taken;
    restart_now.timed = cycle > walk_end;
    restart_now.flush = flush != FlushNone;

    // A cut block has committed, so a second redirect before the next retirement cuts nothing
    cut_now = last_valid && !last_last;
    cut_idx = last_idx;
    cut_offset = last_offset;
    if (cut_now) last_last = 1'b1;
  endfunction

  // The committed history takes the predicted exit of a block that committed without its
  // repair, so the footprint of the true exit is replaced by the predicted one
  function automatic void commit_predicted_exit(input tb_insn_t x);
    int    earlier;
    int    delta;
    addr_t fp;
    earlier = (x.tidx > 0) ? taken_after[x.tidx-1] : 0;
    if (x.taken) begin
      hist_bits.delete(2 * earlier);
      hist_bits.delete(2 * earlier);
      path_bits.delete(earlier);
    end
    if (x.pred_taken) begin
      fp = footprint_bits(x.pc, x.pred_next);
      hist_bits.insert(2 * earlier, fp[0]);
      hist_bits.insert(2 * earlier, fp[1]);
      path_bits.insert(earlier, x.pc[2]);
    end
    delta = int'(x.pred_taken) - int'(x.taken);
    for (int i = x.tidx; i < taken_after.size(); i++) taken_after[i] += delta;
  endfunction

  // Repair at a mispredicted branch: squash what is younger, stream the wrong path, restart
  function automatic void repair_at(input int winner);
    tb_insn_t x;
    tb_insn_t killed[$];
    x = rob[winner];
    rob[winner].last = 1'b1;
    rob[winner].pred_next = x.next;
    rob[winner].pred_taken = x.taken;
    squash_after(winner, killed);
    if (x.dec.btype == BrCond) start_stream(x, killed);
    if (x.on_path) begin
      path_mispredicts++;
      refetch_from = cycle;
      on_path = 1'b1;
      path_next = x.tidx + 1;
      if (path_repairs_at.exists(x.pc)) path_repairs_at[x.pc]++;
      else path_repairs_at[x.pc] = 1;
      path_repair_records[x.pc].push_back(x.tidx);
      if (x.dec.btype inside {BrInd, BrICall}) path_indirect_mispredicts++;
      if (x.dec.btype == BrCond) path_cond_mispredicts++;
    end else begin
      wrong_mispredicts++;
    end
    restart_now = '0;
    restart_now.valid = 1'b1;
    restart_now.request = cycle;
    restart_now.idx_valid = 1'b1;
    restart_now.idx = x.ftq_idx + 1'b1;
    restart_now.pc_valid = 1'b1;
    restart_now.pc = x.next;
    restart_now.check_history = x.on_path;
    restart_now.taken = x.on_path ? taken_after[x.tidx] : 0;
    restart_now.first = epoch_taken;
    restart_now.timed = 1'b1;

    // Send one squashed branch of the same block again later, which must be ignored
    if (late_resolve_percent != 0 && $urandom_range(99) < late_resolve_percent) begin
      foreach (killed[k]) begin
        if (killed[k].block_seq == x.block_seq && killed[k].dec.branch) begin
          late = resolve_of(killed[k]);
          late.mispredict = 1'b1;
          late.taken = !late.taken;
          late_cycle = cycle + 1 + $urandom_range(1);
          break;
        end
      end
    end
  endfunction

  // One cycle of the back end
  task automatic step();
    resolve_t [ResolveWidth-1:0] res;
    retire_t [RetireWidth-1:0] ret;
    mp_stream_t beat;
    be_redirect_t red;
    int picked[$];
    int winner;
    int trap_mode;
    int count;
    int lane;
    flush_kind_e trap_flush;
    tb_insn_t x;
    logic stop;
    logic head_repair;
    int why_short;

    res = '0;
    ret = '0;
    beat = '0;
    red = '0;
    squash_now = '0;
    restart_now = '0;
    retired_now.delete();
    late_checks.delete();
    cut_now = 1'b0;
    record_redirect_now = 1'b0;

    // Decide on a trap or interrupt this cycle
    trap_mode = 0;
    if (trap_per_mille != 0 && (beats.size() == 0 || trap_in_stream) && retire_enable &&
        $urandom_range(
            999
        ) < trap_per_mille)
      trap_mode = 1 + $urandom_range(2);

    // A trap in mid-stream redirects at once, because nothing younger may retire yet
    if (trap_mode != 0 && beats.size() != 0 && !stream_breaks) begin
      trap_mode = 3;
      stream_traps++;
    end

    // Retire in order
    stop = 1'b0;
    trap_flush = FlushNone;
    if (trap_mode != 0 && $urandom_range(99) < flush_percent)
      trap_flush = $urandom_range(1) ? FlushSfence : FlushFencei;
    if (trap_mode == 3) begin
      redirect(red, trap_flush, $urandom_range(99) < asid_change_percent);
      stop = 1'b1;
    end else if (redirect_wanted) begin
      redirect(red, redirect_wanted_flush, 1'b0);
      redirect_wanted = 1'b0;
      stop = 1'b1;
    end
    if (redirect_request && !stop) begin
      if (!last_valid) first_redirects++;
      redirect(red, FlushNone, redirect_new_context);
      redirect_request = 1'b0;
      stop = 1'b1;
    end
    // The block of a head branch resolved in its retirement cycle committed as predicted,
    // so fetch is still on the predicted path and only a redirect brings it back
    if (head_redirect_due && !stop) begin
      redirect(red, FlushNone, 1'b0);
      stop = 1'b1;
    end
    head_redirect_due = 1'b0;

    // Resolve a mispredicted head branch in its retirement cycle. Its entry is no longer
    // live, so the unit repairs nothing and the block commits and trains with its
    // predicted exit.
    head_repair = 1'b0;
    if (!stop && retire_enable && head_resolve_percent != 0 && rob.size() != 0 &&
        retire_next < path_pc.size() - 1 && eligible(
            0
        ) && rob[0].last && rob[0].mispredict && rob[0].on_path && $urandom_range(
            99
        ) < head_resolve_percent) begin
      res[0] = resolve_of(rob[0]);
      rob[0].resolved = 1'b1;
      rob[0].unrepaired = 1'b1;
      commit_predicted_exit(rob[0]);
      head_repair = 1'b1;
      head_resolves++;
    end

    count = 0;
    lane = 0;
    why_short = 4;
    while (!stop && retire_enable && count < retire_width && rob.size() != 0 &&
           lane < RetireWidth) begin
      if (head_repair && count != 0) break;
      x = rob[0];
      if (retire_next >= path_pc.size() - 1) break;
      if (x.ready_cycle > cycle || (x.dec.branch && !x.resolved)) begin
        why_short = (x.dec.branch && !x.resolved) ? 2 : 1;
        break;
      end
      if (x.id > stream_id && !stream_breaks && (beats.size() != 0 || stream_done == cycle)) begin
        why_short = 3;
        break;
      end
      if (start_waits && x.id == stream_id && (count != 0 || !behind_ready(3))) break;
      if (!x.on_path) begin
        tb_error($sformatf("wrong-path instruction %h reached retirement", x.pc));
        break;
      end
      if (retire_next >= path_pc.size() || x.pc != path_pc[retire_next])
        tb_error($sformatf("retiring %h out of order", x.pc));
      check_live(x, "retire");

      // Lanes stay in program order but may leave gaps
      if (sparse_lanes && lane < RetireWidth - 1 && $urandom_range(3) == 0) lane++;
      ret[lane].valid = 1'b1;
      ret[lane].pc = pc_of(x.pc);
      ret[lane].ftq_idx = x.ftq_idx;
      ret[lane].last = x.last;
      ret[lane].rd_valid = x.rd_valid;
      ret[lane].rd = x.rd;
      lane++;
      void'(rob.pop_front());
      retired_now.push_back(x);
      if (verbose)
        $display("retire: cycle %0d %h idx %0d last %0d", cycle, x.pc, x.ftq_idx, x.last);
      count++;
      retire_next++;
      retired_total++;
      if (x.dec.branch) retired_branches++;
      last_retire_cycle = cycle;
      last_valid = 1'b1;
      last_idx = x.ftq_idx;
      last_offset = x.offset;
      last_last = x.last;
      if (x.id == stream_id) branch_retired_at = cycle;
      else if (x.id > stream_id && younger_retired_at < 0) younger_retired_at = cycle;

      // Redirects that follow a retirement
      if (x.dec.flush != FlushNone) begin
        redirect(red, x.dec.flush, 1'b0);
        stop = 1'b1;
      end else if (x.mispredict && !x.dec.branch) begin
        redirect(red, FlushNone, 1'b0);
        stop = 1'b1;
      end else if (retire_next == redirect_at_record) begin
        record_redirect_now = 1'b1;
        redirect(red, FlushNone, 1'b0);
        stop = 1'b1;
      end else if (x.pc == hook_pc && (++hook_seen % hook_every) == 0) begin
        hook_fired++;
        redirect(red, FlushNone, 1'b0);
        stop = 1'b1;
      end else if ((trap_mode == 1 && !x.last) || (trap_mode == 2 && x.last)) begin
        redirect(red, trap_flush, $urandom_range(99) < asid_change_percent);
        stop = 1'b1;
      end
    end

    if (count < RetireWidth) short_retire[(rob.size()==0)?0 : why_short]++;
    if (head_repair && !red.valid) head_redirect_due = 1'b1;

    // Resolve up to two branches, or send a stale pair under a redirect
    if (red.valid) begin
      // The redirect must win over mispredicts of the instructions it squashes
      if (redirect_resolve_percent != 0 && $urandom_range(99) < redirect_resolve_percent) begin
        foreach (stale[k]) begin
          res[k] = resolve_of(stale[k]);
          res[k].mispredict = 1'b1;
          res[k].taken = !res[k].taken;
        end
      end
    end else if (!head_repair) begin
      pick_resolves(picked);
      winner = -1;
      foreach (picked[k]) begin
        check_live(rob[picked[k]], "resolve");
        res[k] = resolve_of(rob[picked[k]]);
        if (rob[picked[k]].mispredict && (winner < 0 || picked[k] < winner)) winner = picked[k];
      end
      foreach (picked[k]) rob[picked[k]].resolved = 1'b1;
      if (verbose)
        foreach (picked[k])
        $display(
            "resolve: cycle %0d lane %0d %h idx %0d offset %0d taken %0d next %h mispredict %0d%s",
            cycle,
            k,
            rob[picked[k]].pc,
            rob[picked[k]].ftq_idx,
            rob[picked[k]].offset,
            rob[picked[k]].taken,
            rob[picked[k]].next,
            rob[picked[k]].mispredict,
            rob[picked[k]].on_path ? "" : " wrong path"
        );

      // Repair at the oldest mispredict
      if (winner >= 0) repair_at(winner);

      // Resolve a squashed branch again on purpose
      if (late_cycle == cycle) begin
        if (!res[1].valid) begin
          res[1] = late;
          late_sent++;
        end
        late_cycle = -1;
      end
    end

    // Stream beats
    if (start_now.valid) begin
      beat = start_now;
      start_now = '0;
    end else if (beats.size() != 0 && (beats[0].start ? cycle >= start_at &&
               !(start_waits && (branch_retired_at < 0 || branch_retired_at == cycle)) :
               cycle >= next_beat_cycle)) begin
      beat = beats.pop_front();
      if (beat.start) note_start();
      if (beat.last) stream_done = cycle;
      next_beat_cycle = cycle + (stream_breaks ? break_beat_gap : stream_beat_gap);
    end

    // Dispatch new instructions
    count = 0;
    while (!red.valid && in_q.size() != 0 && rob.size() < rob_limit && count < dispatch_width) begin
      dispatch_one(in_q.pop_front());
      count++;
    end

    resolve_q  <= res;
    retire_q   <= ret;
    stream_q   <= beat;
    redirect_q <= red;
  endtask

  task automatic hold_reset();
    resolve_q  <= '0;
    retire_q   <= '0;
    stream_q   <= '0;
    redirect_q <= '0;
  endtask

  // Drive one request of every kind in the first cycle after reset
  task automatic first_cycle_requests(input addr_t redirect_pc, input asid_t new_asid,
                                      input priv_t new_priv);
    resolve_t [ResolveWidth-1:0] res;
    mp_stream_t beat;
    be_redirect_t red;
    res = '0;
    for (int k = 0; k < ResolveWidth; k++) begin
      res[k].valid = 1'b1;
      res[k].ftq_idx = ftq_idx_t'($urandom);
      res[k].offset = offset_t'($urandom);
      res[k].br_type = BrCond;
      res[k].taken = 1'b1;
      res[k].target = pc_of(redirect_pc + 64);
      res[k].mispredict = 1'b1;
    end
    beat = '0;
    beat.valid = 1'b1;
    beat.start = 1'b1;
    beat.last = 1'b1;
    beat.cond = 1'b1;
    beat.br_pc = pc_of(redirect_pc);
    red = '0;
    red.valid = 1'b1;
    red.pc = pc_of(redirect_pc);
    red.asid = new_asid;
    red.priv = new_priv;
    asid = new_asid;
    priv = new_priv;
    resolve_q  <= res;
    retire_q   <= '0;
    stream_q   <= beat;
    redirect_q <= red;
  endtask

endmodule
