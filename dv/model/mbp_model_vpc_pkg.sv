// Maracay-BPU reference model, VPC indirect unit

package mbp_model_vpc_pkg;

  import mbp_pkg::*;
  import mbp_model_pkg::*;

  // Old value of a row before a change in a given cycle
  typedef struct {
    longint unsigned cycle;
    row_bits_t       value;
  } row_change_t;

  // One lane of a walk's virtual-branch read, as the vpc_lookup net shows it
  typedef struct {
    longint unsigned cycle;
    region_t         region;
    offset_t         offset;
    hist_ckpt_t      hist;
    asid_t           asid;
    priv_t           priv;
    int unsigned     slot;
  } slot_read_t;

  localparam int unsigned RowChangesKept = 16;
  localparam int unsigned ReadsKept = 64;
  localparam int unsigned UseAltRam = 31;

  class mbp_model_vpc extends mbp_model;
    // Row values before recent changes, newest last
    row_change_t                    row_log[longint]                       [$];

    // Figures for the tests
    longint unsigned                worst_cycles                [VpcSlots] [2];
    longint unsigned                slot_walks                  [VpcSlots] [2];
    longint unsigned                stat_walk_blocks;
    longint unsigned                stat_overrides;
    longint unsigned                stat_fallbacks;
    longint unsigned                stat_correct;
    longint unsigned                stat_train_walks;
    longint unsigned                stat_found;
    longint unsigned                stat_new_targets;
    longint unsigned                stat_all_useful;
    longint unsigned                stat_moved_victims;
    longint unsigned                stat_same_cycle;
    longint unsigned                walk_pulses;
    longint unsigned                new_target_pulses;
    longint unsigned                stat_reset_targets;
    train_op                        open_targets                [       $];
    train_op                        placement;
    longint unsigned                stat_late_reads;
    longint unsigned                stat_observed_reads;
    slot_read_t                     reads                       [       $];
    string                          missing_reads;
    bit                             read_rows[longint];
    logic            [NumBanks-1:0] read_banks;
    longint unsigned                read_cycle;
    longint unsigned                stat_bank_writes;
    longint unsigned                over_bound                  [VpcSlots] [2];
    longint unsigned                over_stolen                 [VpcSlots] [2];
    longint unsigned                over_other_exit             [VpcSlots] [2];
    longint unsigned                over_unexplained            [VpcSlots] [2];
    longint unsigned                over_queued                 [VpcSlots] [2];
    longint unsigned                over_older_read             [VpcSlots] [2];
    longint unsigned                stat_queued;
    longint unsigned                stat_late_decisions;
    longint unsigned                stat_may_walk_lookups;
    longint unsigned                stat_walk_bit_lookups;
    longint unsigned                stat_repeat_lookups;
    longint unsigned                stat_repeat_walks;
    longint unsigned                stat_repeat_late;
    longint unsigned                stat_repeat_late_first;
    longint unsigned                bit_walks                   [VpcSlots];
    longint unsigned                bit_worst                   [VpcSlots];
    longint unsigned                steal_cycles                [       $];
    bank_t                          steal_banks                 [       $];

    // Entry that waits for its walk, with the lookup and shape it was written from
    longint                         wait_ptr;
    bit                             orphan_valid;
    model_snap                      orphan_snap;
    blk_shape_t                     orphan_shape;
    pc_t                            orphan_pc;
    model_snap                      wait_snap;
    bit                             wait_remainder;
    blk_shape_t                     wait_shape;
    bit                             finalising;
    bit                             wait_net_reported;
    pc_t                            drop_pc;
    longint unsigned                drop_cycle;
    longint unsigned                stat_waits;
    longint unsigned                stat_fins;
    longint unsigned                stat_fin_overrides;
    longint unsigned                stat_fin_drops;
    longint unsigned                stat_fin_ignored;
    longint unsigned                stat_squashed_overrides;
    longint unsigned                stat_squash_cycle_overrides;
    longint unsigned                stat_ready_waits;

    function new();
      super.new();
      foreach (worst_cycles[k, u]) begin
        worst_cycles[k][u]     = 0;
        slot_walks[k][u]       = 0;
        over_bound[k][u]       = 0;
        over_stolen[k][u]      = 0;
        over_other_exit[k][u]  = 0;
        over_unexplained[k][u] = 0;
        over_queued[k][u]      = 0;
        over_older_read[k][u]  = 0;
      end
      foreach (bit_walks[k]) begin
        bit_walks[k] = 0;
        bit_worst[k] = 0;
      end
      stat_may_walk_lookups       = 0;
      stat_walk_bit_lookups       = 0;
      stat_repeat_lookups         = 0;
      stat_repeat_walks           = 0;
      stat_repeat_late            = 0;
      stat_repeat_late_first      = 0;
      stat_walk_blocks            = 0;
      stat_overrides              = 0;
      stat_fallbacks              = 0;
      stat_correct                = 0;
      stat_train_walks            = 0;
      stat_found                  = 0;
      stat_new_targets            = 0;
      stat_all_useful             = 0;
      stat_moved_victims          = 0;
      stat_same_cycle             = 0;
      walk_pulses                 = 0;
      new_target_pulses           = 0;
      stat_reset_targets          = 0;
      stat_late_reads             = 0;
      stat_observed_reads         = 0;
      stat_bank_writes            = 0;
      stat_queued                 = 0;
      stat_late_decisions         = 0;
      missing_reads               = "";
      read_banks                  = '0;
      read_cycle                  = '1;
      wait_ptr                    = -1;
      wait_snap                   = null;
      orphan_valid                = 1'b0;
      finalising                  = 1'b0;
      wait_net_reported           = 1'b0;
      drop_cycle                  = '1;
      stat_waits                  = 0;
      stat_fins                   = 0;
      stat_fin_overrides          = 0;
      stat_fin_drops              = 0;
      stat_fin_ignored            = 0;
      stat_squashed_overrides     = 0;
      stat_squash_cycle_overrides = 0;
      stat_ready_waits            = 0;
    endfunction

    // Keep each lane of a walk's read with its cycle, and the rows and banks it reads
    virtual function void on_vpc_lookup(vpc_lookup_t read);
      if (read_cycle != cycle) begin
        read_rows.delete();
        read_banks = '0;
        read_cycle = cycle;
      end
      for (int lane = 0; lane < 2; lane++) begin
        slot_read_t r;
        region_t    vr;
        bank_t      bank;
        if (!read.valid[lane]) continue;
        vpc_slot(read.region, read.slot[lane], vr, bank);
        read_banks[bank]                                             = 1'b1;
        read_rows[row_id(RamBtb, btb_key(bank, vr))]                 = 1'b1;
        read_rows[row_id(RamBtbUseful, btb_key(bank, vr))]           = 1'b1;
        read_rows[row_id(RamBim, (int'(bank)<<8)|model_bim_row(vr))] = 1'b1;
        for (int unsigned t = 0; t < NumTagged; t++) begin
          int unsigned key;
          key = (int'(bank) << 8) | model_tage_set(vr, read.hist, t);
          read_rows[row_id(RamTag+t, key)] = 1'b1;
          read_rows[row_id(RamTagUseful+t, key)] = 1'b1;
        end
        r.cycle  = cycle;
        r.region = read.region;
        r.offset = read.offset;
        r.hist   = read.hist;
        r.asid   = read.asid;
        r.priv   = read.priv;
        r.slot   = read.slot[lane];
        reads.push_back(r);
      end
      while (reads.size() > ReadsKept) void'(reads.pop_front());
    endfunction

    // A block that may walk reads slot 1 on lane 1 beside its lookup with vpc_active set, and
    // no other lookup does. A lookup refused by a steal is not checked.
    function void check_slot1(model_snap snap, bit refused, logic active);
      bit      beside;
      bit      other;
      offset_t offset;
      offset_t want;
      if (!enabled[ChkVpc]) return;
      beside = 1'b0;
      other  = 1'b0;
      foreach (reads[i]) begin
        if (reads[i].cycle != cycle || reads[i].slot != 1) continue;
        if (snap != null && reads[i].region == snap.req.region && reads[i].hist == snap.req.hist &&
            reads[i].asid == snap.req.asid && reads[i].priv == snap.req.priv) begin
          beside = 1'b1;
          offset = reads[i].offset;
        end else other = 1'b1;
      end
      if (snap != null) snap.slot1_read = beside;
      if (refused) return;
      if (snap != null && snap.may_walk) begin
        stat_may_walk_lookups++;
        if (snap.ubtb_hit && snap.ubtb_walk && !(snap.s1_shape.exit_kind == ExitTaken &&
                                                 snap.s1_shape.exit_branch &&
                                                 snap.s1_shape.exit_type inside {BrInd, BrICall}))
          stat_walk_bit_lookups++;
        if (snap.walk_repeat) stat_repeat_lookups++;
        if (!beside)
          report(ChkVpc, $sformatf(
                 "lookup of %h may walk (micro-BTB %s, walk bit %0b%s) but slot 1 was not read beside it",
                 make_pc(
                     snap.req.region, snap.req.start_offset
                 ),
                 snap.ubtb_hit ? "hit" : "miss",
                 snap.ubtb_walk,
                 snap.walk_repeat ? ", repeat" : ""
                 ));
        want = (snap.ubtb_hit && snap.s1_shape.exit_kind == ExitTaken) ?
            snap.s1_shape.exit_offset : '0;
        if (beside && offset != want)
          report(ChkVpc, $sformatf(
                 "slot-1 read beside the lookup of %h has offset %0d, expected %0d",
                 make_pc(
                     snap.req.region, snap.req.start_offset
                 ),
                 offset,
                 want
                 ));
        if (active !== 1'b1)
          report(ChkVpc, $sformatf(
                 "lookup of %h may walk, and vpc_active is %b",
                 make_pc(
                     snap.req.region, snap.req.start_offset
                 ),
                 active
                 ));
      end else if (beside) begin
        report(ChkVpc, $sformatf(
               "slot 1 read beside the lookup of %h, which may not walk (micro-BTB %s, walk bit %0b)",
               make_pc(
                   snap.req.region, snap.req.start_offset
               ),
               snap.ubtb_hit ? "hit" : "miss",
               snap.ubtb_walk
               ));
      end
      if (other) report(ChkVpc, "slot 1 read without a lookup of its block in the same cycle");
    endfunction

    // Keep the banks that training takes from the lookup
    function void on_steal(bank_steal_t steal);
      if (!steal.valid) return;
      steal_cycles.push_back(cycle);
      steal_banks.push_back(steal.bank);
      while (steal_cycles.size() > ReadsKept) begin
        void'(steal_cycles.pop_front());
        void'(steal_banks.pop_front());
      end
    endfunction

    // Cycles from the block's lookup up to two before the decision in which training took
    // a bank of the walk's pair
    function int unsigned pair_steals(model_snap snap, longint unsigned decided);
      int unsigned count;
      count = 0;
      foreach (steal_cycles[i]) begin
        if (steal_cycles[i] < snap.cycle || steal_cycles[i] + 2 > decided) continue;
        if ((steal_banks[i] >> 1) == (snap.req.bank >> 1)) count++;
      end
      return count;
    endfunction

    // Cycle of the newest read of slot k by the walk of the snapshot's block, or -1
    function longint slot_read_cycle(model_snap snap, int unsigned k);
      for (int i = reads.size() - 1; i >= 0; i--) begin
        if (reads[i].cycle < snap.cycle) break;
        if (reads[i].slot == k && reads[i].region == snap.req.region &&
            reads[i].hist == snap.req.hist && reads[i].asid == snap.req.asid &&
            reads[i].priv == snap.req.priv)
          return reads[i].cycle;
      end
      return -1;
    endfunction

    // An older walk read a pair in the cycle of the snapshot's lookup, which keeps slot 1 from
    // being read beside it
    function bit older_walk_read(model_snap snap);
      foreach (reads[i]) begin
        if (reads[i].cycle == snap.cycle &&
            (reads[i].region != snap.req.region || reads[i].hist != snap.req.hist))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit vpc_on();
      return enabled[ChkVpc] && cfg.vpc_en;
    endfunction

    // CTRL.VPC_EN as the walk's start saw it. A block is written one cycle after it leaves
    // s2, where its walk starts, and a waiting entry's walk has started by definition.
    bit vpc_en_last;

    function bit vpc_on_at_start();
      return enabled[ChkVpc] && (finalising || vpc_en_last);
    endfunction

    // -------------------------------------------------------------------------
    // Rows as of a past cycle
    // -------------------------------------------------------------------------

    function longint row_id(int unsigned ram, int unsigned key);
      return (longint'(ram) << 32) | key;
    endfunction

    virtual function void row_changing(int unsigned ram, int unsigned key);
      longint      id;
      row_change_t change;
      id = row_id(ram, key);
      if (read_cycle == cycle) note_walk_cycle_write(ram, key, id);
      change.cycle = cycle;
      change.value = get_row(ram, key);
      row_log[id].push_back(change);
      if (row_log[id].size() > RowChangesKept) void'(row_log[id].pop_front());
    endfunction

    virtual function void use_alt_changing();
      row_change_t change;
      longint      id;
      id           = row_id(UseAltRam, 0);
      change.cycle = cycle;
      change.value = row_bits_t'(use_alt);
      row_log[id].push_back(change);
      if (row_log[id].size() > RowChangesKept) void'(row_log[id].pop_front());
    endfunction

    // The value a read saw at the start of cycle c, before that cycle's writes
    function row_bits_t row_at(int unsigned ram, int unsigned key, longint unsigned c);
      row_bits_t value;
      longint    id;
      id    = row_id(ram, key);
      value = (ram == UseAltRam) ? row_bits_t'(use_alt) : get_row(ram, key);
      if (!row_log.exists(id)) return value;
      for (int i = row_log[id].size() - 1; i >= 0; i--) begin
        if (row_log[id][i].cycle < c) break;
        value = row_log[id][i].value;
      end
      return value;
    endfunction

    // A write in a cycle in which a walk reads. Training writes no RAM bank that the walk
    // reads, and a flop write to a row the walk reads is seen by the walk only later.
    function void note_walk_cycle_write(int unsigned ram, int unsigned key, longint id);
      bit in_ram;
      in_ram = ram == RamBtb || ram == RamBim || (ram >= RamTag && ram < RamTag + NumTagged);
      if (in_ram && !flush_clearing && read_banks[key>>8]) begin
        stat_bank_writes++;
        report(ChkVpc, $sformatf(
               "training writes ram %0d bank %0d row %0d in a cycle a walk reads that bank",
               ram,
               key >> 8,
               key & 255
               ));
      end
      if (read_rows.exists(id)) begin
        stat_same_cycle++;
        if (verbose)
          note($sformatf("ram %0d row %0h written in the cycle a walk reads it", ram, key));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Prediction walk
    // -------------------------------------------------------------------------

    // Cycle in which slot k reads its rows, counting the block's lookup cycle as 0
    function int unsigned read_delay(int unsigned k);
      return (k < 2) ? 0 : k / 2;
    endfunction

    function int unsigned btb_key(bank_t bank, region_t vr);
      return (int'(bank) << 8) | model_btb_set(vr);
    endfunction

    // Way of slot k's entry for a branch at offset o, or -1. Slot 0 is the branch's own
    // entry and the others are BrVirt entries.
    function int virtual_way(row_bits_t row, int unsigned k, region_t vr, offset_t o, asid_t asid,
                             priv_t priv);
      btb_entry_t [BtbWays-1:0] ways;
      logic       [BtbWays-1:0] valid;
      {ways, valid} = row[BtbWays*($bits(btb_entry_t)+1)-1:0];
      for (int w = 0; w < BtbWays; w++) begin
        if (valid[w] && (ways[w].btype == BrVirt) == (k != 0) && ways[w].tag == model_btb_tag(
                vr
            ) && ways[w].asid == asid && ways[w].priv == priv && ways[w].offset == o)
          return w;
      end
      return -1;
    endfunction

    function btb_entry_t way_entry(row_bits_t row, int w);
      btb_entry_t [BtbWays-1:0] ways;
      logic       [BtbWays-1:0] valid;
      {ways, valid} = row[BtbWays*($bits(btb_entry_t)+1)-1:0];
      return ways[w];
    endfunction

    // TAGE prediction of a virtual branch from the rows as of cycle c
    function tage_pred_t virtual_tage(region_t vr, bank_t bank, hist_ckpt_t h, offset_t o,
                                      longint unsigned c, bit own_lookup = 1'b0);
      model_snap  view;
      row_bits_t  value;
      tage_pred_t p;
      view            = new();
      view.req        = '0;
      view.req.region = vr;
      view.req.hist   = h;
      view.req.bank   = bank;
      value           = row_at(RamBim, (int'(bank) << 8) | model_bim_row(vr), c);
      view.bim        = value[$bits(bim_row_t)-1:0];
      for (int unsigned t = 0; t < NumTagged; t++) begin
        int unsigned key;
        key                = (int'(bank) << 8) | model_tage_set(vr, h, t);
        value              = row_at(RamTag + t, key, c);
        view.tag_row[t]    = value[$bits(tage_row_t)-1:0];
        value              = row_at(RamTagUseful + t, key, c);
        view.useful_row[t] = value[$bits(tage_useful_row_t)-1:0];
      end
      value        = row_at(UseAltRam, 0, c);
      view.use_alt = value[UseAltWidth-1:0];

      // Each slot takes TAGE_EN as it stands in the cycle after its read, and slot 0 as its
      // block's s2 took it
      if (!own_lookup) tage_override = cfg_at(c + 1).tage_en;
      p             = tage_predict(view, o);
      tage_override = -1;
      return p;
    endfunction

    // Target that s2 gave the walk's branch: the micro-BTB's when it cached the same indirect
    // exit, the BTB's otherwise. A remainder was never looked up in the micro-BTB.
    function pc_t provisional_target(model_snap snap, btb_entry_t e, pc_t start_pc);
      blk_shape_t shape;
      shape = snap.s1_shape;
      if (snap.ubtb_hit && !snap.repeated && pc_offset(
              start_pc
          ) == snap.req.start_offset && shape.exit_kind == ExitTaken && shape.exit_branch &&
              shape.exit_offset == e.offset && shape.exit_type inside {BrInd, BrICall})
        return shape.target;
      return e.target;
    endfunction

    // Walk the virtual slots of an indirect exit and set the block's target. Slot 0 is the
    // exit's own entry, so it always hits, and its target stands when no slot wins. A walk
    // whose slots up to the winner are not all decided by the FTQ write leaves the block
    // waiting with the provisional target and zero metadata.
    virtual function void vpc_exit(model_snap snap, btb_entry_t e, inout block_pred_t r);
      vpc_meta_t       meta;
      bit              decided;
      longint unsigned observed;
      longint unsigned late;
      if (!vpc_on_at_start()) return;

      // A repeat taken with VPC_EN clear at s1 starts no walk and keeps the target of s2
      if (!finalising && snap.walk_repeat && !snap.may_walk) begin
        r.block.target = provisional_target(snap, e, r.block.start_pc);
        return;
      end
      meta           = '0;
      meta.valid     = 1'b1;
      missing_reads  = "";
      decided        = 1'b1;
      observed       = 0;
      late           = 0;
      r.block.target = e.target;
      for (int unsigned k = 0; k < VpcSlots; k++) begin
        region_t         vr;
        bank_t           bank;
        longint unsigned c;
        row_bits_t       row;
        int              way;
        tage_pred_t      p;
        vpc_slot(snap.req.region, k, vr, bank);

        // Slot 0 comes with the block's own lookup, the others from the walk's reads
        c = snap.cycle;
        if (k != 0) begin
          longint seen_cycle;
          seen_cycle = slot_read_cycle(snap, k);
          if (seen_cycle < 0) begin
            missing_reads = {missing_reads, $sformatf(" %0d", k)};
            c = snap.cycle + read_delay(k);
            decided = 1'b0;
          end else begin
            observed++;
            if (seen_cycle > snap.cycle + read_delay(k)) late++;
            c = seen_cycle;
            if (seen_cycle + 2 > cycle) decided = 1'b0;
          end
        end
        row = row_at(RamBtb, btb_key(bank, vr), c);
        way = (k == 0) ? 0 : virtual_way(row, k, vr, e.offset, snap.req.asid, snap.req.priv);
        p = virtual_tage(vr, bank, snap.req.hist, e.offset, c, k == 0);
        meta.provider[k] = p.provider;
        meta.provider_taken[k] = p.provider_taken;
        meta.btb_hit[k] = way >= 0;
        if (p.taken && way >= 0) begin
          meta.win      = 1'b1;
          meta.win_slot = VpcSlotWidth'(k);
          if (k != 0) r.block.target = way_entry(row, way).target;
          break;
        end
      end

      // Leave the decision to the finalise write
      if (!decided && !finalising) begin
        r.waiting      = 1'b1;
        r.block.target = provisional_target(snap, e, r.block.start_pc);
        r.vpc          = '0;
        missing_reads  = "";
        return;
      end
      if (!trial) begin
        stat_observed_reads += observed;
        stat_late_reads += late;
      end
      r.vpc = meta;
    endfunction

    // Compare the walk's metadata and time the decision
    virtual function void vpc_enq(model_snap snap, bit from_remainder, inout block_pred_t pred,
                                  input ftq_enq_t enq);
      vpc_meta_t want;
      vpc_meta_t seen;
      want = pred.vpc;
      seen = enq.meta.vpc;
      if (!enabled[ChkVpc]) return;
      check_wait(pred.waiting, enq);
      if (!pred.waiting && enq_wait === 1'b1) begin
        wait_ptr       = enq_ptr;
        wait_snap      = snap;
        wait_remainder = from_remainder;
        wait_shape     = pred.shape;
      end

      // A waiting entry carries zero metadata until its finalise write
      orphan_valid = 1'b0;
      if (pred.waiting) begin
        stat_walk_blocks++;
        stat_waits++;
        if (seen != '0)
          report(ChkVpc, $sformatf(
                 "block %0d at %h: walk metadata %s on an entry that waits for its walk",
                 enq_ptr,
                 enq.block.start_pc,
                 vpc_text(
                     seen
                 )
                 ));
        if (waiting_entry() != null)
          report(ChkVpc, $sformatf(
                 "block %0d at %h: a second entry waits while block %0d waits",
                 enq_ptr,
                 enq.block.start_pc,
                 wait_ptr
                 ));
        wait_ptr       = enq_ptr;
        wait_snap      = snap;
        wait_remainder = from_remainder;
        wait_shape     = pred.shape;
        pred.vpc       = '0;
        return;
      end
      if (!want.valid) begin
        if (seen.valid)
          report(ChkVpc, $sformatf(
                 "block %0d at %h: walk metadata %s where no walk was expected",
                 enq_ptr,
                 enq.block.start_pc,
                 vpc_text(
                     seen
                 )
                 ));
        pred.vpc = seen;
        return;
      end
      stat_walk_blocks++;
      if (missing_reads != "")
        report(ChkVpc, $sformatf(
               "block %0d at %h: the walk never read slots%s on vpc_lookup",
               enq_ptr,
               enq.block.start_pc,
               missing_reads
               ));
      if (snap.s1_shape.target != pred.block.target) stat_overrides++;
      if (!want.win) stat_fallbacks++;
      want = mask_after_winner(want, seen);
      pred.vpc = want;
      if (want != seen) begin
        report(ChkVpc, $sformatf(
               "block %0d at %h: expected walk %s, seen %s",
               enq_ptr,
               enq.block.start_pc,
               vpc_text(
                   want
               ),
               vpc_text(
                   enq.meta.vpc
               )
               ));
        pred.vpc = enq.meta.vpc;
      end
      if (want.win && !from_remainder) time_walk(snap, want, enq_ptr, enq.block.start_pc);
    endfunction

    // The early-write flag against the model's decision state. Without the ftq_enq_wait net
    // the check can only run where the model expects no wait.
    function void check_wait(bit want, ftq_enq_t enq);
      if ($isunknown(enq_wait)) begin
        if (want && !wait_net_reported) begin
          wait_net_reported = 1'b1;
          report(ChkVpc, $sformatf(
                 "block %0d at %h: the walk has not decided at the FTQ write, and ftq_enq_wait is unknown (reported once)",
                 enq_ptr,
                 enq.block.start_pc
                 ));
        end
        return;
      end
      if (enq_wait != want)
        report(ChkVpc, $sformatf(
               "block %0d at %h: expected ftq_enq_wait %0b, seen %0b",
               enq_ptr,
               enq.block.start_pc,
               want,
               enq_wait
               ));
    endfunction

    // Slots after the winner were not needed, so only the walk up to it is compared
    function vpc_meta_t mask_after_winner(vpc_meta_t want, vpc_meta_t seen);
      int unsigned last;
      last = want.win ? want.win_slot : VpcSlots - 1;
      for (int unsigned k = last + 1; k < VpcSlots; k++) begin
        want.provider[k]       = seen.provider[k];
        want.provider_taken[k] = seen.provider_taken[k];
        want.btb_hit[k]        = seen.btb_hit[k];
      end
      return want;
    endfunction

    // Decision cycle of a walk that won, in this cycle, counted from its block's lookup as 1.
    // Every walk reads slot 1 beside its lookup and starts in the next cycle.
    function void time_walk(model_snap snap, vpc_meta_t want, longint unsigned ptr, pc_t start_pc);
      longint unsigned from_lookup;
      int unsigned     warm;
      int unsigned     bound;
      int unsigned     stolen;
      longint          start;
      longint          expected;
      bit              beside;
      bit              queued;
      bit              bit_hit;
      from_lookup = cycle - snap.cycle + 1;
      warm        = snap.ubtb_hit;
      bound       = (want.win_slot + 2) / 2 + 2;
      beside      = slot_read_cycle(snap, 1) == longint'(snap.cycle);
      start       = slot_read_cycle(snap, 2);
      queued      = start > longint'(snap.cycle) + 1;
      if (queued) stat_queued++;
      slot_walks[want.win_slot][warm]++;
      if (from_lookup > worst_cycles[want.win_slot][warm])
        worst_cycles[want.win_slot][warm] = from_lookup;

      // Walks whose micro-BTB entry gives another exit and has the walk bit set
      bit_hit = snap.ubtb_hit && snap.ubtb_walk &&
          !(snap.s1_shape.exit_kind == ExitTaken && snap.s1_shape.exit_branch &&
            snap.s1_shape.exit_type inside {BrInd, BrICall});
      if (bit_hit) begin
        bit_walks[want.win_slot]++;
        if (from_lookup > bit_worst[want.win_slot]) bit_worst[want.win_slot] = from_lookup;
      end
      if (snap.walk_repeat) begin
        stat_repeat_walks++;
        if (from_lookup > bound) stat_repeat_late++;
        if (from_lookup + 2 > bound) stat_repeat_late_first++;
      end

      expected = longint'(snap.cycle) + (want.win_slot + 2) / 2 + 1;
      if (!beside || longint'(cycle) > expected ||
          (want.win_slot >= 2 && start != longint'(snap.cycle) + 1)) begin
        stat_late_decisions++;
        report(ChkVpc, $sformatf(
               "block %0d at %h: slot %0d decided in cycle %0d, looked up in %0d, slot 1 %s beside the lookup, slot 2 read in %0d, so the guide gives cycle %0d",
               ptr,
               start_pc,
               want.win_slot + 1,
               cycle,
               snap.cycle,
               beside ? "read" : "not read",
               start,
               expected
               ));
      end

      // Name the cause of a decision past the bound counted from the lookup
      if (from_lookup > bound) begin
        bit other_exit;
        stolen = pair_steals(snap, cycle);
        other_exit = snap.ubtb_hit && !(snap.s1_shape.exit_kind == ExitTaken &&
                                        snap.s1_shape.exit_branch &&
                                        snap.s1_shape.exit_type inside {BrInd, BrICall});
        over_bound[want.win_slot][warm]++;
        if (queued) over_queued[want.win_slot][warm]++;
        else if (!beside && older_walk_read(snap)) over_older_read[want.win_slot][warm]++;
        else if (stolen != 0) over_stolen[want.win_slot][warm]++;
        else if (other_exit) over_other_exit[want.win_slot][warm]++;
        else over_unexplained[want.win_slot][warm]++;
        if (!queued)
          $display(
              "model: vpc: block %0d at %h: slot %0d decided in cycle %0d, bound %0d, %s, training took a bank of the pair in %0d cycle(s) of the walk (cycle %0d)",
              ptr,
              start_pc,
              want.win_slot + 1,
              from_lookup,
              bound,
              !warm ? "micro-BTB miss" :
                   other_exit ? "micro-BTB entry with another exit" :
                   "micro-BTB entry with the indirect exit",
              stolen,
              cycle
          );
      end
    endfunction

    // -------------------------------------------------------------------------
    // Waiting entry
    // -------------------------------------------------------------------------

    // The live entry that waits for its walk, or null once a squash or a finalise removed it
    function model_entry waiting_entry();
      model_entry entry;
      if (wait_ptr < 0 || longint'(enq_ptr) <= wait_ptr) return null;
      entry = ftq[wait_ptr%FtqDepth];
      if (entry == null || entry.ptr != wait_ptr || !entry.waiting) return null;
      return entry;
    endfunction

    // Count the cycles in which the fetch port could take the waiting entry
    virtual function void vpc_wait_offer(model_entry entry, logic ready);
      if (ready) stat_ready_waits++;
    endfunction

    // The finalise write: confirm, override or drop the waiting entry
    function void on_fin(ftq_fin_t fin, logic flush);
      model_entry entry;
      entry = waiting_entry();
      if (entry == null) begin
        // The FTQ ignores a decision that meets a repair squash
        if (restarts.size() != 0) begin
          stat_fin_ignored++;
          if (verbose)
            note($sformatf(
                 "finalise write to %h (redirect %0b drop %0b) under a repair",
                 fin.target,
                 fin.redirect,
                 fin.drop
                 ));
          squashed_override(fin);
          return;
        end
        report(ChkVpc, $sformatf(
               "finalise write (valid %0b drop %0b) while no entry waits", fin.valid, fin.drop));
        return;
      end
      if (fin.drop === 1'b1) begin
        if (fin.valid === 1'b1)
          report(ChkVpc, $sformatf("block %0d: finalise write with both valid and drop", entry.ptr
                 ));
        if (flush !== 1'b1)
          report(ChkVpc, $sformatf("block %0d: finalise drop without a context flush", entry.ptr));
        drop_waiting(entry);
        return;
      end
      finalise(entry, fin);
    endfunction

    // Keep a waiting block that a repair removes at once, for its override
    virtual function void vpc_squashed_enq(model_snap snap, block_pred_t pred, pc_t start_pc);
      if (!pred.waiting && enq_wait !== 1'b1) return;
      orphan_valid = 1'b1;
      orphan_snap  = snap;
      orphan_shape = pred.shape;
      orphan_pc    = start_pc;
    endfunction

    // An override in the cycle of a repair request still writes the micro-BTB, as a block that
    // s3 writes in that cycle does, although the repair removes its entry. In the squash cycle
    // after it the FTQ refuses every write, and the override writes nothing. The squash cycle
    // of an earlier request wins over a new request in the same cycle. The block may have been
    // written before the request or under an earlier one.
    function void squashed_override(ftq_fin_t fin);
      model_entry entry;
      blk_shape_t shape;
      bit         squash_cycle;
      if (fin.valid !== 1'b1 || fin.redirect !== 1'b1) return;
      squash_cycle = 1'b0;
      foreach (restarts[i]) if (restarts[i].req_cycle + 1 == cycle) squash_cycle = 1'b1;
      if (squash_cycle || restarts[restarts.size()-1].req_cycle != cycle) begin
        stat_squash_cycle_overrides++;
        return;
      end
      if (orphan_valid) begin
        orphan_valid = 1'b0;
        shape        = orphan_shape;
        shape.target = fin.target;
        ubtb_write(orphan_snap, shape, orphan_pc, orphan_snap.repeated, 1'b1, 1'b1);
        stat_squashed_overrides++;
        return;
      end
      if (wait_ptr < 0 || wait_snap == null) return;
      entry = ftq[wait_ptr%FtqDepth];
      if (entry == null || entry.ptr != wait_ptr || !entry.waiting) return;
      entry.waiting = 1'b0;
      shape         = wait_shape;
      shape.target  = fin.target;
      ubtb_write(wait_snap, shape, entry.block.start_pc, wait_remainder || wait_snap.repeated, 1'b1,
                 1'b1);
      stat_squashed_overrides++;
    endfunction

    function void finalise(model_entry entry, ftq_fin_t fin);
      block_pred_t pred;
      vpc_meta_t   want;
      blk_shape_t  shape;
      pc_t         provisional;
      bit          redirect;
      provisional = entry.block.target;
      finalising  = 1'b1;
      stage_fixed = 1'b1;
      stage       = entry.stage;
      pred        = form_block(wait_snap, pc_offset(entry.block.start_pc), entry.ras.top, 1'b1);
      stage_fixed = 1'b0;
      finalising  = 1'b0;

      // Walk result against the finalise write
      if (!pred.vpc.valid) begin
        report(ChkVpc, $sformatf(
               "block %0d at %h: finalise write for a block whose exit is not walked",
               entry.ptr,
               entry.block.start_pc
               ));
        want = fin.vpc;
      end else begin
        if (missing_reads != "")
          report(ChkVpc, $sformatf(
                 "block %0d at %h: the walk never read slots%s on vpc_lookup",
                 entry.ptr,
                 entry.block.start_pc,
                 missing_reads
                 ));
        want = mask_after_winner(pred.vpc, fin.vpc);
        if (want != fin.vpc)
          report(ChkVpc, $sformatf(
                 "block %0d at %h: expected finalised walk %s, seen %s",
                 entry.ptr,
                 entry.block.start_pc,
                 vpc_text(
                     want
                 ),
                 vpc_text(
                     fin.vpc
                 )
                 ));
        if (pred.block.target != fin.target)
          report(ChkEnq, $sformatf(
                 "block %0d at %h: expected finalised target %h, seen %h",
                 entry.ptr,
                 entry.block.start_pc,
                 pred.block.target,
                 fin.target
                 ));
        if ((pred.block.target != provisional) != fin.redirect)
          report(ChkVpc, $sformatf(
                 "block %0d at %h: walk target %h against provisional %h, expected redirect %0b, seen %0b",
                 entry.ptr,
                 entry.block.start_pc,
                 pred.block.target,
                 provisional,
                 pred.block.target != provisional,
                 fin.redirect
                 ));
        if (!want.win) stat_fallbacks++;
        if (want.win && !wait_remainder)
          time_walk(wait_snap, want, entry.ptr, entry.block.start_pc);
      end

      // Follow the unit from here, so one fault is reported once
      redirect           = fin.redirect;
      entry.block.target = fin.target;
      entry.block_sent   = entry.block;
      entry.vpc          = (want == fin.vpc) ? want : fin.vpc;
      entry.waiting      = 1'b0;
      entry.fin_cycle    = cycle;
      stat_fins++;
      if (!redirect) return;

      // Override: the entries behind it go, and prediction restarts at the walk target
      stat_overrides++;
      stat_fin_overrides++;
      remove_after(entry, 1'b1);
      shape        = wait_shape;
      shape.target = fin.target;
      ubtb_write(wait_snap, shape, entry.block.start_pc, wait_remainder || wait_snap.repeated, 1'b1,
                 1'b1);
      if (verbose) note($sformatf("walk of block %0d overrides to %h", entry.ptr, fin.target));
    endfunction

    // A context flush during the wait removes the entry and every entry behind it, and the
    // block is predicted again from its start PC and history
    function void drop_waiting(model_entry entry);
      stat_fin_drops++;
      remove_after(entry, 1'b0);
      entry.waiting = 1'b0;
      drop_pc       = entry.block.start_pc;
      drop_cycle    = cycle;
      if (verbose) note($sformatf("walk of block %0d dropped by a context flush", entry.ptr));
    endfunction

    // Remove the entries behind the waiting one (and the entry itself without keep), and put
    // the speculative state after it (or before it)
    function void remove_after(model_entry entry, bit keep);
      hist_exit_t ex;
      enq_ptr = keep ? entry.ptr + 1 : entry.ptr;
      if (fetch_ptr > enq_ptr) fetch_ptr = enq_ptr;
      remainder_due = 1'b0;
      lookups.delete();
      if (!spec_hist.restore(entry.hist_count, entry.hist_path))
        report(ChkHist, $sformatf("history of block %0d is no longer held", entry.ptr));
      spec_ras.tos = entry.ras.tos;
      next_asid    = entry.block.asid;
      next_priv    = entry.block.priv;
      if (!keep) begin
        next_pc = entry.block.start_pc;
        return;
      end
      ex = exit_hist(entry.block);
      if (ex.taken) spec_hist.apply_exit(ex.br_pc, ex.target);
      spec_ras.move(exit_action(entry.block).op);
      next_pc = entry.block.target;
    endfunction

    // The restart of the walked block after a drop
    virtual function bit vpc_restart(restart_t seen);
      if (drop_cycle == '1 || cycle > drop_cycle + 4 || seen.pc != drop_pc) return 1'b0;
      drop_cycle = '1;
      return 1'b1;
    endfunction

    function string vpc_text(vpc_meta_t m);
      string text;
      if (!m.valid) return "none";
      text = m.win ? $sformatf("slot %0d", m.win_slot) : "no winner";
      for (int unsigned k = 0; k < VpcSlots; k++)
      text = {
        text, $sformatf(" %0d:%0d%0b%0b", k, m.provider[k], m.provider_taken[k], m.btb_hit[k])
      };
      return text;
    endfunction

    virtual function void vpc_commit(model_entry entry, ftq_commit_t seen);
      if (!enabled[ChkVpc]) return;
      if (entry.vpc.valid && seen.meta.vpc != entry.vpc)
        report(ChkVpc, $sformatf(
               "committed block %0d: expected walk %s, seen %s",
               entry.ptr,
               vpc_text(
                   entry.vpc
               ),
               vpc_text(
                   seen.meta.vpc
               )
               ));
    endfunction

    // -------------------------------------------------------------------------
    // Training walk
    // -------------------------------------------------------------------------

    // Slot 0 is the exit's own BTB entry, so a walked exit trains it through the walk only
    virtual function bit vpc_owns_exit(model_entry entry);
      ftq_rec_t rec;
      if (!vpc_on() || !entry.vpc.valid || entry.block.exit_kind != ExitTaken ||
          entry.block.exit_rec == RecNone)
        return 1'b0;
      rec = entry.block.rec[entry.block.exit_rec];
      return rec.valid && !rec.false_hit && rec.btype inside {BrInd, BrICall};
    endfunction

    // Decided at hand-over from the rows with every earlier operation applied, so a
    // walk sees the writes of the walks before it
    virtual function void vpc_train(model_entry entry);
      ftq_block_t       blk;
      ftq_rec_t         rec;
      int               exit_rec;
      region_t          region;
      pc_t              target;
      int               found;
      int               ways     [VpcSlots];
      logic       [1:0] use_count[VpcSlots];
      pc_t              targets  [VpcSlots];
      blk = entry.block;
      if (!vpc_owns_exit(entry)) return;
      exit_rec = blk.exit_rec;
      rec      = blk.rec[exit_rec];
      region   = pc_region(blk.start_pc);
      target   = blk.target;

      // A correct prediction trains the slot that gave it, slot 0 when no slot won
      if (!entry.resolve[exit_rec].mispredict) begin
        stat_correct++;
        train_slot(entry, rec, entry.vpc.win ? entry.vpc.win_slot : 0, target, 1'b1);
        return;
      end

      // Read the eight virtual entries
      stat_train_walks++;
      found = -1;
      for (int unsigned k = 0; k < VpcSlots; k++) begin
        region_t                                     vr;
        bank_t                                       bank;
        row_bits_t                                   row;
        row_bits_t                                   useful_row;
        logic      [BtbWays-1:0][BtbUsefulWidth-1:0] counts;
        vpc_slot(region, k, vr, bank);
        row          = projected(RamBtb, btb_key(bank, vr));
        useful_row   = projected(RamBtbUseful, btb_key(bank, vr));
        counts       = useful_row[BtbWays*BtbUsefulWidth-1:0];
        ways[k]      = virtual_way(row, k, vr, rec.offset, blk.asid, blk.priv);
        use_count[k] = (ways[k] >= 0) ? counts[ways[k]] : 2'd0;
        targets[k]   = (ways[k] >= 0) ? way_entry(row, ways[k]).target : '0;
        if (found < 0 && ways[k] >= 0 && targets[k] == target) found = k;
      end
      if (verbose) begin
        string text;
        text = "";
        for (int k = 0; k < VpcSlots; k++)
        text = {text, (ways[k] < 0) ? " -" : $sformatf(" %h/%0d", targets[k], use_count[k])};
        note($sformatf(
             "block %0d at %h: training walk for %h reads%s", entry.ptr, blk.start_pc, target, text
             ));
      end
      if (found >= 0) begin
        stat_found++;
        train_slot(entry, rec, found, target, 1'b0);
        return;
      end

      // New target: least useful slot, ties to the highest
      begin
        int victim;
        bit all_useful;
        victim     = VpcSlots - 1;
        all_useful = 1'b1;
        for (int k = VpcSlots - 1; k >= 0; k--) begin
          if (use_count[k] < use_count[victim]) victim = k;
          if (use_count[k] == 0) all_useful = 1'b0;
        end
        stat_new_targets++;
        if (verbose)
          note($sformatf(
               "block %0d at %h: new target %h of the %s at %0d into virtual slot %0d%s",
               entry.ptr,
               blk.start_pc,
               target,
               rec.btype.name(),
               rec.offset,
               victim,
               all_useful ? ", all eight useful" : ""
               ));

        // Place the target in the victim first, then lower the other slots
        place_target(entry, rec, region, victim, target);
        open_targets.push_back(placement);
        raise_slot(entry, rec, victim, target);
        if (all_useful) begin
          stat_all_useful++;
          for (int unsigned k = 0; k < VpcSlots; k++) begin
            if (k != victim) useful_op(entry, region, k, ways[k], OpBtbUsefulDec);
          end
        end
        train_directions(entry, rec, victim, 1'b0);
      end
    endfunction

    // Write a target into slot k, with usefulness 0 in the way it takes
    function void place_target(model_entry entry, ftq_rec_t rec, region_t region, int unsigned k,
                               pc_t target);
      region_t                                      vr;
      bank_t                                        bank;
      train_op                                      op;
      row_bits_t                                    row;
      logic       [BtbWays-1:0][BtbUsefulWidth-1:0] counts;
      btb_entry_t [BtbWays-1:0]                     ways;
      logic       [BtbWays-1:0]                     valid;
      int                                           way;
      row_bits_t                                    prior_row;
      logic       [BtbWays-1:0][BtbUsefulWidth-1:0] flops;
      int                                           flop_way;
      vpc_slot(region, k, vr, bank);
      op              = new_op(OpBtbEntry, RamBtb, btb_key(bank, vr), entry.ptr);
      prior_row       = projected(RamBtb, op.key);
      op.virt         = k != 0;
      op.keep_useful  = 1'b1;
      op.entry        = '0;
      op.entry.tag    = model_btb_tag(vr);
      op.entry.asid   = entry.block.asid;
      op.entry.priv   = entry.block.priv;
      op.entry.offset = rec.offset;
      op.entry.btype  = (k == 0) ? rec.btype : BrVirt;
      op.entry.rvc    = rec.rvc;
      op.entry.target = target;
      add_walk_op(op, k);
      placement = op;

      // The way as the set stands after the earlier operations
      row    = projected(RamBtb, op.key);
      counts = row_bits_t'(projected(RamBtbUseful, op.key));
      {ways, valid} = row[BtbWays*($bits(btb_entry_t)+1)-1:0];
      way = virtual_way(row, k, vr, rec.offset, entry.block.asid, entry.block.priv);
      if (way < 0) begin
        for (int w = BtbWays - 1; w >= 0; w--) if (!valid[w]) way = w;
      end
      if (way < 0) begin
        way = 0;
        for (int w = 1; w < BtbWays; w++) if (counts[w] < counts[way]) way = w;
      end
      useful_op(entry, region, k, way, OpBtbUsefulZero);

      // Count a victim that a listed usefulness change of an older block moved
      {ways, valid} = prior_row[BtbWays*($bits(btb_entry_t)+1)-1:0];
      if (&valid && virtual_way(
              prior_row, k, vr, rec.offset, entry.block.asid, entry.block.priv
          ) < 0) begin
        flops    = btb[op.key>>8][op.key&255].useful;
        flop_way = 0;
        for (int w = 1; w < BtbWays; w++) if (flops[w] < flops[flop_way]) flop_way = w;
        if (flop_way != way) stat_moved_victims++;
      end
    endfunction

    function void add_walk_op(train_op op, int unsigned k);
      op.walk_slot = k;
      add_op(op);
    endfunction

    function void useful_op(model_entry entry, region_t region, int unsigned k, int way,
                            op_kind_e kind);
      region_t vr;
      bank_t   bank;
      train_op op;
      if (way < 0) return;
      vpc_slot(region, k, vr, bank);
      op     = new_op(kind, RamBtbUseful, btb_key(bank, vr), entry.ptr);
      op.way = way;
      add_walk_op(op, k);
    endfunction

    // Raise slot k's usefulness if its entry still holds the target
    function void raise_slot(model_entry entry, ftq_rec_t rec, int unsigned k, pc_t target);
      region_t   region;
      region_t   vr;
      bank_t     bank;
      row_bits_t row;
      int        way;
      region = pc_region(entry.block.start_pc);
      vpc_slot(region, k, vr, bank);
      row = projected(RamBtb, btb_key(bank, vr));
      way = virtual_way(row, k, vr, rec.offset, entry.block.asid, entry.block.priv);
      if (way >= 0 && way_entry(row, way).target == target)
        useful_op(entry, region, k, way, OpBtbUsefulInc);
    endfunction

    // Train slot k taken and the slots before it not taken
    // A correct prediction leaves out the earlier slots that were rightly predicted
    // not taken, and they do not count for aging either.
    function void train_directions(model_entry entry, ftq_rec_t rec, int unsigned k, bit correct);
      for (int unsigned s = 0; s <= k; s++) begin
        if (correct && s < k && !entry.vpc.provider_taken[s]) continue;
        train_direction(entry, rec, s, s == k);
      end
    endfunction

    function void train_slot(model_entry entry, ftq_rec_t rec, int unsigned k, pc_t target,
                             bit correct);
      raise_slot(entry, rec, k, target);
      train_directions(entry, rec, k, correct);
    endfunction

    // Direction training of one virtual branch with the provider its walk recorded
    function void train_direction(model_entry entry, ftq_rec_t rec, int unsigned k, logic outcome);
      region_t                     region;
      region_t                     vr;
      bank_t                       bank;
      logic    [ProviderWidth-1:0] provider;
      logic                        provider_taken;
      region = pc_region(entry.block.start_pc);
      vpc_slot(region, k, vr, bank);
      provider       = entry.vpc.provider[k];
      provider_taken = entry.vpc.provider_taken[k];
      if (provider > NumTagged) provider = 0;
      if (provider == 0) begin
        train_op op;
        op = new_op(OpBim, RamBim, (int'(bank) << 8) | model_bim_row(vr), entry.ptr);
        op.offsets.push_back(rec.offset);
        op.takens.push_back(outcome);
        add_walk_op(op, k);
      end else begin
        train_op     op;
        int unsigned t;
        t = provider - 1;
        op = new_op(OpTagCtr, RamTag + t, (int'(bank) << 8) | model_tage_set(vr, entry.hist, t),
                    entry.ptr);
        op.tag = model_tage_tag(vr, entry.hist, rec.offset, t);
        op.taken = outcome;
        add_walk_op(op, k);
      end
      if (provider_taken != outcome && provider < NumTagged)
        allocate_virtual(entry, k, vr, bank, rec.offset, provider, outcome);

      // Count the slot as a trained conditional for aging
      age_count = age_count + 1'b1;
      if (age_count == 0) age_due++;
    endfunction

    // Allocation above the provider in the virtual branch's own bank
    function void allocate_virtual(model_entry entry, int unsigned k, region_t vr, bank_t bank,
                                   offset_t o, logic [ProviderWidth-1:0] provider, logic outcome);
      for (int unsigned t = provider; t < NumTagged; t++) begin
        int unsigned      key;
        tage_useful_row_t row;
        key = (int'(bank) << 8) | model_tage_set(vr, entry.hist, t);
        row = row_bits_t'(projected(RamTagUseful + t, key));
        for (int unsigned w = 0; w < TageWays; w++) begin
          if (row[w] == 2'd0) begin
            train_op op;
            train_op zero;
            op       = new_op(OpTagAlloc, RamTag + t, key, entry.ptr);
            op.way   = w;
            op.tag   = model_tage_tag(vr, entry.hist, o, t);
            op.taken = outcome;
            zero     = held_tag(op);
            add_walk_op(op, k);
            if (zero != null) add_walk_op(zero, k);
            return;
          end
        end
      end
      for (int unsigned t = provider; t < NumTagged; t++) begin
        train_op op;
        op = new_op(
            OpUsefulDecBoth,
            RamTagUseful + t,
            (int'(bank) << 8) | model_tage_set(
                vr, entry.hist, t
            ),
            entry.ptr
        );
        add_walk_op(op, k);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Events and the end of the test
    // -------------------------------------------------------------------------

    virtual function void vpc_events(events_t events);
      if (events.vpc_walk) walk_pulses++;
      if (events.vpc_new_target) begin
        new_target_pulses++;
        if (open_targets.size() != 0) void'(open_targets.pop_front());
      end
    endfunction

    // Drop the new targets of training walks that a reset ends before their decision
    // A walk whose placement is already written had decided, so its missing pulse
    // is still counted against it.
    function void end_walks();
      wait_ptr     = -1;
      orphan_valid = 1'b0;
      drop_cycle   = '1;
      foreach (open_targets[i]) begin
        train_op op;
        longint  id;
        bit      queued;
        op     = open_targets[i];
        id     = (longint'(op.ram) << 32) | op.key;
        queued = 1'b0;
        if (pending.exists(id))
          foreach (pending[id].ops[j]) if (pending[id].ops[j] == op) queued = 1'b1;
        if (queued) begin
          stat_new_targets--;
          stat_reset_targets++;
          note($sformatf(
               "reset ends the training walk of block %0d before its decision", op.block_ptr));
        end
      end
      open_targets.delete();
    endfunction

    // Every walk that reached the FTQ started once, and every new target was written
    virtual function void vpc_final();
      if (!enabled[ChkVpc]) return;
      if (walk_pulses < stat_walk_blocks)
        report(
            ChkVpc, $sformatf(
            "%0d vpc_walk pulses for %0d blocks predicted by a walk", walk_pulses, stat_walk_blocks
            ));
      if (new_target_pulses != stat_new_targets)
        report(ChkVpc, $sformatf(
               "%0d vpc_new_target pulses, %0d new targets expected",
               new_target_pulses,
               stat_new_targets
               ));
    endfunction

    virtual function void vpc_summary();
      if (!enabled[ChkVpc]) return;
      $display(
          "model: vpc: %0d walks reached the FTQ, %0d overrides, %0d without a winner, %0d vpc_walk pulses",
          stat_walk_blocks, stat_overrides, stat_fallbacks, walk_pulses);
      $display(
          "model: vpc: %0d correct slots trained, %0d training walks, %0d found the target, %0d new targets (%0d with all eight useful, %0d placed away from the least useful way of the flops by a listed change of an older block), %0d pulses",
          stat_correct, stat_train_walks, stat_found, stat_new_targets, stat_all_useful,
          stat_moved_victims, new_target_pulses);
      $display(
          "model: vpc: %0d new targets of training walks ended by a reset before their decision",
          stat_reset_targets);
      $display(
          "model: vpc: %0d lookups that may walk, %0d of them on a set walk bit with another exit, %0d repeats of an unannounced walk (%0d walks decided from them, %0d past the bound from the repeated lookup and %0d from the first one), %0d blocks written without the repeat",
          stat_may_walk_lookups, stat_walk_bit_lookups, stat_repeat_lookups, stat_repeat_walks,
          stat_repeat_late, stat_repeat_late_first, stat_unannounced_writes);
      $display("model: vpc: %0d writes in the cycle a walk read the same row", stat_same_cycle);
      $display("model: vpc: %0d slot reads seen on vpc_lookup, %0d later than the guide's schedule",
               stat_observed_reads, stat_late_reads);
      $display(
          "model: vpc: %0d entries written before their walk decided, %0d finalised (%0d overrides), %0d dropped by a context flush, %0d finalise writes met a repair (%0d overrides in its request cycle wrote the micro-BTB, %0d later ones did not), %0d cycles with the fetch port ready and the next entry waiting",
          stat_waits, stat_fins, stat_fin_overrides, stat_fin_drops, stat_fin_ignored,
          stat_squashed_overrides, stat_squash_cycle_overrides, stat_ready_waits);
    endfunction
  endclass

endpackage
