// FTQ unit testbench

module tb_ftq;
  import mbp_pkg::*;

  localparam int unsigned ClockHalf = 5;
  localparam int unsigned MaxLatency = 255;
  localparam int unsigned RestartDelay = 2;
  localparam offset_t LastOffset = offset_t'(RegionHalfwords - 1);

  // Run settings
  int unsigned num_cycles;
  int unsigned seed;
  int unsigned watchdog_limit;

  // Ports
  logic clk;
  logic rst_ni;
  cfg_t cfg;
  logic init_busy;
  ftq_enq_t enq;
  logic enq_ready;
  logic fetch_valid;
  logic fetch_ready;
  fetch_target_t fetch;
  predecode_t predecode;
  resolve_t [ResolveWidth-1:0] resolve;
  retire_t [RetireWidth-1:0] retire;
  be_redirect_t be_redirect;
  restart_t restart;
  logic commit_valid;
  ftq_commit_t commit;
  logic commit_ready;
  logic commit_pending;
  logic flush_req;
  events_t events;
  ftq_idx_t enq_idx;
  mp_hint_t [NumSlots-1:0] hint;
  ftq_squash_t squash;
  logic evt_refuse;
  logic evt_refuse_train;
  logic evt_full_train;
  logic enq_wait;
  ftq_fin_t fin;
  ftq_pf_enq_t pf_enq;
  ftq_ptr_t enq_ptr;
  ftq_ptr_t fetch_ptr;

  mbp_ftq dut (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .init_busy_i           (init_busy),
      .enq_i                 (enq),
      .enq_offer_i           (enq.valid),
      .enq_ready_o           (enq_ready),
      .enq_idx_o             (enq_idx),
      .enq_wait_i            (enq_wait),
      .fin_i                 (fin),
      .fetch_valid_o         (fetch_valid),
      .fetch_ready_i         (fetch_ready),
      .fetch_o               (fetch),
      .hint_o                (hint),
      .predecode_i           (predecode),
      .resolve_i             (resolve),
      .retire_i              (retire),
      .be_redirect_i         (be_redirect),
      .restart_o             (restart),
      .commit_valid_o        (commit_valid),
      .commit_o              (commit),
      .commit_ready_i        (commit_ready),
      .commit_pending_o      (commit_pending),
      .squash_o              (squash),
      .pf_enq_o              (pf_enq),
      .enq_ptr_o             (enq_ptr),
      .fetch_ptr_o           (fetch_ptr),
      .flush_req_o           (flush_req),
      .events_o              (events),
      .evt_ftq_refuse_o      (evt_refuse),
      .evt_ftq_refuse_train_o(evt_refuse_train),
      .evt_ftq_full_train_o  (evt_full_train)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Queue model
  // ---------------------------------------------------------------------------

  typedef struct {
    ftq_block_t        block;
    ftq_meta_t         meta;
    ckpt_t             ckpt;
    ftq_resolve_info_t info[NumRecords];
    mp_hint_t          hint[NumSlots];
    longint            enq_cycle;
    int unsigned       serial;
  } entry_t;

  typedef struct {
    longint   due;
    restart_t restart;
    logic     flush;
    int       source;   // 0 resolve, 1 correction, 2 redirect
  } expect_restart_t;

  entry_t          entry                     [FtqDepth];
  longint          enq_count;
  longint          fetch_count;
  longint          commit_count;
  longint          train_count;
  logic            last_valid;
  logic            last_done;
  offset_t         last_offset;
  expect_restart_t restarts                  [       $];
  be_redirect_t    held_redirect;
  int unsigned     serial_next;

  // Retire position of the back end
  longint          cursor_ptr;
  int unsigned     cursor_serial;
  offset_t         cursor_offset;
  logic            cursor_valid;

  // Run state
  longint          cycle;
  int unsigned     errors;
  longint          last_progress;
  int unsigned     quiet_cycles;
  logic            cut_last_step;
  int unsigned     request_age;
  int unsigned     reset_left;
  logic            first_after_reset;

  // Coverage counts
  int unsigned     n_enq;
  int unsigned     n_fetch;
  int unsigned     n_commit;
  int unsigned     n_retire_burst;
  int unsigned     n_mispredict;
  int unsigned     n_correction              [       4];
  int unsigned     n_redirect_cut;
  int unsigned     n_redirect_done;
  int unsigned     n_redirect_none;
  int unsigned     n_redirect_held;
  int unsigned     n_ignored_dead;
  int unsigned     n_lost;
  int unsigned     n_ignored_beyond;
  int unsigned     n_pair_lane0_older_offset;
  int unsigned     n_pair_lane1_older_offset;
  int unsigned     n_info;
  int unsigned     n_reset;
  int unsigned     n_stalled_repair;
  int unsigned     n_full;
  int unsigned     n_refuse;
  int unsigned     n_refuse_train;
  int unsigned     n_full_train;
  int unsigned     n_double_repair;
  int unsigned     n_hint_sent;
  int unsigned     n_hint_dropped;
  int unsigned     n_hint_disabled;
  int unsigned     n_squash_empty;
  int unsigned     n_wait;
  int unsigned     n_fin_keep;
  int unsigned     n_fin_redirect;
  int unsigned     n_fin_drop;
  int unsigned     n_fin_ignored;
  int unsigned     n_fetch_waiting;
  int unsigned     n_pf_copy;
  int unsigned     n_pf_straddle;
  int unsigned     n_pf_in_squash;
  int unsigned     n_enq_ptr_back;

  // Entry that waits for its walk
  logic            wait_valid;
  longint          wait_pos;

  // Hint and squash expectations of the next cycle
  logic            prev_hint_sent;
  logic            squash_due;
  longint          squash_first;
  longint          squash_last;
  longint          squash_fetch;

  // Prefetch copy expected in the next cycle
  ftq_pf_enq_t     pf_expect;

  function automatic void fail(input string reason);
    errors++;
    $display("FAIL: cycle %0d: %s", cycle, reason);
  endfunction

  function automatic int unsigned idx_of(input longint ptr);
    return int'(ptr % FtqDepth);
  endfunction

  // Distance of an index from the commit pointer
  function automatic int unsigned age_of(input ftq_idx_t idx);
    return (int'(idx) - idx_of(commit_count) + FtqDepth) % FtqDepth;
  endfunction

  function automatic logic is_live(input ftq_idx_t idx);
    return longint'(age_of(idx)) < fetch_count - commit_count;
  endfunction

  function automatic longint tail_count();
    if (last_valid && last_done && train_count == commit_count) return commit_count - 1;
    return train_count;
  endfunction

  function automatic logic model_full();
    return enq_count - tail_count() >= FtqDepth;
  endfunction

  function automatic int exit_index(input ftq_block_t block);
    case (block.exit_rec)
      RecSlot0: return 0;
      RecSlot1: return 1;
      RecCorr:  return 2;
      default:  return -1;
    endcase
  endfunction

  function automatic offset_t exit_offset(input ftq_block_t block);
    int k;
    k = exit_index(block);
    return (k < 0) ? block.end_offset : block.rec[k].offset;
  endfunction

  // Offset of the instruction that ends the block
  function automatic offset_t final_offset(input ftq_block_t block);
    int k;
    k = exit_index(block);
    return (k < 0) ? block.end_offset : block.rec[k].offset;
  endfunction

  function automatic pc_t pc_at(input ftq_block_t block, input offset_t offset);
    return {region_of(block.start_pc), offset};
  endfunction

  function automatic pc_t next_pc(input pc_t pc, input logic rvc);
    return pc + (rvc ? pc_t'(1) : pc_t'(2));
  endfunction

  // ---------------------------------------------------------------------------
  // Random payloads
  // ---------------------------------------------------------------------------

  function automatic logic [511:0] random_wide();
    logic [511:0] wide;
    for (int i = 0; i < 16; i++) wide[i*32+:32] = $urandom;
    return wide;
  endfunction

  function automatic pc_t random_pc();
    return {$urandom, $urandom} & {PcWidth{1'b1}};
  endfunction

  function automatic br_type_e random_type();
    return br_type_e'($urandom_range(0, 6));
  endfunction

  function automatic ftq_block_t random_block();
    ftq_block_t block;
    offset_t start;
    int slots;
    int taken_slot;
    offset_t offset;
    block = '0;
    start = offset_t'($urandom_range(0, 15));
    block.start_pc = {random_pc() >> OffsetWidth, start};
    block.asid = asid_t'($urandom_range(0, 3));
    block.priv = priv_t'($urandom_range(0, 3));
    slots = $urandom_range(0, 2);
    offset = start;
    for (int k = 0; k < slots; k++) begin
      if (k > 0) begin
        if (offset == LastOffset) break;
        offset = offset_t'($urandom_range(int'(offset) + 1, 15));
      end else begin
        offset = offset_t'($urandom_range(int'(start), 15));
      end
      block.rec[k].valid = 1'b1;
      block.rec[k].offset = offset;
      block.rec[k].btype = random_type();
      block.rec[k].rvc = $urandom_range(0, 1);
      block.rec[k].btb_hit = 1'b1;
      block.rec[k].btb_way = BtbWayWidth'($urandom_range(0, 3));
    end
    taken_slot = -1;
    for (int k = 0; k < NumSlots; k++) begin
      if (block.rec[k].valid && taken_slot < 0 && $urandom_range(0, 1)) taken_slot = k;
    end
    if (taken_slot >= 0) begin
      offset = block.rec[taken_slot].offset;
      block.rec[taken_slot].pred_taken = 1'b1;
      if (taken_slot == 0) block.rec[1] = '0;
      block.exit_kind = ExitTaken;
      block.exit_rec = exit_rec_e'(taken_slot);
      block.straddle = !block.rec[taken_slot].rvc && offset == LastOffset;
      block.end_offset = (block.rec[taken_slot].rvc || offset == LastOffset) ? offset : offset + 1;
      block.target = random_pc();
    end else if (block.rec[1].valid && block.rec[1].offset < LastOffset && $urandom_range(
            0, 2
        ) == 0) begin
      // Block ends before a third known branch
      block.exit_kind = ExitFall;
      block.exit_rec = RecNone;
      block.end_offset = offset_t'($urandom_range(int'(block.rec[1].offset) + 1, 15));
      block.target = pc_at(block, block.end_offset) + pc_t'(1);
    end else begin
      block.exit_kind = ExitFall;
      block.exit_rec = RecNone;
      block.end_offset = LastOffset;
      block.target = region_base(region_of(block.start_pc) + region_t'(1));
    end
    return block;
  endfunction

  // ---------------------------------------------------------------------------
  // Model steps
  // ---------------------------------------------------------------------------

  function automatic void model_reset();
    enq_count = 0;
    fetch_count = 0;
    commit_count = 0;
    train_count = 0;
    last_valid = 1'b0;
    last_done = 1'b0;
    last_offset = '0;
    restarts.delete();
    held_redirect = '0;
    cursor_valid = 1'b0;
    cut_last_step = 1'b0;
    prev_hint_sent = 1'b0;
    squash_due = 1'b0;
    wait_valid = 1'b0;
    pf_expect = '0;
  endfunction

  // Finalise the waiting entry, or ignore a write while none waits or a repair squashes
  function automatic void model_finalise(input ftq_fin_t value, input logic squashing);
    int unsigned idx;
    if (!value.valid && !value.drop) return;
    if (!wait_valid || squashing) begin
      n_fin_ignored++;
      return;
    end
    idx = idx_of(wait_pos);
    wait_valid = 1'b0;
    if (value.drop) begin
      enq_count = wait_pos;
      n_fin_drop++;
      return;
    end
    entry[idx].block.target = value.target;
    entry[idx].meta.vpc = value.vpc;
    if (value.redirect) begin
      enq_count = wait_pos + 1;
      n_fin_redirect++;
    end else begin
      n_fin_keep++;
    end
  endfunction

  function automatic void model_enqueue(input ftq_enq_t value);
    int unsigned idx;
    if (model_full()) fail("enqueue accepted while the queue is full");
    idx = idx_of(enq_count);
    entry[idx].block = value.block;
    entry[idx].meta = value.meta;
    entry[idx].ckpt = value.ckpt;
    for (int r = 0; r < NumRecords; r++) entry[idx].info[r] = '0;
    for (int s = 0; s < NumSlots; s++) entry[idx].hint[s] = value.hint[s];
    entry[idx].enq_cycle = cycle;
    entry[idx].serial = serial_next++;
    enq_count++;
    n_enq++;
  endfunction

  // A stored hint leaves with its block while its record stands and the feature is enabled
  function automatic void check_hints(input logic fire);
    mp_hint_t want;
    int unsigned idx;
    logic sent;
    sent = 1'b0;
    idx  = idx_of(fetch_count);
    for (int s = 0; s < NumSlots; s++) begin
      want = '0;
      if (fire && entry[idx].hint[s].valid) begin
        if (!cfg.mpp_en) begin
          n_hint_disabled++;
        end else if (!entry[idx].block.rec[s].valid || entry[idx].block.rec[s].false_hit) begin
          n_hint_dropped++;
        end else begin
          want = entry[idx].hint[s];
          want.ftq_idx = ftq_idx_t'(idx);
          want.offset = entry[idx].block.rec[s].offset;
          sent = 1'b1;
          n_hint_sent++;
        end
      end
      if (hint[s] !== want)
        fail($sformatf("hint on slot %0d\n  seen %p\n  want %p", s, hint[s], want));
    end
    prev_hint_sent = sent;
  endfunction

  function automatic void model_fetch(input fetch_target_t seen);
    fetch_target_t want;
    ftq_block_t block;
    if (fetch_count >= enq_count) begin
      fail("fetch target sent with no unfetched entry");
      return;
    end
    block = entry[idx_of(fetch_count)].block;
    want.ftq_idx = ftq_idx_t'(idx_of(fetch_count));
    want.start_pc = block.start_pc;
    want.end_offset = block.end_offset;
    want.straddle = block.straddle;
    want.exit_kind = block.exit_kind;
    want.exit_slot = block.exit_rec;
    want.exit_offset = exit_offset(block);
    want.target = block.target;
    want.asid = block.asid;
    want.priv = block.priv;
    if (seen !== want) begin
      fail($sformatf("fetch target mismatch\n  seen %p\n  want %p", seen, want));
    end
    fetch_count++;
    n_fetch++;
  endfunction

  function automatic void model_commit_out(input ftq_commit_t seen);
    ftq_commit_t want;
    int unsigned idx;
    if (train_count >= commit_count) begin
      fail("commit record sent for an uncommitted entry");
      return;
    end
    idx = idx_of(train_count);
    want.idx = ftq_idx_t'(idx);
    want.block = entry[idx].block;
    want.meta = entry[idx].meta;
    want.ckpt = entry[idx].ckpt;
    for (int r = 0; r < NumRecords; r++) want.resolve[r] = entry[idx].info[r];
    if (seen !== want) begin
      fail($sformatf("commit record mismatch at entry %0d\n  seen %p\n  want %p", idx, seen, want));
    end
    train_count++;
    n_commit++;
    last_progress = cycle;
  endfunction

  function automatic void model_retire(input retire_t [RetireWidth-1:0] lanes);
    for (int lane = 0; lane < RetireWidth; lane++) begin
      if (lanes[lane].valid) begin
        if (commit_count >= fetch_count) fail("retire of an unfetched entry");
        if (lanes[lane].ftq_idx != ftq_idx_t'(idx_of(commit_count))) fail("retire out of order");
        last_valid  = 1'b1;
        last_done   = lanes[lane].last;
        last_offset = offset_of(lanes[lane].pc);
        if (lanes[lane].last) commit_count++;
      end
    end
  endfunction

  function automatic void expect_restart(input restart_t value, input logic flush,
                                         input int source);
    expect_restart_t item;
    item.due = cycle + RestartDelay;
    item.restart = value;
    item.flush = flush;
    item.source = source;
    restarts.push_back(item);
  endfunction

  // Back-end redirect: cut after the last retired instruction or restart behind it
  function automatic void model_redirect(input be_redirect_t value);
    restart_t want;
    int unsigned idx;
    ftq_block_t block;
    int k;
    want = '0;
    want.valid = 1'b1;
    want.pc = value.pc;
    want.asid = value.asid;
    want.priv = value.priv;
    if (!last_valid) begin
      n_redirect_none++;
    end else if (!last_done) begin
      idx = idx_of(commit_count);
      block = entry[idx].block;
      block.end_offset = last_offset;
      block.straddle = 1'b0;
      block.exit_kind = ExitIntr;
      block.exit_rec = RecNone;
      block.target = value.pc;
      for (int r = 0; r < NumRecords; r++) begin
        if (block.rec[r].offset > last_offset) begin
          block.rec[r] = '0;
          entry[idx].info[r] = '0;
        end
      end
      entry[idx].block = block;
      want.hist = entry[idx].ckpt.hist;
      want.ras = entry[idx].ckpt.ras;
      commit_count++;
      last_done = 1'b1;
      cut_last_step = 1'b1;
      n_redirect_cut++;
    end else begin
      idx = idx_of(commit_count - 1);
      block = entry[idx].block;
      want.hist = entry[idx].ckpt.hist;
      want.ras = entry[idx].ckpt.ras;
      k = exit_index(block);
      if (block.exit_kind == ExitTaken && k >= 0) begin
        want.hist_exit.taken = 1'b1;
        want.hist_exit.br_pc = pc_at(block, block.rec[k].offset);
        want.hist_exit.target = block.target;
        want.ras_act.op = ras_op_of(block.rec[k].btype);
        want.ras_act.push_addr = next_pc(want.hist_exit.br_pc, block.rec[k].rvc);
      end
      n_redirect_done++;
    end
    enq_count   = commit_count;
    fetch_count = commit_count;
    expect_restart(want, value.flush != FlushNone, 2);
  endfunction

  // One candidate request in the model's own terms
  typedef struct packed {
    logic     valid;
    int       source;        // lane number, or ResolveWidth for the correction
    ftq_idx_t idx;
    offset_t  offset;
    br_type_e btype;
    logic     rvc;
    logic     taken;
    pc_t      target;
    logic     false_hit;
    logic     wrong_target;
    logic     missed_ret;
    logic     from_resolve;
    latency_t latency;
  } request_t;

  function automatic int find_record(input ftq_block_t block, input offset_t offset,
                                     input int first, input int last);
    for (int r = first; r <= last; r++) begin
      if (block.rec[r].valid && !block.rec[r].false_hit && block.rec[r].offset == offset) return r;
    end
    return -1;
  endfunction

  // A request holds the queue for a cycle only if its entry is live and its offset inside
  function automatic logic request_open(input logic valid, input ftq_idx_t idx,
                                        input offset_t offset);
    return valid && is_live(idx) && offset <= entry[idx].block.end_offset;
  endfunction

  function automatic logic request_applies(input request_t req);
    ftq_block_t block;
    int k;
    if (!req.valid) return 1'b0;
    if (!is_live(req.idx)) begin
      n_ignored_dead++;
      return 1'b0;
    end
    block = entry[req.idx].block;
    if (req.offset > block.end_offset) begin
      n_ignored_beyond++;
      return 1'b0;
    end
    if (req.false_hit) return find_record(block, req.offset, 0, NumSlots - 1) >= 0;
    if (req.wrong_target) begin
      k = exit_index(block);
      return block.exit_kind == ExitTaken && k >= 0 && block.rec[k].valid
             && block.rec[k].offset == req.offset;
    end
    return 1'b1;
  endfunction

  // Truncate the entry at the request and make the branch its exit
  function automatic void apply_repair(input request_t req);
    entry_t e;
    int k;
    restart_t want;
    pc_t br_pc;
    e = entry[req.idx];
    for (int r = 0; r < NumRecords; r++) begin
      if (e.block.rec[r].offset > req.offset) begin
        e.block.rec[r] = '0;
        e.info[r] = '0;
      end
    end
    br_pc = pc_at(e.block, req.offset);
    want = '0;
    want.valid = 1'b1;
    want.asid = e.block.asid;
    want.priv = e.block.priv;
    want.hist = e.ckpt.hist;
    want.ras = e.ckpt.ras;
    if (req.false_hit) begin
      k = find_record(e.block, req.offset, 0, NumSlots - 1);
      e.block.rec[k].false_hit = 1'b1;
      e.info[k] = '{resolved: 1'b0, mispredict: 1'b1, latency: '0};
      e.block.exit_kind = ExitFall;
      e.block.exit_rec = RecNone;
      if (region_of(req.target) != region_of(e.block.start_pc)) begin
        e.block.end_offset = LastOffset;
        e.block.straddle   = offset_of(req.target) != 0;
      end else begin
        e.block.end_offset = offset_of(req.target) - 1;
        e.block.straddle   = 1'b0;
      end
      e.block.target = req.target;
      want.pc = req.target;
    end else begin
      k = find_record(e.block, req.offset, 0, NumRecords - 1);
      if (k < 0) begin
        k = 2;
        e.block.rec[k] = '0;
      end else if (k == 2) begin
        e.block.rec[k].pred_taken = 1'b0;
        e.block.rec[k].btb_hit = 1'b0;
        e.block.rec[k].btb_way = '0;
      end
      e.block.rec[k].valid = 1'b1;
      e.block.rec[k].false_hit = 1'b0;
      e.block.rec[k].offset = req.offset;
      e.block.rec[k].btype = req.btype;
      e.block.rec[k].rvc = req.rvc;
      if (req.from_resolve)
        e.info[k] = '{resolved: 1'b1, mispredict: 1'b1, latency: req.latency};
      else e.info[k] = '{resolved: 1'b0, mispredict: 1'b1, latency: '0};
      e.block.exit_rec = exit_rec_e'(k);

      // Keep the end of a retargeted exit, whatever length the decoder reports
      if (!req.wrong_target) begin
        e.block.straddle   = !req.rvc && req.offset == LastOffset;
        e.block.end_offset = (req.rvc || req.offset == LastOffset) ? req.offset : req.offset + 1;
      end
      if (req.taken) begin
        e.block.exit_kind = ExitTaken;
        e.block.target = req.missed_ret ? e.ckpt.ras.top : req.target;
        want.hist_exit = '{taken: 1'b1, br_pc: br_pc, target: e.block.target};
        want.ras_act = '{op: ras_op_of(req.btype), push_addr: next_pc(br_pc, req.rvc)};
      end else begin
        e.block.exit_kind = ExitFall;
        e.block.target = next_pc(br_pc, req.rvc);
      end
      want.pc = e.block.target;
    end
    entry[req.idx] = e;
    enq_count = commit_count + age_of(req.idx) + 1;
    fetch_count = enq_count;
    expect_restart(want, 1'b0, req.from_resolve ? 0 : 1);
  endfunction

  function automatic latency_t latency_of(input ftq_idx_t idx);
    longint span;
    span = cycle - entry[idx].enq_cycle;
    return (span > MaxLatency) ? latency_t'(MaxLatency) : latency_t'(span);
  endfunction

  function automatic void model_requests(input resolve_t [ResolveWidth-1:0] lanes,
                                         input predecode_t corr);
    request_t cand[ResolveWidth+1];
    logic ok[ResolveWidth+1];
    int win;
    int win_age;
    int k;
    ftq_block_t block;
    logic info_ok[ResolveWidth];
    int info_rec[ResolveWidth];

    for (int lane = 0; lane < ResolveWidth; lane++) begin
      cand[lane] = '0;
      cand[lane].valid = lanes[lane].valid && lanes[lane].mispredict;
      cand[lane].source = lane;
      cand[lane].idx = lanes[lane].ftq_idx;
      cand[lane].offset = lanes[lane].offset;
      cand[lane].btype = lanes[lane].br_type;
      cand[lane].rvc = lanes[lane].rvc;
      cand[lane].taken = lanes[lane].taken;
      cand[lane].target = lanes[lane].target;
      cand[lane].from_resolve = 1'b1;
      cand[lane].latency = latency_of(lanes[lane].ftq_idx);
    end
    cand[ResolveWidth] = '0;
    cand[ResolveWidth].valid = corr.valid;
    cand[ResolveWidth].source = ResolveWidth;
    cand[ResolveWidth].idx = corr.ftq_idx;
    cand[ResolveWidth].offset = corr.offset;
    cand[ResolveWidth].btype = corr.br_type;
    cand[ResolveWidth].rvc = corr.rvc;
    cand[ResolveWidth].taken = corr.kind != CorrFalseHit;
    cand[ResolveWidth].target = corr.target;
    cand[ResolveWidth].false_hit = corr.kind == CorrFalseHit;
    cand[ResolveWidth].wrong_target = corr.kind == CorrWrongTarget;
    cand[ResolveWidth].missed_ret = corr.kind == CorrMissedRet;

    // Oldest entry first, then lowest offset, then lane 0, lane 1, correction
    win = -1;
    win_age = 0;
    for (int c = 0; c <= ResolveWidth; c++) begin
      ok[c] = request_applies(cand[c]);
      if (ok[c]) begin
        if (win < 0 || age_of(
                cand[c].idx
            ) < age_of(
                cand[win].idx
            ) || (age_of(
                cand[c].idx
            ) == age_of(
                cand[win].idx
            ) && cand[c].offset < cand[win].offset)) begin
          win = c;
        end
      end
    end
    if (win >= 0) win_age = age_of(cand[win].idx);
    for (int c = 0; c <= ResolveWidth; c++) begin
      if (ok[c] && c != win) n_lost++;
    end

    // Resolve info for live records that the repair leaves alone
    for (int lane = 0; lane < ResolveWidth; lane++) begin
      info_ok[lane]  = 1'b0;
      info_rec[lane] = -1;
      if (lanes[lane].valid && is_live(lanes[lane].ftq_idx)) begin
        block = entry[lanes[lane].ftq_idx].block;
        k = find_record(block, lanes[lane].offset, 0, NumRecords - 1);
        if (lanes[lane].offset <= block.end_offset && k >= 0 && !(win >= 0 && age_of(
                lanes[lane].ftq_idx
            ) > win_age)) begin
          info_ok[lane]  = 1'b1;
          info_rec[lane] = k;
        end
      end
    end
    for (int lane = 0; lane < ResolveWidth; lane++) begin
      if (info_ok[lane]) begin
        entry[lanes[lane].ftq_idx].info[info_rec[lane]] = '{
            resolved: 1'b1,
            mispredict:
            lanes[lane].mispredict
            |
            entry[lanes[lane].ftq_idx].info[info_rec[lane]].mispredict,
            latency: latency_of(lanes[lane].ftq_idx)
        };
        n_info++;
      end
    end

    if (win >= 0) begin
      if (win < ResolveWidth) n_mispredict++;
      else n_correction[corr.kind]++;
      apply_repair(cand[win]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int unsigned p_enq;
  int unsigned p_fetch_ready;
  int unsigned p_commit_ready;
  int unsigned p_retire;
  int unsigned p_resolve;
  int unsigned p_mispredict;
  int unsigned p_correction;
  int unsigned p_redirect;
  int unsigned stall_commit_until;
  logic last_retire_done;

  // Move the back end's position to the oldest uncommitted entry
  function automatic void sync_cursor();
    int unsigned idx;
    idx = idx_of(commit_count);
    if (!cursor_valid || cursor_ptr != commit_count || cursor_serial != entry[idx].serial) begin
      cursor_valid = 1'b1;
      cursor_ptr = commit_count;
      cursor_serial = entry[idx].serial;
      cursor_offset = offset_of(entry[idx].block.start_pc);
    end
  endfunction

  // Retire up to eight instructions in order, ending blocks at their exits
  function automatic void make_retires(output retire_t [RetireWidth-1:0] lanes);
    int count;
    longint ptr;
    offset_t stop;
    int unsigned idx;
    lanes = '0;
    if ($urandom_range(0, 99) >= p_retire) return;
    count = ($urandom_range(0, 3) == 0) ? RetireWidth : $urandom_range(1, RetireWidth);
    if (count == RetireWidth) n_retire_burst++;
    ptr = commit_count;
    sync_cursor();
    for (int lane = 0; lane < count; lane++) begin
      if (ptr >= fetch_count) break;
      idx = idx_of(ptr);
      stop = final_offset(entry[idx].block);
      lanes[lane].valid = 1'b1;
      lanes[lane].ftq_idx = ftq_idx_t'(idx);
      lanes[lane].rd_valid = $urandom_range(0, 1);
      lanes[lane].rd = reg_idx_t'($urandom_range(0, 63));
      if (cursor_offset >= stop) begin
        lanes[lane].pc   = pc_at(entry[idx].block, stop);
        lanes[lane].last = 1'b1;
        ptr++;
        if (ptr < fetch_count) begin
          cursor_ptr = ptr;
          cursor_serial = entry[idx_of(ptr)].serial;
          cursor_offset = offset_of(entry[idx_of(ptr)].block.start_pc);
        end else begin
          cursor_valid = 1'b0;
        end
      end else begin
        lanes[lane].pc = pc_at(entry[idx].block, cursor_offset);
        if (int'(cursor_offset) + 2 > int'(stop) || $urandom_range(0, 1))
          cursor_offset = cursor_offset + 1;
        else cursor_offset = cursor_offset + 2;
      end
    end
  endfunction

  // Lowest offset that has not retired, given this cycle's retires
  function automatic int first_open_offset(input ftq_idx_t idx, input longint commit_after);
    if (age_of(
            idx
        ) + commit_count == commit_after && cursor_valid && cursor_ptr == commit_after) begin
      return int'(cursor_offset);
    end
    return int'(offset_of(entry[idx].block.start_pc));
  endfunction

  function automatic logic pick_entry(input longint commit_after, output ftq_idx_t idx);
    longint span;
    span = fetch_count - commit_after;
    if (span <= 0) return 1'b0;
    if ($urandom_range(0, 1))
      idx = ftq_idx_t'(idx_of(commit_after + $urandom_range(0, int'(span) - 1)));
    else
      idx = ftq_idx_t'(idx_of(commit_after + $urandom_range(0, (span > 4) ? 3 : int'(span) - 1)));
    return 1'b1;
  endfunction

  function automatic offset_t pick_offset(input ftq_idx_t idx, input int low);
    ftq_block_t block;
    int choice;
    int k;
    block  = entry[idx].block;
    choice = $urandom_range(0, 99);
    if (choice < 55) begin
      k = $urandom_range(0, NumRecords - 1);
      if (block.rec[k].valid && int'(block.rec[k].offset) >= low) return block.rec[k].offset;
    end
    if (choice >= 85 && block.end_offset < LastOffset) begin
      return offset_t'($urandom_range(int'(block.end_offset) + 1, 15));
    end
    if (low > int'(block.end_offset)) return block.end_offset;
    return offset_t'($urandom_range(low, int'(block.end_offset)));
  endfunction

  function automatic void make_resolves(input longint commit_after,
                                        output resolve_t [ResolveWidth-1:0] lanes);
    ftq_idx_t idx;
    int low;
    lanes = '0;
    for (int lane = 0; lane < ResolveWidth; lane++) begin
      if ($urandom_range(0, 99) < p_resolve && pick_entry(commit_after, idx)) begin
        // Pair both lanes on one entry now and then
        if (lane == 1 && lanes[0].valid && $urandom_range(0, 2) == 0) idx = lanes[0].ftq_idx;
        low = first_open_offset(idx, commit_after);
        lanes[lane].valid = 1'b1;
        lanes[lane].ftq_idx = idx;
        lanes[lane].offset = pick_offset(idx, low);
        lanes[lane].br_type = random_type();
        lanes[lane].rvc = $urandom_range(0, 1);
        lanes[lane].taken = $urandom_range(0, 1);
        lanes[lane].target = random_pc();
        lanes[lane].mispredict = $urandom_range(0, 99) < p_mispredict;
      end
    end
    if (lanes[0].valid && lanes[1].valid && lanes[0].ftq_idx == lanes[1].ftq_idx
        && lanes[0].mispredict && lanes[1].mispredict && is_live(
            lanes[0].ftq_idx
        )) begin
      if (lanes[0].offset < lanes[1].offset) n_pair_lane0_older_offset++;
      if (lanes[1].offset < lanes[0].offset) n_pair_lane1_older_offset++;
    end
  endfunction

  function automatic void make_correction(input longint commit_after, output predecode_t corr);
    ftq_idx_t idx;
    ftq_block_t block;
    int low;
    int k;
    corr = '0;
    if ($urandom_range(0, 99) >= p_correction || !pick_entry(commit_after, idx)) return;
    block = entry[idx].block;
    low = first_open_offset(idx, commit_after);
    corr.valid = 1'b1;
    corr.ftq_idx = idx;
    corr.kind = corr_kind_e'($urandom_range(0, 3));
    corr.offset = pick_offset(idx, low);
    corr.rvc = $urandom_range(0, 1);
    corr.target = random_pc();
    case (corr.kind)
      CorrMissedJump: corr.br_type = $urandom_range(0, 1) ? BrJump : BrCall;
      CorrMissedRet:  corr.br_type = BrRet;
      CorrFalseHit: begin
        corr.br_type = random_type();
        k = $urandom_range(0, NumSlots - 1);
        if (block.rec[k].valid && int'(block.rec[k].offset) >= low)
          corr.offset = block.rec[k].offset;
        corr.target = next_pc(pc_at(block, corr.offset), corr.rvc);
      end
      default: begin
        k = exit_index(block);
        if (k >= 0 && $urandom_range(0, 3) != 0 && int'(block.rec[k].offset) >= low) begin
          corr.offset = block.rec[k].offset;
          corr.br_type = block.rec[k].btype;
          corr.rvc = block.rec[k].rvc;
        end else begin
          corr.br_type = BrJump;
        end
      end
    endcase
  endfunction

  function automatic void make_redirect(output be_redirect_t value);
    int unsigned chance;
    value  = '0;
    chance = p_redirect;
    if (last_retire_done) chance = chance * 8;

    // Follow a redirect with another now and then, so the later one replaces it as it goes
    if (be_redirect.valid && p_redirect != 0) chance = 250;
    if ($urandom_range(0, 999) >= chance) return;
    value.valid = 1'b1;
    value.pc = random_pc();
    value.asid = asid_t'($urandom_range(0, 3));
    value.priv = priv_t'($urandom_range(0, 3));
    value.flush = flush_kind_e'($urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------

  logic prev_fetch_fire;
  logic prev_commit_fire;
  logic prev_refuse;
  logic prev_refuse_train;
  logic prev_full_train;
  logic prev_refuse_train_known;
  logic prev_restart[3];

  task automatic check_restart();
    expect_restart_t item;
    if (restarts.size() > 0 && restarts[0].due < cycle) begin
      fail("restart missing");
      void'(restarts.pop_front());
    end
    if (restart.valid !== 1'b1) begin
      if (restarts.size() > 0 && restarts[0].due == cycle) fail("restart late");
      if (flush_req !== 1'b0) fail("flush request without a restart");
      return;
    end
    if (restarts.size() == 0 || restarts[0].due != cycle) begin
      fail($sformatf("unexpected restart %p", restart));
      return;
    end
    item = restarts.pop_front();
    if (!item.restart.hist_exit.taken) begin
      item.restart.hist_exit.br_pc  = restart.hist_exit.br_pc;
      item.restart.hist_exit.target = restart.hist_exit.target;
    end
    if (!(item.restart.ras_act.op inside {RasPush, RasPopPush})) begin
      item.restart.ras_act.push_addr = restart.ras_act.push_addr;
    end
    if (restart !== item.restart) begin
      fail($sformatf("restart mismatch\n  seen %p\n  want %p", restart, item.restart));
    end
    if (flush_req !== item.flush) fail("flush request mismatch");
    prev_restart[item.source] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------

  task automatic drive_idle();
    enq = '0;
    enq_wait = 1'b0;
    fin = '0;
    fetch_ready = 1'b0;
    predecode = '0;
    resolve = '0;
    retire = '0;
    be_redirect = '0;
    commit_ready = 1'b0;
  endtask

  // Enter reset and restart the model
  task automatic begin_reset(input int unsigned length, input int unsigned walk);
    rst_ni = 1'b0;
    init_busy = 1'b1;
    drive_idle();
    model_reset();
    reset_left = length;
    quiet_cycles = walk;
    request_age = 8;
    prev_fetch_fire = 1'b0;
    prev_commit_fire = 1'b0;
    prev_refuse = 1'b0;
    prev_refuse_train = 1'b0;
    prev_full_train = 1'b0;
    prev_refuse_train_known = 1'b1;
    prev_restart = '{default: 1'b0};
    n_reset++;
  endtask

  initial begin
    retire_t [RetireWidth-1:0] retire_next;
    resolve_t [ResolveWidth-1:0] resolve_next;
    predecode_t predecode_next;
    be_redirect_t redirect_next;
    longint commit_after;
    logic enq_fire;
    logic fetch_fire;
    logic commit_fire;
    logic next_busy;
    logic apply_held;
    logic blocked;
    logic full_now;
    logic pending_known;
    logic requested;
    int unsigned reset_gap;
    int unsigned restarts_before;
    logic fin_removes;
    longint enq_before;

    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 20000;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_ftq: seed %0d from +seed", seed);
    end
    watchdog_limit = 4000;
    $display("tb_ftq: %0d cycles, first random draw %0d", num_cycles, $urandom_range(0, 999999));

    cfg = '0;
    cfg.mpp_en = 1'b1;
    cycle = 0;
    errors = 0;
    serial_next = 1;
    last_progress = 0;
    request_age = 8;
    prev_fetch_fire = 1'b0;
    prev_commit_fire = 1'b0;
    prev_refuse = 1'b0;
    prev_refuse_train = 1'b0;
    prev_full_train = 1'b0;
    prev_refuse_train_known = 1'b1;
    prev_restart = '{default: 1'b0};
    stall_commit_until = 0;
    last_retire_done = 1'b0;
    for (int i = 0; i < FtqDepth; i++) begin
      entry[i].block = '0;
      entry[i].meta = '0;
      entry[i].ckpt = '0;
      entry[i].enq_cycle = 0;
      entry[i].serial = 0;
      for (int r = 0; r < NumRecords; r++) entry[i].info[r] = '0;
    end

    p_enq = 70;
    p_fetch_ready = 70;
    p_commit_ready = 80;
    p_retire = 60;
    p_resolve = 35;
    p_mispredict = 25;
    p_correction = 8;
    p_redirect = 3;

    begin_reset(3, 40);
    reset_gap = $urandom_range(3000, 6000);

    while (cycle < num_cycles) begin
      @(posedge clk);
      #1;
      cycle++;

      // Hold reset, and check that no port is active meanwhile
      if (reset_left > 0) begin
        if (enq_ready !== 1'b0 || fetch_valid !== 1'b0 || commit_valid !== 1'b0
            || restart.valid !== 1'b0) begin
          fail("a port is active during reset");
        end
        if (pf_enq !== '0 || enq_ptr !== '0 || fetch_ptr !== '0) begin
          fail($sformatf(
               "prefetch outputs %p, %0d, %0d not cleared in reset", pf_enq, enq_ptr, fetch_ptr));
        end
        reset_left--;
        if (reset_left > 0) continue;
        rst_ni = 1'b1;
        first_after_reset = 1'b1;
      end else begin
        first_after_reset = 1'b0;
      end

      // Reset in mid-traffic now and then
      if (reset_gap == 0) begin
        begin_reset($urandom_range(1, 3), $urandom_range(5, 60));
        reset_gap = $urandom_range(3000, 6000);
        continue;
      end
      reset_gap--;

      // Traffic mix changes in phases
      if (cycle % 2000 == 0) begin
        p_enq = $urandom_range(30, 95);
        p_fetch_ready = $urandom_range(20, 100);
        p_commit_ready = $urandom_range(10, 100);
        p_retire = $urandom_range(20, 90);
        p_mispredict = $urandom_range(5, 50);

        p_resolve = 35;
        p_correction = 8;
        p_redirect = 3;

        // Let the queue fill in the second phase and in some later ones
        if (cycle == 2000 || $urandom_range(0, 2) == 0) begin
          p_enq = 95;
          p_retire = 3;
          p_resolve = 5;
          p_correction = 0;
          p_redirect = 0;
        end
        $display(
            "tb_ftq: cycle %0d, %0d enqueued, %0d fetched, %0d committed, %0d repairs, %0d errors",
            cycle, n_enq, n_fetch, n_commit,
            n_mispredict + n_correction[0] + n_correction[1] + n_correction[2] + n_correction[3],
            errors);
      end

      // Initialization walk
      init_busy = quiet_cycles > 0;
      next_busy = quiet_cycles > 1;
      if (quiet_cycles > 0) quiet_cycles--;

      // Stimulus for this cycle
      enq = '0;
      if ($urandom_range(0, 99) < p_enq) begin
        enq.valid = 1'b1;
        enq.block = random_block();
        enq.meta  = ftq_meta_t'(random_wide());
        enq.ckpt  = ckpt_t'(random_wide());
        enq.hint  = random_wide();
      end
      if ($urandom_range(0, 299) == 0) cfg.mpp_en = !cfg.mpp_en;

      // Finalise a waiting entry now and then, and send a stray write while none waits. A
      // removal takes no enqueue in its cycle, and a new waiting entry waits for the old one.
      fin = '0;
      if (wait_valid ? $urandom_range(0, 99) < 25 : $urandom_range(0, 199) == 0) begin
        fin.target = random_pc();
        fin.vpc = vpc_meta_t'(random_wide());
        if ($urandom_range(0, 9) == 0) begin
          fin.drop = 1'b1;
        end else begin
          fin.valid = 1'b1;
          fin.redirect = $urandom_range(0, 99) < 40;
        end
      end
      if (fin.drop || fin.redirect) enq = '0;
      enq_wait = enq.valid && !wait_valid && $urandom_range(0, 99) < 10;
      fetch_ready = $urandom_range(0, 99) < p_fetch_ready;
      if (stall_commit_until > 0) begin
        stall_commit_until--;
        commit_ready = 1'b0;
      end else begin
        commit_ready = $urandom_range(0, 99) < p_commit_ready;
        if ($urandom_range(0, 199) == 0) stall_commit_until = $urandom_range(5, 60);
      end
      make_retires(retire_next);
      commit_after = commit_count;
      for (int lane = 0; lane < RetireWidth; lane++) begin
        if (retire_next[lane].valid && retire_next[lane].last) commit_after++;
      end
      make_resolves(commit_after, resolve_next);
      make_correction(commit_after, predecode_next);
      make_redirect(redirect_next);

      // Send redirects during the walk, often in the first cycle after reset
      if (init_busy && $urandom_range(0, 99) < (first_after_reset ? 50 : 4)) begin
        redirect_next.valid = 1'b1;
        redirect_next.pc = random_pc();
        redirect_next.asid = asid_t'($urandom_range(0, 3));
        redirect_next.priv = priv_t'($urandom_range(0, 3));
        redirect_next.flush = flush_kind_e'($urandom_range(0, 3));
      end
      retire = retire_next;
      resolve = resolve_next;
      predecode = predecode_next;
      be_redirect = redirect_next;
      #1;

      // Take the occupancy from before the squash, because the model applies a repair when it
      // is requested and the queue moves its pointers at the end of the squash cycle
      full_now = squash_due ? squash_last - tail_count() >= FtqDepth : model_full();

      // Check what the queue shows in this cycle
      if (events.fetch_sent !== prev_fetch_fire) fail("fetch_sent event mismatch");
      if (events.hint_sent !== prev_hint_sent) fail("hint_sent event mismatch");
      if (squash_due) begin
        if (squash.valid !== 1'b1 || squash.first !== ftq_ptr_t'(squash_first)
            || squash.last !== ftq_ptr_t'(squash_last)) begin
          fail($sformatf(
               "squash %p, expected entries %0d up to %0d", squash, squash_first, squash_last));
        end
        if (squash_first == squash_last) n_squash_empty++;
      end else if (squash.valid !== 1'b0) begin
        fail($sformatf("squash %p without a repair", squash));
      end
      if (events.block_commit !== prev_commit_fire) fail("block_commit event mismatch");

      // The pointers move at the end of a squash cycle, after the model has applied the repair
      if (enq_ptr !== ftq_ptr_t'(squash_due ? squash_last : enq_count)) begin
        fail(
            $sformatf(
            "enq_ptr_o %0d, expected %0d", enq_ptr, ftq_ptr_t'(squash_due ? squash_last : enq_count)
            ));
      end
      if (fetch_ptr !== ftq_ptr_t'(squash_due ? squash_fetch : fetch_count)) begin
        fail($sformatf(
             "fetch_ptr_o %0d, expected %0d",
             fetch_ptr,
             ftq_ptr_t'(squash_due ? squash_fetch : fetch_count)
             ));
      end

      // Check the copy of the block accepted in the cycle before
      if (pf_enq.valid !== pf_expect.valid) begin
        fail($sformatf("pf_enq_o valid %b, expected %b", pf_enq.valid, pf_expect.valid));
      end else if (pf_expect.valid && pf_enq !== pf_expect) begin
        fail($sformatf("pf_enq_o mismatch\n  seen %p\n  want %p", pf_enq, pf_expect));
      end
      if (pf_expect.valid && squash_due) n_pf_in_squash++;
      if (evt_refuse !== prev_refuse) fail("ftq_refuse event mismatch");
      if (prev_refuse_train_known && evt_refuse_train !== prev_refuse_train) begin
        fail("ftq_refuse_train event mismatch");
      end
      if (prev_refuse_train_known && evt_full_train !== prev_full_train) begin
        fail("ftq_full_train event mismatch");
      end
      if (events.mispredict !== prev_restart[0] || events.correction !== prev_restart[1]
          || events.be_redirect !== prev_restart[2]) begin
        fail("repair event mismatch");
      end
      prev_restart = '{default: 1'b0};
      blocked = first_after_reset || init_busy || request_age == 0 || held_redirect.valid
                || (restarts.size() > 0 && restarts[0].due == cycle);
      check_restart();
      if (!cut_last_step && commit_pending !== (train_count != commit_count)) begin
        fail("commit_pending mismatch");
      end
      pending_known = !cut_last_step;
      cut_last_step = 1'b0;
      if (commit_valid === 1'b1 && train_count >= commit_count)
        fail("commit record ahead of commit");
      if (model_full()) n_full++;

      // Fetch and enqueue close only for reset, the walk, a full queue and repairs
      if (enq_ready !== (!blocked && !model_full())) begin
        fail($sformatf(
             "enq_ready is %b with %0d entries in use (blocked %b)",
             enq_ready,
             enq_count - tail_count(),
             blocked
             ));
      end
      if (wait_valid && fetch_count == wait_pos && fetch_ready && !blocked) n_fetch_waiting++;
      if (fetch_valid !== (!blocked && fetch_count < enq_count
                           && !(wait_valid && fetch_count == wait_pos))) begin
        fail($sformatf(
             "fetch_valid is %b with %0d unfetched entries", fetch_valid, enq_count - fetch_count));
      end

      enq_fire = enq.valid && enq_ready === 1'b1;
      prev_refuse = enq.valid && (blocked || model_full());
      prev_refuse_train = prev_refuse && train_count != commit_count;
      prev_full_train = prev_refuse_train && full_now;
      prev_refuse_train_known = pending_known;
      if (prev_refuse) n_refuse++;
      if (prev_refuse_train) n_refuse_train++;
      if (prev_full_train) n_full_train++;
      fetch_fire  = fetch_valid === 1'b1 && fetch_ready;
      commit_fire = commit_valid === 1'b1 && commit_ready;
      if (restarts.size() > 0 && commit_valid === 1'b1 && !commit_ready) n_stalled_repair++;

      // Step the model
      check_hints(fetch_fire);
      if (enq_fire && enq_idx !== ftq_idx_t'(idx_of(enq_count)))
        fail($sformatf("enqueue index %0d, expected %0d", enq_idx, idx_of(enq_count)));
      if (fetch_fire) model_fetch(fetch);
      if (commit_fire) model_commit_out(commit);
      fin_removes = (fin.drop || (fin.valid && fin.redirect)) && wait_valid && !squash_due;
      enq_before  = enq_count;
      model_finalise(fin, squash_due);
      if (enq_count < enq_before) n_enq_ptr_back++;

      // A block accepted in a cycle that removes it is not copied
      pf_expect = '0;
      if (enq_fire && !squash_due && !fin_removes) begin
        pf_expect.valid = 1'b1;
        pf_expect.ptr = ftq_ptr_t'(enq_count);
        pf_expect.start_pc = enq.block.start_pc;
        pf_expect.straddle = enq.block.straddle;
        pf_expect.asid = enq.block.asid;
        pf_expect.priv = enq.block.priv;
        n_pf_copy++;
        if (enq.block.straddle) n_pf_straddle++;
      end
      if (enq_fire && enq_wait) begin
        wait_valid = 1'b1;
        wait_pos   = enq_count;
        n_wait++;
      end
      if (enq_fire) model_enqueue(enq);
      model_retire(retire);
      last_retire_done = 1'b0;
      for (int lane = 0; lane < RetireWidth; lane++) begin
        if (retire[lane].valid) last_retire_done = retire[lane].last;
      end

      requested = be_redirect.valid ||
          request_open(predecode.valid, predecode.ftq_idx, predecode.offset);
      for (int lane = 0; lane < ResolveWidth; lane++) begin
        if (request_open(
                resolve[lane].valid && resolve[lane].mispredict,
                resolve[lane].ftq_idx,
                resolve[lane].offset
            )) begin
          requested = 1'b1;
        end
      end

      // A redirect waits for the initialization walk, latest first
      apply_held = 1'b0;
      if (be_redirect.valid) begin
        if (held_redirect.valid && init_busy) begin
          held_redirect.pc = be_redirect.pc;
          held_redirect.asid = be_redirect.asid;
          held_redirect.priv = be_redirect.priv;
          held_redirect.flush = flush_kind_e'(held_redirect.flush | be_redirect.flush);
        end else begin
          held_redirect = be_redirect;
        end
      end
      if (held_redirect.valid && !next_busy) begin
        if (init_busy) n_redirect_held++;
        apply_held = 1'b1;
      end

      // A repair or redirect applied here squashes in the next cycle
      squash_last = enq_count;
      squash_fetch = fetch_count;
      restarts_before = restarts.size();
      if (apply_held) begin
        if (restarts.size() > 0 && restarts[$].due == cycle + 1) n_double_repair++;
        model_redirect(held_redirect);
        held_redirect = '0;
      end else begin
        if (restarts.size() > 0 && restarts[$].due == cycle + 1 && requested) n_double_repair++;
        model_requests(resolve, predecode);
      end
      squash_due   = restarts.size() > restarts_before;
      squash_first = enq_count;

      // A repair names a sent entry, so its squash removes the waiting one
      if (squash_due) wait_valid = 1'b0;

      request_age = (requested || apply_held) ? 0 : request_age + 1;
      prev_fetch_fire = fetch_fire;
      prev_commit_fire = commit_fire;

      // Watchdog
      if (train_count < commit_count && cycle - last_progress > watchdog_limit) begin
        fail("watchdog: committed blocks are not read");
        break;
      end
      if (train_count >= commit_count) last_progress = cycle;
      if (errors > 10) break;
    end

    $display(
        "tb_ftq: %0d enqueued, %0d fetched, %0d committed, %0d retire bursts of eight, %0d resets",
        n_enq, n_fetch, n_commit, n_retire_burst, n_reset);
    $display(
        "tb_ftq: repairs %0d mispredict, corrections %0d jump %0d return %0d false hit %0d target",
        n_mispredict, n_correction[0], n_correction[1], n_correction[2], n_correction[3]);
    $display("tb_ftq: redirects %0d cut, %0d after commit, %0d before any retire, %0d held",
             n_redirect_cut, n_redirect_done, n_redirect_none, n_redirect_held);
    $display("tb_ftq: ignored %0d squashed, %0d beyond the exit, %0d lost to an older request",
             n_ignored_dead, n_ignored_beyond, n_lost);
    $display(
        "tb_ftq: same-entry mispredict pairs %0d with lane 0 lower, %0d with lane 1 lower; %0d info writes",
        n_pair_lane0_older_offset, n_pair_lane1_older_offset, n_info);
    $display(
        "tb_ftq: %0d full cycles, %0d repairs under a stalled commit, %0d back-to-back repairs",
        n_full, n_stalled_repair, n_double_repair);
    $display("tb_ftq: hints %0d sent, %0d dropped with their record, %0d held back while disabled",
             n_hint_sent, n_hint_dropped, n_hint_disabled);
    $display("tb_ftq: %0d squashes with an empty range", n_squash_empty);
    $display(
        "tb_ftq: %0d refused offers, %0d of them with commits waiting, %0d of those with the queue full",
        n_refuse, n_refuse_train, n_full_train);
    $display(
        "tb_ftq: %0d prefetch copies, %0d straddling, %0d in a squash cycle, %0d enqueue pointer moves back",
        n_pf_copy, n_pf_straddle, n_pf_in_squash, n_enq_ptr_back);
    $display(
        "tb_ftq: %0d waiting entries, finalised %0d kept %0d redirected %0d dropped, %0d ignored, %0d fetch cycles held",
        n_wait, n_fin_keep, n_fin_redirect, n_fin_drop, n_fin_ignored, n_fetch_waiting);

    // Every traffic case must have happened
    if (errors == 0) begin
      if (n_commit < 100) fail("too few commits");
      if (n_mispredict == 0) fail("no mispredict repair");
      for (int i = 0; i < 4; i++)
      if (n_correction[i] == 0) fail($sformatf("no correction of kind %0d", i));
      if (n_redirect_cut == 0 || n_redirect_done == 0) fail("a redirect case did not occur");
      if (n_redirect_held == 0) fail("no redirect held by the walk");
      if (n_ignored_beyond == 0) fail("no late resolve beyond the exit");
      if (n_lost == 0) fail("no request lost to an older one");
      if (n_pair_lane0_older_offset == 0 || n_pair_lane1_older_offset == 0)
        fail("a lane pair order did not occur");
      if (n_full == 0) fail("the queue never filled");
      if (n_retire_burst == 0) fail("no retire burst of eight");
      if (n_hint_sent == 0 || n_hint_dropped == 0 || n_hint_disabled == 0)
        fail("a hint case did not occur");
      if (n_squash_empty == 0) fail("no squash with an empty range");
      if (n_refuse == 0 || n_refuse_train == 0 || n_full_train == 0
          || n_full_train == n_refuse_train)
        fail("a refusal case did not occur");
      if (n_fin_keep == 0 || n_fin_redirect == 0 || n_fin_drop == 0 || n_fin_ignored == 0
          || n_fetch_waiting == 0)
        fail("a waiting-entry case did not occur");
      if (n_pf_copy == 0 || n_pf_straddle == 0 || n_pf_in_squash == 0 || n_enq_ptr_back == 0)
        fail("a prefetch copy case did not occur");
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_ftq failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #1;
    repeat (num_cycles + 1000) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", cycle);
    $fatal(1, "tb_ftq watchdog");
  end

endmodule
