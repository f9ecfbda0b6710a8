// Checks and measurements

module mbp_tb_monitor
  import mbp_pkg::*;
  import mbp_tb_pkg::*;
();

  localparam int RestartCycles = 3;
  localparam int UntimedLimit = 5000;


  // Lookups and requests of the recent past
  typedef struct packed {
    longint     at;
    addr_t      pc;
    hist_ckpt_t hist;
  } lookup_entry_t;

  lookup_entry_t lookups                 [       $];
  longint        requests                [       $];
  longint        replays                 [       $];
  longint        full_cycles             [       $];
  logic          full_seen               [longint];
  longint        flush_requests          [       $];
  longint        flush_clears            [       $];
  tb_restart_t   checks                  [       $];

  // Blocks by FTQ index
  logic          block_live              [FtqDepth];
  addr_t         block_start             [FtqDepth];
  logic          block_done              [FtqDepth];
  logic          block_cut               [FtqDepth];
  offset_t       block_cut_offset        [FtqDepth];
  logic          block_committed         [FtqDepth];
  tb_insn_t      block_retired           [FtqDepth] [$];
  logic          commit_seen;
  ftq_idx_t      commit_last;

  logic          verbose = 1'b0;

  // Counters
  longint        request_count = 0;
  longint        history_checks = 0;
  longint        history_superseded = 0;
  longint        full_waits = 0;
  longint        full_wait_worst = 0;
  longint        second_clears = 0;
  longint        held_restarts = 0;
  longint        done_blocks = 0;
  longint        committed_blocks = 0;
  longint        trained_records = 0;
  longint        three_record_blocks = 0;
  longint        cut_commits = 0;
  longint        cut_trained = 0;
  longint        event_count             [string];
  event_counts_t last_counts;

  // One bimodal counter under watch, with the model of its value
  addr_t         watch_pc = '1;
  int            watch_model = 0;
  int            watch_trained = 0;
  int            watch_written = -1;
  int            watch_writes = 0;
  int            watch_skipped = 0;
  int            watch_mismatches = 0;
  int            watch_steps = 0;

  // Bimodal operation of a committed block on the watched row: its hand-over cycle and the
  // step it takes there
  typedef struct packed {
    longint at;
    logic   step;
    logic   taken;
  } watch_op_t;

  watch_op_t watch_ops[$];

  function automatic void reset_state();
    lookups.delete();
    requests.delete();
    replays.delete();
    full_cycles.delete();
    full_seen.delete();
    flush_requests.delete();
    flush_clears.delete();
    checks.delete();
    for (int i = 0; i < FtqDepth; i++) begin
      block_live[i] = 1'b0;
      block_done[i] = 1'b0;
      block_cut[i] = 1'b0;
      block_committed[i] = 1'b0;
      block_retired[i].delete();
    end
    commit_seen = 1'b0;
    done_blocks = committed_blocks;
    event_count.delete();
    last_counts = '0;
  endfunction

  initial reset_state();

  function automatic void count_event(input string name);
    if (event_count.exists(name)) event_count[name]++;
    else event_count[name] = 1;
  endfunction

  function automatic longint events_of(input string name);
    return event_count.exists(name) ? event_count[name] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Blocks, retirement and commit
  // ---------------------------------------------------------------------------

  function automatic void note_block(input tb_block_t block);
    ftq_idx_t idx;
    idx = block.ft.ftq_idx;
    if (block_live[idx] && block_done[idx] && !block_committed[idx])
      tb_error($sformatf("FTQ entry %0d was reused before its commit", idx));
    block_live[idx] = 1'b1;
    block_start[idx] = byte_address(block.ft.start_pc);
    block_done[idx] = 1'b0;
    block_cut[idx] = 1'b0;
    block_committed[idx] = 1'b0;
    block_retired[idx].delete();
  endfunction

  function automatic void note_retire(input tb_insn_t x);
    block_retired[x.ftq_idx].push_back(x);
    if (block_done[x.ftq_idx])
      tb_error($sformatf("%h retired in entry %0d after the entry completed", x.pc, x.ftq_idx));
    if (x.last) begin
      block_done[x.ftq_idx] = 1'b1;
      done_blocks++;
    end
  endfunction

  function automatic void note_cut(input ftq_idx_t idx, input offset_t offset);
    if (block_done[idx]) tb_error($sformatf("entry %0d cut after it completed", idx));
    block_done[idx] = 1'b1;
    block_cut[idx] = 1'b1;
    block_cut_offset[idx] = offset;
    done_blocks++;
  endfunction

  // Apply the training rule to a committed block and match it with what retired
  function automatic void check_commit(input ftq_commit_t c);
    ftq_idx_t idx;
    ftq_block_t b;
    logic trained[NumRecords];
    offset_t limit;
    int count;
    logic found;
    tb_insn_t x;
    tb_insn_t final_insn;

    idx = c.idx;
    b   = c.block;
    if (commit_seen && idx != commit_last + 1'b1)
      tb_error($sformatf("commit of entry %0d follows entry %0d", idx, commit_last));
    commit_seen = 1'b1;
    commit_last = idx;
    committed_blocks++;
    if (!block_live[idx]) begin
      tb_error($sformatf("commit of entry %0d, which was never fetched", idx));
      return;
    end
    if (!block_done[idx])
      tb_error($sformatf("commit of entry %0d before its last instruction retired", idx));
    if (block_committed[idx]) tb_error($sformatf("entry %0d committed twice", idx));
    block_committed[idx] = 1'b1;
    if (byte_address(b.start_pc) != block_start[idx])
      tb_error($sformatf(
               "commit of entry %0d starts at %h, fetched at %h",
               idx,
               byte_address(
                   b.start_pc
               ),
               block_start[idx]
               ));

    // Every valid record that is not a false hit trains, and none lies past the exit
    limit = 4'hf;
    case (b.exit_kind)
      ExitIntr: limit = b.end_offset;
      ExitTaken, ExitFall: if (b.exit_rec != RecNone) limit = b.rec[b.exit_rec].offset;
      default: tb_error($sformatf("commit of entry %0d with exit kind %0d", idx, b.exit_kind));
    endcase
    if (b.exit_kind == ExitTaken && b.exit_rec == RecNone)
      tb_error($sformatf("commit of entry %0d: taken exit without a record", idx));
    count = 0;
    for (int r = 0; r < NumRecords; r++) begin
      trained[r] = b.rec[r].valid && !b.rec[r].false_hit;
      if (!trained[r]) continue;
      if (b.rec[r].offset > limit)
        tb_error($sformatf(
                 "commit of entry %0d: record %0d at offset %0d lies past the exit at %0d",
                 idx,
                 r,
                 b.rec[r].offset,
                 limit
                 ));
      count++;
      for (int q = 0; q < r; q++)
      if (trained[q] && b.rec[q].offset == b.rec[r].offset)
        tb_error($sformatf("commit of entry %0d trains offset %0d twice", idx, b.rec[r].offset));
      found = 1'b0;
      for (int i = 0; i < block_retired[idx].size(); i++)
      if (block_retired[idx][i].offset == b.rec[r].offset && block_retired[idx][i].dec.branch)
        found = 1'b1;
      if (!found)
        tb_error($sformatf(
                 "commit of entry %0d trains record %0d at offset %0d, where no branch retired",
                 idx,
                 r,
                 b.rec[r].offset
                 ));
    end
    trained_records += count;
    if (watch_pc != '1) watch_commit(c, block_start[idx]);
    if (count >= 3) three_record_blocks++;

    // Every retired taken, mispredicted or corrected branch is trained once
    for (int i = 0; i < block_retired[idx].size(); i++) begin
      x = block_retired[idx][i];
      if (!x.dec.branch) continue;
      found = 1'b0;
      for (int r = 0; r < NumRecords; r++)
      if (trained[r] && b.rec[r].offset == x.offset) found = 1'b1;
      // A branch resolved in its retirement cycle trains as its block predicted it
      if (x.unrepaired) continue;
      if ((x.taken || x.mispredict || x.corrected) && !found)
        tb_error($sformatf("branch %h retired in entry %0d but does not train", x.pc, idx));
      if (x.taken && !(b.exit_kind == ExitTaken && b.exit_rec != RecNone &&
                       b.rec[b.exit_rec].offset == x.offset))
        tb_error($sformatf("taken branch %h is not the exit of entry %0d", x.pc, idx));
    end

    // Exit and target
    if (block_cut[idx]) begin
      cut_commits++;
      if (count != 0) cut_trained++;
      if (b.exit_kind != ExitIntr || b.end_offset != block_cut_offset[idx])
        tb_error($sformatf(
                 "entry %0d cut after offset %0d commits with exit %0d end %0d",
                 idx,
                 block_cut_offset[idx],
                 b.exit_kind,
                 b.end_offset
                 ));
    end else if (block_retired[idx].size() != 0) begin
      final_insn = block_retired[idx][$];
      if (b.exit_kind == ExitIntr)
        tb_error($sformatf("entry %0d commits as interrupted without a redirect", idx));
      if (final_insn.taken && !final_insn.unrepaired && byte_address(b.target) != final_insn.next)
        tb_error($sformatf(
                 "entry %0d commits with target %h, the branch went to %h",
                 idx,
                 byte_address(
                     b.target
                 ),
                 final_insn.next
                 ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // History after each repair
  // ---------------------------------------------------------------------------

  function automatic void note_request(input longint at);
    if (verbose) $display("request: cycle %0d", at);
    request_count++;
    if (requests.size() == 0 || requests[$] != at) requests.push_back(at);
    while (requests.size() > 64) void'(requests.pop_front());
  endfunction

  function automatic void add_check(input tb_restart_t r);
    if (r.valid && r.flush) flush_requests.push_back(r.request);
    while (flush_requests.size() > 64) void'(flush_requests.pop_front());
    if (r.valid && r.check_history) checks.push_back(r);
  endfunction

  function automatic longint next_request(input longint at);
    foreach (requests[i]) if (requests[i] > at) return requests[i];
    return -1;
  endfunction

  function automatic logic replayed_at(input longint at);
    foreach (replays[i]) if (replays[i] == at) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic full_at(input longint at);
    return full_seen.exists(at);
  endfunction

  // Last cycle in which a restart due in s1 in cycle due may arrive. Every lookup that
  // training displaced after the request moves it one cycle later, and so does every
  // cycle from due on in which it waits in s1 for a free FTQ entry.
  function automatic longint restart_deadline(input longint after, input longint due,
                                              input longint limit, output longint waited);
    longint last;
    last   = due;
    waited = 0;
    for (longint c = after + 1; c <= last && last < limit; c++) begin
      if (replayed_at(c)) last++;
      else if (c >= due && full_at(c)) begin
        last++;
        waited++;
      end
    end
    return last;
  endfunction

  // Cycle in which the context flush holding a request cleared the tables, -1 while it
  // still holds, -2 when no flush was requested up to and including the request
  function automatic longint flush_clear_for(input longint at);
    longint started;
    started = -1;
    foreach (flush_requests[i]) if (flush_requests[i] <= at) started = flush_requests[i];
    if (started < 0) return -2;
    // A flush requested in the cycle its predecessor clears waits for a clear of its own
    foreach (flush_clears[i]) if (flush_clears[i] > started) return flush_clears[i];
    return -1;
  endfunction

  // First flush request after cycle from and before cycle to, -1 if none
  function automatic longint flush_between(input longint from, input longint to);
    foreach (flush_requests[i])
    if (flush_requests[i] > from && flush_requests[i] < to) return flush_requests[i];
    return -1;
  endfunction

  function automatic longint clear_after(input longint at);
    foreach (flush_clears[i]) if (flush_clears[i] > at) return flush_clears[i];
    return -1;
  endfunction

  // Find the restart's first lookup up to cycle last, and whether any had the expected history
  function automatic logic scan_window(input tb_restart_t r, input longint last,
                                       input hist_ckpt_t expected, output lookup_entry_t first,
                                       output logic match);
    logic seen;
    seen  = 1'b0;
    match = 1'b0;
    first = '0;
    foreach (lookups[i]) begin
      if (lookups[i].at > r.request && lookups[i].at <= last && lookups[i].pc == r.pc) begin
        if (!seen) first = lookups[i];
        seen = 1'b1;
        if (lookups[i].hist == expected) match = 1'b1;
      end
    end
    return seen;
  endfunction

  // Decide a check once its window has been seen, and return 1 when done
  function automatic logic evaluate(input tb_restart_t r);
    longint last;
    longint superseded;
    longint clear;
    longint held_until;
    longint deadline;
    longint waited;
    longint second;
    longint later;
    hist_ckpt_t expected;
    logic seen;
    logic match;
    lookup_entry_t first;
    string late;

    superseded = next_request(r.request);
    waited = 0;
    if (r.timed)
      last = restart_deadline(
          r.request, r.request + RestartCycles, r.request + UntimedLimit, waited
      );
    else last = r.request + UntimedLimit;

    // A request under a context flush reaches s1 in the cycle after the flush clears the tables
    held_until = -1;
    clear = -2;
    if (r.timed) begin
      clear = flush_clear_for(r.request);
      if (clear == -1) begin
        if (cycle - 1 <= r.request + UntimedLimit) return 1'b0;
        history_checks++;
        tb_error($sformatf(
                 "context flush holding the restart at %h requested in cycle %0d never cleared",
                 r.pc,
                 r.request
                 ));
        return 1'b1;
      end
      if (clear >= 0 && clear + 1 > last) begin
        held_until = clear;
        last = restart_deadline(held_until, held_until + 1, held_until + 1 + UntimedLimit, waited);
      end
    end
    deadline = last;
    if (superseded >= 0 && superseded < last) last = superseded;

    // Wait until every lookup of the window has been seen, or an untimed restart showed
    expected = history_after(r.taken, r.first);
    seen = scan_window(r, last, expected, first, match);
    if (cycle - 1 <= last + (r.timed ? 4 : 0) && !(seen && !r.timed)) return 1'b0;

    // A flush requested shortly before a clear may miss it and wait for a clear of its own.
    // Only a clear after the request can hold it, because the flush it names may have
    // cleared long before.
    if (!seen && clear >= 0) begin
      second = clear_after(clear);
      if (second < 0 && (superseded < 0 || superseded >= cycle - 4)) begin
        if (cycle - 1 <= r.request + UntimedLimit) return 1'b0;
      end else if (second >= r.request && (superseded < 0 || superseded > second)) begin
        held_until = second;
        last = restart_deadline(second, second + 1, second + 1 + UntimedLimit, waited);
        deadline = last;
        if (superseded >= 0 && superseded < last) last = superseded;
        seen = scan_window(r, last, expected, first, match);
        if (cycle - 1 <= last + 4) return 1'b0;
        if (seen) second_clears++;
      end
    end

    // A flush requested after the repair but before its restart was due holds s1 from the
    // cycle after that request, so the restart comes in the cycle after the flush's clear
    if (!seen && r.timed && held_until < 0) begin
      later = flush_between(r.request, last);
      if (later >= 0) begin
        second = clear_after(later);
        if (second < 0) begin
          if (cycle - 1 <= r.request + UntimedLimit) return 1'b0;
        end else begin
          held_until = second;
          last = restart_deadline(second, second + 1, second + 1 + UntimedLimit, waited);
          deadline = last;
          if (superseded >= 0 && superseded < last) last = superseded;
          seen = scan_window(r, last, expected, first, match);
          if (cycle - 1 <= last + 4) return 1'b0;
          if (seen) held_restarts++;
        end
      end
    end

    history_checks++;

    // Count the restarts that waited in s1 for a free FTQ entry
    if (seen && r.timed && first.at > deadline - waited) begin
      full_waits++;
      if (first.at - (deadline - waited) > full_wait_worst)
        full_wait_worst = first.at - (deadline - waited);
    end

    if (verbose)
      $display(
          "check: request %0d pc %h window to %0d seen %0d match %0d lookups %0d",
          r.request,
          r.pc,
          last,
          seen,
          match,
          lookups.size()
      );
    if (!seen) begin
      if (superseded >= 0 && (superseded <= deadline || !r.timed)) history_superseded++;
      else if (r.timed) begin
        late = "";
        foreach (lookups[i]) begin
          if (late == "" && lookups[i].at > last && lookups[i].pc == r.pc)
            late = $sformatf(
                " (it came in cycle %0d with %s history)",
                lookups[i].at,
                lookups[i].hist == expected ? "the expected" : "a wrong"
            );
        end
        tb_error($sformatf(
                 "restart at %h requested in cycle %0d did not reach s1 by cycle %0d%s%s%s",
                 r.pc,
                 r.request,
                 last,
                 late,
                 full_at(
                     last
                 ) ? ", the FTQ was full in that cycle" : "",
                 held_until >= 0 ? $sformatf(
                     ", the flush cleared the tables in cycle %0d", held_until
                 ) : ""
                 ));
      end else
        tb_error($sformatf("restart at %h requested in cycle %0d never came", r.pc, r.request));
    end else if (held_until >= 0 && first.at <= held_until) begin
      tb_error($sformatf(
               "restart at %h requested in cycle %0d reached s1 in cycle %0d, while the flush held prediction until cycle %0d",
               r.pc,
               r.request,
               first.at,
               held_until
               ));
    end else if (!match) begin
      tb_error($sformatf(
               "history after the repair in cycle %0d (restart %h): %s, expected %s",
               r.request,
               r.pc,
               history_text(
                   first.hist
               ),
               history_text(
                   expected
               )
               ));
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Watched bimodal counter
  // ---------------------------------------------------------------------------

  function automatic logic watch_row(input addr_t pc, input bank_t bank, input logic [6:0] row);
    addr_t region;
    region = pc >> 5;
    return bank == (region[1:0] ^ region[3:2] ^ region[5:4]) && row == region[8:2];
  endfunction

  function automatic logic [1:0] watch_step(input logic [1:0] value, input logic taken);
    if (taken) return (value == 2'd3) ? value : value + 2'd1;
    return (value == 2'd0) ? value : value - 2'd1;
  endfunction

  // Queue the block's bimodal operation when it shares the watched row
  // A conditional record leaves out its step when its counter in meta.bim_row is saturated
  // toward the outcome, and the block writes the row only when one of its records steps.
  function automatic void watch_commit(input ftq_commit_t c, input addr_t start);
    ftq_block_t b;
    watch_op_t  op;
    logic       writes;
    bank_t      bank;
    addr_t      region;
    b      = c.block;
    region = watch_pc >> 5;
    bank   = region[1:0] ^ region[3:2] ^ region[5:4];
    if (!watch_row(start, bank, region[8:2])) return;
    op.at    = cycle;
    op.step  = 1'b0;
    op.taken = 1'b0;
    writes   = 1'b0;
    for (int r = 0; r < NumRecords; r++) begin
      logic taken;
      logic due;
      if (!b.rec[r].valid || b.rec[r].false_hit || b.rec[r].btype != BrCond) continue;
      taken  = b.exit_kind == ExitTaken && r == int'(b.exit_rec);
      due    = c.meta.bim_row[b.rec[r].offset] != (taken ? 2'd3 : 2'd0);
      writes = writes | due;
      if (b.rec[r].offset != watch_pc[4:1]) continue;
      if (start - (start & 31) + 2 * addr_t'(b.rec[r].offset) == watch_pc) begin
        watch_trained++;
        if (!due) watch_skipped++;
      end
      op.step  = due;
      op.taken = taken;
    end
    if (writes) watch_ops.push_back(op);
  endfunction

  // Check a write of the watched row against the operations queued before it
  // An operation enters its queue in the cycle after its hand-over and takes over a write of
  // its row in its entry cycle, so a write covers exactly the operations handed over two or more
  // cycles before it. Their steps apply to the counter as it stands.
  function automatic void watch_write(input bim_wr_t bim_wr);
    logic [1:0] by_read;
    int         covered;
    if (!watch_row(watch_pc, bim_wr.bank, bim_wr.row)) return;
    watch_written = bim_wr.data[watch_pc[4:1]];
    watch_writes++;
    covered = 0;
    while (covered < watch_ops.size() && watch_ops[covered].at + 2 <= cycle) covered++;
    if (covered == 0) begin
      watch_mismatches++;
      tb_error($sformatf(
               "watched bimodal row written in cycle %0d with no operation queued before it", cycle
               ));
      watch_model = watch_written;
      return;
    end
    by_read = watch_model[1:0];
    for (int i = 0; i < covered; i++) begin
      watch_op_t op;
      op = watch_ops.pop_front();
      if (!op.step) continue;
      by_read = watch_step(by_read, op.taken);
      watch_steps++;
    end
    if (watch_written != int'(by_read)) begin
      watch_mismatches++;
      if (watch_mismatches <= 10)
        tb_error($sformatf(
                 "watched bimodal counter written %0d in cycle %0d, %0d by the %0d operations queued before it",
                 watch_written,
                 cycle,
                 by_read,
                 covered
                 ));
    end
    watch_model = watch_written;
  endfunction

  // Operations on the watched row that are still queued and would change the counter
  // An operation that reads and changes nothing leaves without a write.
  function automatic int watch_unwritten();
    logic [1:0] value;
    value = watch_model[1:0];
    foreach (watch_ops[i]) if (watch_ops[i].step) value = watch_step(value, watch_ops[i].taken);
    return (int'(value) != watch_model) ? watch_ops.size() : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------

  task automatic sample (input lookup_req_t lookup, input logic enq_ready, input logic commit_valid,
                         input logic commit_ready, input ftq_commit_t commit, input events_t ev,
                         input event_counts_t counts, input bim_wr_t bim_wr);
    lookup_entry_t e;

    if (lookup.valid) begin
      if (verbose)
        $display(
            "lookup: cycle %0d pc %h %s",
            cycle - 1,
            {
              16'd0, lookup.region, lookup.start_offset, 1'b0
            },
            history_text(
                lookup.hist
            )
        );
      e.at   = cycle - 1;
      e.pc   = {16'd0, lookup.region, lookup.start_offset, 1'b0};
      e.hist = lookup.hist;
      lookups.push_back(e);
    end
    while (lookups.size() != 0 && lookups[0].at < cycle - UntimedLimit - 8)
      void'(lookups.pop_front());
    while (lookups.size() > 4096) void'(lookups.pop_front());
    // A lookup that training displaced repeats one cycle later. The event output is
    // registered, so the pulse sampled now belongs to the cycle before the lookup's.
    if (ev.lookup_replay) begin
      replays.push_back(cycle - 2);
      if (verbose) $display("replay: cycle %0d", cycle - 2);
    end
    while (replays.size() > 32) void'(replays.pop_front());

    // Record the cycles in which the FTQ has no free entry
    if (!enq_ready) begin
      full_cycles.push_back(cycle - 1);
      full_seen[cycle-1] = 1'b1;
    end
    while (full_cycles.size() != 0 && full_cycles[0] < cycle - UntimedLimit - 8)
      full_seen.delete(full_cycles.pop_front());

    // Record each table clear, which the registered pulse shows one cycle late
    if (ev.context_flush) begin
      flush_clears.push_back(cycle - 2);
      if (verbose) $display("flush clear: cycle %0d", cycle - 2);
    end
    while (flush_clears.size() > 64) void'(flush_clears.pop_front());

    for (int i = checks.size() - 1; i >= 0; i--) if (evaluate(checks[i])) checks.delete(i);

    if (commit_valid && commit_ready) check_commit(commit);

    // Events
    if (ev.block_enq) count_event("block_enq");
    if (ev.fetch_sent) count_event("fetch_sent");
    if (ev.ubtb_hit) count_event("ubtb_hit");
    if (ev.s2_override) count_event("s2_override");
    if (ev.s3_override) count_event("s3_override");
    if (ev.remainder) count_event("remainder");
    if (ev.lookup_replay) count_event("lookup_replay");
    if (ev.mispredict) count_event("mispredict");
    if (ev.correction) count_event("correction");
    if (ev.be_redirect) count_event("be_redirect");
    if (ev.context_flush) count_event("context_flush");
    if (ev.block_commit) count_event("block_commit");
    if (ev.train_starve) count_event("train_starve");
    if (ev.vpc_walk) count_event("vpc_walk");
    if (ev.vpc_new_target) count_event("vpc_new_target");
    if (ev.hint_sent) count_event("hint_sent");
    if (ev.merge_found) count_event("merge_found");
    if (ev.episode_abandoned) count_event("episode_abandoned");
    if (ev.ftq_refuse) count_event("ftq_refuse");
    if (ev.ftq_refuse_train) count_event("ftq_refuse_train");
    if (ev.ftq_full_train) count_event("ftq_full_train");

    // Counted events: the counters add the counts, and the output shows the cycles with any
    if (ev.train_drop !== (last_counts.train_drop != '0)
        || ev.update_drop !== (last_counts.update_drop != '0)
        || ev.mp_conf_up !== (last_counts.mp_conf_up != '0)
        || ev.mp_conf_down !== (last_counts.mp_conf_down != '0))
      tb_error($sformatf(
               "counted events show %b%b%b%b after counts %0d %0d %0d %0d",
               ev.train_drop,
               ev.update_drop,
               ev.mp_conf_up,
               ev.mp_conf_down,
               last_counts.train_drop,
               last_counts.update_drop,
               last_counts.mp_conf_up,
               last_counts.mp_conf_down
               ));
    event_count["train_drop"] = events_of("train_drop") + counts.train_drop;
    event_count["update_drop"] = events_of("update_drop") + counts.update_drop;
    event_count["mp_conf_up"] = events_of("mp_conf_up") + counts.mp_conf_up;
    event_count["mp_conf_down"] = events_of("mp_conf_down") + counts.mp_conf_down;
    last_counts = counts;

    // Watched bimodal counter
    if (bim_wr.valid && watch_pc != '1) watch_write(bim_wr);
  endtask

  // Every block that completed has committed once
  function automatic void final_checks();
    longint pending;
    if (checks.size() != 0)
      tb_error($sformatf("%0d history checks still open at the end", checks.size()));
    pending = done_blocks - committed_blocks;
    if (pending != 0) begin
      for (int i = 0; i < FtqDepth; i++)
      if (block_live[i] && block_done[i] && !block_committed[i])
        $display(
            "uncommitted: entry %0d at %h%s",
            i,
            block_start[i],
            block_cut[i] ? " cut by a redirect" : ""
        );
      tb_error($sformatf("%0d blocks completed but %0d committed", done_blocks, committed_blocks));
    end
  endfunction

endmodule
