// Merge-point reference model

typedef class mbp_model;

// Merge-point table entry
typedef struct packed {
  logic                    valid;
  logic [MptTagWidth-1:0]  tag;
  pc_t                     merge_pc;
  dist_t                   distance;
  reg_vec_t                reg_vec;
  logic [MptConfWidth-1:0] conf;
  logic [MptGenWidth-1:0]  gen;
} mpp_entry_t;

// Decision for one slot of a block
typedef struct packed {
  conf_e    conf;
  logic     slow;
  mp_meta_t mp;
  mp_hint_t hint;
} mpp_slot_t;

// JRS and latency-table training of one committed block, written a cycle after the handshake
typedef struct {
  longint unsigned              cycle;
  ftq_idx_t                     ftq_idx;
  bit                           cond[NumRecords];
  bit                           right[NumRecords];
  bit                           resolved[NumRecords];
  latency_t sample[NumRecords];
  pc_t                          br_pc[NumRecords];
  hist_ckpt_t                   hist;
} mpp_train_t;

// Merge that the wrong-path buffer owes the table
typedef struct packed {
  longint unsigned cycle;   // retirement that found it
  mp_insert_t      insert;
} mpp_due_t;

// Update-list candidate, entry and outcome
typedef struct packed {
  int unsigned            lane;
  logic [MptSetWidth-1:0] set;
  logic [MptWayWidth-1:0] way;
  logic [MptGenWidth-1:0] gen;
  logic                   written;
} mpp_cand_t;

typedef struct packed {
  logic [MptSetWidth-1:0] set;
  logic [MptWayWidth-1:0] way;
  logic [MptGenWidth-1:0] gen;
  pc_t                    merge_pc;
  dist_t                  distance;
  reg_vec_t               reg_vec;
  int unsigned            count;
  longint unsigned        group;     // cycle of its branch's retire group
  int unsigned            lane;      // its branch's lane in that group
} mpp_list_t;

typedef struct packed {
  logic [MptSetWidth-1:0] set;
  logic [MptWayWidth-1:0] way;
  logic [MptGenWidth-1:0] gen;
  logic                   right;
} mpp_outcome_t;

// Retire group on its way through the update list
typedef struct {
  longint unsigned cycle;
  retire_t         lane[RetireWidth];
  mpp_cand_t       cand[$];
} mpp_group_t;

// Changes of one cycle, as the table-change net shows them a cycle later
typedef struct {
  bit                      flush;
  bit                      insert;
  int unsigned             insert_set;
  int unsigned             insert_way;
  mpp_entry_t              insert_entry;
  logic [MptConfWidth-1:0] conf[int unsigned];  // by set * ways + way
  int unsigned             drops;
  int unsigned             ups;
  int unsigned             downs;
  int unsigned             drops_stale;
  int unsigned             drops_full;
  int unsigned             drops_insert;
} mpp_change_t;

// Events of the merge-point units, in events_t order from hint_sent
localparam int unsigned MppEvents = 6;
localparam int unsigned EvHint = 0;
localparam int unsigned EvMerge = 1;
localparam int unsigned EvAbandon = 2;
localparam int unsigned EvDrop = 3;
localparam int unsigned EvUp = 4;
localparam int unsigned EvDown = 5;

// Reasons for an update-list drop: candidates, outcomes and removed entries
localparam int unsigned MppDropReasons = 8;
localparam int unsigned DropCandInvalid = 0;
localparam int unsigned DropCandGen = 1;
localparam int unsigned DropCandFifth = 2;
localparam int unsigned DropCandFull = 3;
localparam int unsigned DropOutInsert = 4;
localparam int unsigned DropOutInvalid = 5;
localparam int unsigned DropOutGen = 6;
localparam int unsigned DropEntryWritten = 7;

// Events that can occur several times in one cycle and reach the counters as counts
localparam int unsigned MppCountedEvents = 3;
localparam int unsigned DebtLimit = 255;
localparam int unsigned RateLows = 65536;

function automatic string mpp_drop_name(int unsigned r);
  case (r)
    DropCandInvalid: return "candidate, way invalid";
    DropCandGen: return "candidate, generation changed";
    DropCandFifth: return "candidate, fifth in its group";
    DropCandFull: return "candidate, no free entry";
    DropOutInsert: return "outcome, insert on its way";
    DropOutInvalid: return "outcome, way invalid";
    DropOutGen: return "outcome, generation changed";
    default: return "list entry, way written";
  endcase
endfunction

// How an update-list entry was decided
localparam int unsigned MppEnds = 3;
localparam int unsigned EndRight = 0;
localparam int unsigned EndRegister = 1;
localparam int unsigned EndDistance = 2;

function automatic string mpp_event_name(int unsigned e);
  case (e)
    EvHint: return "hint_sent";
    EvMerge: return "merge_found";
    EvAbandon: return "episode_abandoned";
    EvDrop: return "update_drop";
    EvUp: return "mp_conf_up";
    default: return "mp_conf_down";
  endcase
endfunction

