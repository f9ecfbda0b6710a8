// Maracay-BPU reference model

package mbp_model_pkg;

  import mbp_pkg::*;

  // Check groups
  typedef enum int unsigned {
    ChkEnq,
    ChkFetch,
    ChkUbtb,
    ChkRestart,
    ChkHist,
    ChkCommit,
    ChkBtb,
    ChkBim,
    ChkTag,
    ChkTagUseful,
    ChkUseAlt,
    ChkAge,
    ChkEnd,
    ChkDrop,
    ChkConf,
    ChkVpc,
    ChkMerge,
    ChkWpb,
    ChkUlist,
    ChkMpEvents,
    ChkMpTag,
    ChkPf
  } check_e;

  localparam int unsigned NumChecks = 22;

  function automatic string check_name(check_e group);
    case (group)
      ChkEnq:       return "enq";
      ChkFetch:     return "fetch";
      ChkUbtb:      return "ubtb";
      ChkRestart:   return "restart";
      ChkHist:      return "hist";
      ChkCommit:    return "commit";
      ChkBtb:       return "btb";
      ChkBim:       return "bim";
      ChkTag:       return "tag";
      ChkTagUseful: return "tag_useful";
      ChkUseAlt:    return "use_alt";
      ChkAge:       return "age";
      ChkEnd:       return "end";
      ChkDrop:      return "drop";
      ChkConf:      return "conf";
      ChkVpc:       return "vpc";
      ChkWpb:       return "wpb";
      ChkUlist:     return "ulist";
      ChkMpEvents:  return "mp_events";
      ChkMpTag:     return "mp_tag";
      ChkPf:        return "pf";
      default:      return "merge";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Geometry and hashes
  // ---------------------------------------------------------------------------

  function automatic int unsigned hist_len(int unsigned t);
    return 5 << t;
  endfunction

  function automatic int unsigned tag_width(int unsigned t);
    return 8 + (t + 1) / 2;
  endfunction

  function automatic region_t pc_region(pc_t pc);
    return pc[PcWidth-1:OffsetWidth];
  endfunction

  function automatic offset_t pc_offset(pc_t pc);
    return pc[OffsetWidth-1:0];
  endfunction

  function automatic pc_t make_pc(region_t region, offset_t offset);
    return {region, offset};
  endfunction

  function automatic bank_t model_bank(region_t r, logic vparity);
    bank_t bank;
    bank = r[1:0] ^ r[3:2] ^ r[5:4];
    bank[0] = bank[0] ^ vparity;
    return bank;
  endfunction

  function automatic logic [BtbSetWidth-1:0] model_btb_set(region_t r);
    return r[9:2];
  endfunction

  function automatic logic [BtbTagWidth-1:0] model_btb_tag(region_t r);
    logic [BtbTagWidth-1:0] upper;
    upper = '0;
    upper[12:0] = r[42:30];
    return r[29:10] ^ upper;
  endfunction

  function automatic logic [BimRowWidth-1:0] model_bim_row(region_t r);
    return r[8:2];
  endfunction

  function automatic logic [1:0] model_footprint(pc_t b, pc_t t);
    return b[1:0] ^ b[3:2] ^ b[5:4] ^ t[2:1] ^ t[4:3];
  endfunction

  // Newest min(L, 16) path bits, bit i at position i mod 7
  function automatic logic [TageSetWidth-1:0] model_path_fold(logic [PathWidth-1:0] path,
                                                              int unsigned t);
    logic        [TageSetWidth-1:0] folded;
    int unsigned                    count;
    folded = '0;
    count  = (hist_len(t) < PathWidth) ? hist_len(t) : PathWidth;
    for (int unsigned i = 0; i < count; i++) folded[i%TageSetWidth] ^= path[i];
    return folded;
  endfunction

  function automatic logic [TageSetWidth-1:0] model_tage_set(region_t r, hist_ckpt_t h,
                                                             int unsigned t);
    return r[8:2] ^ r[15:9] ^ r[22:16] ^ h.fold_idx[t] ^ model_path_fold(h.path, t);
  endfunction

  function automatic logic [TageTagMaxWidth-1:0] model_tage_tag(region_t r, hist_ckpt_t h,
                                                                offset_t o, int unsigned t);
    logic [TageTagMaxWidth-1:0] sum;
    logic [TageTagMaxWidth-1:0] shifted;
    logic [TageTagMaxWidth-1:0] mask;
    shifted = {h.fold_tag1[t], 1'b0};
    sum     = r[21:10] ^ h.fold_tag0[t] ^ shifted ^ TageTagMaxWidth'(o);
    mask    = '0;
    for (int unsigned i = 0; i < tag_width(t); i++) mask[i] = 1'b1;
    return sum & mask;
  endfunction

  // Link address in halfwords: 2 or 4 bytes past the branch
  function automatic pc_t model_link(pc_t pc, logic rvc);
    return rvc ? pc + pc_t'(1) : pc + pc_t'(2);
  endfunction

  function automatic ras_op_e model_ras_op(br_type_e btype);
    case (btype)
      BrCall, BrICall: return RasPush;
      BrRet:           return RasPop;
      BrCoret:         return RasPopPush;
      default:         return RasNone;
    endcase
  endfunction

  function automatic region_t model_vpc_region(region_t r, int unsigned k);
    logic [RegionWidth-7:0] salt;
    logic [RegionWidth-7:0] constant;
    constant = 37'h0_9e37_79b9;
    salt     = (RegionWidth - 6)'(k) * constant;
    return r ^ {salt, 6'd0};
  endfunction

  function automatic logic [JrsIdxWidth-1:0] model_jrs_idx(pc_t pc, hist_ckpt_t h);
    logic [JrsIdxWidth-1:0] fold;
    fold = '0;
    fold[TageSetWidth-1:0] = h.fold_idx[3];
    return pc[9:0] ^ pc[19:10] ^ fold;
  endfunction

  function automatic logic [BltIdxWidth-1:0] model_blt_idx(pc_t pc);
    return pc[7:0] ^ pc[15:8];
  endfunction

  function automatic logic [MptSetWidth-1:0] model_mpt_set(pc_t pc);
    return pc[4:0] ^ pc[9:5];
  endfunction

  function automatic logic [MptTagWidth-1:0] model_mpt_tag(pc_t pc);
    return pc[21:10] ^ pc[33:22];
  endfunction

  function automatic logic [BimCtrWidth-1:0] bim_step(logic [BimCtrWidth-1:0] ctr, logic taken);
    if (taken) return (ctr == 2'd3) ? ctr : ctr + 2'd1;
    return (ctr == 2'd0) ? ctr : ctr - 2'd1;
  endfunction

  function automatic logic [TageCtrWidth-1:0] tag_step(logic [TageCtrWidth-1:0] ctr, logic taken);
    if (taken) return (ctr == 3'd7) ? ctr : ctr + 3'd1;
    return (ctr == 3'd0) ? ctr : ctr - 3'd1;
  endfunction

  function automatic logic [1:0] useful_step(logic [1:0] value, logic up);
    if (up) return (value == 2'd3) ? value : value + 2'd1;
    return (value == 2'd0) ? value : value - 2'd1;
  endfunction

  // Block end for an exit at offset o (32-bit at 15 straddles)
  function automatic void exit_end(offset_t o, logic rvc, output offset_t end_offset,
                                   output logic straddle);
    straddle   = 1'b0;
    end_offset = o;
    if (!rvc) begin
      if (o == 4'd15) straddle = 1'b1;
      else end_offset = o + 4'd1;
    end
  endfunction

  function automatic string hex(logic [511:0] value);
    return $sformatf("%0h", value);
  endfunction

  // ---------------------------------------------------------------------------
  // Speculative history, newest bit at bit 0
  // ---------------------------------------------------------------------------

  localparam int unsigned HistKeep = 2 * GhistBits;
  localparam int unsigned LongestHist = 640;
  localparam int unsigned FoldWindow = LongestHist + TageTagMaxWidth;

  typedef bit [FoldWindow-1:0] fold_window_t;

  // F = XOR over i < L of h[i] << (i mod W), one W-bit chunk at a time
  function automatic logic [TageTagMaxWidth-1:0] fold_of(fold_window_t window, int unsigned width);
    bit [TageTagMaxWidth-1:0] folded;
    bit [TageTagMaxWidth-1:0] mask;
    folded = '0;
    mask   = (TageTagMaxWidth'(1) << width) - 1'b1;
    for (int unsigned k = 0; k < LongestHist; k += width)
    folded ^= window[k+:TageTagMaxWidth] & mask;
    return folded;
  endfunction

  class model_hist;
    bit               [ HistKeep-1:0] bits;
    int unsigned                      size;
    longint unsigned                  count;
    logic             [PathWidth-1:0] path;
    local hist_ckpt_t                 cached;
    local bit                         cached_ok;

    function new();
      clear();
    endfunction

    function void clear();
      bits      = '0;
      size      = 0;
      count     = 0;
      path      = '0;
      cached_ok = 1'b0;
    endfunction

    function void push(bit value);
      bits = {bits[HistKeep-2:0], value};
      if (size < HistKeep) size++;
      count++;
      cached_ok = 1'b0;
    endfunction

    function void apply_exit(pc_t br_pc, pc_t target);
      logic [1:0] fp;
      fp = model_footprint(br_pc, target);
      push(fp[1]);
      push(fp[0]);
      path      = {path[PathWidth-2:0], br_pc[1]};
      cached_ok = 1'b0;
    endfunction

    // Returns 0 when the checkpoint lies outside the kept bits
    function bit restore(longint unsigned to_count, logic [PathWidth-1:0] to_path);
      longint unsigned dropped;
      if (to_count > count || count - to_count > size) return 1'b0;
      dropped   = count - to_count;
      bits      = bits >> dropped;
      size      = size - int'(dropped);
      count     = to_count;
      path      = to_path;
      cached_ok = 1'b0;
      return 1'b1;
    endfunction

    // Folds straight from their definition, never updated incrementally
    function hist_ckpt_t ckpt();
      hist_ckpt_t c;
      if (cached_ok) return cached;
      c      = '0;
      c.ptr  = GhistPtrWidth'(count);
      c.path = path;
      for (int unsigned t = 0; t < NumTagged; t++) begin
        fold_window_t window;
        int unsigned length;
        logic [TageTagMaxWidth-1:0] tag1;
        length = hist_len(t);
        if (length > size) length = size;
        window = '0;
        window[LongestHist-1:0] = bits[LongestHist-1:0];
        if (length < LongestHist) window &= (fold_window_t'(1) << length) - 1'b1;
        c.fold_idx[t]  = TageSetWidth'(fold_of(window, TageSetWidth));
        c.fold_tag0[t] = fold_of(window, tag_width(t));
        tag1           = fold_of(window, tag_width(t) - 1);
        c.fold_tag1[t] = tag1[TageTagMaxWidth-2:0];
      end
      cached    = c;
      cached_ok = 1'b1;
      return c;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Return stack
  // ---------------------------------------------------------------------------

  // One entry array with two pointers. The front pointer follows the first
  // stage, which writes the entries, and the tail pointer follows the FTQ.
  // Blocks squashed in the pipeline still write entries until a restore of the
  // fetch generator takes them back.
  localparam int unsigned RasKeptLookups = 32;

  // Stack as a lookup saw it, before its own action
  class model_ras_seen;
    longint unsigned                   cycle;
    hist_ckpt_t                        hist;
    logic            [RasPtrWidth-1:0] front;
    pc_t                               entry [RasDepth];
  endclass

  class model_ras;
    pc_t                             entry [RasDepth];
    logic          [RasPtrWidth-1:0] tos;
    logic          [RasPtrWidth-1:0] front;
    model_ras_seen                   seen  [       $];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (entry[i]) entry[i] = '0;
      tos   = '0;
      front = '0;
      seen.delete();
    endfunction

    function ras_ckpt_t ckpt();
      ras_ckpt_t c;
      c.tos = tos;
      c.top = entry[tos];
      return c;
    endfunction

    function ras_ckpt_t front_ckpt();
      ras_ckpt_t c;
      c.tos = front;
      c.top = entry[front];
      return c;
    endfunction

    // Tail pointer only
    function void move(ras_op_e op);
      case (op)
        RasPush: tos = tos + 1'b1;
        RasPop:  tos = tos - 1'b1;
        default: ;
      endcase
    endfunction

    function void front_apply(ras_action_t act);
      case (act.op)
        RasPush: begin
          front        = front + 1'b1;
          entry[front] = act.push_addr;
        end
        RasPop:     front = front - 1'b1;
        RasPopPush: entry[front] = act.push_addr;
        default:    ;
      endcase
    endfunction

    // Restart from the FTQ: pointer and top only
    function void front_restore(ras_ckpt_t c, ras_action_t act);
      front        = c.tos;
      entry[front] = c.top;
      front_apply(act);
    endfunction

    // Keep the stack of each lookup for a later restore to its block
    function void keep(longint unsigned cycle, hist_ckpt_t hist);
      model_ras_seen s;
      s       = new();
      s.cycle = cycle;
      s.hist  = hist;
      s.front = front;
      s.entry = entry;
      seen.push_back(s);
      if (seen.size() > RasKeptLookups) void'(seen.pop_front());
    endfunction

    // Restore of the fetch generator: all entries as the block's lookup saw them.
    // The history checkpoint tells apart two lookups at one pointer and top, such
    // as those before and after a call to a function that returns at once.
    function model_ras_seen find(hist_ckpt_t hist, ras_ckpt_t c);
      for (int i = seen.size() - 1; i >= 0; i--)
      if (seen[i].hist == hist && seen[i].front == c.tos && seen[i].entry[c.tos] == c.top)
        return seen[i];
      return null;
    endfunction

    function void front_restore_all(model_ras_seen s, ras_action_t act);
      front = s.front;
      entry = s.entry;
      front_apply(act);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Lookup snapshot and predicted block
  // ---------------------------------------------------------------------------

  class model_snap;
    longint unsigned                    cycle;
    lookup_req_t                        req;
    btb_set_t                           btb;
    bim_row_t                           bim;
    tage_row_t                          tag_row     [NumTagged];
    tage_useful_row_t                   useful_row  [NumTagged];
    logic             [UseAltWidth-1:0] use_alt;
    logic                               ubtb_hit;
    logic                               ubtb_walk;
    blk_shape_t                         s1_shape;
    ras_ckpt_t                          ras;
    bit                                 repeated;
    bit                                 may_walk;
    bit                                 walk_repeat;
    bit                                 slot1_read;
  endclass

  // Micro-BTB write held in the write register
  typedef struct {
    longint unsigned cycle;
    pc_t             pc;
    blk_shape_t      shape;
    logic            walk;
  } ubtb_request_t;

  typedef struct packed {
    ftq_block_t                block;
    tage_pred_t [NumSlots-1:0] tage;
    bim_row_t                  bim_row;
    blk_shape_t                shape;
    logic                      remainder;
    offset_t                   remainder_start;
    vpc_meta_t                 vpc;
    logic                      waiting;
  } block_pred_t;

  // Enables of one block as the stages that use them read them
  typedef struct packed {
    logic tage_s2;
    logic tage_s3;
    logic ras_s2;
  } stage_en_t;

  // Model FTQ entry
  class model_entry;
    longint unsigned                   ptr;
    longint unsigned                   enq_cycle;
    ftq_block_t                        block;
    ftq_block_t                        block_sent;
    tage_pred_t        [ NumSlots-1:0] tage;
    bim_row_t                          bim_row;
    vpc_meta_t                         vpc;
    hist_ckpt_t                        hist;
    longint unsigned                   hist_count;
    logic              [PathWidth-1:0] hist_path;
    ras_ckpt_t                         ras;
    ftq_resolve_info_t                 resolve      [NumRecords];
    longint unsigned                   repair_cycle;
    bit                                repaired;
    bit                                sent;
    longint unsigned                   sent_cycle;
    stage_en_t                         stage;
    bit                                committed;
    bit                                waiting;
    longint unsigned                   fin_cycle;
    mp_meta_t          [ NumSlots-1:0] mpp_mp;
    mp_hint_t          [ NumSlots-1:0] mpp_hint;
  endclass

  // Expected restart
  class model_restart;
    longint unsigned req_cycle;
    restart_t        value;
    bit              hist_after;  // hist already holds the exit (committed redirect)
    hist_ckpt_t      hist_applied;
    string           why;
  endclass

  // ---------------------------------------------------------------------------
  // Training operations
  // ---------------------------------------------------------------------------

  typedef enum int unsigned {
    OpBim,
    OpTagCtr,
    OpTagAlloc,
    OpUseful,
    OpUsefulDecBoth,
    OpUsefulZero,
    OpBtbEntry,
    OpBtbInval,
    OpBtbUsefulInc,
    OpBtbUsefulZero,
    OpBtbUsefulDec
  } op_kind_e;

  // RAM numbers for the pending lists
  localparam int unsigned RamBim = 0;
  localparam int unsigned RamTag = 1;  // 1 to 8
  localparam int unsigned RamTagUseful = 9;  // 9 to 16
  localparam int unsigned RamBtb = 17;
  localparam int unsigned RamBtbUseful = 18;

  class train_op;
    op_kind_e                               kind;
    int unsigned                            ram;
    int unsigned                            key;
    longint unsigned                        block_ptr;
    longint unsigned                        cycle;
    offset_t                                offsets     [$];
    bit                                     takens      [$];
    logic             [TageTagMaxWidth-1:0] tag;
    logic                                   taken;
    logic                                   up;
    int unsigned                            way;
    btb_entry_t                             entry;
    logic                                   keep_target;
    train_op                                useful_op;
    bit                                     pinned;
    bit                                     virt;
    bit                                     keep_useful;
    bit                                     reuse;
    int                                     walk_slot        = -1;
    tage_useful_row_t                       sample;
    bit                                     sampled;
    bit                                     unchanged;
    bim_row_t                               lookup_row;
    offset_t                                left_offsets[$];
    bit                                     left_takens [$];

    function string describe();
      string text;
      text = $sformatf("%s ram %0d row %0h block %0d", kind.name(), ram, key, block_ptr);
      foreach (offsets[i]) text = {text, $sformatf(" %s@%0d", takens[i] ? "T" : "N", offsets[i])};
      return text;
    endfunction
  endclass

  class op_queue;
    train_op ops[$];
  endclass


  // Training queues as numbered by the refusal net
  localparam int unsigned QueueBtb = 0;
  localparam int unsigned QueueBim = 1;
  localparam int unsigned QueueTag = 2;  // 2 to 9
  localparam int unsigned NumQueues = NumTagged + 2;

  // Handed-over blocks that a refusal may still name
  localparam int unsigned RefusalWindow = 16;

  // Cycles from the hand-over of a block to the first bimodal write that must cover its
  // operation: the operation enters its queue in the next cycle, and an operation that enters
  // in a write's own cycle takes that write over.
  localparam int unsigned BimQueuedBefore = 2;

  // Queued operations of one handed-over block, kept until a refusal could no longer name it
  class block_ops;
    longint unsigned ptr;
    longint unsigned cycle;
    op_queue         queue [NumQueues];

    function new(longint unsigned block_ptr, longint unsigned handover_cycle);
      ptr   = block_ptr;
      cycle = handover_cycle;
      foreach (queue[q]) queue[q] = new();
    endfunction
  endclass

  typedef logic [BtbWays-1:0][BtbUsefulWidth-1:0] btb_useful_row_t;

  typedef logic [383:0] row_bits_t;

  // One usefulness change: its cycle, the value it replaced and the youngest block whose
  // operation it wrote (-1 for aging and for writes that match no listed operation)
  typedef struct {
    longint unsigned cycle;
    row_bits_t       replaced;
    longint          block;
  } useful_log_t;

  `include "mbp_model_mpp.svh"
  `include "mbp_model_pf.svh"

  // ---------------------------------------------------------------------------
  // The model
  // ---------------------------------------------------------------------------

  class mbp_model;
    // Options
    bit enabled[NumChecks];
    int unsigned errors[NumChecks];
    int unsigned error_total;
    int unsigned print_limit;
    bit verbose;
    logic enq_wait;
    longint unsigned cycle;

    // Tables
    btb_set_t btb[NumBanks][BtbSetsPerBank];
    bim_row_t bim[NumBanks][BimRowsPerBank];
    tage_row_t tag[NumTagged][NumBanks][TageSetsPerBank];
    tage_useful_row_t useful[NumTagged][NumBanks][TageSetsPerBank];
    logic [UseAltWidth-1:0] use_alt;
    logic [AgePeriodWidth-1:0] age_count;
    bit age_low_plane;
    logic ubtb_valid[UbtbEntries];
    pc_t ubtb_pc[UbtbEntries];
    blk_shape_t ubtb_shape[UbtbEntries];
    logic ubtb_walk[UbtbEntries];
    logic [UbtbIdxWidth-1:0] ubtb_rr;
    ubtb_request_t ubtb_requests[$];
    ubtb_request_t ubtb_applied[$];
    int unsigned stat_ubtb_requests;
    int unsigned stat_ubtb_walk_only;
    int unsigned stat_ubtb_discarded;
    int unsigned stat_ubtb_pending_hits[2];
    int unsigned stat_unannounced_writes;
    int unsigned stat_ubtb_self_lookups;
    longint unsigned restart_seen;
    logic [JrsCtrWidth-1:0] jrs[JrsEntries];
    logic [BltAvgWidth-1:0] blt[BltEntries];

    // Speculative state at the FTQ tail
    model_hist spec_hist;
    model_ras spec_ras;
    pc_t next_pc;
    asid_t next_asid;
    priv_t next_priv;
    bit remainder_due;
    model_snap remainder_snap;
    offset_t remainder_start;
    model_snap squashed_remainder_snap;
    offset_t squashed_remainder_start;
    longint unsigned squashed_remainder_cycle;

    // Committed path
    model_hist commit_hist;

    // FTQ
    model_entry ftq[FtqDepth];
    longint unsigned enq_ptr;
    longint unsigned fetch_ptr;
    longint unsigned commit_ptr;
    longint unsigned train_ptr;
    bit last_valid;
    pc_t last_pc;
    ftq_idx_t last_idx;
    bit last_was_end;

    // Pipeline sync
    model_snap lookups[$];
    model_snap last_lookup;
    model_restart restarts[$];
    bit held_valid;
    be_redirect_t held;
    longint clear_cycle;
    bit restart_unwritten;

    // Set while a context flush clears the BTB valid flops, which no walk bank sees
    bit flush_clearing;

    // Training
    op_queue pending[longint];
    bit use_alt_due[$];
    int unsigned age_due;
    block_ops handed[$];
    block_ops handing;
    int unsigned drop_last;
    longint unsigned drop_counted;
    int unsigned stat_refusals;
    int unsigned stat_refused_ops;
    int unsigned stat_drop_pulses;
    useful_log_t useful_log[longint][$];
    longint unsigned quiet_since[longint];
    bit victim_fixed;
    row_bits_t victim_useful;
    int unsigned stat_blocks;
    int unsigned stat_commits;
    int unsigned stat_trained;
    int unsigned stat_bim_under_tagged;
    int unsigned stat_bim_filtered;
    int unsigned stat_tag_filtered;
    int unsigned stat_bim_filtered_live;
    int unsigned stat_tag_filtered_live;
    int unsigned stat_bim_filtered_tagged;
    int unsigned stat_bim_filtered_tagged_live;
    int unsigned stat_tag_filtered_table[NumTagged];
    int unsigned stat_tag_filtered_live_table[NumTagged];
    int unsigned stat_tagged_alt;
    int unsigned stat_bim_filtered_tagged_alt;
    int unsigned stat_bim_filtered_unpredicted;
    int unsigned stat_bim_writes;
    int unsigned stat_bim_moved;
    int unsigned stat_bim_linked;
    int unsigned stat_bim_linked_left;
    int unsigned stat_bim_weak_tagged;
    int unsigned stat_writes;
    int unsigned stat_restarts;
    int unsigned stat_restore_after_clear;
    int unsigned stat_clear_after_restore;
    int unsigned stat_ras_ftq_restores;
    int unsigned stat_ras_full_restores;
    int unsigned stat_ras_taken_back;
    longint unsigned stat_ras_reach;
    int unsigned stat_squashed_enq;
    int unsigned stat_btb_replaced;
    int unsigned stat_btb_unchanged;
    int unsigned stat_tag_held;

    cfg_t cfg;
    model_mpp mpp;
    model_pf pf;

    // Configuration changes, newest last, and the enables a block is formed with
    longint unsigned cfg_cycles[$];
    cfg_t cfg_values[$];
    bit stage_fixed;
    stage_en_t stage;
    int tage_override;
    bit trial;
    int unsigned stat_stage_mixed;
    int unsigned stat_tage_split;
    int unsigned stat_transfer_requests;
    int unsigned stat_transfer_flags;
    int unsigned stat_unsent_requests;

    // FTQ refusals
    logic ready_seen[$];
    longint unsigned stat_offers_refused;
    longint unsigned stat_refuse_pulses;
    longint unsigned stat_refuse_train_pulses;
    longint unsigned stat_full_train_pulses;

    function new();
      foreach (enabled[i]) enabled[i] = 1'b1;
      foreach (errors[i]) errors[i] = 0;
      error_total   = 0;
      print_limit   = 50;
      stage_fixed   = 1'b0;
      tage_override = -1;
      trial         = 1'b0;
      verbose       = 1'b0;
      cycle         = 0;
      spec_hist     = new();
      spec_ras      = new();
      commit_hist   = new();
      foreach (ftq[i]) ftq[i] = null;
      mpp = new(this);
      pf  = new(this);
      reset();
    endfunction

    // Count every mismatch and print the first ones. Verilator stops at the
    // first $error, so the run would end without its verdict.
    function void report(check_e group, string text);
      errors[group]++;
      if (!enabled[group]) return;
      error_total++;
      if (error_total <= print_limit)
        $display("ERROR: model %s: %s (cycle %0d)", check_name(group), text, cycle);
      if (error_total == print_limit)
        $display("model: %0d errors printed, later ones are only counted", print_limit);
    endfunction

    function void note(string text);
      if (verbose) $display("model: %s (cycle %0d)", text, cycle);
    endfunction

    // Take the configuration of this cycle and log a change
    function void set_cfg(cfg_t value);
      if (cfg_values.size() == 0 || value != cfg) begin
        cfg_cycles.push_back(cycle);
        cfg_values.push_back(value);
        if (cfg_cycles.size() > 64) begin
          void'(cfg_cycles.pop_front());
          void'(cfg_values.pop_front());
        end
      end
      cfg = value;
    endfunction

    // Configuration in effect in cycle c
    function cfg_t cfg_at(longint unsigned c);
      for (int i = cfg_cycles.size() - 1; i >= 0; i--) if (cfg_cycles[i] <= c) return cfg_values[i];
      return (cfg_values.size() != 0) ? cfg_values[0] : cfg;
    endfunction

    // Enables that a block looked up in cycle lookup_cycle and written now can have met. The
    // guess that s2 follows the lookup by one cycle comes first, then every other value that
    // the bits held while the block could be in s2. A cached return reads RAS_EN at s1.
    function void stage_choices(longint unsigned lookup_cycle, ref stage_en_t choices[$]);
      stage_en_t first;
      cfg_t      at_s2;
      at_s2         = cfg_at(lookup_cycle + 1);
      first.tage_s2 = at_s2.tage_en;
      first.ras_s2  = at_s2.ras_en;
      first.tage_s3 = cfg.tage_en;
      choices.delete();
      choices.push_back(first);
      for (longint unsigned c = lookup_cycle; c < cycle; c++) begin
        cfg_t      at;
        stage_en_t other;
        at            = cfg_at(c);
        other.tage_s3 = cfg.tage_en;
        other.ras_s2  = at.ras_en;
        other.tage_s2 = (c == lookup_cycle) ? first.tage_s2 : at.tage_en;
        if (!has_choice(choices, other)) choices.push_back(other);
        if (c - lookup_cycle > 16) break;
      end
    endfunction

    function bit has_choice(ref stage_en_t choices[$], input stage_en_t value);
      foreach (choices[i]) if (choices[i] == value) return 1'b1;
      return 1'b0;
    endfunction

    // Form a block with the first enables under which it matches the FTQ write, or the
    // first guess when none does
    function block_pred_t form_staged(model_snap snap, offset_t start, pc_t ras_top, ftq_enq_t enq,
                                      output stage_en_t chosen);
      stage_en_t   choices[$];
      block_pred_t pred;
      stage_choices(snap.cycle, choices);
      stage_fixed = 1'b1;
      chosen      = choices[0];
      if (choices.size() > 1) begin
        trial = 1'b1;
        foreach (choices[i]) begin
          stage = choices[i];
          pred  = form_block(snap, start, ras_top, 1'b1);
          if (block_diff(
                  pred.block, enq.block, 1'b1
              ) == "" && tage_diff(
                  pred.block, pred.tage, pred.bim_row, enq.meta.tage, enq.meta.bim_row
              ) == "") begin
            chosen = choices[i];
            break;
          end
        end
        trial = 1'b0;
        if (chosen != choices[0]) stat_stage_mixed++;
      end
      stage       = chosen;
      pred        = form_block(snap, start, ras_top, 1'b1);
      stage_fixed = 1'b0;
      if (chosen.tage_s2 != chosen.tage_s3 &&
          ((pred.block.rec[0].valid && pred.block.rec[0].btype == BrCond) ||
           (pred.block.rec[1].valid && pred.block.rec[1].btype == BrCond)))
        stat_tage_split++;
      return pred;
    endfunction

    function bit tage_meta_on();
      if (tage_override >= 0) return tage_override[0];
      return stage_fixed ? stage.tage_s2 : cfg.tage_en;
    endfunction

    function bit tage_dir_on();
      return stage_fixed ? stage.tage_s3 : cfg.tage_en;
    endfunction

    function bit ras_on();
      return stage_fixed ? stage.ras_s2 : cfg.ras_en;
    endfunction

    // Reset and the initialization walk leave every table at zero
    function void reset();
      foreach (btb[b, s]) btb[b][s] = '0;
      foreach (bim[b, r]) bim[b][r] = '0;
      foreach (tag[t, b, s]) tag[t][b][s] = '0;
      foreach (useful[t, b, s]) useful[t][b][s] = '0;
      use_alt       = 4'd8;
      age_count     = '0;
      age_low_plane = 1'b0;
      foreach (ubtb_valid[i]) begin
        ubtb_valid[i] = 1'b0;
        ubtb_pc[i]    = '0;
        ubtb_shape[i] = '0;
        ubtb_walk[i]  = 1'b0;
      end
      ubtb_rr = '0;
      ubtb_requests.delete();
      ubtb_applied.delete();
      stat_ubtb_requests      = 0;
      stat_ubtb_walk_only     = 0;
      stat_ubtb_discarded     = 0;
      stat_ubtb_pending_hits  = '{0, 0};
      stat_unannounced_writes = 0;
      stat_ubtb_self_lookups  = 0;
      restart_seen            = 0;
      foreach (jrs[i]) jrs[i] = '0;
      foreach (blt[i]) blt[i] = '0;
      spec_hist.clear();
      spec_ras.clear();
      commit_hist.clear();
      remainder_due            = 1'b0;
      squashed_remainder_snap  = null;
      squashed_remainder_cycle = '1;
      enq_ptr                  = 0;
      fetch_ptr                = 0;
      commit_ptr               = 0;
      train_ptr                = 0;
      last_valid               = 1'b0;
      last_was_end             = 1'b0;
      lookups.delete();
      last_lookup = null;
      restarts.delete();
      held_valid        = 1'b0;
      held              = '0;
      clear_cycle       = -1;
      restart_unwritten = 1'b0;
      pending.delete();
      use_alt_due.delete();
      age_due = 0;
      handed.delete();
      handing      = null;
      drop_last    = 0;
      drop_counted = 0;
      useful_log.delete();
      quiet_since.delete();
      victim_fixed = 1'b0;
      ready_seen.delete();
      if (mpp != null) mpp.reset();
      if (pf != null) pf.reset();
    endfunction

    // Clear BTB and micro-BTB valid bits and the return stack
    // Operations still listed for a BTB or BTB usefulness row after the flush has
    // drained training were merged into writes that changed nothing, so they must
    // cancel out.
    function void context_flush();
      longint unsigned open;
      bit              by_pointer;
      open = 0;
      foreach (pending[key]) begin
        if (!((key >> 32) inside {RamBtb, RamBtbUseful}) || pending[key].ops.size() == 0) continue;
        if (!pending_cancel(key)) begin
          open++;
          report(ChkBtb, $sformatf(
                 "context flush before %s trained (%0d operations)",
                 pending[key].ops[0].describe(),
                 pending[key].ops.size()
                 ));
        end
        pending[key].ops.delete();
      end
      if (verbose) note($sformatf("context flush, %0d BTB rows with training left", open));
      flush_clearing = 1'b1;
      foreach (btb[b, s]) begin
        if (btb[b][s].valid != '0) row_changing(RamBtb, (b << 8) | s);
        btb[b][s].valid = '0;
      end
      flush_clearing = 1'b0;

      // Drop the write whose apply cycle is the clear cycle, keeping the pointer advance of
      // its search. No write may be requested in the clear cycle.
      foreach (ubtb_requests[i]) begin
        if (ubtb_requests[i].cycle == cycle) begin
          report(ChkUbtb, $sformatf(
                 "micro-BTB write for %h requested in the clear cycle of a context flush",
                 ubtb_requests[i].pc
                 ));
          continue;
        end
        stat_ubtb_discarded++;
        void'(ubtb_slot_for(ubtb_requests[i].pc, by_pointer));
        if (by_pointer) ubtb_rr = ubtb_rr + 1'b1;
      end
      ubtb_requests.delete();
      foreach (ubtb_valid[i]) ubtb_valid[i] = 1'b0;
      quiet_since.delete();
      spec_ras.clear();
      clear_cycle = cycle;
      if (restart_unwritten) stat_clear_after_restore++;
      restart_unwritten = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Prediction
    // -------------------------------------------------------------------------

    function model_snap take_snapshot(lookup_req_t req);
      model_snap snap;
      bank_t     bank;
      snap       = new();
      snap.cycle = cycle;
      snap.req   = req;
      bank       = model_bank(req.region, 1'b0);
      snap.btb   = btb[bank][model_btb_set(req.region)];
      snap.bim   = bim[bank][model_bim_row(req.region)];
      for (int unsigned t = 0; t < NumTagged; t++) begin
        logic [TageSetWidth-1:0] set;
        set                = model_tage_set(req.region, req.hist, t);
        snap.tag_row[t]    = tag[t][bank][set];
        snap.useful_row[t] = useful[t][bank][set];
      end
      snap.use_alt   = use_alt;
      snap.ubtb_hit  = 1'b0;
      snap.ubtb_walk = 1'b0;
      snap.s1_shape  = sequential_shape(req.region);
      if (cfg.ubtb_en) begin
        for (int unsigned i = 0; i < UbtbEntries; i++) begin
          if (ubtb_valid[i] && ubtb_pc[i] == make_pc(req.region, req.start_offset)) begin
            snap.ubtb_hit  = 1'b1;
            snap.ubtb_walk = ubtb_walk[i];
            snap.s1_shape  = ubtb_shape[i];
          end
        end

        // Take the held write of the same start PC in its apply cycle
        foreach (ubtb_requests[i]) begin
          if (ubtb_requests[i].cycle + 1 != cycle || ubtb_requests[i].pc != make_pc(
                  req.region, req.start_offset
              ))
            continue;
          snap.ubtb_hit  = 1'b1;
          snap.ubtb_walk = ubtb_requests[i].walk;
          snap.s1_shape  = ubtb_requests[i].shape;
          stat_ubtb_pending_hits[0]++;
          if (ubtb_requests[i].shape.exit_kind == ExitTaken &&
              ubtb_requests[i].shape.target == ubtb_requests[i].pc)
            stat_ubtb_self_lookups++;
        end
      end

      // Count lookups of a start PC two cycles after its write request
      foreach (ubtb_applied[i]) begin
        if (ubtb_applied[i].pc == make_pc(
                req.region, req.start_offset
            ) && ubtb_applied[i].cycle + 2 == cycle)
          stat_ubtb_pending_hits[1]++;
      end
      return snap;
    endfunction

    function blk_shape_t sequential_shape(region_t region);
      blk_shape_t shape;
      shape             = '0;
      shape.end_offset  = 4'd15;
      shape.exit_kind   = ExitFall;
      shape.exit_offset = 4'd15;
      shape.target      = make_pc(region + 1'b1, 4'd0);
      return shape;
    endfunction

    function tage_pred_t tage_predict(model_snap snap, offset_t o);
      tage_pred_t                     p;
      logic        [ BimCtrWidth-1:0] bim_ctr;
      int                             provider;
      int                             alternate;
      int unsigned                    provider_way;
      logic        [TageCtrWidth-1:0] provider_ctr;
      logic                           alt_taken;
      bim_ctr          = snap.bim[o];
      p                = '0;
      p.provider_taken = bim_ctr[1];
      p.alt_taken      = bim_ctr[1];
      p.provider_ctr   = {1'b0, bim_ctr};
      p.taken          = bim_ctr[1];
      if (!tage_meta_on()) return p;
      provider  = -1;
      alternate = -1;
      alt_taken = bim_ctr[1];
      for (int t = NumTagged - 1; t >= 0; t--) begin
        logic [TageTagMaxWidth-1:0] want;
        int                         hit_way;
        want    = model_tage_tag(snap.req.region, snap.req.hist, o, t);
        hit_way = -1;
        for (int w = TageWays - 1; w >= 0; w--) begin
          if (snap.tag_row[t][w].tag == want) hit_way = w;
        end
        if (hit_way >= 0) begin
          if (provider < 0) begin
            provider     = t;
            provider_way = hit_way;
            provider_ctr = snap.tag_row[t][hit_way].ctr;
          end else if (alternate < 0) begin
            alternate = t;
            alt_taken = snap.tag_row[t][hit_way].ctr[2];
          end
        end
      end
      if (provider < 0) return p;
      p.provider = ProviderWidth'(provider + 1);
      p.alt = (alternate < 0) ? '0 : ProviderWidth'(alternate + 1);
      p.provider_taken = provider_ctr[2];
      p.alt_taken = alt_taken;
      p.provider_ctr = provider_ctr;
      p.weak_new       = (provider_ctr == 3'd3 || provider_ctr == 3'd4) &&
                         snap.useful_row[provider][provider_way] == 2'd0;
      p.used_alt = p.weak_new && snap.use_alt >= 4'd8;
      p.taken = p.used_alt ? p.alt_taken : p.provider_taken;
      return p;
    endfunction

    // Block from a BTB set and bimodal row, final shape when use_tage is set
    function block_pred_t form_block(model_snap snap, offset_t start, pc_t ras_top, bit use_tage);
      block_pred_t                   r;
      int unsigned                   hit_way   [$];
      int unsigned                   count;
      int                            exit_slot;
      region_t                       region;
      logic        [BtbTagWidth-1:0] want_tag;
      region    = snap.req.region;
      want_tag  = model_btb_tag(region);
      r         = '0;
      r.bim_row = snap.bim;

      // Collect and order the hits
      for (int unsigned w = 0; w < BtbWays; w++) begin
        btb_entry_t e;
        e = snap.btb.way[w];
        if (snap.btb.valid[w] && e.tag == want_tag && e.asid == snap.req.asid &&
            e.priv == snap.req.priv && e.btype != BrVirt && e.offset >= start) begin
          int unsigned pos;
          pos = hit_way.size();
          for (int unsigned i = 0; i < hit_way.size(); i++) begin
            if (snap.btb.way[hit_way[i]].offset > e.offset) begin
              pos = i;
              break;
            end
          end
          hit_way.insert(pos, w);
        end
      end
      count = (hit_way.size() < NumSlots) ? hit_way.size() : NumSlots;

      // Slot directions and the exit
      exit_slot = -1;
      for (int unsigned s = 0; s < count; s++) begin
        btb_entry_t e;
        logic       taken;
        e = snap.btb.way[hit_way[s]];
        if (e.btype == BrCond) begin
          r.tage[s] = tage_predict(snap, e.offset);
        end
        if (e.btype != BrCond) taken = 1'b1;
        else if (use_tage) taken = tage_dir_on() ? r.tage[s].taken : snap.bim[e.offset][1];
        else if (snap.ubtb_hit)
          taken = snap.s1_shape.exit_kind == ExitTaken && snap.s1_shape.exit_offset == e.offset;
        else taken = snap.bim[e.offset][1];
        r.block.rec[s].valid      = 1'b1;
        r.block.rec[s].offset     = e.offset;
        r.block.rec[s].btype      = e.btype;
        r.block.rec[s].rvc        = e.rvc;
        r.block.rec[s].pred_taken = taken;
        r.block.rec[s].btb_hit    = 1'b1;

        // The metadata keeps the direction that the block used
        if (e.btype == BrCond) r.tage[s].taken = taken;
        r.block.rec[s].btb_way = BtbWayWidth'(hit_way[s]);
        if (taken && exit_slot < 0) exit_slot = s;
      end

      r.block.start_pc = make_pc(region, start);
      r.block.asid     = snap.req.asid;
      r.block.priv     = snap.req.priv;
      if (exit_slot >= 0) begin
        btb_entry_t e;
        e = snap.btb.way[hit_way[exit_slot]];
        if (exit_slot == 0) r.block.rec[1] = '0;
        exit_end(e.offset, e.rvc, r.block.end_offset, r.block.straddle);
        r.block.exit_kind = ExitTaken;
        r.block.exit_rec  = exit_rec_e'(exit_slot);
        if ((e.btype == BrRet || e.btype == BrCoret) && ras_on()) r.block.target = ras_top;
        else r.block.target = e.target;
        if (use_tage && e.btype inside {BrInd, BrICall}) vpc_exit(snap, e, r);
        r.shape.exit_branch = 1'b1;
        r.shape.exit_offset = e.offset;
        r.shape.exit_type   = e.btype;
        r.shape.exit_rvc    = e.rvc;
      end else if (hit_way.size() > NumSlots) begin
        offset_t third;
        third               = snap.btb.way[hit_way[NumSlots]].offset;
        r.block.end_offset  = third - 4'd1;
        r.block.exit_kind   = ExitFall;
        r.block.exit_rec    = RecNone;
        r.block.target      = make_pc(region, third);
        r.remainder         = 1'b1;
        r.remainder_start   = third;
        r.shape.exit_offset = r.block.end_offset;
      end else begin
        r.block.end_offset  = 4'd15;
        r.block.exit_kind   = ExitFall;
        r.block.exit_rec    = RecNone;
        r.block.target      = make_pc(region + 1'b1, 4'd0);
        r.shape.exit_offset = 4'd15;
      end
      r.shape.end_offset = r.block.end_offset;
      r.shape.straddle   = r.block.straddle;
      r.shape.exit_kind  = r.block.exit_kind;
      r.shape.target     = r.block.target;
      return r;
    endfunction

    // Shape that s1 used. A cached return takes the return-stack top while RAS_EN is set
    // at s1, and its cached target otherwise.
    function blk_shape_t s1_used(model_snap snap);
      blk_shape_t shape;
      shape = snap.s1_shape;
      if (shape.exit_kind == ExitTaken && shape.exit_branch &&
          shape.exit_type inside {BrRet, BrCoret} && cfg_at(
              snap.cycle
          ).ras_en)
        shape.target = snap.ras.top;
      return shape;
    endfunction

    function ras_action_t exit_action(ftq_block_t blk);
      ras_action_t act;
      ftq_rec_t    rec;
      act = '0;
      if (blk.exit_kind != ExitTaken || blk.exit_rec == RecNone) return act;
      rec           = blk.rec[blk.exit_rec];
      act.op        = model_ras_op(rec.btype);
      act.push_addr = model_link(make_pc(pc_region(blk.start_pc), rec.offset), rec.rvc);
      return act;
    endfunction

    function hist_exit_t exit_hist(ftq_block_t blk);
      hist_exit_t ex;
      ex = '0;
      if (blk.exit_kind != ExitTaken || blk.exit_rec == RecNone) return ex;
      ex.taken  = 1'b1;
      ex.br_pc  = make_pc(pc_region(blk.start_pc), blk.rec[blk.exit_rec].offset);
      ex.target = blk.target;
      return ex;
    endfunction

    // Request a micro-BTB write when s1 missed, the final shape differs from s1's or the walk
    // bit does. An overriding walk always requests one.
    function void ubtb_write(model_snap snap, blk_shape_t final_shape, pc_t start_pc, bit remainder,
                             logic walk, bit force_write = 1'b0);
      ubtb_request_t request;
      if (!cfg.ubtb_en) return;
      if (!force_write && !remainder && snap.ubtb_hit && s1_used(
              snap
          ) == final_shape && snap.ubtb_walk == walk)
        return;
      if (!force_write && !remainder && snap.ubtb_hit && s1_used(snap) == final_shape)
        stat_ubtb_walk_only++;
      foreach (ubtb_requests[i]) begin
        if (ubtb_requests[i].cycle == cycle)
          report(
              ChkUbtb, $sformatf(
              "second micro-BTB write in one cycle, for %h after %h", start_pc, ubtb_requests[i].pc
              ));
      end
      request.cycle = cycle;
      request.pc    = start_pc;
      request.shape = final_shape;
      request.walk  = walk;
      ubtb_requests.push_back(request);
      stat_ubtb_requests++;
    endfunction

    // Apply every write requested two or more cycles ago before this cycle's lookup. The unit
    // applies a write in the cycle after its request, and the table holds it from the cycle
    // after that. The lookup of the apply cycle takes the held write only for its own start PC.
    function void ubtb_apply();
      while (ubtb_requests.size() != 0 && ubtb_requests[0].cycle + 2 <= cycle) begin
        ubtb_request_t request;
        int            slot;
        bit            by_pointer;
        request = ubtb_requests.pop_front();
        ubtb_applied.push_back(request);
        if (ubtb_applied.size() > 2) void'(ubtb_applied.pop_front());
        slot = ubtb_slot_for(request.pc, by_pointer);
        if (by_pointer) ubtb_rr = ubtb_rr + 1'b1;
        ubtb_valid[slot] = 1'b1;
        ubtb_pc[slot]    = request.pc;
        ubtb_shape[slot] = request.shape;
        ubtb_walk[slot]  = request.walk;
        if (verbose)
          note($sformatf(
               "micro-BTB entry %0d: %h exit %s at %0d to %h, walk bit %0b (requested in cycle %0d)",
               slot,
               request.pc,
               request.shape.exit_kind.name(),
               request.shape.exit_offset,
               request.shape.target,
               request.walk,
               request.cycle
               ));
      end
    endfunction

    // A block whose slots start a walk that s1 did not announce is repeated at s2, so it
    // never reaches the FTQ from that lookup
    function void check_announced(model_snap snap, offset_t start, bit from_remainder,
                                  pc_t start_pc);
      if (!enabled[ChkVpc] || !cfg_at(snap.cycle + 1).vpc_en) return;
      if (!slots_start_walk(snap, start)) return;
      if ((snap.may_walk || snap.walk_repeat) && !from_remainder && !snap.repeated) return;
      stat_unannounced_writes++;
      report(ChkVpc, $sformatf(
             "block %0d at %h: its slots start a walk that s1 did not announce (lookup in cycle %0d, micro-BTB %s, walk bit %0b%s), and it was written without a repeat",
             enq_ptr,
             start_pc,
             snap.cycle,
             snap.ubtb_hit ? "hit" : "miss",
             snap.ubtb_walk,
             (from_remainder || snap.repeated) ? ", remainder" : ""
             ));
    endfunction

    // Entry that a write of this start PC takes: its own, else the lowest invalid one, else the
    // one the round-robin pointer names
    function int ubtb_slot_for(pc_t pc, output bit by_pointer);
      by_pointer = 1'b0;
      for (int i = 0; i < UbtbEntries; i++) if (ubtb_valid[i] && ubtb_pc[i] == pc) return i;
      for (int i = 0; i < UbtbEntries; i++) if (!ubtb_valid[i]) return i;
      by_pointer = 1'b1;
      return int'(ubtb_rr);
    endfunction

    // The first two BTB slots from the start offset start a walk
    function logic slots_start_walk(model_snap snap, offset_t start);
      br_type_e                   types    [$];
      offset_t                    offsets  [$];
      logic     [BtbTagWidth-1:0] want_tag;
      want_tag = model_btb_tag(snap.req.region);
      for (int unsigned w = 0; w < BtbWays; w++) begin
        btb_entry_t  e;
        int unsigned pos;
        e = snap.btb.way[w];
        if (!(snap.btb.valid[w] && e.tag == want_tag && e.asid == snap.req.asid &&
              e.priv == snap.req.priv && e.btype != BrVirt && e.offset >= start))
          continue;
        pos = offsets.size();
        for (int unsigned i = 0; i < offsets.size(); i++) begin
          if (offsets[i] > e.offset) begin
            pos = i;
            break;
          end
        end
        offsets.insert(pos, e.offset);
        types.insert(pos, e.btype);
      end
      if (types.size() == 0) return 1'b0;
      if (types[0] inside {BrInd, BrICall}) return 1'b1;
      return types.size() > 1 && types[0] == BrCond && types[1] inside {BrInd, BrICall};
    endfunction

    // s1 prediction check against the history and return-stack updates
    function void check_s1(model_snap snap, hist_upd_t hist_upd, ras_upd_t ras_upd);
      blk_shape_t shape;
      pc_t        br_pc;
      shape = snap.s1_shape;
      br_pc = make_pc(snap.req.region, shape.exit_offset);
      if (shape.exit_kind == ExitTaken && shape.exit_branch) begin
        bit return_exit;
        return_exit = shape.exit_type == BrRet || shape.exit_type == BrCoret;
        if (!hist_upd.valid || !hist_upd.exit.taken || hist_upd.exit.br_pc != br_pc ||
            (!return_exit && hist_upd.exit.target != shape.target))
          report(ChkUbtb, $sformatf(
                 "s1 of %h: expected history update taken %h->%h, seen valid %0b taken %0b %h->%h",
                 make_pc(
                     snap.req.region, snap.req.start_offset
                 ),
                 br_pc,
                 shape.target,
                 hist_upd.valid,
                 hist_upd.exit.taken,
                 hist_upd.exit.br_pc,
                 hist_upd.exit.target
                 ));
        if (model_ras_op(
                shape.exit_type
            ) != RasNone && (!ras_upd.valid || ras_upd.act.op != model_ras_op(
                shape.exit_type
            ) || (ras_upd.act.op inside {RasPush, RasPopPush} && ras_upd.act.push_addr != s1_action(
                snap
            ).push_addr)))
          report(ChkUbtb, $sformatf(
                 "s1 of %h: expected return-stack %s, seen valid %0b op %s",
                 make_pc(
                     snap.req.region, snap.req.start_offset
                 ),
                 model_ras_op(
                     shape.exit_type
                 ).name(),
                 ras_upd.valid,
                 ras_upd.act.op.name()
                 ));
      end else if (hist_upd.valid && hist_upd.exit.taken) begin
        report(ChkUbtb, $sformatf(
               "s1 of %h: expected no taken exit, seen history update %h->%h",
               make_pc(
                   snap.req.region, snap.req.start_offset
               ),
               hist_upd.exit.br_pc,
               hist_upd.exit.target
               ));
      end
    endfunction

    // Sampled before this cycle's writes, kept after this cycle's restart
    function model_snap on_lookup(lookup_req_t req, hist_upd_t hist_upd, ras_upd_t ras_upd,
                                  bit restoring);
      model_snap snap;
      snap = take_snapshot(req);
      if (verbose)
        note($sformatf(
             "lookup %h ptr %0d%s, micro-BTB %s, history update %0b %0b %h->%h",
             make_pc(
                 req.region, req.start_offset
             ),
             req.hist.ptr,
             restoring ? " while restoring" : "",
             snap.ubtb_hit ? "hit" : "miss",
             hist_upd.valid,
             hist_upd.exit.taken,
             hist_upd.exit.br_pc,
             hist_upd.exit.target
             ));
      snap.ras      = spec_ras.front_ckpt();
      snap.repeated = repeats_lookup(snap);
      mark_may_walk(snap);
      last_lookup = snap;
      if (snap.repeated) begin
        if (verbose) note("repeated lookup for a remainder");
        if (hist_upd.valid || ras_upd.valid)
          report(ChkUbtb, $sformatf(
                 "repeated lookup at %h updates the history (%0b) or return stack (%0b)",
                 make_pc(
                     req.region, req.start_offset
                 ),
                 hist_upd.valid,
                 ras_upd.valid
                 ));
        return snap;
      end
      if (!restoring) begin
        check_s1(snap, hist_upd, ras_upd);
        spec_ras.keep(cycle, req.hist);
        spec_ras.front_apply(s1_action(snap));
      end
      return snap;
    endfunction

    // A block may walk on a micro-BTB miss, a cached indirect exit, a set walk bit, or as the
    // repeat of a block whose walk s1 did not announce. The repeat is the next lookup after
    // that block's own and the one behind it, two or more cycles later because s1 holds it
    // behind a walk, with no restart between. A repeat is never repeated again, also when
    // VPC_EN was clear at its s1.
    function void mark_may_walk(model_snap snap);
      blk_shape_t shape;
      int         last;
      shape            = snap.s1_shape;
      snap.walk_repeat = 1'b0;
      snap.may_walk    = 1'b0;
      if (snap.repeated) return;
      last = lookups.size() - 1;
      for (int i = last; i >= 0 && i >= last - 1; i--) begin
        model_snap s;
        s = lookups[i];
        if (i != last && lookups[last].cycle != s.cycle + 1) break;
        if (s.cycle + 2 <= snap.cycle && restart_seen <= s.cycle && !s.may_walk &&
            !s.walk_repeat && s.req.region == snap.req.region &&
            s.req.start_offset == snap.req.start_offset && s.req.hist == snap.req.hist &&
            s.req.asid == snap.req.asid && s.req.priv == snap.req.priv &&
            cfg_at(
                s.cycle + 1
            ).vpc_en && slots_start_walk(
                s, s.req.start_offset
            ))
          snap.walk_repeat = 1'b1;
      end
      if (!cfg.vpc_en) return;
      snap.may_walk = !snap.ubtb_hit || snap.ubtb_walk || snap.walk_repeat ||
          (shape.exit_kind == ExitTaken && shape.exit_branch &&
           shape.exit_type inside {BrInd, BrICall});
    endfunction

    // s2 repeats the lookup of the block before when it splits off a remainder
    // that s1 does not hold
    function bit repeats_lookup(model_snap snap);
      model_snap   prior;
      block_pred_t s2;
      prior = last_lookup;
      if (prior == null || prior.repeated || prior.cycle + 1 != snap.cycle) return 1'b0;
      if (prior.req.region != snap.req.region || prior.req.hist != snap.req.hist ||
          prior.req.asid != snap.req.asid || prior.req.priv != snap.req.priv)
        return 1'b0;
      if (prior.s1_shape.exit_kind == ExitTaken) return 1'b0;
      s2 = form_block(prior, prior.req.start_offset, prior.ras.top, 1'b0);
      return s2.remainder && s2.remainder_start == snap.req.start_offset &&
             prior.s1_shape.target != make_pc(
          snap.req.region, snap.req.start_offset
      );
    endfunction

    // Return-stack action of the shape s1 used
    function ras_action_t s1_action(model_snap snap);
      ras_action_t act;
      blk_shape_t  shape;
      act   = '0;
      shape = snap.s1_shape;
      if (shape.exit_kind != ExitTaken || !shape.exit_branch) return act;
      act.op        = model_ras_op(shape.exit_type);
      act.push_addr = model_link(make_pc(snap.req.region, shape.exit_offset), shape.exit_rvc);
      return act;
    endfunction

    // A restart from the FTQ reloads the pointer and top entry. Every other restore comes
    // from the fetch generator and reloads the whole stack as its block's lookup saw it.
    // That includes the replay of the block that meets the FTQ's refusal in a repair's
    // squash cycle, one cycle before the restart.
    function void on_ras_restore(ras_restore_t restore, hist_ckpt_t hist, bit restarting);
      model_ras_seen seen;
      if (restarting) begin
        stat_ras_ftq_restores++;
        spec_ras.front_restore(restore.ckpt, restore.act);
        return;
      end

      // Find the restoring block's lookup
      seen = spec_ras.find(hist, restore.ckpt);
      if (seen == null) begin
        report(ChkEnq, $sformatf(
               "return-stack restore to pointer %0d top %h matches none of the last %0d lookups",
               restore.ckpt.tos,
               restore.ckpt.top,
               RasKeptLookups
               ));
        spec_ras.front_restore(restore.ckpt, restore.act);
        return;
      end

      // Count restores that give back an entry the pointer-and-top rule would lose
      stat_ras_full_restores++;
      if (cycle - seen.cycle > stat_ras_reach) stat_ras_reach = cycle - seen.cycle;
      foreach (seen.entry[i]) begin
        if (i != restore.ckpt.tos && seen.entry[i] != spec_ras.entry[i]) begin
          stat_ras_taken_back++;
          break;
        end
      end
      if (verbose)
        note($sformatf(
             "return-stack restore to the lookup of cycle %0d, pointer %0d", seen.cycle, seen.front
             ));
      spec_ras.front_restore_all(seen, restore.act);
    endfunction

    function void keep_lookup(model_snap snap);
      lookups.push_back(snap);
      if (lookups.size() > 16) void'(lookups.pop_front());
    endfunction

    function model_snap find_lookup(pc_t start_pc, hist_ckpt_t hist, asid_t asid, priv_t priv);
      for (int i = lookups.size() - 1; i >= 0; i--) begin
        model_snap s;
        s = lookups[i];
        if (s.cycle + 2 > cycle) continue;
        if (s.req.region == pc_region(
                start_pc
            ) && s.req.start_offset == pc_offset(
                start_pc
            ) && s.req.hist == hist && s.req.asid == asid && s.req.priv == priv) begin
          return s;
        end
      end
      return null;
    endfunction

    function void drop_lookups_upto(model_snap snap);
      while (lookups.size() != 0) begin
        model_snap s;
        s = lookups.pop_front();
        if (s == snap) break;
      end
    endfunction

    // Sync point (a): a block written into the FTQ
    function void on_enq(ftq_enq_t enq);
      model_snap   snap;
      block_pred_t pred;
      hist_ckpt_t  want_hist;
      ras_ckpt_t   want_ras;
      pc_t         want_pc;
      model_entry  entry;
      offset_t     start;
      bit          from_remainder;
      int unsigned mismatches;
      stage_en_t   chosen;
      chosen = '{tage_s2: cfg.tage_en, tage_s3: cfg.tage_en, ras_s2: cfg.ras_en};
      if (verbose)
        note($sformatf(
             "FTQ write %h ptr %0d exit %s at %0d to %h%s",
             enq.block.start_pc,
             enq.ckpt.hist.ptr,
             enq.block.exit_kind.name(),
             exit_offset_of(
                 enq.block
             ),
             enq.block.target,
             restarts.size() != 0 ? " under a repair" : ""
             ));
      stat_blocks++;

      // Blocks written while a repair is on its way are squashed by it
      if (restarts.size() != 0) begin
        stat_squashed_enq++;
        snap = find_lookup(enq.block.start_pc, enq.ckpt.hist, enq.block.asid, enq.block.priv);
        if (snap != null) begin
          pred = form_staged(snap, pc_offset(enq.block.start_pc), enq.ckpt.ras.top, enq, chosen);
          ubtb_write(snap, pred.shape, enq.block.start_pc, snap.repeated, slots_start_walk(
                     snap, pc_offset(enq.block.start_pc)));
          vpc_squashed_enq(snap, pred, enq.block.start_pc);
        end else if (squashed_remainder_cycle == cycle && squashed_remainder_snap != null &&
                     enq.block.start_pc == make_pc(
                squashed_remainder_snap.req.region, squashed_remainder_start
            )) begin
          pred =
              form_block(squashed_remainder_snap, squashed_remainder_start, enq.ckpt.ras.top, 1'b1);
          ubtb_write(squashed_remainder_snap, pred.shape, enq.block.start_pc, 1'b1,
                     slots_start_walk(squashed_remainder_snap, squashed_remainder_start));
        end
        return;
      end

      restart_unwritten = 1'b0;
      want_hist = spec_hist.ckpt();
      want_pc = remainder_due ? make_pc(remainder_snap.req.region, remainder_start) : next_pc;

      // Shape from the lookup that issued this block, or the remainder's shared read
      from_remainder = 1'b0;
      snap = find_lookup(want_pc, want_hist, next_asid, next_priv);
      if (remainder_due && (snap == null || snap.cycle <= remainder_snap.cycle)) begin
        snap           = remainder_snap;
        from_remainder = 1'b1;
      end
      if (snap == null)
        snap = find_lookup(enq.block.start_pc, enq.ckpt.hist, enq.block.asid, enq.block.priv);

      // Return-stack top as the first stage saw it
      want_ras = spec_ras.ckpt();
      if (snap != null) begin
        if (snap.ras.tos != want_ras.tos)
          report(ChkEnq, $sformatf(
                 "block %0d: return-stack pointer %0d at its lookup, %0d after the blocks before it",
                 enq_ptr,
                 snap.ras.tos,
                 want_ras.tos
                 ));
        want_ras.top = snap.ras.top;
      end
      if (enq.block.start_pc != want_pc)
        report(ChkEnq, $sformatf(
               "block %0d: expected start %h, seen %h", enq_ptr, want_pc, enq.block.start_pc));
      if (enq.block.asid != next_asid || enq.block.priv != next_priv)
        report(ChkEnq, $sformatf(
               "block %0d: expected context %h/%0d, seen %h/%0d",
               enq_ptr,
               next_asid,
               next_priv,
               enq.block.asid,
               enq.block.priv
               ));
      if (enq.ckpt.hist != want_hist)
        report(ChkHist, $sformatf(
               "block %0d at %h: expected history %h, seen %h",
               enq_ptr,
               enq.block.start_pc,
               want_hist,
               enq.ckpt.hist
               ));
      if (enq.ckpt.ras != want_ras)
        report(ChkEnq, $sformatf(
               "block %0d: expected return-stack checkpoint %h, seen %h",
               enq_ptr,
               want_ras,
               enq.ckpt.ras
               ));

      if (snap == null) begin
        report(ChkEnq, $sformatf(
               "block %0d at %h: no lookup was issued for it", enq_ptr, enq.block.start_pc));
        pred.block = enq.block;
        pred.tage = enq.meta.tage;
        pred.bim_row = enq.meta.bim_row;
        pred.vpc = enq.meta.vpc;
        pred.remainder = 1'b0;
      end else begin
        if (!from_remainder) drop_lookups_upto(snap);
        start = pc_offset(enq.block.start_pc);
        pred  = form_staged(snap, start, want_ras.top, enq, chosen);
        ubtb_write(snap, pred.shape, enq.block.start_pc, from_remainder || snap.repeated,
                   slots_start_walk(snap, start));
        check_announced(snap, start, from_remainder, enq.block.start_pc);
        mismatches = errors[ChkEnq];
        compare_block(ChkEnq, $sformatf("block %0d", enq_ptr), pred.block, enq.block, 1'b1);
        compare_tage(ChkEnq, $sformatf("block %0d", enq_ptr), pred.block, pred.tage, pred.bim_row,
                     enq.meta.tage, enq.meta.bim_row);
        vpc_enq(snap, from_remainder, pred, enq);

        // Follow the unit's block after a mismatch so one fault is reported once
        if (errors[ChkEnq] != mismatches) begin
          pred.block     = enq.block;
          pred.tage      = enq.meta.tage;
          pred.bim_row   = enq.meta.bim_row;
          pred.remainder = 1'b0;
        end
      end

      // Record the entry
      entry            = new();
      entry.ptr        = enq_ptr;
      entry.enq_cycle  = cycle;
      entry.block      = pred.block;
      entry.block_sent = pred.block;
      entry.tage       = pred.tage;
      entry.bim_row    = pred.bim_row;
      entry.vpc        = pred.vpc;
      entry.stage      = chosen;
      entry.waiting    = $isunknown(enq_wait) ? pred.waiting : enq_wait;
      entry.hist       = want_hist;
      entry.hist_count = spec_hist.count;
      entry.hist_path  = spec_hist.path;
      entry.ras        = want_ras;
      foreach (entry.resolve[i]) entry.resolve[i] = '0;
      ftq[enq_ptr%FtqDepth] = entry;
      mpp.on_enq(entry, enq);
      enq_ptr++;

      // Advance the speculative state
      remainder_due = pred.remainder;
      if (pred.remainder) begin
        remainder_snap  = snap;
        remainder_start = pred.remainder_start;
      end
      advance(pred.block);
    endfunction

    function void advance(ftq_block_t blk);
      hist_exit_t ex;
      ex = exit_hist(blk);
      if (ex.taken) spec_hist.apply_exit(ex.br_pc, ex.target);
      spec_ras.move(exit_action(blk).op);
      next_pc   = blk.target;
      next_asid = blk.asid;
      next_priv = blk.priv;
    endfunction

    function void compare_block(check_e group, string name, ftq_block_t want, ftq_block_t seen,
                                bit with_prediction);
      string diff;
      diff = block_diff(want, seen, with_prediction);
      if (diff != "")
        report(group, $sformatf("%s at %h: expected/seen%s", name, want.start_pc, diff));
    endfunction

    function string block_diff(ftq_block_t want, ftq_block_t seen, bit with_prediction);
      string diff;
      diff = "";
      if (want.start_pc != seen.start_pc)
        diff = {diff, $sformatf(" start %h/%h", want.start_pc, seen.start_pc)};
      if (want.end_offset != seen.end_offset)
        diff = {diff, $sformatf(" end %0d/%0d", want.end_offset, seen.end_offset)};
      if (want.straddle != seen.straddle)
        diff = {diff, $sformatf(" straddle %0b/%0b", want.straddle, seen.straddle)};
      if (want.exit_kind != seen.exit_kind)
        diff = {diff, $sformatf(" exit %s/%s", want.exit_kind.name(), seen.exit_kind.name())};
      if (want.exit_rec != seen.exit_rec)
        diff = {diff, $sformatf(" exit_rec %s/%s", want.exit_rec.name(), seen.exit_rec.name())};
      if (want.target != seen.target)
        diff = {diff, $sformatf(" target %h/%h", want.target, seen.target)};
      if (want.asid != seen.asid || want.priv != seen.priv)
        diff = {
          diff, $sformatf(" context %h,%0d/%h,%0d", want.asid, want.priv, seen.asid, seen.priv)
        };
      for (int unsigned i = 0; i < NumRecords; i++) begin
        ftq_rec_t a;
        ftq_rec_t b;
        a = want.rec[i];
        b = seen.rec[i];
        if (a.valid != b.valid) begin
          diff = {diff, $sformatf(" rec%0d.valid %0b/%0b", i, a.valid, b.valid)};
        end else if (a.valid) begin
          // A record added by a repair has no prediction to compare
          if (!with_prediction || i == NumRecords - 1) begin
            a.pred_taken = 1'b0;
            b.pred_taken = 1'b0;
          end
          if (a != b) diff = {diff, $sformatf(" rec%0d %h/%h", i, a, b)};
        end
      end
      return diff;
    endfunction

    // Compare the TAGE metadata of each conditional slot and the bimodal row of the block
    function void compare_tage(check_e group, string name, ftq_block_t blk,
                               tage_pred_t [NumSlots-1:0] want, bim_row_t want_bim,
                               tage_pred_t [NumSlots-1:0] seen, bim_row_t seen_bim);
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (blk.rec[s].valid && blk.rec[s].btype == BrCond && want[s] != seen[s])
          report(group, $sformatf(
                 "%s slot %0d: expected TAGE %h, seen %h", name, s, want[s], seen[s]));
      end
      if (want_bim != seen_bim)
        report(group, $sformatf("%s: expected bimodal row %h, seen %h", name, want_bim, seen_bim));
    endfunction

    function string tage_diff(ftq_block_t blk, tage_pred_t [NumSlots-1:0] want, bim_row_t want_bim,
                              tage_pred_t [NumSlots-1:0] seen, bim_row_t seen_bim);
      string diff;
      diff = "";
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (blk.rec[s].valid && blk.rec[s].btype == BrCond && want[s] != seen[s])
          diff = {diff, $sformatf(" slot %0d %h/%h", s, want[s], seen[s])};
      end
      if (want_bim != seen_bim) diff = {diff, $sformatf(" bimodal row %h/%h", want_bim, seen_bim)};
      return diff;
    endfunction

    // Hints of the block that the next fetch-target transfer carries
    function void on_hint(mp_hint_t [NumSlots-1:0] hint);
      if (fetch_ptr < enq_ptr) mpp.on_fetch(ftq[fetch_ptr%FtqDepth], hint);
    endfunction

    // Fetch-target transfer
    function void on_fetch(fetch_target_t fetch);
      model_entry entry;
      ftq_block_t blk;
      fetch_target_t want;
      if (fetch_ptr >= enq_ptr) begin
        report(ChkFetch, $sformatf(
               "block %0d sent at %h but the model FTQ holds no unsent block",
               fetch.ftq_idx,
               fetch.start_pc
               ));
        return;
      end
      entry = ftq[fetch_ptr%FtqDepth];
      blk   = entry.block;
      want  = fetch_of(entry, blk);
      if (entry.waiting)
        report(ChkFetch, $sformatf(
               "block %0d at %h sent before its VPC walk decided", fetch_ptr, blk.start_pc));
      if (fetch != want) begin
        // A repair may overtake the transfer by a cycle or two
        if (!(entry.repaired && cycle - entry.repair_cycle <= 2 && fetch == fetch_of(
                entry, entry.block_sent
            )))
          report(ChkFetch, $sformatf(
                 "fetch of block %0d: expected/seen%s", fetch_ptr, fetch_diff(want, fetch)));
      end
      entry.sent       = 1'b1;
      entry.sent_cycle = cycle;
      fetch_ptr++;
    endfunction

    // The fetch port offers no entry that waits for its walk, whatever the ready input does
    function void on_offer(logic valid, fetch_target_t fetch, logic ready);
      model_entry entry;
      if (fetch_ptr >= enq_ptr) return;
      entry = ftq[fetch_ptr%FtqDepth];
      if (!entry.waiting) return;
      if (valid && fetch.ftq_idx == ftq_idx_t'(entry.ptr) && !ready)
        report(
            ChkFetch, $sformatf(
            "block %0d at %h offered before its VPC walk decided", entry.ptr, entry.block.start_pc
            ));
      vpc_wait_offer(entry, ready);
    endfunction

    function string fetch_diff(fetch_target_t a, fetch_target_t b);
      string text;
      text = "";
      if (a.ftq_idx != b.ftq_idx) text = {text, $sformatf(" idx %0d/%0d", a.ftq_idx, b.ftq_idx)};
      if (a.start_pc != b.start_pc)
        text = {text, $sformatf(" start %h/%h", a.start_pc, b.start_pc)};
      if (a.end_offset != b.end_offset)
        text = {text, $sformatf(" end %0d/%0d", a.end_offset, b.end_offset)};
      if (a.straddle != b.straddle)
        text = {text, $sformatf(" straddle %0b/%0b", a.straddle, b.straddle)};
      if (a.exit_kind != b.exit_kind)
        text = {text, $sformatf(" exit %s/%s", a.exit_kind.name(), b.exit_kind.name())};
      if (a.exit_slot != b.exit_slot)
        text = {text, $sformatf(" exit_slot %s/%s", a.exit_slot.name(), b.exit_slot.name())};
      if (a.exit_offset != b.exit_offset)
        text = {text, $sformatf(" exit_offset %0d/%0d", a.exit_offset, b.exit_offset)};
      if (a.target != b.target) text = {text, $sformatf(" target %h/%h", a.target, b.target)};
      if (a.asid != b.asid || a.priv != b.priv)
        text = {text, $sformatf(" context %h,%0d/%h,%0d", a.asid, a.priv, b.asid, b.priv)};
      return {text, $sformatf(" (start %h)", a.start_pc)};
    endfunction

    function offset_t exit_offset_of(ftq_block_t blk);
      return (blk.exit_rec == RecNone) ? blk.end_offset : blk.rec[blk.exit_rec].offset;
    endfunction

    function fetch_target_t fetch_of(model_entry entry, ftq_block_t blk);
      fetch_target_t f;
      f             = '0;
      f.ftq_idx     = ftq_idx_t'(entry.ptr);
      f.start_pc    = blk.start_pc;
      f.end_offset  = blk.end_offset;
      f.straddle    = blk.straddle;
      f.exit_kind   = blk.exit_kind;
      f.exit_slot   = blk.exit_rec;
      f.exit_offset = exit_offset_of(blk);
      f.target      = blk.target;
      f.asid        = blk.asid;
      f.priv        = blk.priv;
      return f;
    endfunction

    // -------------------------------------------------------------------------
    // Repair
    // -------------------------------------------------------------------------

    function bit live_ptr(ftq_idx_t idx, output longint unsigned ptr);
      longint unsigned distance;
      distance = (longint'(idx) - commit_ptr) & (FtqDepth - 1);
      ptr      = commit_ptr + distance;
      return ptr < enq_ptr;
    endfunction

    // An entry is live from the cycle after its transfer. In the transfer cycle a request
    // repairs nothing, but a resolve still records its latency and mispredict flag.
    function bit live_entry(ftq_idx_t idx, output longint unsigned ptr, output bit in_transfer);
      in_transfer = 1'b0;
      if (!live_ptr(idx, ptr)) return 1'b0;
      if (!ftq[ptr%FtqDepth].sent) return 1'b0;
      in_transfer = ftq[ptr%FtqDepth].sent_cycle == cycle;
      return !in_transfer;
    endfunction

    function int find_record(ftq_block_t blk, offset_t o);
      for (int i = 0; i < NumRecords; i++) begin
        if (blk.rec[i].valid && !blk.rec[i].false_hit && blk.rec[i].offset == o) return i;
      end
      return -1;
    endfunction

    // Decide whether a request is live and applies to its block
    function bit request_applies(ftq_idx_t idx, offset_t o, bit is_corr, corr_kind_e kind,
                                 output longint unsigned ptr);
      ftq_block_t blk;
      int         rec;
      bit         in_transfer;
      if (!live_entry(idx, ptr, in_transfer)) begin
        if (live_ptr(idx, ptr) && !in_transfer) stat_unsent_requests++;
        return 1'b0;
      end
      blk = ftq[ptr%FtqDepth].block;
      if (o > blk.end_offset) return 1'b0;
      if (is_corr && kind == CorrWrongTarget) begin
        rec = find_record(blk, o);
        if (rec < 0 || blk.exit_kind != ExitTaken || blk.exit_rec != exit_rec_e'(rec)) return 1'b0;
      end
      if (is_corr && kind == CorrFalseHit && find_record(blk, o) < 0) return 1'b0;
      return 1'b1;
    endfunction

    function void squash_after(longint unsigned ptr);
      squash_from(ptr + 1);
    endfunction

    function void squash_from(longint unsigned ptr);
      mpp.on_squash(ptr);
      enq_ptr = ptr;
      if (fetch_ptr > enq_ptr) fetch_ptr = enq_ptr;
      if (remainder_due) begin
        squashed_remainder_snap  = remainder_snap;
        squashed_remainder_start = remainder_start;
        squashed_remainder_cycle = cycle;
      end
      remainder_due = 1'b0;
    endfunction

    function void expect_restart(model_entry entry, ftq_block_t blk, pc_t pc, string why);
      model_restart r;
      hist_exit_t   ex;
      r                 = new();
      r.req_cycle       = cycle;
      r.why             = why;
      r.value           = '0;
      r.value.valid     = 1'b1;
      r.value.pc        = pc;
      r.value.asid      = blk.asid;
      r.value.priv      = blk.priv;
      r.value.hist      = entry.hist;
      r.value.hist_exit = exit_hist(blk);
      r.value.ras       = entry.ras;
      r.value.ras_act   = exit_action(blk);
      restarts.push_back(r);
      stat_restarts++;

      // Speculative state restarts after the corrected block
      if (!spec_hist.restore(entry.hist_count, entry.hist_path))
        report(ChkHist, $sformatf("history of block %0d is no longer held", entry.ptr));
      spec_ras.tos = entry.ras.tos;
      spec_ras.move(r.value.ras_act.op);
      ex = r.value.hist_exit;
      if (ex.taken) spec_hist.apply_exit(ex.br_pc, ex.target);
      next_pc   = pc;
      next_asid = blk.asid;
      next_priv = blk.priv;
      if (verbose)
        note($sformatf("restart expected at %h after block %0d (%s)", pc, entry.ptr, why));
    endfunction

    // Truncate a block at offset o with a resolved or decoded exit
    function void repair_at(longint unsigned ptr, offset_t o, logic taken, pc_t target,
                            br_type_e btype, logic rvc, bit false_hit, string why);
      model_entry entry;
      ftq_block_t blk;
      int         rec;
      pc_t        br_pc;
      pc_t        next;
      entry = ftq[ptr%FtqDepth];
      blk   = entry.block;
      br_pc = make_pc(pc_region(blk.start_pc), o);
      rec   = find_record(blk, o);

      // Records past the request go
      for (int i = 0; i < NumRecords; i++) begin
        if (blk.rec[i].valid && blk.rec[i].offset > o) blk.rec[i] = '0;
      end
      blk.straddle = 1'b0;

      // Take the request's type and length into an existing record. A false hit names
      // no branch, so its record keeps what the BTB gave it.
      if (rec >= 0 && !false_hit) begin
        blk.rec[rec].btype = btype;
        blk.rec[rec].rvc   = rvc;
      end

      if (false_hit) begin
        blk.rec[rec].false_hit        = 1'b1;
        entry.resolve[rec].mispredict = 1'b1;
        blk.exit_kind                 = ExitFall;
        blk.exit_rec                  = RecNone;
        blk.target                    = target;
        if (pc_region(target) != pc_region(blk.start_pc)) blk.end_offset = 4'd15;
        else blk.end_offset = pc_offset(target) - 4'd1;

        // A restart at offset 1 of the next region follows a 32-bit instruction at offset 15
        blk.straddle = pc_region(target) == pc_region(blk.start_pc) + 1'b1 &&
            pc_offset(target) == 4'd1;
        next = target;
      end else begin
        if (rec < 0) begin
          rec                     = NumRecords - 1;
          blk.rec[rec]            = '0;
          blk.rec[rec].valid      = 1'b1;
          blk.rec[rec].offset     = o;
          blk.rec[rec].btype      = btype;
          blk.rec[rec].rvc        = rvc;
          blk.rec[rec].pred_taken = taken;
        end
        exit_end(o, blk.rec[rec].rvc, blk.end_offset, blk.straddle);
        blk.exit_rec                  = exit_rec_e'(rec);
        blk.exit_kind                 = taken ? ExitTaken : ExitFall;
        next                          = taken ? target : model_link(br_pc, blk.rec[rec].rvc);
        blk.target                    = next;
        entry.resolve[rec].mispredict = 1'b1;
      end
      if (!entry.repaired) entry.block_sent = entry.block;
      entry.block        = blk;
      entry.repaired     = 1'b1;
      entry.repair_cycle = cycle;
      squash_after(ptr);
      expect_restart(entry, blk, next, why);
    endfunction

    function void on_requests(resolve_t [ResolveWidth-1:0] resolve, predecode_t predecode,
                              be_redirect_t redirect, bit walking);
      longint unsigned best_ptr;
      int              best_offset;
      int              best_lane;
      longint unsigned ptr;

      // Latency and resolved flags, and the mispredict flag of a request in the transfer cycle
      for (int lane = 0; lane < ResolveWidth; lane++) begin
        bit in_transfer;
        if (!resolve[lane].valid) continue;
        if (live_entry(resolve[lane].ftq_idx, ptr, in_transfer) || in_transfer) begin
          int rec;
          rec = find_record(ftq[ptr%FtqDepth].block, resolve[lane].offset);
          if (in_transfer) stat_transfer_requests++;
          if (rec >= 0 && resolve[lane].offset <= ftq[ptr%FtqDepth].block.end_offset) begin
            longint unsigned wait_cycles;
            wait_cycles = cycle - ftq[ptr%FtqDepth].enq_cycle;
            ftq[ptr%FtqDepth].resolve[rec].resolved = 1'b1;
            ftq[ptr%FtqDepth].resolve[rec].latency = (wait_cycles > 255) ? 8'd255 : 8'(wait_cycles);
            if (in_transfer && resolve[lane].mispredict) begin
              ftq[ptr%FtqDepth].resolve[rec].mispredict = 1'b1;
              stat_transfer_flags++;
            end
          end
        end
      end
      if (predecode.valid) begin
        bit in_transfer;
        if (!live_entry(predecode.ftq_idx, ptr, in_transfer) && in_transfer)
          stat_transfer_requests++;
      end

      // Redirects during the walk are held
      if (redirect.valid && walking) begin
        held_valid = 1'b1;
        held.valid = 1'b1;
        held.pc    = redirect.pc;
        held.asid  = redirect.asid;
        held.priv  = redirect.priv;
        held.flush = flush_kind_e'(held.flush | redirect.flush);
        return;
      end
      if (walking) return;

      if (redirect.valid) begin
        on_redirect(redirect);
        return;
      end

      // Oldest by FTQ age, then lowest offset
      best_lane   = -1;
      best_ptr    = 0;
      best_offset = 0;
      for (int lane = 0; lane <= ResolveWidth; lane++) begin
        bit       valid;
        offset_t  o;
        ftq_idx_t idx;
        if (lane < ResolveWidth) begin
          valid = resolve[lane].valid && resolve[lane].mispredict;
          o     = resolve[lane].offset;
          idx   = resolve[lane].ftq_idx;
          if (valid) valid = request_applies(idx, o, 1'b0, CorrMissedJump, ptr);
        end else begin
          valid = predecode.valid;
          o     = predecode.offset;
          idx   = predecode.ftq_idx;
          if (valid) valid = request_applies(idx, o, 1'b1, predecode.kind, ptr);
        end
        if (valid && (best_lane < 0 || ptr < best_ptr || (ptr == best_ptr && o < best_offset))) begin
          best_lane   = lane;
          best_ptr    = ptr;
          best_offset = o;
        end
      end
      if (best_lane < 0) return;

      if (best_lane < ResolveWidth) begin
        resolve_t r;
        r = resolve[best_lane];
        repair_at(best_ptr, r.offset, r.taken, r.target, r.br_type, r.rvc, 1'b0, $sformatf(
                  "resolve lane %0d", best_lane));
      end else begin
        case (predecode.kind)
          CorrMissedJump:
          repair_at(best_ptr, predecode.offset, 1'b1, predecode.target, predecode.br_type,
                    predecode.rvc, 1'b0, "missed jump");
          CorrMissedRet:
          repair_at(best_ptr, predecode.offset, 1'b1, ftq[best_ptr%FtqDepth].ras.top,
                    predecode.br_type, predecode.rvc, 1'b0, "missed return");
          CorrFalseHit:
          repair_at(best_ptr, predecode.offset, 1'b0, predecode.target, predecode.br_type,
                    predecode.rvc, 1'b1, "false hit");
          default: begin
            model_entry entry;
            entry = ftq[best_ptr%FtqDepth];
            if (!entry.repaired) entry.block_sent = entry.block;
            entry.block.target                             = predecode.target;

            // Keep the hit flag and way, take the decoded type and length
            entry.block.rec[entry.block.exit_rec].btype    = predecode.br_type;
            entry.block.rec[entry.block.exit_rec].rvc      = predecode.rvc;
            entry.resolve[entry.block.exit_rec].mispredict = 1'b1;
            entry.repaired                                 = 1'b1;
            entry.repair_cycle                             = cycle;
            squash_after(best_ptr);
            expect_restart(entry, entry.block, predecode.target, "wrong target");
          end
        endcase
      end
    endfunction

    // Back-end redirect: cut the block of the last retired instruction
    function void on_redirect(be_redirect_t redirect);
      model_entry entry;
      model_restart r;
      longint unsigned ptr;
      if (!last_valid) begin
        // The committed path is empty, so history and return stack go back to reset
        squash_from(commit_ptr);
        spec_hist.clear();
        spec_ras.tos  = '0;
        r             = new();
        r.req_cycle   = cycle;
        r.why         = "redirect before any retirement";
        r.value       = '0;
        r.value.valid = 1'b1;
        r.value.pc    = redirect.pc;
        r.value.asid  = redirect.asid;
        r.value.priv  = redirect.priv;
        r.value.hist  = spec_hist.ckpt();
        restarts.push_back(r);
        next_pc   = redirect.pc;
        next_asid = redirect.asid;
        next_priv = redirect.priv;
        return;
      end
      if (last_was_end) begin
        ptr   = commit_ptr - 1;
        entry = ftq[ptr%FtqDepth];
        squash_after(ptr);
        expect_restart(entry, entry.block, redirect.pc, "redirect after a committed block");
      end else begin
        ftq_block_t blk;
        offset_t    o;
        if (!live_ptr(last_idx, ptr)) begin
          report(ChkRestart, $sformatf(
                 "redirect: block %0d of the last retired instruction is not live", last_idx));
          return;
        end
        entry = ftq[ptr%FtqDepth];
        blk   = entry.block;
        o     = pc_offset(last_pc);
        for (int i = 0; i < NumRecords; i++)
        if (blk.rec[i].valid && blk.rec[i].offset > o) blk.rec[i] = '0;
        blk.end_offset = o;
        blk.straddle   = 1'b0;
        blk.exit_kind  = ExitIntr;
        blk.exit_rec   = RecNone;
        blk.target     = redirect.pc;
        if (!entry.repaired) entry.block_sent = entry.block;
        entry.block    = blk;
        entry.repaired = 1'b1;
        entry.repair_cycle = cycle;
        squash_after(ptr);
        expect_restart(entry, blk, redirect.pc, "redirect in mid-block");
        commit_entry(ptr);

        // The cut block now ends at the last retired instruction
        last_was_end = 1'b1;
      end
      restarts[$].value.asid = redirect.asid;
      restarts[$].value.priv = redirect.priv;
      next_asid = redirect.asid;
      next_priv = redirect.priv;
    endfunction

    // The walk ended: start at the reset vector or the held redirect
    function void walk_done(pc_t reset_pc);
      next_pc   = reset_pc;
      next_asid = '0;
      next_priv = 2'd3;

      // Queue the held redirect's restart as a request of this cycle. A redirect in this cycle or
      // the next then queues behind it, because the held restart comes first.
      if (held_valid) begin
        held_valid = 1'b0;
        on_redirect(held);
      end
    endfunction

    function void on_restart(restart_t seen);
      model_restart want;
      restart_seen = cycle;
      if (restarts.size() == 0) begin
        // The walk's end may restart at the reset vector
        if (enq_ptr == 0 && seen.pc == next_pc) return;
        if (vpc_restart(seen)) return;
        report(ChkRestart, $sformatf("unexpected restart at %h", seen.pc));
        return;
      end

      // A later request can supersede an earlier one
      while (restarts.size() > 1 && !restart_matches(
          restarts[0], seen
      ))
      void'(restarts.pop_front());
      want = restarts.pop_front();
      if (!restart_matches(want, seen))
        report(ChkRestart, $sformatf("%s: expected restart %h, seen %h", want.why, want.value, seen
               ));
      else if (cycle - want.req_cycle > 3)
        report(ChkRestart, $sformatf(
               "%s: restart %0d cycles after the request", want.why, cycle - want.req_cycle));

      // A clear between the request and its restart is undone by the restart's restore
      if (restarts.size() == 0 && clear_cycle >= longint'(want.req_cycle)) begin
        spec_ras.tos = want.value.ras.tos;
        spec_ras.move(want.value.ras_act.op);
        stat_restore_after_clear++;
      end
      restart_unwritten = 1'b1;
    endfunction

    function bit restart_matches(model_restart want, restart_t seen);
      restart_t a;
      restart_t b;
      a = want.value;
      b = seen;
      if (!a.hist_exit.taken) begin
        a.hist_exit = '0;
        b.hist_exit.br_pc = '0;
        b.hist_exit.target = '0;
      end
      if (!(a.ras_act.op inside {RasPush, RasPopPush})) begin
        a.ras_act.push_addr = '0;
        b.ras_act.push_addr = '0;
      end
      return a == b;
    endfunction

    // -------------------------------------------------------------------------
    // Retirement, commit and training
    // -------------------------------------------------------------------------

    function void on_retire(retire_t [RetireWidth-1:0] retire);
      mpp.on_retire(retire);
      for (int lane = 0; lane < RetireWidth; lane++) begin
        longint unsigned ptr;
        if (!retire[lane].valid) continue;
        last_valid   = 1'b1;
        last_pc      = retire[lane].pc;
        last_idx     = retire[lane].ftq_idx;
        last_was_end = retire[lane].last;
        if (!retire[lane].last) continue;
        if (!live_ptr(retire[lane].ftq_idx, ptr) || ptr != commit_ptr) begin
          report(ChkCommit, $sformatf(
                 "retire of %h names block %0d, expected block %0d",
                 retire[lane].pc,
                 retire[lane].ftq_idx,
                 commit_ptr
                 ));
          continue;
        end
        commit_entry(ptr);
      end
    endfunction

    function void commit_entry(longint unsigned ptr);
      ftq[ptr%FtqDepth].committed = 1'b1;
      commit_ptr = ptr + 1;
    endfunction

    // The commit reader hands a block to training
    function void on_commit(ftq_commit_t seen);
      model_entry entry;
      hist_ckpt_t committed;
      if (train_ptr >= commit_ptr) begin
        report(ChkCommit, $sformatf(
               "commit reader hands over block %0d before it committed", seen.idx));
        return;
      end
      entry = ftq[train_ptr%FtqDepth];
      if (seen.idx != ftq_idx_t'(entry.ptr))
        report(ChkCommit, $sformatf(
               "commit reader: expected block %0d, seen %0d", ftq_idx_t'(entry.ptr), seen.idx));
      compare_block(ChkCommit, $sformatf("committed block %0d", entry.ptr), entry.block, seen.block,
                    1'b0);
      compare_tage(ChkCommit, $sformatf("committed block %0d", entry.ptr), entry.block, entry.tage,
                   entry.bim_row, seen.meta.tage, seen.meta.bim_row);
      vpc_commit(entry, seen);
      if (seen.ckpt.hist != entry.hist || seen.ckpt.ras != entry.ras)
        report(ChkCommit, $sformatf(
               "committed block %0d: expected checkpoint %h, seen %h",
               entry.ptr,
               {
                 entry.hist, entry.ras
               },
               seen.ckpt
               ));
      for (int i = 0; i < NumRecords; i++) begin
        if (entry.block.rec[i].valid && seen.resolve[i].mispredict != entry.resolve[i].mispredict)
          report(ChkCommit, $sformatf(
                 "committed block %0d rec%0d: expected mispredict %0b, seen %0b",
                 entry.ptr,
                 i,
                 entry.resolve[i].mispredict,
                 seen.resolve[i].mispredict
                 ));
      end

      // History invariant on the committed path
      committed = commit_hist.ckpt();
      if (committed != entry.hist)
        report(ChkHist, $sformatf(
               "block %0d: committed-path history %h, block checkpoint %h",
               entry.ptr,
               committed,
               entry.hist
               ));
      begin
        hist_exit_t h;
        h = exit_hist(entry.block);
        if (h.taken) commit_hist.apply_exit(h.br_pc, h.target);
      end

      train_block(entry);
      mpp.on_commit(entry, seen);
      train_ptr++;
      stat_commits++;
    endfunction

    function string op_key_text(int unsigned ram, int unsigned key);
      return $sformatf("ram %0d bank %0d row %0d", ram, key >> 8, key & 255);
    endfunction

    function void add_op(train_op op);
      longint id;
      id = (longint'(op.ram) << 32) | op.key;
      if (!pending.exists(id)) pending[id] = new();
      pending[id].ops.push_back(op);
      if (handing != null && queue_of(op) >= 0) handing.queue[queue_of(op)].ops.push_back(op);
      if (verbose) note($sformatf("training operation %s", op.describe()));
      if (op.ram == RamBtb) settle_btb(id);
    endfunction

    // Complete the BTB operations at the head of a row's list that leave the row as it is
    // The unit reads such an operation after every older operation on the row and writes
    // nothing, so it must not stay listed until a younger block writes the row. It stays
    // with its block for a refusal, and the row keeps its hand-over cycle for the victim.
    function void settle_btb(longint id);
      while (pending.exists(
          id
      ) && pending[id].ops.size() != 0) begin
        train_op   op;
        row_bits_t row;
        op  = pending[id].ops[0];
        row = get_row(RamBtb, id & 32'hffff_ffff);
        if (!(op.kind inside {OpBtbEntry, OpBtbInval}) || !rows_equal(
                RamBtb, apply_op(op, row), row
            ))
          return;
        void'(pending[id].ops.pop_front());
        op.unchanged = 1'b1;
        if (!quiet_since.exists(id) || op.cycle < quiet_since[id]) quiet_since[id] = op.cycle;
        stat_btb_unchanged++;
        if (verbose) note($sformatf("%s leaves its row as it is", op.describe()));
      end
    endfunction

    // Training queue that holds an operation, or -1 for direct usefulness writes
    function int queue_of(train_op op);
      case (op.kind)
        OpBtbEntry, OpBtbInval: return QueueBtb;
        OpBim:                  return QueueBim;
        OpTagCtr, OpTagAlloc:   return QueueTag + op.ram - RamTag;
        default:                return -1;
      endcase
    endfunction

    // Place an operation behind those of its own and older blocks
    function void add_op_in_order(train_op op);
      longint id;
      int     pos;
      id = (longint'(op.ram) << 32) | op.key;
      if (!pending.exists(id)) pending[id] = new();
      pos = pending[id].ops.size();
      while (pos > 0 && pending[id].ops[pos-1].block_ptr > op.block_ptr) pos--;
      pending[id].ops.insert(pos, op);
    endfunction

    function train_op new_op(op_kind_e kind, int unsigned ram, int unsigned key,
                             longint unsigned block_ptr);
      train_op op;
      op           = new();
      op.kind      = kind;
      op.ram       = ram;
      op.key       = key;
      op.block_ptr = block_ptr;
      op.cycle     = cycle;
      return op;
    endfunction

    // Training operations of one committed block
    function void train_block(model_entry entry);
      ftq_block_t  blk;
      region_t     region;
      bank_t       bank;
      int unsigned btb_key;
      train_op     bim_op;
      int          order       [$];
      offset_t     left_offsets[$];
      bit          left_takens [$];
      bit          left_tagged [$];
      blk     = entry.block;
      region  = pc_region(blk.start_pc);
      bank    = model_bank(region, 1'b0);
      btb_key = (int'(bank) << 8) | model_btb_set(region);
      bim_op  = null;

      // Keep the block's queued operations for a refusal
      handing = new(entry.ptr, cycle);
      handed.push_back(handing);
      if (handed.size() > RefusalWindow) void'(handed.pop_front());

      // Records in offset order
      for (int i = 0; i < NumRecords; i++) begin
        int pos;
        if (!blk.rec[i].valid) continue;
        pos = order.size();
        for (int j = 0; j < order.size(); j++) begin
          if (blk.rec[order[j]].offset > blk.rec[i].offset) begin
            pos = j;
            break;
          end
        end
        order.insert(pos, i);
      end

      foreach (order[n]) begin
        int                           i;
        ftq_rec_t                     rec;
        logic                         is_exit;
        logic                         outcome;
        tage_pred_t                   p;
        logic       [BimCtrWidth-1:0] bim_ctr;
        bit                           predicted;
        bit                           bim_step_due;
        bit                           tag_update_due;
        i       = order[n];
        rec     = blk.rec[i];
        is_exit = blk.exit_rec == exit_rec_e'(i);
        stat_trained++;

        // Main BTB
        if (rec.false_hit) begin
          train_op op;
          op       = new_op(OpBtbInval, RamBtb, btb_key, entry.ptr);
          op.entry = btb_entry_of(blk, rec, 1'b0);
          add_op(op);
          continue;
        end
        if (is_exit && vpc_owns_exit(entry)) continue;
        if (!rec.btb_hit ||
            (is_exit && blk.exit_kind == ExitTaken && !(rec.btype inside {BrRet, BrCoret}) &&
             entry.resolve[i].mispredict)) begin
          train_op op;
          op             = new_op(OpBtbEntry, RamBtb, btb_key, entry.ptr);
          op.entry       = btb_entry_of(blk, rec, is_exit && blk.exit_kind == ExitTaken);
          op.keep_target = !(is_exit && blk.exit_kind == ExitTaken);
          add_op(op);
        end
        if (rec.btb_hit && is_exit && blk.exit_kind == ExitTaken && !entry.resolve[i].mispredict) begin
          train_op op;
          op     = new_op(OpBtbUsefulInc, RamBtbUseful, btb_key, entry.ptr);
          op.way = rec.btb_way;
          add_op(op);
        end

        // Direction
        if (rec.btype != BrCond) continue;
        outcome   = is_exit && blk.exit_kind == ExitTaken;
        p         = (i < NumSlots) ? entry.tage[i] : '0;
        bim_ctr   = entry.bim_row[rec.offset];
        predicted = i < NumSlots;

        // Train a slot that a correction made conditional with the direction the block used
        if (i < NumSlots && entry.block_sent.rec[i].btype != BrCond) begin
          p         = '0;
          p.taken   = entry.block_sent.rec[i].pred_taken;
          predicted = 1'b0;
        end
        if (predicted && p.provider != 0 && p.alt != 0) stat_tagged_alt++;

        // Leave out a bimodal step whose recorded counter is saturated toward the outcome
        bim_step_due = bim_ctr != (outcome ? 2'd3 : 2'd0);

        // Step the bimodal counter in the row as it stands
        if (bim_step_due) begin
          if (bim_op == null) begin
            bim_op = new_op(OpBim, RamBim, (int'(bank) << 8) | model_bim_row(region), entry.ptr);
            bim_op.lookup_row = entry.bim_row;
            add_op(bim_op);
          end
          bim_op.offsets.push_back(rec.offset);
          bim_op.takens.push_back(outcome);
          if (p.provider != 0) stat_bim_under_tagged++;
          if (p.provider != 0 && bim_ctr[1] == outcome) stat_bim_weak_tagged++;
        end else begin
          stat_bim_filtered++;
          if (!predicted) stat_bim_filtered_unpredicted++;
          if (p.provider != 0) stat_bim_filtered_tagged++;
          if (p.provider != 0 && p.alt != 0) stat_bim_filtered_tagged_alt++;
          left_offsets.push_back(rec.offset);
          left_takens.push_back(outcome);
          left_tagged.push_back(p.provider != 0);
        end

        // Leave out a tagged update that is saturated, agreed and right
        tag_update_due = !(predicted && p.provider_ctr == (outcome ? 3'd7 : 3'd0) &&
                           p.provider_taken == p.alt_taken && p.taken == outcome);
        if (p.provider != 0 && !tag_update_due) begin
          stat_tag_filtered++;
          stat_tag_filtered_table[p.provider-1]++;
          if (filtered_tag_live(region, entry.hist, rec.offset, p.provider - 1, outcome)) begin
            stat_tag_filtered_live++;
            stat_tag_filtered_live_table[p.provider-1]++;
          end
        end

        // Step the tagged provider
        if (p.provider != 0 && tag_update_due) begin
          train_op op;
          int unsigned t;
          t        = p.provider - 1;
          op       = new_op(OpTagCtr, RamTag + t, tag_key(region, entry.hist, t), entry.ptr);
          op.tag   = model_tage_tag(region, entry.hist, rec.offset, t);
          op.taken = outcome;
          add_op(op);
          if (p.provider_taken != p.alt_taken) begin
            train_op u;
            u     = new_op(OpUseful, RamTagUseful + t, op.key, entry.ptr);
            u.tag = op.tag;
            u.up  = p.provider_taken == outcome;
            add_op(u);
            op.useful_op = u;
          end
          if (p.weak_new && p.provider_taken != p.alt_taken)
            use_alt_due.push_back(p.alt_taken == outcome);
        end
        if (p.taken != outcome && p.provider < NumTagged)
          allocate(entry, region, rec.offset, p.provider, outcome);

        // Usefulness aging
        age_count = age_count + 1'b1;
        if (age_count == 0) age_due++;
      end

      // Count the left-out steps that the row as read would still take
      foreach (left_offsets[j]) begin
        if (filtered_bim_live(region, left_offsets[j], left_takens[j])) begin
          stat_bim_filtered_live++;
          if (left_tagged[j]) stat_bim_filtered_tagged_live++;
        end
      end
      if (bim_op != null) begin
        bim_op.left_offsets = left_offsets;
        bim_op.left_takens  = left_takens;
      end
      vpc_train(entry);
      handing = null;
    endfunction

    // A left-out step that the row, as training will read it, would still have changed
    function bit filtered_bim_live(region_t region, offset_t o, logic outcome);
      int unsigned key;
      row_bits_t   value;
      bim_row_t    row;
      key   = (int'(model_bank(region, 1'b0)) << 8) | model_bim_row(region);
      value = projected(RamBim, key);
      row   = value[$bits(bim_row_t)-1:0];
      return row[o] != (outcome ? 2'd3 : 2'd0);
    endfunction

    function bit filtered_tag_live(region_t region, hist_ckpt_t h, offset_t o, int unsigned t,
                                   logic outcome);
      row_bits_t                       value;
      tage_row_t                       row;
      logic      [TageTagMaxWidth-1:0] want;
      value = projected(RamTag + t, tag_key(region, h, t));
      row   = value[$bits(tage_row_t)-1:0];
      want  = model_tage_tag(region, h, o, t);
      for (int w = 0; w < TageWays; w++) begin
        if (row[w].tag == want) return row[w].ctr != (outcome ? 3'd7 : 3'd0);
      end
      return 1'b0;
    endfunction

    function int unsigned tag_key(region_t region, hist_ckpt_t h, int unsigned t);
      return (int'(model_bank(region, 1'b0)) << 8) | model_tage_set(region, h, t);
    endfunction

    function btb_entry_t btb_entry_of(ftq_block_t blk, ftq_rec_t rec, logic taken_exit);
      btb_entry_t e;
      e = '0;
      e.tag = model_btb_tag(pc_region(blk.start_pc));
      e.asid = blk.asid;
      e.priv = blk.priv;
      e.offset = rec.offset;
      e.btype = rec.btype;
      e.rvc = rec.rvc;
      e.target = taken_exit ? blk.target :
          model_link(make_pc(pc_region(blk.start_pc), rec.offset), rec.rvc);
      return e;
    endfunction

    // Allocation decided on usefulness with earlier operations applied
    function void allocate(model_entry entry, region_t region, offset_t o,
                           logic [ProviderWidth-1:0] provider, logic outcome);
      for (int unsigned t = provider; t < NumTagged; t++) begin
        int unsigned      key;
        tage_useful_row_t row;
        key = tag_key(region, entry.hist, t);
        row = row_bits_t'(projected(RamTagUseful + t, key));
        for (int unsigned w = 0; w < TageWays; w++) begin
          if (row[w] == 2'd0) begin
            train_op op;
            train_op zero;
            op       = new_op(OpTagAlloc, RamTag + t, key, entry.ptr);
            op.way   = w;
            op.tag   = model_tage_tag(region, entry.hist, o, t);
            op.taken = outcome;
            zero     = held_tag(op);
            add_op(op);
            if (zero != null) add_op(zero);
            return;
          end
        end
      end
      for (int unsigned t = provider; t < NumTagged; t++) begin
        train_op op;
        op = new_op(OpUsefulDecBoth, RamTagUseful + t, tag_key(region, entry.hist, t), entry.ptr);
        add_op(op);
      end
    endfunction

    // Take the way that already holds the allocation's tag in the set as read
    // The way is rewritten as a new entry, so its usefulness returns to 0 and no victim
    // is chosen. Entries have no valid bit, so every way counts, the lowest first.
    function train_op held_tag(train_op op);
      tage_row_t row;
      train_op   zero;
      row = row_bits_t'(projected(op.ram, op.key));
      for (int w = TageWays - 1; w >= 0; w--) begin
        if (row[w].tag == op.tag) begin
          op.way   = w;
          op.reuse = 1'b1;
        end
      end
      if (!op.reuse) return null;
      stat_tag_held++;
      zero     = new_op(OpUsefulZero, op.ram - RamTag + RamTagUseful, op.key, op.block_ptr);
      zero.way = op.way;
      if (verbose) note($sformatf("%s: tag already in way %0d", op.describe(), op.way));
      return zero;
    endfunction

    // -------------------------------------------------------------------------
    // Rows and their updates
    // -------------------------------------------------------------------------

    function row_bits_t get_row(int unsigned ram, int unsigned key);
      int unsigned b;
      int unsigned s;
      b = key >> 8;
      s = key & 255;
      if (ram == RamBim) return row_bits_t'(bim[b][s]);
      if (ram >= RamTag && ram < RamTag + NumTagged) return row_bits_t'(tag[ram-RamTag][b][s]);
      if (ram >= RamTagUseful && ram < RamTagUseful + NumTagged)
        return row_bits_t'(useful[ram-RamTagUseful][b][s]);
      if (ram == RamBtb) return row_bits_t'({btb[b][s].way, btb[b][s].valid});
      return row_bits_t'(btb[b][s].useful);
    endfunction

    function void set_row(int unsigned ram, int unsigned key, row_bits_t value, longint block = -1);
      int unsigned b;
      int unsigned s;
      b = key >> 8;
      s = key & 255;
      row_changing(ram, key);
      if (ram == RamBim) bim[b][s] = value[$bits(bim_row_t)-1:0];
      else if (ram >= RamTag && ram < RamTag + NumTagged)
        tag[ram-RamTag][b][s] = value[$bits(tage_row_t)-1:0];
      else if (ram == RamBtb)
        {btb[b][s].way, btb[b][s].valid} = value[BtbWays*($bits(btb_entry_t)+1)-1:0];
      else log_useful(ram, key, block);
      if (ram >= RamTagUseful && ram < RamTagUseful + NumTagged)
        useful[ram-RamTagUseful][b][s] = value[$bits(tage_useful_row_t)-1:0];
      else if (ram == RamBtbUseful) btb[b][s].useful = value[BtbWays*BtbUsefulWidth-1:0];
    endfunction

    function void log_useful(int unsigned ram, int unsigned key, longint block);
      longint      id;
      useful_log_t change;
      id              = (longint'(ram) << 32) | key;
      change.cycle    = cycle;
      change.replaced = get_row(ram, key);
      change.block    = block;
      useful_log[id].push_back(change);
      if (useful_log[id].size() > 32) void'(useful_log[id].pop_front());
    endfunction

    // Usefulness values a set held from the hand-over of an operation until now
    function void useful_candidates(int unsigned ram, int unsigned key, longint unsigned since,
                                    ref row_bits_t values[$]);
      longint id;
      id = (longint'(ram) << 32) | key;
      values.delete();
      values.push_back(get_row(ram, key));
      if (!useful_log.exists(id)) return;
      for (int i = useful_log[id].size() - 1; i >= 0; i--) begin
        if (useful_log[id][i].cycle < since) break;
        values.push_back(useful_log[id][i].replaced);
      end
    endfunction

    // A usefulness row with the pending operations of blocks older than block_ptr applied
    function row_bits_t useful_before(int unsigned ram, int unsigned key,
                                      longint unsigned block_ptr);
      row_bits_t value;
      longint    id;
      value = get_row(ram, key);
      id    = (longint'(ram) << 32) | key;
      if (pending.exists(id)) begin
        foreach (pending[id].ops[i])
        if (pending[id].ops[i].block_ptr < block_ptr) value = apply_op(pending[id].ops[i], value);
      end
      return value;
    endfunction

    // A row value with the listed operations of blocks up to block_ptr applied
    function row_bits_t with_listed(int unsigned ram, int unsigned key, row_bits_t value,
                                    longint unsigned block_ptr);
      longint id;
      id = (longint'(ram) << 32) | key;
      if (pending.exists(id)) begin
        foreach (pending[id].ops[i])
        if (pending[id].ops[i].block_ptr <= block_ptr) value = apply_op(pending[id].ops[i], value);
      end
      return value;
    endfunction

    // Usefulness values that an allocation can have sampled, newest first. The sample holds
    // every change of older blocks and of the block itself and none of a younger block, so
    // the values run from the last change written for such a block, or the hand-over, up to
    // the first change written for a younger block. Aging pulses in between give the others.
    function void alloc_samples(train_op op, ref row_bits_t values[$]);
      int unsigned ram;
      longint      id;
      int          young;
      int          start;
      useful_log_t changes[$];
      ram = op.ram - RamTag + RamTagUseful;
      id  = (longint'(ram) << 32) | op.key;
      if (useful_log.exists(id)) changes = useful_log[id];

      // Find the window
      young = changes.size();
      foreach (changes[j]) begin
        if (changes[j].block > longint'(op.block_ptr)) begin
          young = j;
          break;
        end
      end
      start = -1;
      for (int j = 0; j < young; j++) begin
        if ((changes[j].block >= 0 && changes[j].block <= longint'(op.block_ptr)) ||
            changes[j].cycle < op.cycle)
          start = j;
      end

      // Collect the values held in it
      values.delete();
      for (int j = young - 1; j >= start; j--) begin
        row_bits_t value;
        value = (j + 1 < changes.size()) ? changes[j+1].replaced : get_row(ram, op.key);
        values.push_back(with_listed(ram, op.key, value, op.block_ptr));
      end
    endfunction

    // A row with every pending operation applied, each reading or taking over the row
    function row_bits_t projected(int unsigned ram, int unsigned key);
      row_bits_t value;
      longint    id;
      value = get_row(ram, key);
      id    = (longint'(ram) << 32) | key;
      if (pending.exists(id))
        foreach (pending[id].ops[i]) value = apply_op(pending[id].ops[i], value);
      return value;
    endfunction

    // Apply one operation to a row
    function row_bits_t apply_op(train_op op, row_bits_t value);
      int unsigned b;
      int unsigned s;
      b = op.key >> 8;
      s = op.key & 255;
      case (op.kind)
        OpBim: begin
          bim_row_t row;
          row = value[$bits(bim_row_t)-1:0];
          foreach (op.offsets[i]) row[op.offsets[i]] = bim_step(row[op.offsets[i]], op.takens[i]);
          return row_bits_t'(row);
        end
        OpTagCtr: begin
          tage_row_t row;
          row = value[$bits(tage_row_t)-1:0];
          for (int w = 0; w < TageWays; w++) begin
            if (row[w].tag == op.tag) begin
              row[w].ctr = tag_step(row[w].ctr, op.taken);
              break;
            end
          end
          return row_bits_t'(row);
        end
        OpTagAlloc: begin
          tage_row_t   row;
          int unsigned way;
          row = value[$bits(tage_row_t)-1:0];
          way = op.way;
          if (victim_fixed && op.sampled && !op.reuse) begin
            for (int w = TageWays - 1; w >= 0; w--) if (op.sample[w] == 2'd0) way = w;
          end
          row[way].tag = op.tag;
          row[way].ctr = op.taken ? 3'd4 : 3'd3;
          return row_bits_t'(row);
        end
        OpUseful: begin
          tage_useful_row_t row;
          tage_row_t        tags;
          row  = value[$bits(tage_useful_row_t)-1:0];
          tags = tag[op.ram-RamTagUseful][b][s];
          if (op.pinned) begin
            row[op.way] = useful_step(row[op.way], op.up);
            return row_bits_t'(row);
          end
          for (int w = 0; w < TageWays; w++) begin
            if (tags[w].tag == op.tag) begin
              row[w] = useful_step(row[w], op.up);
              break;
            end
          end
          return row_bits_t'(row);
        end
        OpUsefulDecBoth: begin
          tage_useful_row_t row;
          row = value[$bits(tage_useful_row_t)-1:0];
          for (int w = 0; w < TageWays; w++) row[w] = useful_step(row[w], 1'b0);
          return row_bits_t'(row);
        end
        OpUsefulZero: begin
          tage_useful_row_t row;
          row         = value[$bits(tage_useful_row_t)-1:0];
          row[op.way] = '0;
          return row_bits_t'(row);
        end
        OpBtbEntry, OpBtbInval: return apply_btb(op, value);
        OpBtbUsefulInc, OpBtbUsefulDec: begin
          logic [BtbWays-1:0][BtbUsefulWidth-1:0] row;
          row         = value[BtbWays*BtbUsefulWidth-1:0];
          row[op.way] = useful_step(row[op.way], op.kind == OpBtbUsefulInc);
          return row_bits_t'(row);
        end
        default: begin
          logic [BtbWays-1:0][BtbUsefulWidth-1:0] row;
          row         = value[BtbWays*BtbUsefulWidth-1:0];
          row[op.way] = '0;
          return row_bits_t'(row);
        end
      endcase
    endfunction

    // BTB set read-modify-write; allocation, and a training walk's rewrite in place, records its
    // way in op.way
    // Outside a write match the victim is chosen from the usefulness with the listed changes of
    // older blocks applied, because the set read of the unit comes after all of them.
    function row_bits_t apply_btb(train_op op, row_bits_t value);
      btb_entry_t [BtbWays-1:0]                     ways;
      logic       [BtbWays-1:0]                     valid;
      logic       [BtbWays-1:0][BtbUsefulWidth-1:0] use_count;
      row_bits_t                                    counts;
      int                                           match;
      {ways, valid} = value[BtbWays*($bits(btb_entry_t)+1)-1:0];
      counts = victim_fixed ? victim_useful : useful_before(RamBtbUseful, op.key, op.block_ptr);
      use_count = counts[BtbWays*BtbUsefulWidth-1:0];
      match = -1;
      for (int w = 0; w < BtbWays; w++) begin
        if (match < 0 && valid[w] && ways[w].tag == op.entry.tag && ways[w].asid == op.entry.asid &&
            ways[w].priv == op.entry.priv && ways[w].offset == op.entry.offset &&
            (ways[w].btype == BrVirt) == op.virt)
          match = w;
      end
      op.way = BtbWays;
      if (op.kind == OpBtbInval) begin
        if (match >= 0) valid[match] = 1'b0;
      end else if (match >= 0) begin
        btb_entry_t e;
        e = op.entry;
        if (op.keep_target) e.target = ways[match].target;
        ways[match] = e;
        if (op.keep_useful) op.way = match;
      end else begin
        int victim;
        victim = -1;
        for (int w = BtbWays - 1; w >= 0; w--) if (!valid[w]) victim = w;
        if (victim < 0) begin
          victim = 0;
          for (int w = 1; w < BtbWays; w++) if (use_count[w] < use_count[victim]) victim = w;
        end
        ways[victim]  = op.entry;
        valid[victim] = 1'b1;
        op.way        = victim;
      end
      return row_bits_t'({ways, valid});
    endfunction

    // Rows equal as the RAM sees them; invalid BTB ways are free
    function bit rows_equal(int unsigned ram, row_bits_t a, row_bits_t b);
      if (ram == RamBtb) begin
        btb_entry_t [BtbWays-1:0] wa;
        btb_entry_t [BtbWays-1:0] wb;
        logic       [BtbWays-1:0] va;
        logic       [BtbWays-1:0] vb;
        {wa, va} = a[BtbWays*($bits(btb_entry_t)+1)-1:0];
        {wb, vb} = b[BtbWays*($bits(btb_entry_t)+1)-1:0];
        if (va != vb) return 1'b0;
        for (int w = 0; w < BtbWays; w++) if (va[w] && wa[w] != wb[w]) return 1'b0;
        return 1'b1;
      end
      return a === b;
    endfunction

    function check_e ram_group(int unsigned ram);
      if (ram == RamBim) return ChkBim;
      if (ram >= RamTag && ram < RamTag + NumTagged) return ChkTag;
      if (ram >= RamTagUseful && ram < RamTagUseful + NumTagged) return ChkTagUseful;
      return ChkBtb;
    endfunction

    // Sync point (b): a write reaches a table
    function void on_write(int unsigned ram, int unsigned key, row_bits_t seen, string what);
      longint                  id;
      row_bits_t               prior;
      row_bits_t               value;
      int                      matched;
      int                      chosen;
      int                      queued;
      bit                      short;
      op_queue                 row_ops;
      row_bits_t               victims [$];
      row_bits_t               samples [int][$];
      int                      tries;
      longint                  newest;
      bit                      sampled;
      logic      [BtbWays-1:0] placed;
      stat_writes++;
      id    = (longint'(ram) << 32) | key;
      prior = get_row(ram, key);
      if (!pending.exists(id) || pending[id].ops.size() == 0) begin
        if (!rows_equal(ram, prior, seen))
          report(ram_group(ram), $sformatf(
                 "%s %s: no training pending, row %s written over %s",
                 what,
                 op_key_text(
                     ram, key
                 ),
                 hex(
                     seen
                 ),
                 hex(
                     prior
                 )
                 ));
        set_row(ram, key, seen, -1);
        return;
      end
      row_ops = pending[id];

      // A BTB victim tries each usefulness value the set held since the oldest operation was
      // handed over, and the value with the listed changes of older blocks applied in commit
      // order. A tagged allocation tries the values its own sample can hold.
      sampled = ram == RamBtb || (ram >= RamTag && ram < RamTag + NumTagged);
      victims = '{'0};
      if (ram == RamBtb) begin
        longint unsigned since;
        since = row_ops.ops[0].cycle;
        if (quiet_since.exists(id) && quiet_since[id] < since) since = quiet_since[id];
        useful_candidates(RamBtbUseful, key, since, victims);
        victims.push_back(useful_before(RamBtbUseful, key, row_ops.ops[0].block_ptr));
      end else if (sampled) begin
        foreach (row_ops.ops[k]) begin
          row_bits_t found[$];
          if (row_ops.ops[k].kind != OpTagAlloc) continue;
          alloc_samples(row_ops.ops[k], found);
          samples[k] = found;
        end
      end
      tries = victims.size();
      foreach (samples[k]) if (samples[k].size() > tries) tries = samples[k].size();

      // Count the bimodal operations that were queued before the write's cycle
      // Every operation on the row links behind the older ones, so the write must cover all
      // of them. A training walk's operations enter later than their hand-over and are left
      // out of the count.
      queued = 0;
      if (ram == RamBim) begin
        foreach (row_ops.ops[k]) begin
          if (row_ops.ops[k].walk_slot < 0 && bim_entered(row_ops.ops[k])) queued = k + 1;
        end
      end

      // Match the write to a prefix of the row's operations
      // Every write, bimodal ones included, starts from the model's row as it stands. A prefix
      // that leaves out a queued operation is tried last.
      matched = -1;
      chosen  = 0;
      short   = 1'b0;
      for (int pass = 0; pass < 2 && matched < 0; pass++) begin
        int least;
        least = (pass == 0) ? queued - 1 : -1;
        for (int v = 0; v < tries && matched < 0; v++) begin
          victim_fixed  = sampled;
          victim_useful = victims[(v<victims.size())?v : 0];
          foreach (samples[k]) begin
            row_ops.ops[k].sampled = 1'b1;
            row_ops.ops[k].sample  = tage_useful_row_t'(samples[k][(v<samples[k].size())?v : 0]);
          end
          matched = prefix_end(row_ops, ram, prior, seen, least);
          if (matched < 0) continue;
          chosen = v;
          short  = pass == 1;
        end
      end
      if (short)
        report(ram_group(ram), $sformatf(
               "%s %s covers %0d of the %0d operations that were queued before it, up to %s",
               what,
               op_key_text(
                   ram, key
               ),
               matched + 1,
               queued,
               row_ops.ops[queued-1].describe()
               ));

      if (matched < 0) begin
        victim_fixed  = sampled;
        victim_useful = victims[0];
        foreach (samples[k]) row_ops.ops[k].sample = tage_useful_row_t'(samples[k][0]);
        value = apply_op(row_ops.ops[0], prior);
        report(ram_group(ram), $sformatf(
               "%s %s for %s (%0d pending): expected %s, seen %s, row before %s",
               what,
               op_key_text(
                   ram, key
               ),
               row_ops.ops[0].describe(),
               row_ops.ops.size(),
               hex(
                   value
               ),
               hex(
                   seen
               ),
               hex(
                   prior
               )
               ));
        matched = 0;
      end
      if (verbose)
        note($sformatf(
             "%s %s covers %0d operation(s) from block %0d, row %s",
             what,
             op_key_text(
                 ram, key
             ),
             matched + 1,
             row_ops.ops[0].block_ptr,
             hex(
                 seen
             )
             ));

      // Replay the matched operations for their side effects
      victim_fixed  = sampled;
      victim_useful = victims[(chosen<victims.size())?chosen : 0];
      value         = prior;
      placed        = '0;
      newest        = -1;
      // Count the bimodal writes on a row that changed after the first block's lookup
      if (ram == RamBim) begin
        stat_bim_writes++;
        if (row_ops.ops[0].walk_slot < 0 && bim_row_t'(prior[$bits(
                bim_row_t
            )-1:0]) != row_ops.ops[0].lookup_row)
          stat_bim_moved++;
      end
      for (int k = 0; k <= matched; k++) begin
        train_op op;
        op = row_ops.ops.pop_front();
        if (longint'(op.block_ptr) > newest) newest = op.block_ptr;
        if (op.kind == OpTagCtr && op.useful_op != null) settle_useful(op.useful_op, value);
        if (op.kind == OpBim && op.walk_slot < 0 && k != 0) begin
          bim_row_t row;
          stat_bim_linked++;
          row = value[$bits(bim_row_t)-1:0];
          foreach (op.left_offsets[j]) begin
            if (row[op.left_offsets[j]] != (op.left_takens[j] ? 2'd3 : 2'd0)) begin
              stat_bim_linked_left++;
              break;
            end
          end
        end
        value = apply_op(op, value);
        zero_placed(op);
        if (op.kind == OpBtbEntry && op.way < BtbWays) begin
          if (placed[op.way]) stat_btb_replaced++;
          placed[op.way] = 1'b1;
        end
        if (op.kind == OpBtbEntry && op.way < BtbWays && !op.keep_useful) begin
          logic [BtbWays-1:0][BtbUsefulWidth-1:0] use_count;
          use_count = row_bits_t'(projected(RamBtbUseful, key));
          if (use_count[op.way] != 0) begin
            train_op z;
            z     = new_op(OpBtbUsefulZero, RamBtbUseful, key, op.block_ptr);
            z.way = op.way;
            add_op_in_order(z);
          end
        end
      end
      victim_fixed = 1'b0;
      set_row(ram, key, seen, newest);
      if (ram == RamBtb) begin
        quiet_since.delete(id);
        settle_btb(id);
      end
    endfunction

    // Whether a bimodal operation has entered its queue by this cycle, so a write can hold it
    function bit bim_entered(train_op op);
      return op.cycle + BimQueuedBefore <= cycle;
    endfunction

    // Last operation of the prefix whose write gives seen, ending at least, or -1
    function int prefix_end(op_queue row_ops, int unsigned ram, row_bits_t prior, row_bits_t seen,
                            int least);
      row_bits_t value;
      value = prior;
      for (int k = 0; k < row_ops.ops.size(); k++) begin
        // A bimodal operation handed over in the write's cycle or the one before has not yet
        // entered its queue, so it cannot be in the write
        if (ram == RamBim && !bim_entered(row_ops.ops[k])) break;
        value = apply_op(row_ops.ops[k], value);
        zero_placed(row_ops.ops[k]);
        if (k >= least && rows_equal(ram, value, seen)) return k;
      end
      return -1;
    endfunction

    // A placed entry starts with usefulness 0, or 1 for a new target of a training walk, which
    // also sets 1 on an entry that it rewrites in place. A later operation merged into the same
    // write chooses its victim with that value.
    function void zero_placed(train_op op);
      logic [BtbWays-1:0][BtbUsefulWidth-1:0] counts;
      if (!victim_fixed || op.kind != OpBtbEntry || op.way >= BtbWays) return;
      counts         = victim_useful[BtbWays*BtbUsefulWidth-1:0];
      counts[op.way] = op.keep_useful ? BtbUsefulWidth'(1) : '0;
      victim_useful  = row_bits_t'(counts);
    endfunction

    // The usefulness change of a counter update takes its way from the row that the
    // update read, and changes nothing when the tag has left that row
    function void settle_useful(train_op u, row_bits_t read_row);
      longint    id;
      tage_row_t row;
      int        way;
      id = (longint'(u.ram) << 32) | u.key;
      if (!pending.exists(id)) return;
      row = read_row[$bits(tage_row_t)-1:0];
      way = -1;
      for (int w = TageWays - 1; w >= 0; w--) if (row[w].tag == u.tag) way = w;
      foreach (pending[id].ops[i]) begin
        if (pending[id].ops[i] != u) continue;
        if (way < 0) begin
          pending[id].ops.delete(i);
          if (verbose)
            note($sformatf("%s: tag gone from the row as read, no usefulness change", u.describe()
                 ));
        end else begin
          u.pinned = 1'b1;
          u.way    = way;
        end
        return;
      end
    endfunction

    function bit is_pending(train_op op);
      longint id;
      id = (longint'(op.ram) << 32) | op.key;
      if (!pending.exists(id)) return 1'b0;
      foreach (pending[id].ops[i]) if (pending[id].ops[i] == op) return 1'b1;
      return 1'b0;
    endfunction

    // Take an operation off its row's list; false when it is no longer listed
    function bit remove_pending(train_op op);
      longint id;
      id = (longint'(op.ram) << 32) | op.key;
      if (!pending.exists(id)) return 1'b0;
      foreach (pending[id].ops[i]) begin
        if (pending[id].ops[i] == op) begin
          pending[id].ops.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function string queue_name(int unsigned q);
      if (q == QueueBtb) return "BTB";
      if (q == QueueBim) return "bimodal";
      return $sformatf("table %0d", q - QueueTag);
    endfunction

    // Sync point (c): a full queue refuses the operations of a handed-over block
    function void on_refusal(train_drop_t drop);
      block_ops blk;
      blk = null;
      for (int i = handed.size() - 1; i >= 0; i--) begin
        if (ftq_idx_t'(handed[i].ptr) == drop.ftq_idx) begin
          blk = handed[i];
          break;
        end
      end

      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (!drop.valid[q]) continue;
        stat_refusals++;
        if (blk == null) begin
          report(ChkDrop, $sformatf(
                 "%s queue refuses block %0d, which was not handed over lately",
                 queue_name(
                     q
                 ),
                 drop.ftq_idx
                 ));
          continue;
        end
        if (blk.queue[q].ops.size() == 0) begin
          report(ChkDrop, $sformatf(
                 "%s queue refuses block %0d, which has no operation for it", queue_name(q), blk.ptr
                 ));
          continue;
        end
        if (verbose)
          note($sformatf(
               "%s queue refuses %0d operation(s) of block %0d, handed over in cycle %0d",
               queue_name(
                   q
               ),
               blk.queue[q].ops.size(),
               blk.ptr,
               blk.cycle
               ));

        // Remove the refused operations with their usefulness changes. The block's own
        // operations in a queue go as one, and a VPC training walk's are never refused.
        begin
          train_op refused      [$];
          int      walk_pending;
          walk_pending = 0;
          foreach (blk.queue[q].ops[i]) begin
            if (!is_pending(blk.queue[q].ops[i]) && !blk.queue[q].ops[i].unchanged) continue;
            if (blk.queue[q].ops[i].walk_slot < 0) refused.push_back(blk.queue[q].ops[i]);
            else walk_pending++;
          end
          if (refused.size() == 0) begin
            report(ChkDrop, $sformatf(
                   "%s queue refuses block %0d, whose %s",
                   queue_name(
                       q
                   ),
                   blk.ptr,
                   walk_pending != 0 ?
                                      "listed operations all belong to its training walk" :
                                      "operations were all written"
                   ));
            continue;
          end

          // Check that no allocation is refused alone, because it waits for empty queues
          begin
            bit counter_found;
            counter_found = 1'b0;
            foreach (refused[i]) if (refused[i].kind != OpTagAlloc) counter_found = 1'b1;
            if (!counter_found)
              report(ChkDrop, $sformatf(
                     "%s queue refuses block %0d, whose only operation there is an allocation",
                     queue_name(
                         q
                     ),
                     blk.ptr
                     ));
          end
          foreach (refused[i]) begin
            train_op op;
            op = refused[i];
            if (remove_pending(op) || op.unchanged) stat_refused_ops++;
            else report(ChkDrop, $sformatf("refused %s was already written", op.describe()));
            if (op.kind == OpTagCtr && op.useful_op != null && !remove_pending(op.useful_op))
              report(ChkDrop, $sformatf(
                     "usefulness change of refused %s was already written", op.describe()));
            foreach (blk.queue[q].ops[j]) begin
              if (blk.queue[q].ops[j] == op) begin
                blk.queue[q].ops.delete(j);
                break;
              end
            end
            if (op.ram == RamBtb) settle_btb((longint'(op.ram) << 32) | op.key);
          end
        end
      end
    endfunction

    // Hold the refusal count and the event bit to the refusals on the net
    // The count reaches the control unit in the cycle of its refusals, and the bit of
    // events_o follows one cycle later. An unknown count or bit is reported once by the
    // checker and skipped here.
    function void on_train_drop(train_drop_t drop, logic [TrainDropWidth-1:0] count, logic pulse);
      int unsigned refused;
      refused = $countones(drop.valid);
      if (refused != 0) on_refusal(drop);

      // Compare the count of this cycle
      if (!$isunknown(count) && count != refused)
        report(ChkDrop, $sformatf(
               "train_drop count %0d with %0d refusals on the net", count, refused));

      // Compare the bit with the refusals of the cycle before
      if (pulse === 1'b1) stat_drop_pulses++;
      if (!$isunknown(pulse) && pulse != (drop_last != 0))
        report(ChkDrop, $sformatf(
               "train_drop bit %0b in cycle %0d, cycle %0d had %0d refusals",
               pulse,
               cycle,
               cycle - 1,
               drop_last
               ));
      drop_last = refused;
      drop_counted += refused;
    endfunction

    // An ftq_refuse occurrence reaches the counters a cycle later and sets its bit a cycle
    // after that, so the FTQ must have been not ready two cycles before the bit. Whether s3
    // held a block ready to be written is not visible at the nets, so a refusal that gives no
    // bit is not found here.
    function void on_ftq_refuse(events_t ev, logic offered, logic ready);
      ready_seen.push_back(ready);
      if (ready_seen.size() > 3) void'(ready_seen.pop_front());
      if (offered && !ready) stat_offers_refused++;
      if (ev.ftq_refuse) stat_refuse_pulses++;
      if (ev.ftq_refuse_train) stat_refuse_train_pulses++;
      if (ev.ftq_full_train) stat_full_train_pulses++;
      if (ev.ftq_refuse && ready_seen.size() == 3 && ready_seen[0])
        report(ChkEnq, $sformatf(
               "ftq_refuse bit in cycle %0d, but the FTQ was ready in cycle %0d", cycle, cycle - 2
               ));
      if (ev.ftq_refuse_train && !ev.ftq_refuse)
        report(ChkEnq, $sformatf("ftq_refuse_train bit without ftq_refuse in cycle %0d", cycle));
      if (ev.ftq_full_train && !ev.ftq_refuse_train)
        report(ChkEnq, $sformatf("ftq_full_train bit without ftq_refuse_train in cycle %0d", cycle
               ));
    endfunction

    function void on_btb_write(btb_wr_t w);
      on_write(RamBtb, (int'(w.bank) << 8) | w.set, row_bits_t'({w.way, w.way_valid}), "BTB write");
    endfunction

    function void on_btb_useful(btb_useful_wr_t w);
      logic [BtbWays-1:0][BtbUsefulWidth-1:0] row;
      int unsigned key;
      key = (int'(w.bank) << 8) | w.set;
      row = btb[w.bank][w.set].useful;
      for (int i = 0; i < BtbWays; i++) begin
        if (w.mask[i]) row[i] = w.inc ? useful_step(row[i], 1'b1) : w.useful[i];
      end
      on_write(RamBtbUseful, key, row_bits_t'(row), "BTB usefulness write");
    endfunction

    function void on_bim_write(bim_wr_t w);
      on_write(RamBim, (int'(w.bank) << 8) | w.row, row_bits_t'(w.data), "bimodal write");
    endfunction

    function void on_tag_write(int unsigned t, tage_wr_t w);
      on_write(RamTag + t, (int'(w.bank) << 8) | w.set, row_bits_t'(w.data), $sformatf(
               "table %0d write", t));
    endfunction

    function void on_tag_useful(int unsigned t, tage_useful_wr_t w);
      tage_useful_row_t row;
      row = useful[t][w.bank][w.set];
      for (int i = 0; i < TageWays; i++) if (w.mask[i]) row[i] = w.useful[i];
      on_write(RamTagUseful + t, (int'(w.bank) << 8) | w.set, row_bits_t'(row), $sformatf(
               "table %0d usefulness write", t));
    endfunction

    function void on_use_alt(logic inc);
      if (use_alt_due.size() == 0) begin
        report(ChkUseAlt, $sformatf("unexpected use-alternate update inc %0b", inc));
      end else begin
        bit want;
        want = use_alt_due.pop_front();
        if (want != inc)
          report(ChkUseAlt, $sformatf("use-alternate update: expected inc %0b, seen %0b", want, inc
                 ));
      end
      use_alt_changing();
      if (inc) use_alt = (use_alt == 4'd15) ? use_alt : use_alt + 4'd1;
      else use_alt = (use_alt == 4'd0) ? use_alt : use_alt - 4'd1;
    endfunction

    function void on_age();
      if (age_due == 0) report(ChkAge, "usefulness aging without a counter wrap");
      else age_due--;
      foreach (useful[t, b, s]) begin
        tage_useful_row_t aged;
        aged = useful[t][b][s];
        for (int w = 0; w < TageWays; w++) aged[w][age_low_plane?0 : 1] = 1'b0;
        if (useful[t][b][s] != '0) row_changing(RamTagUseful + t, (b << 8) | s);
        if (aged != useful[t][b][s]) log_useful(RamTagUseful + t, (b << 8) | s, -1);
        useful[t][b][s] = aged;
      end
      age_low_plane = !age_low_plane;
    endfunction

    // Pending operations of a row leave it as it is
    function bit pending_cancel(longint id);
      row_bits_t   prior;
      int unsigned ram;
      ram   = id >> 32;
      prior = get_row(ram, id & 32'hffff_ffff);
      return rows_equal(ram, projected(ram, id & 32'hffff_ffff), prior);
    endfunction

    // Every expected update happened, merged into no change, or was dropped
    function void final_check();
      foreach (pending[id]) begin
        row_bits_t   value;
        row_bits_t   prior;
        int unsigned ram;
        if (pending[id].ops.size() == 0 || pending_cancel(id)) continue;
        ram   = id >> 32;
        prior = get_row(ram, id & 32'hffff_ffff);
        value = projected(ram, id & 32'hffff_ffff);
        report(ChkEnd, $sformatf(
               "update never written: %s and %0d later, row %s would become %s",
               pending[id].ops[0].describe(),
               pending[id].ops.size() - 1,
               hex(
                   prior
               ),
               hex(
                   value
               )
               ));
      end
      if (use_alt_due.size() != 0)
        report(ChkEnd, $sformatf("%0d use-alternate updates never arrived", use_alt_due.size()));
      if (age_due != 0) report(ChkEnd, $sformatf("%0d aging pulses never arrived", age_due));
      if (train_ptr != commit_ptr)
        report(ChkEnd, $sformatf(
               "%0d committed blocks never reached training", commit_ptr - train_ptr));
      vpc_final();
      mpp.final_check();
    endfunction

    function void summary();
      string disabled;
      $display(
          "model: %0d blocks, %0d committed, %0d records trained, %0d table writes, %0d restarts, %0d squashed writes",
          stat_blocks, stat_commits, stat_trained, stat_writes, stat_restarts, stat_squashed_enq);
      $display(
          "model: %0d restarts after a context flush clear restored their block's return stack, %0d clears came after a restart with no FTQ write between",
          stat_restore_after_clear, stat_clear_after_restore);
      $display(
          "model: return-stack restores: %0d from the FTQ (pointer and top), %0d from the fetch generator (every entry), %0d of which gave back an entry below or above the top, reaching back up to %0d cycles",
          stat_ras_ftq_restores, stat_ras_full_restores, stat_ras_taken_back, stat_ras_reach);
      $display(
          "model: %0d requests in their block's transfer cycle (%0d mispredict flags recorded), %0d requests naming an unsent entry, %0d blocks matched only with enables other than those of the cycle after their lookup, %0d blocks with a conditional slot saw TAGE_EN change between s2 and s3",
          stat_transfer_requests, stat_transfer_flags, stat_unsent_requests, stat_stage_mixed,
          stat_tage_split);
      disabled = "";
      for (int i = 0; i < NumChecks; i++) begin
        if (!enabled[i])
          disabled = {disabled, " ", check_name(check_e'(i)), $sformatf("(%0d)", errors[i])};
      end
      if (disabled != "")
        $display("model: disabled groups with their would-be errors:%s", disabled);
      begin
        int unsigned open_ops;
        open_ops = 0;
        foreach (pending[id]) open_ops += pending[id].ops.size();
        $display("model: %0d training operations still pending", open_ops);
        $display("model: %0d tagged-table allocations into a way that held the tag", stat_tag_held);
        $display(
            "model: %0d bimodal steps and %0d tagged updates left out by their metadata, of which %0d and %0d would have changed the row as training reads it, %0d records with a tagged provider and a tagged alternate (%0d bimodal steps of them left out), %0d bimodal steps left out of record 2 or a slot that a correction made conditional",
            stat_bim_filtered, stat_tag_filtered, stat_bim_filtered_live, stat_tag_filtered_live,
            stat_tagged_alt, stat_bim_filtered_tagged_alt, stat_bim_filtered_unpredicted);
        $display(
            "model: %0d bimodal writes checked against the row as it stands (%0d on a row that changed after the lookup of their first block), %0d bimodal operations of committed blocks followed an older operation into its write (%0d of them with a left-out step that the row they took over would still take)",
            stat_bim_writes, stat_bim_moved, stat_bim_linked, stat_bim_linked_left);
        begin
          string tables;
          tables = "";
          for (int t = 0; t < NumTagged; t++) begin
            tables = {
              tables,
              $sformatf(
                  " T%0d %0d of %0d",
                  t + 1,
                  stat_tag_filtered_live_table[t],
                  stat_tag_filtered_table[t]
              )
            };
          end
          $display(
              "model: bimodal steps left out that would have changed the row, %0d of %0d under a bimodal provider and %0d of %0d under a tagged provider",
              stat_bim_filtered_live - stat_bim_filtered_tagged_live,
              stat_bim_filtered - stat_bim_filtered_tagged, stat_bim_filtered_tagged_live,
              stat_bim_filtered_tagged);
          $display("model: tagged updates left out that would have changed the row, per table:%s",
                   tables);
          $display(
              "model: %0d bimodal steps under a tagged provider, %0d of them on a counter that already pointed toward the outcome",
              stat_bim_under_tagged, stat_bim_weak_tagged);
        end
        $display(
            "model: %0d micro-BTB writes requested (%0d for the walk bit alone), %0d discarded by a context flush, %0d lookups of the start PC in the cycle after the request (%0d of a block that loops to itself) and %0d two cycles after it",
            stat_ubtb_requests, stat_ubtb_walk_only, stat_ubtb_discarded,
            stat_ubtb_pending_hits[0], stat_ubtb_self_lookups, stat_ubtb_pending_hits[1]);
        $display("model: %0d BTB operations left their row as it was", stat_btb_unchanged);
        $display(
            "model: %0d queue refusals removed %0d operations, %0d cycles with the train_drop bit",
            stat_refusals, stat_refused_ops, stat_drop_pulses);
        $display(
            "model: %0d ftq_refuse pulses (%0d with ftq_refuse_train, %0d with ftq_full_train), %0d cycles with a block offered and the FTQ not ready",
            stat_refuse_pulses, stat_refuse_train_pulses, stat_full_train_pulses,
            stat_offers_refused);
      end
      vpc_summary();
      mpp.summary();
      pf.summary();
    endfunction

    // -------------------------------------------------------------------------
    // VPC hooks, filled in by the VPC model
    // -------------------------------------------------------------------------

    virtual function void vpc_exit(model_snap snap, btb_entry_t e, inout block_pred_t r);
    endfunction

    virtual function void vpc_enq(model_snap snap, bit from_remainder, inout block_pred_t pred,
                                  input ftq_enq_t enq);
    endfunction

    virtual function void vpc_commit(model_entry entry, ftq_commit_t seen);
    endfunction

    virtual function void vpc_wait_offer(model_entry entry, logic ready);
    endfunction

    // A walked block written while a repair is on its way, which the repair removes
    virtual function void vpc_squashed_enq(model_snap snap, block_pred_t pred, pc_t start_pc);
    endfunction

    // A restart that a walk's drop asked for
    virtual function bit vpc_restart(restart_t seen);
      return 1'b0;
    endfunction

    virtual function void vpc_train(model_entry entry);
    endfunction

    // The training walk, not the ordinary BTB rules, trains the block's exit entry
    virtual function bit vpc_owns_exit(model_entry entry);
      return 1'b0;
    endfunction

    virtual function void vpc_events(events_t events);
    endfunction

    virtual function void on_vpc_lookup(vpc_lookup_t read);
    endfunction

    virtual function void vpc_final();
    endfunction

    virtual function void vpc_summary();
    endfunction

    // Called before a table row, usefulness row or the use-alternate counter changes
    virtual function void row_changing(int unsigned ram, int unsigned key);
    endfunction

    virtual function void use_alt_changing();
    endfunction

    // -------------------------------------------------------------------------
    // VPC slot geometry
    // -------------------------------------------------------------------------

    // Virtual slot k of an indirect branch: its region and bank
    function void vpc_slot(region_t r, int unsigned k, output region_t vr, output bank_t bank);
      vr   = model_vpc_region(r, k);
      bank = model_bank(vr, k[0]);
    endfunction
  endclass

endpackage
