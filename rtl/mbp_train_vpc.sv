// VPC training walk

`include "mbp_assert.svh"

module mbp_train_vpc
  import mbp_pkg::*;
  import mbp_train_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic vpc_en_i,

    // Committed blocks from the FTQ
    input  logic        commit_valid_i,
    input  ftq_commit_t commit_i,
    output logic        commit_ready_o,

    // Blocks to the operation generator, real ones and one per trained virtual slot
    output logic                         gen_valid_o,
    output ftq_commit_t                  gen_commit_o,
    output logic                         gen_vparity_o,
    output logic                         gen_vslot_o,
    output logic        [NumRecords-1:0] gen_btb_skip_o,
    input  logic                         gen_ready_i,
    input  logic        [ NumQueues-1:0] queue_room_i,

    // Second slot of a pair: its queue for the generator, and its row and operation for the cycle
    // in which the generator issues both slots
    output logic       [  NumTagged:0] pair_queues_o,
    output bim_addr_t                  pair_bim_o,
    output bim_op_t                    pair_bim_op_o,
    output logic       [NumTagged-1:0] pair_tables_o,
    output tage_addr_t                 pair_tag_o,
    output tag_op_t                    pair_tag_op_o,

    // Walk operations into the BTB queue
    output logic                      btb_ins_valid_o,
    output bank_t                     btb_ins_bank_o,
    output logic    [BtbSetWidth-1:0] btb_ins_row_o,
    output btb_op_t                   btb_ins_op_o,
    input  logic                      btb_ins_ready_i,

    // Sets as the walk's probes read them in the apply stage
    input logic     probe_valid_i,
    input btb_op_t  probe_op_i,
    input btb_set_t probe_row_i,

    // Refusal by any queue, for the check that walk operations are never refused
    input logic refused_i,

    // The aging count can take a passing block and the walk's slots without wrapping
    input logic age_room_i,

    output logic new_target_o,
    output logic busy_o
);

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkProbe = 2'd1,
    WalkTrain = 2'd2
  } walk_state_e;

  typedef logic [VpcSlotWidth-1:0] slot_t;

  // Fold the virtual-region salt of every slot into a constant, so a slot select is a mux
  function automatic region_t [VpcSlots-1:0] slot_salts();
    region_t [VpcSlots-1:0] salts;
    for (int unsigned k = 0; k < VpcSlots; k++) salts[k] = vpc_region('0, VpcSlotWidth'(k));
    return salts;
  endfunction

  localparam region_t [VpcSlots-1:0] SlotSalt = slot_salts();

  walk_state_e state_q;
  walk_state_e state_d;

  // Select the exit record of the committed block
  ftq_rec_t    exit_rec;
  rec_train_t  rec_train;
  logic        exit_taken;
  logic        exit_mispredict;
  logic        walk_block;

  assign rec_train = rec_train_of(commit_i.block);

  always_comb begin
    case (commit_i.block.exit_rec)
      RecSlot1: begin
        exit_rec        = commit_i.block.rec[1];
        exit_taken      = rec_train.taken[1];
        exit_mispredict = commit_i.resolve[1].mispredict;
      end
      RecCorr: begin
        exit_rec        = commit_i.block.rec[2];
        exit_taken      = rec_train.taken[2];
        exit_mispredict = commit_i.resolve[2].mispredict;
      end
      default: begin
        exit_rec        = commit_i.block.rec[0];
        exit_taken      = rec_train.taken[0];
        exit_mispredict = commit_i.resolve[0].mispredict;
      end
    endcase
  end

  // Only the exit's offset, type and RVC bit and the outcome are needed
  logic unused_exit;

  assign unused_exit = ^{exit_rec.valid, exit_rec.pred_taken, exit_rec.btb_hit, exit_rec.btb_way,
                         exit_rec.false_hit, rec_train.trained, rec_train.cond};

  // A probe is told apart by its kind and slot, and its tag finds the entry
  logic unused_probe_op;

  assign unused_probe_op = ^{probe_op_i.asid, probe_op_i.priv, probe_op_i.invalidate,
                             probe_op_i.offset, probe_op_i.btype, probe_op_i.rvc, probe_op_i.target};

  // Train through the virtual slots only what a prediction walk predicted
  assign walk_block = vpc_en_i && commit_i.meta.vpc.valid && commit_i.block.exit_rec != RecNone &&
      exit_taken && exit_rec.btype inside {BrInd, BrICall};

  // Walk context
  ftq_idx_t                                     idx_q;
  region_t                                      region_q;
  offset_t                                      offset_q;
  asid_t                                        asid_q;
  priv_t                                        priv_q;
  br_type_e                                     btype_q;
  logic                                         rvc_q;
  pc_t                                          target_q;
  hist_ckpt_t                                   hist_q;
  logic       [VpcSlots-1:0][ProviderWidth-1:0] provider_q;
  logic       [VpcSlots-1:0]                    provider_taken_q;
  logic       [VpcSlots-1:0]                    touch_q;

  logic                                         accept;
  logic                                         start;
  logic                                         decide;
  slot_t                                        predicted_slot;

  assign accept = state_q == WalkIdle && commit_valid_i && gen_ready_i;
  assign start = accept && walk_block;

  // A correct prediction without a winning slot used slot 0's target
  assign predicted_slot = commit_i.meta.vpc.win ? commit_i.meta.vpc.win_slot : '0;

  // Note the slots whose BTB sets the walk reads or writes, only the winner's for a correct
  // prediction
  logic [VpcSlots-1:0] start_touch;

  assign start_touch = exit_mispredict ? '1 : VpcSlots'(1) << predicted_slot;

  always_ff @(posedge clk_i) begin
    if (start) begin
      idx_q            <= commit_i.idx;
      region_q         <= region_of(commit_i.block.start_pc);
      offset_q         <= exit_rec.offset;
      asid_q           <= commit_i.block.asid;
      priv_q           <= commit_i.block.priv;
      btype_q          <= exit_rec.btype;
      rvc_q            <= exit_rec.rvc;
      target_q         <= commit_i.block.target;
      hist_q           <= commit_i.ckpt.hist;
      provider_q       <= commit_i.meta.vpc.provider;
      provider_taken_q <= commit_i.meta.vpc.provider_taken;
      touch_q          <= start_touch;
    end
  end

  // -------------------------------------------------------------------------
  // Probe the slots of a mispredicted branch in order
  // -------------------------------------------------------------------------

  slot_t                        probe_slot_q;
  logic                         probe_sent_q;
  logic       [   VpcSlots-1:0] probed_q;
  vpc_probe_t [   VpcSlots-1:0] probe_q;
  logic                         probe_load;
  logic                         probe_capture;
  logic                         probe_return;
  logic                         probe_queued;
  logic       [ VpcSlotWidth:0] probes_out_q;

  // Walk operations pass through one offer register on their way to the BTB queue
  logic                         offer_valid_q;
  bank_t                        offer_bank_q;
  logic       [BtbSetWidth-1:0] offer_row_q;
  btb_op_t                      offer_op_q;
  logic                         offer_last_q;
  logic                         offer_taken;
  logic                         offer_free;

  assign offer_taken = offer_valid_q && btb_ins_ready_i;
  assign offer_free  = !offer_valid_q || offer_taken;

  // The walked exit is the block's only taken record, so the block raises no BTB usefulness
  // that a probe could miss, and probes can follow its other operations at once.
  assign probe_load    = state_q == WalkProbe && !decide && !probe_sent_q && offer_free;
  assign probe_return  = probe_valid_i && probe_op_i.kind == BtbOpProbe;
  assign probe_capture = state_q == WalkProbe && probe_return;
  assign probe_queued  = offer_taken && offer_op_q.kind == BtbOpProbe;

  // Count probes still in the BTB queue. A walk that finds its target early leaves the later
  // probes to read for nothing, and it ends only after they have returned, so that none is
  // taken for a probe of the next walk.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probes_out_q <= '0;
    end else begin
      probes_out_q <= probes_out_q + (VpcSlotWidth + 1)'(probe_queued) -
          (VpcSlotWidth + 1)'(probe_return);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_slot_q <= '0;
      probe_sent_q <= 1'b0;
      probed_q     <= '0;
    end else begin
      if (start) begin
        probe_slot_q <= '0;
        probe_sent_q <= 1'b0;
        probed_q     <= '0;
      end
      if (probe_load) begin
        probe_slot_q <= probe_slot_q + slot_t'(1);
        if (probe_slot_q == slot_t'(VpcSlots - 1)) probe_sent_q <= 1'b1;
      end
      if (probe_capture) probed_q[probe_op_i.slot] <= 1'b1;
    end
  end

  // Summarize the probed set for its slot
  vpc_probe_t probe_summary;

  always_comb begin
    probe_summary = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (probe_row_i.valid[w] && probe_row_i.way[w].tag == probe_op_i.tag &&
          probe_row_i.way[w].asid == asid_q && probe_row_i.way[w].priv == priv_q &&
          probe_row_i.way[w].offset == offset_q &&
          (probe_row_i.way[w].btype == BrVirt) == (probe_op_i.slot != '0)) begin
        probe_summary.hit    = 1'b1;
        probe_summary.match  = probe_row_i.way[w].target == target_q;
        probe_summary.useful = probe_row_i.useful[w];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_capture) probe_q[probe_op_i.slot] <= probe_summary;
  end

  // -------------------------------------------------------------------------
  // Decide the trained slot
  // -------------------------------------------------------------------------

  logic                 found;
  slot_t                found_slot;
  slot_t                least_slot;
  logic                 all_useful;
  logic  [VpcSlots-1:0] settled;
  logic  [VpcSlots-1:0] holds;

  // Mark the slots probed together with every slot before them
  always_comb begin
    for (int unsigned s = 0; s < VpcSlots; s++) begin
      settled[s] = &(probed_q | ~((VpcSlots'(2) << s) - VpcSlots'(1)));
      holds[s]   = settled[s] && probe_q[s].match;
    end
  end

  // Decide once the lowest slot that holds the target is known, or every slot was probed
  assign decide = state_q == WalkProbe && (settled[VpcSlots-1] || (|holds));

  // Take the first slot that holds the target, else the least useful with ties to the highest
  always_comb begin
    found      = 1'b0;
    found_slot = '0;
    least_slot = '0;
    all_useful = 1'b1;
    for (int s = VpcSlots - 1; s >= 0; s--) begin
      if (holds[s]) begin
        found      = 1'b1;
        found_slot = slot_t'(s);
      end
    end
    for (int s = 1; s < VpcSlots; s++) begin
      if (probe_q[s].useful <= probe_q[least_slot].useful) least_slot = slot_t'(s);
    end
    for (int s = 0; s < VpcSlots; s++) begin
      if (probe_q[s].useful == '0) all_useful = 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Write the trained slot, then lower the others when every slot was useful
  // -------------------------------------------------------------------------

  logic                   write_done_q;
  logic                   tage_done_q;
  logic                   tage_last;
  slot_t                  winner_q;
  slot_t                  winner_d;
  logic    [VpcSlots-1:0] train_slots_q;
  logic                   replace_q;
  logic                   winner_sent_q;
  logic    [VpcSlots-1:0] decay_q;
  logic                   write_load;
  logic                   write_loaded_q;
  slot_t                  decay_slot;
  btb_op_t                ins_op;
  logic                   new_target_q;

  always_comb begin
    decay_slot = '0;
    for (int s = VpcSlots - 1; s >= 0; s--) begin
      if (decay_q[s]) decay_slot = slot_t'(s);
    end
  end

  assign write_load = state_q == WalkTrain && !write_loaded_q && offer_free;

  // Pick the slot and kind of the operation offered to the BTB queue
  slot_t        ins_slot;
  btb_op_kind_e ins_kind;
  region_t      ins_region;

  always_comb begin
    if (state_q == WalkProbe) begin
      ins_slot = probe_slot_q;
      ins_kind = BtbOpProbe;
    end else if (!winner_sent_q) begin
      ins_slot = winner_q;
      ins_kind = replace_q ? BtbOpReplace : BtbOpRaise;
    end else begin
      ins_slot = decay_slot;
      ins_kind = BtbOpDecay;
    end
  end

  assign ins_region = region_q ^ SlotSalt[ins_slot];

  always_comb begin
    ins_op        = '0;
    ins_op.kind   = ins_kind;
    ins_op.slot   = ins_slot;
    ins_op.tag    = btb_tag_of(ins_region);
    ins_op.asid   = asid_q;
    ins_op.priv   = priv_q;
    ins_op.offset = offset_q;
    ins_op.btype  = ins_slot == '0 ? btype_q : BrVirt;
    ins_op.rvc    = rvc_q;
    ins_op.target = target_q;
  end

  // Train the winner and every slot before it, except that a correct prediction skips the slots
  // before the winner that were predicted not taken, because they were right
  assign winner_d = decide ? (found ? found_slot : least_slot) : predicted_slot;

  function automatic logic [VpcSlots-1:0] slots_to_train(input slot_t winner,
                                                         input logic [VpcSlots-1:0] taken);
    logic [VpcSlots-1:0] below;
    below = (VpcSlots'(1) << winner) - VpcSlots'(1);
    return (VpcSlots'(1) << winner) | (taken & below);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_q      <= '0;
      replace_q     <= 1'b0;
      winner_sent_q <= 1'b0;
      decay_q       <= '0;
      new_target_q  <= 1'b0;
    end else begin
      new_target_q <= decide && !found;
      if (start) begin
        winner_q      <= predicted_slot;
        replace_q     <= 1'b0;
        winner_sent_q <= 1'b0;
        decay_q       <= '0;
      end
      if (decide) begin
        winner_q  <= winner_d;
        replace_q <= !found;
        decay_q   <= (!found && all_useful) ? ~(VpcSlots'(1) << least_slot) : '0;
      end
      if (write_load) begin
        if (!winner_sent_q) winner_sent_q <= 1'b1;
        else decay_q[decay_slot] <= 1'b0;
      end
    end
  end

  logic load_last;
  logic write_last;

  assign load_last  = write_load &&
      (winner_sent_q ? decay_q == (VpcSlots'(1) << decay_slot) : decay_q == '0);
  assign write_last = offer_taken && offer_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q  <= 1'b0;
      offer_last_q   <= 1'b0;
      write_loaded_q <= 1'b0;
    end else begin
      offer_valid_q <= probe_load || write_load || (offer_valid_q && !offer_taken);
      if (probe_load || write_load) offer_last_q <= load_last;
      if (state_q != WalkTrain) write_loaded_q <= 1'b0;
      else if (load_last) write_loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_load || write_load) begin
      offer_bank_q <= bank_of(region_q, ins_slot[0]);
      offer_row_q  <= btb_set_of(ins_region);
      offer_op_q   <= ins_op;
    end
  end

  // -------------------------------------------------------------------------
  // Train TAGE for slots 0 to the winner, one generator block per slot
  // -------------------------------------------------------------------------

  slot_t       tage_slot;
  ftq_commit_t slot_block;
  logic        slot_taken;

  // Take the lowest slot still to train
  always_comb begin
    tage_slot = '0;
    for (int s = VpcSlots - 1; s >= 0; s--) begin
      if (train_slots_q[s]) tage_slot = slot_t'(s);
    end
  end

  // Take the slot after it
  slot_t                pair_slot;
  logic                 pair_found;
  logic  [VpcSlots-1:0] after_first;

  assign after_first = train_slots_q & ~((VpcSlots'(2) << tage_slot) - VpcSlots'(1));

  always_comb begin
    pair_slot  = '0;
    pair_found = 1'b0;
    for (int s = VpcSlots - 1; s >= 0; s--) begin
      if (after_first[s]) begin
        pair_slot  = slot_t'(s);
        pair_found = 1'b1;
      end
    end
  end

  assign slot_taken = tage_slot == winner_q;

  // The slot trains as a conditional at the branch's offset in its virtual region. Its
  // alternate is its provider, so only the counter and the allocation follow the outcome.
  always_comb begin
    slot_block                             = '0;
    slot_block.idx                         = idx_q;
    slot_block.block.start_pc              = {region_q ^ SlotSalt[tage_slot], offset_q};
    slot_block.block.asid                  = asid_q;
    slot_block.block.priv                  = priv_q;
    slot_block.block.end_offset            = slot_taken ? offset_q : offset_t'(RegionHalfwords - 1);
    slot_block.block.exit_kind             = slot_taken ? ExitTaken : ExitFall;
    slot_block.block.exit_rec              = slot_taken ? RecSlot0 : RecNone;
    slot_block.block.target                = target_q;
    slot_block.block.rec[0].valid          = 1'b1;
    slot_block.block.rec[0].offset         = offset_q;
    slot_block.block.rec[0].btype          = BrCond;
    slot_block.block.rec[0].rvc            = rvc_q;
    slot_block.block.rec[0].pred_taken     = provider_taken_q[tage_slot];
    slot_block.block.rec[0].btb_hit        = 1'b1;
    slot_block.meta.tage[0].taken          = provider_taken_q[tage_slot];
    slot_block.meta.tage[0].provider       = provider_q[tage_slot];
    slot_block.meta.tage[0].alt            = provider_q[tage_slot];
    slot_block.meta.tage[0].provider_taken = provider_taken_q[tage_slot];
    slot_block.meta.tage[0].alt_taken      = provider_taken_q[tage_slot];
    slot_block.ckpt.hist                   = hist_q;
  end

  // Offer a slot only while its provider's queue has room for it and the slot before it, so
  // the walk waits instead of losing an update. Allocations wait for empty queues anyway.
  logic [ProviderWidth-1:0] slot_provider;
  logic                     slot_room;
  logic                     slot_accept;

  assign slot_provider = provider_q[tage_slot];

  always_comb begin
    slot_room = queue_room_i[1];
    for (int unsigned t = 0; t < NumTagged; t++) begin
      if (slot_provider == ProviderWidth'(t + 1)) slot_room = queue_room_i[t+2];
    end
  end

  assign slot_accept = state_q == WalkTrain && !tage_done_q && slot_room && gen_ready_i;

  // Map a provider to its queue, the bimodal queue for a provider above table 8
  function automatic logic [NumQueues-1:0] provider_queue(input logic [ProviderWidth-1:0] provider);
    logic [NumQueues-1:0] queue;
    queue = NumQueues'(1) << 1;
    for (int unsigned t = 0; t < NumTagged; t++) begin
      if (provider == ProviderWidth'(t + 1)) queue = NumQueues'(1) << (t + 2);
    end
    return queue;
  endfunction

  // Send the next slot along when it lies in the other bank, allocates nothing and has a queue
  // of its own with room. Near the aging wrap the slots go one at a time, so that the wrap
  // falls between them as in commit order.
  logic [ProviderWidth-1:0] pair_provider;
  logic [    NumQueues-1:0] pair_queue;
  logic [    NumQueues-1:0] first_queue;
  logic                     pair_outcome;
  logic                     pair_alloc;
  logic                     pair_take;

  assign pair_provider = provider_q[pair_slot];
  assign pair_queue = provider_queue(pair_provider);
  assign first_queue = provider_queue(slot_provider);
  assign pair_outcome = pair_slot == winner_q;
  assign pair_alloc    = provider_taken_q[pair_slot] != pair_outcome &&
      pair_provider < ProviderWidth'(NumTagged);
  assign pair_take     = slot_accept && pair_found && pair_slot[0] != tage_slot[0] && !pair_alloc &&
      pair_queue != first_queue && (|(pair_queue & queue_room_i)) && age_room_i;

  // Build the second slot's operation for the cycle after the hand-over
  region_t                                         pair_region;
  logic       [NumTagged-1:0][   TageSetWidth-1:0] pair_sets;
  logic       [NumTagged-1:0][TageTagMaxWidth-1:0] pair_tags;
  tage_addr_t                                      pair_tag;
  tag_op_t                                         pair_tag_op;
  bim_addr_t                                       pair_bim;
  bim_op_t                                         pair_bim_op;
  logic                                            pair_valid_q;
  logic                                            pair_bim_valid_q;
  logic       [NumTagged-1:0]                      pair_tables_q;
  bim_addr_t                                       pair_bim_q;
  bim_op_t                                         pair_bim_op_q;
  tage_addr_t                                      pair_tag_q;
  tag_op_t                                         pair_tag_op_q;

  assign pair_region = region_q ^ SlotSalt[pair_slot];

  always_comb begin
    for (int unsigned t = 0; t < NumTagged; t++) begin
      pair_sets[t] = tage_set_of(pair_region, hist_q, t);
      pair_tags[t] = tage_tag_of(pair_region, hist_q, offset_q, t);
    end
  end

  always_comb begin
    pair_tag      = '0;
    pair_tag.bank = bank_of(pair_region, pair_slot[0]);
    pair_tag_op   = '0;
    for (int unsigned t = 0; t < NumTagged; t++) begin
      if (pair_queue[t+2]) begin
        pair_tag.set              = pair_sets[t];
        pair_tag_op.prov[0].valid = 1'b1;
        pair_tag_op.prov[0].tag   = pair_tags[t];
        pair_tag_op.prov[0].taken = pair_outcome;
      end
    end
    pair_bim                    = '0;
    pair_bim.bank               = pair_tag.bank;
    pair_bim.row                = bim_row_of(pair_region);
    pair_bim_op                 = '0;
    pair_bim_op.mask[offset_q]  = 1'b1;
    pair_bim_op.taken[offset_q] = pair_outcome;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q     <= 1'b0;
      pair_bim_valid_q <= 1'b0;
      pair_tables_q    <= '0;
    end else begin
      pair_valid_q     <= pair_take;
      pair_bim_valid_q <= pair_take && pair_queue[1];
      pair_tables_q    <= pair_take ? pair_queue[NumQueues-1:2] : '0;
    end
  end

  always_comb begin
    pair_bim_o       = pair_bim_q;
    pair_bim_o.valid = pair_bim_valid_q;
    pair_tag_o       = pair_tag_q;
    pair_tag_o.valid = pair_tables_q != '0;
  end

  always_ff @(posedge clk_i) begin
    if (pair_take) begin
      pair_bim_q    <= pair_bim;
      pair_bim_op_q <= pair_bim_op;
      pair_tag_q    <= pair_tag;
      pair_tag_op_q <= pair_tag_op;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_slots_q <= '0;
    end else if (start) begin
      train_slots_q <= slots_to_train(predicted_slot, commit_i.meta.vpc.provider_taken);
    end else if (decide) begin
      train_slots_q <= slots_to_train(winner_d, '1);
    end else if (slot_accept) begin
      train_slots_q[tage_slot] <= 1'b0;
      if (pair_take) train_slots_q[pair_slot] <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------

  // Write the BTB and train TAGE side by side once the trained slot is known
  assign tage_last = slot_accept && (slot_taken || (pair_take && pair_outcome));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_done_q <= 1'b0;
      tage_done_q  <= 1'b0;
    end else if (state_q != WalkTrain) begin
      write_done_q <= 1'b0;
      tage_done_q  <= 1'b0;
    end else begin
      if (write_last) write_done_q <= 1'b1;
      if (tage_last) tage_done_q <= 1'b1;
    end
  end

  always_comb begin
    state_d = state_q;
    case (state_q)
      WalkIdle:  if (start) state_d = exit_mispredict ? WalkProbe : WalkTrain;
      WalkProbe: if (decide) state_d = WalkTrain;
      default: begin
        if ((write_done_q || write_last) && (tage_done_q || tage_last) && probes_out_q == '0) begin
          state_d = WalkIdle;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= WalkIdle;
    else state_q <= state_d;
  end

  // -------------------------------------------------------------------------
  // Let later blocks pass the walk
  // -------------------------------------------------------------------------

  // A block passes the walk only when its BTB set is none of the slots' sets that the walk reads
  // or writes. The set and bank hashes are XORs of region bits, so the block's region
  // XOR the walk's region hashes to the set and bank of a slot's salt alone when they meet.
  region_t                diff_region;
  logic    [VpcSlots-1:0] slot_near;
  logic                   conflict;
  logic                   pass_phase;
  logic                   pass;

  assign diff_region = region_of(commit_i.block.start_pc) ^ region_q;

  always_comb begin
    for (int unsigned k = 0; k < VpcSlots; k++) begin
      slot_near[k] = touch_q[k] && btb_set_of(diff_region) == btb_set_of(SlotSalt[k]) &&
          bank_of(diff_region, 1'b0) == bank_of(SlotSalt[k], k[0]);
    end
  end

  assign conflict = |slot_near;

  // Let blocks pass while the walk probes or writes the BTB, but not while its slots use the
  // generator. A later walk always waits. A block that trains a conditional passes only from the
  // other bank pair, where no TAGE row of a slot lies, and only while the aging count has room.
  // This holds after the slots are handed over too, because their operations may still be
  // queued behind held banks.
  logic other_pair;
  logic cond_pass;

  assign other_pair = bank_of(diff_region, 1'b0) >= bank_t'(2);
  assign cond_pass = rec_train.cond == '0 || (other_pair && age_room_i);
  assign pass_phase = state_q == WalkProbe || (state_q == WalkTrain && tage_done_q);
  assign pass = pass_phase && !walk_block && !conflict && cond_pass;

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------

  logic slot_phase;

  assign slot_phase  = state_q == WalkTrain && !tage_done_q;
  assign gen_vslot_o = slot_phase;

  always_comb begin
    gen_valid_o    = commit_valid_i;
    gen_commit_o   = commit_i;
    gen_vparity_o  = 1'b0;
    gen_btb_skip_o = '0;
    if (state_q != WalkIdle) gen_valid_o = commit_valid_i && pass;
    if (state_q == WalkIdle && walk_block) begin
      case (commit_i.block.exit_rec)
        RecSlot1: gen_btb_skip_o[1] = 1'b1;
        RecCorr:  gen_btb_skip_o[2] = 1'b1;
        default:  gen_btb_skip_o[0] = 1'b1;
      endcase
    end
    if (slot_phase) begin
      gen_valid_o    = slot_room;
      gen_commit_o   = slot_block;
      gen_vparity_o  = tage_slot[0];
      gen_btb_skip_o = '1;
    end
  end

  assign commit_ready_o = gen_ready_i && (state_q == WalkIdle || pass);
  assign btb_ins_valid_o = offer_valid_q;
  assign btb_ins_op_o = offer_op_q;
  assign btb_ins_bank_o = offer_bank_q;
  assign btb_ins_row_o = offer_row_q;
  assign new_target_o = new_target_q;
  assign pair_queues_o = pair_take ? pair_queue[NumQueues-1:1] : '0;
  assign pair_bim_op_o = pair_bim_op_q;
  assign pair_tables_o = pair_tables_q;
  assign pair_tag_op_o = pair_tag_op_q;
  assign busy_o = state_q != WalkIdle;

  // Note whether the generator holds one of the walk's slots
  logic slot_in_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_in_gen_q <= 1'b0;
    else if (gen_valid_o && gen_ready_i) slot_in_gen_q <= slot_phase;
  end

  // Checks
  `MBP_ASSERT_NEVER(VpcSlotRefused, refused_i && slot_in_gen_q, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcProbeOutsideWalk, probe_return && state_q == WalkIdle, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcProbeCount, probe_return && probes_out_q == '0, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcProbeTwice, probe_capture && probed_q[probe_op_i.slot], clk_i, rst_ni)
  `MBP_ASSERT(VpcOfferHeld, offer_valid_q && !btb_ins_ready_i |=> offer_valid_q && $stable
                            (offer_op_q), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcOfferLeftOver, offer_valid_q && state_q == WalkIdle, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcDecayWinner, decay_q[winner_q], clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcPairRefused, pair_valid_q && refused_i, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcPairSameBank, pair_take && pair_slot[0] == tage_slot[0], clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(VpcKnownOutputs, {commit_ready_o, gen_valid_o, btb_ins_valid_o, new_target_o,
                                      busy_o}, clk_i, rst_ni)

endmodule