// Register vector bit of a destination; x0 is never written
function automatic reg_vec_t mpp_dest(logic rd_valid, reg_idx_t rd);
  if (!rd_valid || rd == '0) return '0;
  return reg_vec_t'(1) << rd;
endfunction

class model_mpp;
  mbp_model parent;

  // Merge-point table and the slot records of every FTQ index
  mpp_entry_t mpt[MptSets][MptWays];
  offset_t rec_offset[FtqDepth][NumSlots];
  mp_meta_t rec_mp[FtqDepth][NumSlots];
  bit rec_written[FtqDepth][NumSlots];

  // Confidence training in flight
  mpp_train_t trains[$];

  // Wrong-path buffer
  bit ep_live;
  pc_t ep_br_pc;
  ftq_idx_t ep_ftq_idx;
  longint unsigned ep_ptr;
  bit ep_open;
  bit ep_probing;
  int unsigned ep_captured;
  int unsigned ep_steps;
  reg_vec_t ep_correct;
  pc_t ep_tag_pc[WpbSets][$];
  int unsigned ep_tag_num[WpbSets][$];
  reg_vec_t ep_union[MergeWindow+1];
  bit ep_late;
  bit stream_open;
  longint unsigned stream_ptr;
  bit abandoned_now;
  mpp_due_t inserts_due[$];

  // Retirement records, kept whatever the episode state, and their values as the cycle began
  bit last_ret_valid;
  pc_t last_ret_pc;
  ftq_idx_t last_ret_idx;
  bit entry_committed[FtqDepth];
  bit before_ret_valid;
  pc_t before_ret_pc;
  ftq_idx_t before_ret_idx;
  bit before_committed[FtqDepth];
  bit enq_report_valid;
  ftq_idx_t enq_report_idx;

  // Update list
  mpp_list_t list[$];
  mpp_group_t groups[$];
  mpp_outcome_t outcomes[$];
  bit insert_next;
  mp_insert_t insert_pending;
  mpp_change_t change_due;
  bit change_due_valid;
  bit flush_now;

  // Event pulses owed by the unit, and the counts of the cycles whose pulses are due
  int unsigned owed[MppEvents];
  int unsigned expected[MppEvents];
  longint unsigned counted[MppEvents];
  longint unsigned count_cycle[$];
  int unsigned count_due[$][MppCountedEvents];

  // Occurrences that a debt of 255 pulses per event would have lost
  int unsigned debt_owed[MppCountedEvents];
  longint unsigned debt_lost[MppCountedEvents];
  int unsigned debt_worst[MppCountedEvents];
  longint unsigned stat_multi_cycles[MppCountedEvents];

  // Most occurrences in one cycle, and the longest stretch of cycles with more occurrences
  // than cycles. The stretch is found from the running sum of occurrences less one per cycle:
  // it ends at the current cycle and starts after the earliest cycle whose sum was lower. Only
  // a new lowest sum can be that cycle, so the lowest sums are kept in a list. The list keeps
  // the newest RateLows, so that a quiet run does not grow it without bound, and a stretch
  // longer than that many cycles can be reported short.
  int unsigned stat_peak[MppCountedEvents];
  longint rate_sum[MppCountedEvents];
  longint rate_cycles;
  longint rate_low_sum[MppCountedEvents][$];
  longint rate_low_cycle[MppCountedEvents][$];
  longint stat_longest_above[MppCountedEvents];

  // Figures
  int unsigned buckets[3][2];
  int unsigned stat_slots_used;
  int unsigned stat_hints_enq;
  int unsigned stat_episodes;
  int unsigned stat_start_kind[4];  // waiting, branch retired, committed, branch in this cycle
  int unsigned stat_late_merges;
  int unsigned stat_wait_abandons;
  int unsigned stat_wait_cuts;
  int unsigned stat_probes;
  int unsigned stat_merges;
  int unsigned stat_allocs;
  int unsigned stat_candidates;
  int unsigned stat_drops[MppDropReasons];
  int unsigned stat_ends[MppEnds];
  longint unsigned stat_end_counts[MppEnds];
  longint unsigned stat_full_cycles;
  int unsigned stat_insert_kind[4];  // miss, new merge PC, same merge PC, same payload
  int unsigned stat_insert_race;
  int unsigned stat_window[2];
  int unsigned stat_fill_older;
  int unsigned stat_flush_live;
  int unsigned stat_flush_list;
  int unsigned stat_probe_full;
  int unsigned stat_eight_probe_full;
  int unsigned stat_eight_probe;
  int unsigned stat_eight_full;
  int unsigned stat_eight_cycles;
  int unsigned stat_eight_run;
  int unsigned stat_eight_longest;
  int unsigned stat_inserts_seen;
  int unsigned stat_conf_writes;

  function new(mbp_model owner);
    parent = owner;
    reset();
  endfunction

  function void reset();
    foreach (mpt[s, w]) mpt[s][w] = '0;
    foreach (rec_mp[i, s]) begin
      rec_mp[i][s]      = '0;
      rec_offset[i][s]  = '0;
      rec_written[i][s] = 1'b0;
    end
    trains.delete();
    ep_live          = 1'b0;
    stream_open      = 1'b0;
    last_ret_valid   = 1'b0;
    before_ret_valid = 1'b0;
    enq_report_valid = 1'b0;
    foreach (entry_committed[i]) begin
      entry_committed[i]  = 1'b0;
      before_committed[i] = 1'b0;
    end
    inserts_due.delete();
    list.delete();
    groups.delete();
    outcomes.delete();
    insert_next      = 1'b0;
    change_due_valid = 1'b0;
    foreach (owed[e]) owed[e] = 0;
    foreach (counted[e]) counted[e] = 0;
    foreach (debt_owed[e]) debt_owed[e] = 0;
    count_cycle.delete();
    count_due.delete();
  endfunction

  function void occur(int unsigned e, int unsigned times = 1);
    if (!(e inside {EvDrop, EvUp, EvDown})) owed[e] += times;
    expected[e] += times;
    counted[e] += times;
  endfunction

  // ---------------------------------------------------------------------------
  // Confidence and cost
  // ---------------------------------------------------------------------------

  function conf_e level_of(tage_pred_t p, logic [JrsCtrWidth-1:0] jrs_value);
    bit is_weak;
    if (p.provider == 0) is_weak = p.provider_ctr[1:0] inside {2'd1, 2'd2};
    else is_weak = p.provider_ctr inside {3'd3, 3'd4};
    if (is_weak) return ConfLow;
    if (jrs_value == 4'd15) return ConfHigh;
    return ConfMed;
  endfunction

  // Decision for a slot from the tables as they stand at the start of the cycle
  function mpp_slot_t decide(ftq_block_t blk, tage_pred_t p, hist_ckpt_t h, int unsigned s);
    mpp_slot_t                   d;
    pc_t                         br_pc;
    logic      [MptSetWidth-1:0] set;
    bit                          pick;
    d = '0;
    d.conf = ConfNone;
    if (!blk.rec[s].valid || blk.rec[s].btype != BrCond) return d;
    if (blk.exit_rec != RecNone && blk.rec[s].offset > blk.rec[blk.exit_rec].offset) return d;
    br_pc  = make_pc(pc_region(blk.start_pc), blk.rec[s].offset);
    d.conf = level_of(p, parent.jrs[model_jrs_idx(br_pc, h)]);
    d.slow = parent.blt[model_blt_idx(br_pc)] >= parent.cfg.lat_threshold;
    pick   = d.conf == ConfLow || (d.conf == ConfMed && d.slow);
    set    = model_mpt_set(br_pc);
    for (int w = 0; w < MptWays; w++) begin
      mpp_entry_t e;
      e = mpt[set][w];
      if (!e.valid || e.tag != model_mpt_tag(br_pc)) continue;
      if (pick) begin
        d.mp.used = 1'b1;
        d.mp.set  = set;
        d.mp.way  = MptWayWidth'(w);
        d.mp.gen  = e.gen;
        if (parent.cfg.mpp_en && e.conf >= parent.cfg.hint_conf) begin
          d.hint.valid    = 1'b1;
          d.hint.offset   = blk.rec[s].offset;
          d.hint.merge_pc = e.merge_pc;
          d.hint.distance = e.distance;
          d.hint.reg_vec  = e.reg_vec;
        end
      end
      break;
    end
    return d;
  endfunction

  // Sync point (a): the confidence, metadata and hint of each slot at the FTQ write
  function void on_enq(model_entry entry, ftq_enq_t enq);
    for (int s = 0; s < NumSlots; s++) begin
      mpp_slot_t want;
      want = decide(entry.block, entry.tage[s], entry.hist, s);
      if (enq.meta.conf[s] != want.conf)
        parent.report(ChkConf, $sformatf(
                      "block %0d slot %0d: expected confidence %s, seen %s",
                      entry.ptr,
                      s,
                      want.conf.name(),
                      enq.meta.conf[s].name()
                      ));
      if (enq.meta.mp[s] != want.mp || enq.hint[s] != want.hint)
        parent.report(ChkMerge, $sformatf(
                      "block %0d slot %0d: expected metadata %h hint %h, seen %h hint %h",
                      entry.ptr,
                      s,
                      want.mp,
                      want.hint,
                      enq.meta.mp[s],
                      enq.hint[s]
                      ));

      // Follow the unit after a mismatch so that one fault is reported once
      entry.mpp_mp[s] = enq.meta.mp[s];
      entry.mpp_hint[s] = enq.hint[s];
      entry.mpp_hint[s].ftq_idx = ftq_idx_t'(entry.ptr);
      if (want.conf != ConfNone) buckets[want.conf][want.slow]++;
      if (want.mp.used) stat_slots_used++;
      if (want.hint.valid) stat_hints_enq++;
    end
  endfunction

  // Slot records of every FTQ write, kept by index until the next write there
  function void record_enq(ftq_idx_t idx, ftq_enq_t enq);
    enq_report_valid = 1'b1;
    enq_report_idx   = idx;
    for (int s = 0; s < NumSlots; s++) begin
      rec_offset[idx][s]  = enq.block.rec[s].offset;
      rec_mp[idx][s]      = enq.meta.mp[s];
      rec_written[idx][s] = 1'b0;
    end
  endfunction

  // Hints at a fetch-target transfer. A slot that a repair removed loses its hint, and a
  // transfer up to two cycles after a repair may still see the shape before it.
  function bit hint_kept(mp_hint_t h, ftq_block_t blk, int unsigned s);
    return h.valid && parent.cfg.mpp_en && blk.rec[s].valid && !blk.rec[s].false_hit;
  endfunction

  function void on_fetch(model_entry entry, mp_hint_t [NumSlots-1:0] hint);
    if (hint[0].valid || hint[1].valid) occur(EvHint);
    for (int s = 0; s < NumSlots; s++) begin
      mp_hint_t want;
      mp_hint_t earlier;
      want          = entry.mpp_hint[s];
      earlier       = want;
      want.valid    = hint_kept(want, entry.block, s);
      earlier.valid = hint_kept(earlier, entry.block_sent, s);
      if (hint[s].valid == want.valid && (!want.valid || hint[s] == want)) continue;
      if (entry.repaired && parent.cycle - entry.repair_cycle <= 2 &&
          hint[s].valid == earlier.valid && (!earlier.valid || hint[s] == earlier))
        continue;
      parent.report(ChkMerge, $sformatf(
                    "hint of block %0d slot %0d: expected %h, seen %h",
                    entry.ptr,
                    s,
                    want.valid ? want : '0,
                    hint[s]
                    ));
    end
  endfunction

  // The commit handshake; the tables are written in the next cycle. The direction used
  // is the committed record's, and the sample is the latency the unit recorded, because
  // the guides fix neither after a repair.
  function void on_commit(model_entry entry, ftq_commit_t seen);
    rec_train_t rt;
    mpp_train_t t;
    rt        = rec_train_of(entry.block);
    t.cycle   = parent.cycle + 1;
    t.ftq_idx = ftq_idx_t'(entry.ptr);
    t.hist    = entry.hist;
    for (int r = 0; r < NumRecords; r++) begin
      logic used;
      used          = (r < NumSlots) ? seen.block.rec[r].pred_taken : 1'b0;
      t.cond[r]     = rt.cond[r];
      t.right[r]    = used == rt.taken[r];
      t.resolved[r] = rt.cond[r] && seen.resolve[r].resolved;
      t.sample[r]   = seen.resolve[r].latency;
      t.br_pc[r]    = make_pc(pc_region(entry.block.start_pc), entry.block.rec[r].offset);
    end
    trains.push_back(t);
  endfunction

  // Write the training of the handshake a cycle ago and compare it with the net
  function void train_tables(conf_upd_t seen, bit seen_known);
    conf_upd_t want;
    want = '0;
    if (trains.size() != 0 && trains[0].cycle == parent.cycle) begin
      mpp_train_t t;
      t = trains.pop_front();
      want.ftq_idx = t.ftq_idx;
      for (int r = 0; r < NumRecords; r++) begin
        logic [JrsIdxWidth-1:0] j;
        logic [BltIdxWidth-1:0] k;
        int signed delta;
        if (!t.cond[r]) continue;
        j = model_jrs_idx(t.br_pc[r], t.hist);
        want.jrs_valid[r] = 1'b1;
        want.jrs_idx[r] = j;
        if (!t.right[r]) want.jrs_ctr[r] = '0;
        else want.jrs_ctr[r] = (parent.jrs[j] == 4'd15) ? 4'd15 : parent.jrs[j] + 4'd1;
        if (!t.resolved[r]) continue;
        k = model_blt_idx(t.br_pc[r]);
        delta = (int'(t.sample[r]) <<< 4) - int'(parent.blt[k]);
        want.blt_valid[r] = 1'b1;
        want.blt_idx[r] = k;
        want.blt_avg[r] = BltAvgWidth'(int'(parent.blt[k]) + (delta >>> parent.cfg.lat_weight));
      end
    end
    if (seen_known) begin
      conf_upd_t a;
      conf_upd_t b;
      a = want;
      b = seen;
      for (int r = 0; r < NumRecords; r++) begin
        if (!a.jrs_valid[r]) {a.jrs_idx[r], a.jrs_ctr[r], b.jrs_idx[r], b.jrs_ctr[r]} = '0;
        if (!a.blt_valid[r]) {a.blt_idx[r], a.blt_avg[r], b.blt_idx[r], b.blt_avg[r]} = '0;
      end
      if (a.jrs_valid == '0 && a.blt_valid == '0) {a.ftq_idx, b.ftq_idx} = '0;
      if (a != b) begin
        parent.report(ChkConf, $sformatf("JRS and latency writes: expected %h, seen %h", want, seen
                      ));
        want = seen;
      end
    end
    for (int r = 0; r < NumRecords; r++) begin
      if (want.jrs_valid[r]) parent.jrs[want.jrs_idx[r]] = want.jrs_ctr[r];
      if (want.blt_valid[r]) parent.blt[want.blt_idx[r]] = want.blt_avg[r];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Wrong-path buffer
  // ---------------------------------------------------------------------------

  function void end_episode(string why);
    if (!ep_live) return;
    if (parent.verbose) parent.note($sformatf("episode of %h ends: %s", ep_br_pc, why));
    ep_live = 1'b0;
  endfunction

  function void abandon();
    if (!abandoned_now) occur(EvAbandon);
    abandoned_now = 1'b1;
  endfunction

  function int unsigned tag_hit(pc_t pc);
    int unsigned set;
    set = wpb_set_of(pc);
    for (int k = 0; k < ep_tag_pc[set].size(); k++)
    if (ep_tag_pc[set][k] == pc) return ep_tag_num[set][k];
    return 0;
  endfunction

  // Squashed FTQ entries from ptr on end an episode whose branch has not retired
  function void on_squash(longint unsigned ptr);
    if (ep_live && !ep_probing && ep_ptr != '1 && ep_ptr >= ptr)
      end_episode("the branch's entry was squashed");
  endfunction

  // A retire lane as the buffer probes it
  function void wpb_retire(retire_t r);
    int unsigned w;
    if (!ep_live) return;
    if (!ep_probing) begin
      if (r.pc == ep_br_pc && r.ftq_idx == ep_ftq_idx) begin
        ep_probing = 1'b1;
      end else if (r.last && r.ftq_idx == ep_ftq_idx && r.pc > ep_br_pc) begin
        stat_wait_abandons++;
        abandon();
        end_episode("the branch's entry committed after the branch");
      end else if (r.last && r.ftq_idx == ep_ftq_idx) begin
        stat_wait_cuts++;
        end_episode("the branch's entry committed before the branch");
      end
      return;
    end
    ep_steps++;
    if (ep_open) begin
      abandon();
      end_episode("a younger instruction retired while the stream was open");
      return;
    end
    if (r.pc == ep_br_pc) begin
      end_episode("the branch retired again");
      return;
    end
    if (ep_steps > MergeWindow) begin
      stat_window[1]++;
      end_episode("no merge in the window");
      return;
    end
    stat_probes++;
    w = tag_hit(r.pc);
    if (w != 0) begin
      mpp_due_t due;
      due.cycle           = parent.cycle;
      due.insert          = '0;
      due.insert.valid    = 1'b1;
      due.insert.br_pc    = ep_br_pc;
      due.insert.merge_pc = r.pc;
      due.insert.distance = dist_t'((w > ep_steps) ? w : ep_steps);
      due.insert.reg_vec  = ep_union[w-1] | ep_correct;
      if (due.insert.distance == MergeWindow) stat_window[0]++;
      inserts_due.push_back(due);
      stat_merges++;
      if (ep_late) stat_late_merges++;
      end_episode($sformatf("merge at %h, w %0d c %0d", r.pc, w, ep_steps));
      return;
    end
    ep_correct |= mpp_dest(r.rd_valid, r.rd);
  endfunction

  // One mispredicted conditional tags the buffer. Its entry is live, or is the newest entry of
  // its index to commit when the start beat comes after the branch retired.
  function void check_start(mp_stream_t beat, bit live, longint unsigned ptr);
    model_entry entry;
    int rec;
    if (!live) begin
      ptr   = parent.commit_ptr - 1 - ((parent.commit_ptr - 1 - beat.ftq_idx) & (FtqDepth - 1));
      entry = (parent.commit_ptr == 0) ? null : parent.ftq[ptr%FtqDepth];
      if (entry == null || entry.ptr != ptr || !entry.committed) begin
        parent.report(ChkMpTag, $sformatf(
                      "start beat of %h names block %0d, which is neither live nor just committed",
                      beat.br_pc,
                      beat.ftq_idx
                      ));
        return;
      end
    end
    rec = parent.find_record(parent.ftq[ptr%FtqDepth].block, pc_offset(beat.br_pc));
    if (rec < 0 || !parent.ftq[ptr%FtqDepth].resolve[rec].mispredict)
      parent.report(ChkMpTag, $sformatf(
                    "start beat of %h in block %0d, which has no mispredicted branch there",
                    beat.br_pc,
                    beat.ftq_idx
                    ));
  endfunction

  function void on_stream(mp_stream_t beat, retire_t [RetireWidth-1:0] retire);
    pc_t known[$];
    if (!beat.valid || flush_now) return;
    if (beat.start) begin
      longint unsigned ptr;
      bit live;
      bit older;
      int branch_lane;
      live = parent.live_ptr(beat.ftq_idx, ptr);
      older = live && stream_open && ptr < stream_ptr;
      stream_open = !beat.last;
      stream_ptr = ptr;
      end_episode("new start beat");
      if (!beat.cond || !parent.cfg.mpp_en) return;

      ep_live     = 1'b1;
      ep_br_pc    = beat.br_pc;
      ep_ftq_idx  = beat.ftq_idx;
      ep_ptr      = live ? ptr : '1;
      ep_open     = !beat.last;
      ep_probing  = 1'b0;
      ep_late     = 1'b0;
      ep_captured = 0;
      ep_steps    = 0;
      ep_correct  = '0;
      ep_union[0] = '0;
      foreach (ep_tag_pc[s]) begin
        ep_tag_pc[s].delete();
        ep_tag_num[s].delete();
      end
      stat_episodes++;
      if (older) stat_fill_older++;
      check_start(beat, live, ptr);

      // Find the branch in the retirement records as they stood before this cycle, then in
      // this cycle's lanes, which the buffer applied before the start beat
      branch_lane = RetireWidth;
      if (before_ret_valid && before_ret_pc == beat.br_pc && before_ret_idx == beat.ftq_idx) begin
        branch_lane = -1;
        stat_start_kind[1]++;
      end else if (before_committed[beat.ftq_idx]) begin
        stat_start_kind[2]++;
        abandon();
        end_episode("the branch's entry committed and younger instructions retired");
        return;
      end else begin
        for (int lane = 0; lane < RetireWidth; lane++) begin
          if (retire[lane].valid && retire[lane].pc == beat.br_pc &&
              retire[lane].ftq_idx == beat.ftq_idx) begin
            branch_lane = lane;
            break;
          end
        end
        stat_start_kind[(branch_lane==RetireWidth)?0 : 3]++;
      end

      // Check the lanes of this cycle with the waiting rule when none of them is the branch
      if (branch_lane == RetireWidth) begin
        for (int lane = 0; lane < RetireWidth; lane++)
        if (retire[lane].valid) wpb_retire(retire[lane]);
        return;
      end

      // The branch has retired, so the lanes after it are correct-path steps
      ep_probing = 1'b1;
      ep_late    = 1'b1;
      for (int lane = branch_lane + 1; lane < RetireWidth; lane++)
      if (retire[lane].valid) wpb_retire(retire[lane]);
      return;
    end
    if (beat.last) stream_open = 1'b0;
    if (!ep_live || !ep_open) return;

    // PCs in the array at the start of the cycle, and those of earlier lanes, are not inserted
    foreach (ep_tag_pc[s])
    for (int k = 0; k < ep_tag_pc[s].size(); k++) known.push_back(ep_tag_pc[s][k]);
    for (int i = 0; i < WrongPathWidth; i++) begin
      int unsigned n;
      int unsigned set;
      pc_t         pc;
      if (!beat.insn[i].valid || ep_captured >= MergeWindow) continue;
      pc = beat.insn[i].pc;
      n = ++ep_captured;
      ep_union[n] = ep_union[n-1] | mpp_dest(beat.insn[i].rd_valid, beat.insn[i].rd);
      if (pc inside {known}) continue;
      known.push_back(pc);
      set = wpb_set_of(pc);
      if (ep_tag_pc[set].size() == WpbWays) begin
        void'(ep_tag_pc[set].pop_front());
        void'(ep_tag_num[set].pop_front());
      end
      ep_tag_pc[set].push_back(pc);
      ep_tag_num[set].push_back(n);
    end
    if (beat.last) ep_open = 1'b0;
  endfunction

  // Sync point (b): the insert net, three cycles after the retirement that found the merge
  function void check_insert(mp_insert_t seen, bit seen_known);
    mp_insert_t want;
    want = '0;
    if (inserts_due.size() != 0 && inserts_due[0].cycle + 3 == parent.cycle)
      want = inserts_due.pop_front().insert;
    while (inserts_due.size() != 0 && inserts_due[0].cycle + 3 < parent.cycle) begin
      parent.report(ChkWpb, $sformatf(
                    "merge of %h at %h found in cycle %0d was not inserted",
                    inserts_due[0].insert.br_pc,
                    inserts_due[0].insert.merge_pc,
                    inserts_due[0].cycle
                    ));
      void'(inserts_due.pop_front());
    end
    if (!seen_known) begin
      if (want.valid) report_missing_net("mp_insert");
    end else begin
      if (seen.valid != want.valid || (want.valid && seen != want))
        parent.report(ChkWpb, $sformatf("insert: expected %h, seen %h", want, seen));
      want = seen;
    end
    if (want.valid) begin
      occur(EvMerge);
      stat_inserts_seen++;
    end

    // The table takes the insert at the end of the next cycle, unless a flush is in this one
    insert_next    = want.valid && !flush_now;
    insert_pending = want;
  endfunction

  bit missing_reported[string];

  function void report_missing_net(string name);
    if (missing_reported.exists(name)) return;
    missing_reported[name] = 1'b1;
    parent.report((name == "conf_upd") ? ChkConf : (name == "mp_insert") ? ChkWpb : ChkUlist,
                  $sformatf("mbp_top has no %s net, or it is unknown, so its check cannot run", name
                  ));
  endfunction

  // ---------------------------------------------------------------------------
  // Merge-point table and update list
  // ---------------------------------------------------------------------------

  // Way an insert takes, from the table at the start of the cycle
  function int unsigned insert_way(int unsigned set, logic [MptTagWidth-1:0] tag);
    int way;
    way = -1;
    for (int w = 0; w < MptWays; w++) if (mpt[set][w].valid && mpt[set][w].tag == tag) way = w;
    if (way < 0) for (int w = MptWays - 1; w >= 0; w--) if (!mpt[set][w].valid) way = w;
    if (way < 0) begin
      way = 0;
      for (int w = 1; w < MptWays; w++) if (mpt[set][w].conf < mpt[set][way].conf) way = w;
    end
    return way;
  endfunction

  function mpp_entry_t inserted(mpp_entry_t old, mp_insert_t ins, bit hit);
    mpp_entry_t e;
    e = old;
    if (hit) begin
      if (old.merge_pc != ins.merge_pc) e.conf = '0;
      if (!(parent.cfg.update_max && old.distance > ins.distance)) e.distance = ins.distance;
    end else begin
      e.conf     = '0;
      e.distance = ins.distance;
    end
    e.valid    = 1'b1;
    e.tag      = model_mpt_tag(ins.br_pc);
    e.merge_pc = ins.merge_pc;
    e.reg_vec  = ins.reg_vec;
    e.gen      = old.gen + 1'b1;
    return e;
  endfunction

  // Count one group's lanes in a list entry; returns 1 when the entry is decided
  function bit count_group(ref mpp_list_t l, input mpp_group_t g, output bit right,
                           output int unsigned why);
    for (int lane = 0; lane < RetireWidth; lane++) begin
      retire_t r;
      r = g.lane[lane];
      if (!r.valid || (l.group == g.cycle && lane <= l.lane)) continue;
      l.count++;
      if (r.pc == l.merge_pc && l.count <= l.distance) begin
        right = 1'b1;
        why   = EndRight;
        return 1'b1;
      end
      if ((mpp_dest(r.rd_valid, r.rd) & ~l.reg_vec) != '0 || l.count >= l.distance) begin
        right = 1'b0;
        why   = ((mpp_dest(r.rd_valid, r.rd) & ~l.reg_vec) != '0) ? EndRegister : EndDistance;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One cycle of the table and the update list. A step sees the table and the list as they
  // stand at the start of the cycle; the changes land at its end.
  function void table_cycle(retire_t [RetireWidth-1:0] retire);
    mpp_change_t  ch;
    mpp_group_t   g;
    mpp_list_t    kept       [$];
    mpp_list_t    added      [$];
    mpp_outcome_t decided    [$];
    int unsigned  free_slots;
    int           sums       [int unsigned];
    int           insert_key;

    ch.flush  = flush_now;
    ch.insert = 0;
    ch.insert_set   = 0;
    ch.insert_way   = 0;
    ch.insert_entry = '0;
    ch.drops_stale  = 0;
    ch.drops_full   = 0;
    ch.drops_insert = 0;
    ch.drops  = 0;
    ch.ups    = 0;
    ch.downs  = 0;
    if (list.size() == UpdateListEntries && ep_live && ep_probing) stat_probe_full++;
    if (list.size() == UpdateListEntries) stat_full_cycles++;

    if (flush_now) begin
      if (list.size() != 0) stat_flush_list++;
      list.delete();
      groups.delete();
      outcomes.delete();
      insert_next = 1'b0;
      foreach (mpt[s, w]) mpt[s][w].valid = 1'b0;
      change_due       = ch;
      change_due_valid = 1'b1;
      close_counts(ch);
      return;
    end

    // Find the candidates of this cycle's group. Count the lanes up by hand, because foreach
    // walks a packed array from its top index down.
    g.cycle = parent.cycle;
    for (int l = 0; l < RetireWidth; l++) begin
      ftq_idx_t idx;
      g.lane[l] = retire[l];
      if (!retire[l].valid) continue;
      idx = retire[l].ftq_idx;
      for (int s = 0; s < NumSlots; s++) begin
        if (rec_mp[idx][s].used && rec_offset[idx][s] == pc_offset(retire[l].pc)) begin
          g.cand.push_back('{lane: l, set: rec_mp[idx][s].set, way: rec_mp[idx][s].way,
                           gen: rec_mp[idx][s].gen, written: rec_written[idx][s]});
          stat_candidates++;
          break;
        end
      end
    end

    // Remove the entries whose way was written since their lookup, then count the group of
    // two cycles ago in the others. Both free their entries from the next cycle on.
    free_slots = UpdateListEntries - list.size();
    foreach (list[i]) begin
      mpp_list_t   l;
      bit          right;
      int unsigned why;
      l = list[i];
      if (!mpt[l.set][l.way].valid || mpt[l.set][l.way].gen != l.gen) begin
        stat_drops[DropEntryWritten]++;
        ch.drops++;
        ch.drops_stale++;
      end else if (groups.size() != 0 && groups[0].cycle + 2 == parent.cycle && count_group(
              l, groups[0], right, why
          )) begin
        decided.push_back('{set: l.set, way: l.way, gen: l.gen, right: right});
        stat_ends[why]++;
        stat_end_counts[why] += l.count;
      end else kept.push_back(l);
    end
    if (groups.size() != 0 && groups[0].cycle + 2 <= parent.cycle) void'(groups.pop_front());

    // Check and allocate the candidates of last cycle's group
    if (groups.size() != 0 && groups[0].cycle + 1 == parent.cycle) begin
      foreach (groups[0].cand[k]) begin
        mpp_cand_t  c;
        mpp_entry_t e;
        c = groups[0].cand[k];
        e = mpt[c.set][c.way];
        if (!e.valid || e.gen != c.gen || c.written) begin
          stat_drops[e.valid?DropCandGen : DropCandInvalid]++;
          ch.drops++;
          ch.drops_stale++;
        end else if (added.size() == UpdateListAllocs || added.size() == free_slots) begin
          stat_drops[(added.size()==UpdateListAllocs)?DropCandFifth : DropCandFull]++;
          ch.drops++;
          ch.drops_full++;
        end else begin
          added.push_back('{set: c.set, way: c.way, gen: c.gen, merge_pc: e.merge_pc,
                          distance: e.distance, reg_vec: e.reg_vec, count: 0,
                          group: groups[0].cycle, lane: c.lane});
          stat_allocs++;
        end
      end
    end
    groups.push_back(g);

    // The insert presented last cycle lands now and wins over outcomes on its way
    insert_key = -1;
    if (insert_next) begin
      int unsigned set;
      int unsigned way;
      bit          hit;
      set = model_mpt_set(insert_pending.br_pc);
      way = insert_way(set, model_mpt_tag(insert_pending.br_pc));
      hit = mpt[set][way].valid && mpt[set][way].tag == model_mpt_tag(insert_pending.br_pc);
      ch.insert_set = set;
      ch.insert_way = way;
      ch.insert_entry = inserted(mpt[set][way], insert_pending, hit);
      stat_insert_kind[!hit ? 0 : (mpt[set][way].merge_pc != insert_pending.merge_pc) ? 1 :
                       (mpt[set][way].distance == ch.insert_entry.distance &&
                        mpt[set][way].reg_vec == ch.insert_entry.reg_vec) ? 3 : 2]++;

      // An insert that hits and leaves the payload as it is writes nothing, so the way keeps
      // its generation and confidence and this cycle's outcomes on it still apply
      if (hit && mpt[set][way].merge_pc == ch.insert_entry.merge_pc &&
          mpt[set][way].distance == ch.insert_entry.distance &&
          mpt[set][way].reg_vec == ch.insert_entry.reg_vec) begin
        ch.insert_set   = 0;
        ch.insert_way   = 0;
        ch.insert_entry = '0;
      end else begin
        ch.insert  = 1'b1;
        insert_key = set * MptWays + way;
      end
      for (longint unsigned p = parent.commit_ptr; p < parent.enq_ptr && ch.insert; p++) begin
        for (int s = 0; s < NumSlots; s++) begin
          mp_meta_t m;
          m = parent.ftq[p%FtqDepth].mpp_mp[s];
          if (m.used && m.set == set && m.way == way && parent.ftq[p%FtqDepth].sent &&
              parent.ftq[p%FtqDepth].mpp_hint[s].valid)
            stat_insert_race++;
        end
      end
      insert_next = 1'b0;
    end

    // Apply last cycle's outcomes, summed by way
    foreach (outcomes[i]) begin
      mpp_outcome_t o;
      int unsigned  key;
      o   = outcomes[i];
      key = o.set * MptWays + o.way;
      // A stale outcome counts as stale also when an insert meets its way in this cycle
      if (!mpt[o.set][o.way].valid || mpt[o.set][o.way].gen != o.gen) begin
        stat_drops[mpt[o.set][o.way].valid?DropOutGen : DropOutInvalid]++;
        ch.drops++;
        ch.drops_stale++;
      end else if (int'(key) == insert_key) begin
        stat_drops[DropOutInsert]++;
        ch.drops++;
        ch.drops_insert++;
      end else begin
        if (!sums.exists(key)) sums[key] = 0;
        sums[key] += o.right ? 1 : -1;
        if (o.right) ch.ups++;
        else ch.downs++;
      end
    end
    outcomes = decided;
    foreach (sums[key]) begin
      int value;
      value = int'(mpt[key/MptWays][key%MptWays].conf) + sums[key];
      value = (value < 0) ? 0 : (value > 7) ? 7 : value;
      mpt[key/MptWays][key%MptWays].conf = MptConfWidth'(value);
      ch.conf[key] = MptConfWidth'(value);
      stat_conf_writes++;
    end
    if (ch.insert) begin
      mpt[ch.insert_set][ch.insert_way] = ch.insert_entry;
      mark_written(ch.insert_set, ch.insert_way);
    end
    list = kept;
    foreach (added[i]) list.push_back(added[i]);
    change_due       = ch;
    change_due_valid = 1'b1;
    close_counts(ch);
  endfunction

  // Mark every recorded slot that looked the way up before this write. A record made in a
  // later cycle is looked up after it and starts with a clear mark.
  function void mark_written(int unsigned set, int unsigned way);
    foreach (rec_mp[i, s]) begin
      if (rec_mp[i][s].used && rec_mp[i][s].set == set && rec_mp[i][s].way == way)
        rec_written[i][s] = 1'b1;
    end
  endfunction

  // The counts of one cycle reach the counters a cycle later and set the event bit two cycles
  // later. Follow a debt of 255 pulses beside them to show what it would have lost.
  function void close_counts(mpp_change_t ch);
    int unsigned n[MppCountedEvents];
    n = '{ch.drops, ch.ups, ch.downs};
    occur(EvDrop, ch.drops);
    occur(EvUp, ch.ups);
    occur(EvDown, ch.downs);
    count_cycle.push_back(parent.cycle);
    count_due.push_back(n);
    for (int e = 0; e < MppCountedEvents; e++) begin
      int unsigned debt;
      if (n[e] > 1) stat_multi_cycles[e]++;
      debt = debt_owed[e] + n[e] - ((debt_owed[e] != 0) ? 1 : 0);
      if (debt > DebtLimit) begin
        debt_lost[e] += debt - DebtLimit;
        debt = DebtLimit;
      end
      if (debt > debt_worst[e]) debt_worst[e] = debt;
      debt_owed[e] = debt;
      track_rate(e, n[e]);
    end
    rate_cycles++;
  endfunction

  function void track_rate(int e, int unsigned count);
    int low;
    int high;
    if (count > stat_peak[e]) stat_peak[e] = count;
    if (rate_low_sum[e].size() == 0 || rate_sum[e] < rate_low_sum[e][$]) begin
      rate_low_sum[e].push_back(rate_sum[e]);
      rate_low_cycle[e].push_back(rate_cycles);
      if (rate_low_sum[e].size() > RateLows) begin
        void'(rate_low_sum[e].pop_front());
        void'(rate_low_cycle[e].pop_front());
      end
    end
    rate_sum[e] += longint'(count) - 1;

    // Find the earliest kept sum below the new one
    low  = 0;
    high = rate_low_sum[e].size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (rate_low_sum[e][middle] < rate_sum[e]) high = middle;
      else low = middle + 1;
    end
    if (low < rate_low_sum[e].size() &&
        rate_cycles + 1 - rate_low_cycle[e][low] > stat_longest_above[e])
      stat_longest_above[e] = rate_cycles + 1 - rate_low_cycle[e][low];
  endfunction

  // Sync point (c): the table-change net shows last cycle's changes. After a mismatch the
  // model takes the unit's table entries, so one fault is reported once.
  function void check_change(mpt_change_t seen, bit seen_known);
    mpp_change_t                    want;
    string                          diff;
    logic        [MptConfWidth-1:0] seen_conf[int unsigned];
    if (!change_due_valid) return;
    change_due_valid = 1'b0;
    want = change_due;
    if (!seen_known) begin
      if (want.flush || want.insert || want.conf.size() != 0 || want.drops != 0)
        report_missing_net("mpt_change");
      return;
    end
    diff = "";
    if (seen.flush !== want.flush)
      diff = {diff, $sformatf(" flush %0b/%0b", want.flush, seen.flush)};
    if (seen.insert !== want.insert || seen.insert_set !== want.insert_set ||
        seen.insert_way !== want.insert_way || seen.insert_entry !== want.insert_entry)
      diff = {
        diff,
        $sformatf(
            " insert %0b %0d/%0d %h / %0b %0d/%0d %h",
            want.insert,
            want.insert_set,
            want.insert_way,
            want.insert_entry,
            seen.insert,
            seen.insert_set,
            seen.insert_way,
            seen.insert_entry
        )
      };
    foreach (seen.conf_wr[i]) begin
      if ($isunknown(seen.conf_wr[i].valid))
        diff = {diff, $sformatf(" conf_wr[%0d] valid unknown", i)};
      if (seen.conf_wr[i].valid !== 1'b1) continue;
      seen_conf[seen.conf_wr[i].set*MptWays+seen.conf_wr[i].way] = seen.conf_wr[i].conf;
    end
    if (seen_conf != want.conf) begin
      diff = {diff, " confidence writes (set.way=value) expected"};
      foreach (want.conf[k])
      diff = {diff, $sformatf(" %0d.%0d=%0d", k / MptWays, k % MptWays, want.conf[k])};
      diff = {diff, ", seen"};
      foreach (seen_conf[k])
      diff = {diff, $sformatf(" %0d.%0d=%0d", k / MptWays, k % MptWays, seen_conf[k])};
    end
    if (seen.drops !== want.drops || seen.ups !== want.ups || seen.downs !== want.downs)
      diff = {
        diff,
        $sformatf(
            " drops/ups/downs %0d/%0d/%0d, seen %0d/%0d/%0d",
            want.drops,
            want.ups,
            want.downs,
            seen.drops,
            seen.ups,
            seen.downs
        )
      };
    if (seen.drops_stale !== want.drops_stale || seen.drops_full !== want.drops_full ||
        seen.drops_insert !== want.drops_insert)
      diff = {
        diff,
        $sformatf(
            " drops stale/full/insert %0d/%0d/%0d, seen %0d/%0d/%0d",
            want.drops_stale,
            want.drops_full,
            want.drops_insert,
            seen.drops_stale,
            seen.drops_full,
            seen.drops_insert
        )
      };
    if (diff == "") return;
    parent.report(ChkUlist, $sformatf("table changes of cycle %0d:%s", parent.cycle - 1, diff));
    if (seen.insert) mpt[seen.insert_set][seen.insert_way] = seen.insert_entry;
    foreach (seen_conf[k]) mpt[k/MptWays][k%MptWays].conf = seen_conf[k];
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  // Retirements: the buffer probes lane by lane
  function void on_retire(retire_t [RetireWidth-1:0] retire);
    int unsigned lanes;
    bit          probing;
    bit          full;
    lanes = 0;
    abandoned_now = 1'b0;

    // Keep the records as the cycle began for a start beat later in the cycle
    before_ret_valid = last_ret_valid;
    before_ret_pc    = last_ret_pc;
    before_ret_idx   = last_ret_idx;
    before_committed = entry_committed;

    // Apply last cycle's enqueue report before the retire lanes, because a set wins over a clear
    if (enq_report_valid) begin
      entry_committed[enq_report_idx] = 1'b0;
      if (last_ret_idx == enq_report_idx) last_ret_valid = 1'b0;
      enq_report_valid = 1'b0;
    end
    for (int lane = 0; lane < RetireWidth; lane++) begin
      if (!retire[lane].valid) continue;
      last_ret_valid = 1'b1;
      last_ret_pc    = retire[lane].pc;
      last_ret_idx   = retire[lane].ftq_idx;
      if (retire[lane].last) entry_committed[retire[lane].ftq_idx] = 1'b1;
    end

    if (flush_now) begin
      stat_eight_run = 0;
      return;
    end

    // Sample the episode and the list as the cycle begins, before this group probes
    probing = ep_live && ep_probing;
    full    = list.size() == UpdateListEntries;
    for (int lane = 0; lane < RetireWidth; lane++) begin
      if (!retire[lane].valid) continue;
      lanes++;
      wpb_retire(retire[lane]);
    end
    if (lanes != RetireWidth) begin
      stat_eight_run = 0;
      return;
    end
    stat_eight_cycles++;
    stat_eight_run++;
    if (stat_eight_run > stat_eight_longest) stat_eight_longest = stat_eight_run;
    if (probing) stat_eight_probe++;
    if (full) stat_eight_full++;
    if (probing && full) stat_eight_probe_full++;
  endfunction

  // A context flush ends the episode and cancels inserts that would appear after it
  function void begin_cycle(bit flush);
    flush_now = flush;
    if (!flush) return;
    if (ep_live) stat_flush_live++;
    end_episode("context flush");
    while (inserts_due.size() != 0 && inserts_due[$].cycle + 3 > parent.cycle)
    void'(inserts_due.pop_back());
  endfunction

  function check_e event_group(int unsigned e);
    return (e inside {EvDrop, EvUp, EvDown}) ? ChkUlist : ChkMpEvents;
  endfunction

  // A pulse pays one occurrence of a single event. The bit of a counted event is set
  // exactly in the second cycle after a cycle with occurrences.
  function void on_events(events_t ev);
    logic            [MppEvents-1:0] seen;
    int unsigned                     due       [MppCountedEvents];
    longint unsigned                 due_cycle;
    seen = {
      ev.hint_sent,
      ev.merge_found,
      ev.episode_abandoned,
      ev.update_drop,
      ev.mp_conf_up,
      ev.mp_conf_down
    };
    for (int e = 0; e < MppEvents; e++) begin
      if (e inside {EvDrop, EvUp, EvDown} || !seen[MppEvents-1-e]) continue;
      if (owed[e] == 0)
        parent.report(event_group(e), $sformatf(
                      "%s pulse with no occurrence owed", mpp_event_name(e)));
      else owed[e]--;
    end

    // Compare the counted events with the cycle two back
    while (count_cycle.size() != 0 && count_cycle[0] + 2 < parent.cycle) begin
      void'(count_cycle.pop_front());
      void'(count_due.pop_front());
    end
    due       = '{0, 0, 0};
    due_cycle = parent.cycle - 2;
    if (count_cycle.size() != 0 && count_cycle[0] == due_cycle) begin
      due = count_due[0];
      void'(count_cycle.pop_front());
      void'(count_due.pop_front());
    end
    for (int e = 0; e < MppCountedEvents; e++) begin
      if (seen[MppEvents-1-(EvDrop+e)] != (due[e] != 0))
        parent.report(ChkUlist, $sformatf(
                      "%s bit %0b in cycle %0d, cycle %0d had %0d occurrences",
                      mpp_event_name(
                          EvDrop + e
                      ),
                      seen[MppEvents-1-(EvDrop+e)],
                      parent.cycle,
                      due_cycle,
                      due[e]
                      ));
    end
  endfunction

  function void final_check();
    foreach (owed[e])
    if (owed[e] != 0)
      parent.report(event_group(e), $sformatf(
                    "%0d %s occurrences never pulsed", owed[e], mpp_event_name(e)));
    foreach (inserts_due[i])
    parent.report(ChkWpb, $sformatf(
                  "merge of %h at %h never reached the insert net",
                  inserts_due[i].insert.br_pc,
                  inserts_due[i].insert.merge_pc
                  ));
  endfunction

  function int unsigned drop_total();
    drop_total = 0;
    foreach (stat_drops[r]) drop_total += stat_drops[r];
  endfunction

  // Drops by reason, and how the list's entries were decided, from the model's own state
  function void print_drops(string prefix);
    string names[MppEnds] = '{"right", "wrong on a register", "wrong at the distance"};
    $display(
        "%s: %0d candidates, %0d allocated, %0d dropped, %0d entries removed, %0d outcomes dropped",
        prefix, stat_candidates, stat_allocs,
        stat_drops[DropCandInvalid] + stat_drops[DropCandGen] + stat_drops[DropCandFifth] + stat_drops[DropCandFull],
        stat_drops[DropEntryWritten],
        stat_drops[DropOutInsert] + stat_drops[DropOutInvalid] + stat_drops[DropOutGen]);
    for (int r = 0; r < MppDropReasons; r++)
    $display("%s: drops, %s: %0d", prefix, mpp_drop_name(r), stat_drops[r]);
    for (int e = 0; e < MppEnds; e++)
    $display(
        "%s: entries decided %s: %0d, after %.1f retirements on average",
        prefix,
        names[e],
        stat_ends[e],
        (stat_ends[e] == 0) ? 0.0 : real'(stat_end_counts[e]) / real'(stat_ends[e])
    );
    $display("%s: list full in %0d of %0d cycles", prefix, stat_full_cycles, parent.cycle);
    for (int e = 0; e < MppCountedEvents; e++)
    $display(
        "%s: %s: %0d occurrences, %0d cycles with more than one, at most %0d in one cycle, longest stretch above one per cycle %0d cycles, a debt of 255 pulses would have reached %0d and lost %0d",
        prefix,
        mpp_event_name(
            EvDrop + e
        ),
        expected[EvDrop+e],
        stat_multi_cycles[e],
        stat_peak[e],
        stat_longest_above[e],
        debt_worst[e],
        debt_lost[e]
    );
    $display(
        "%s: inserts: %0d new entries, %0d with a new merge PC, %0d with the same merge PC and a new payload, %0d with the same payload (not written)",
        prefix, stat_insert_kind[0], stat_insert_kind[1], stat_insert_kind[2], stat_insert_kind[3]);
  endfunction

  function void summary();
    $display("model: merge point: %0d episodes, %0d probes, %0d merges, %0d inserts, %0d abandoned",
             stat_episodes, stat_probes, stat_merges, stat_inserts_seen, expected[EvAbandon]);
    $display(
        "model: merge point: starts before the branch retired %0d, after it %0d, in its cycle %0d, after its entry committed %0d; %0d merges after a late start, %0d abandoned and %0d ended at a commit while waiting",
        stat_start_kind[0], stat_start_kind[1], stat_start_kind[3], stat_start_kind[2],
        stat_late_merges, stat_wait_abandons, stat_wait_cuts);
    $display(
        "model: merge point: %0d slots used the table, %0d hints at the FTQ write, %0d transfers with hints",
        stat_slots_used, stat_hints_enq, expected[EvHint]);
    $display("model: merge point: %0d list allocations, %0d right, %0d wrong, %0d drops",
             stat_allocs, expected[EvUp], expected[EvDown], expected[EvDrop]);
    print_drops("model: merge point");
    $display("model: merge point: buckets low %0d/%0d, medium %0d/%0d, high %0d/%0d (fast/slow)",
             buckets[ConfLow][0], buckets[ConfLow][1], buckets[ConfMed][0], buckets[ConfMed][1],
             buckets[ConfHigh][0], buckets[ConfHigh][1]);
  endfunction
endclass
