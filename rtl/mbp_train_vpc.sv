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
    output logic        [NumRecords-1:0] gen_btb_skip_o,
    input  logic                         gen_ready_i,
    input  logic                         gen_busy_i,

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

    output logic new_target_o,
    output logic busy_o
);

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkProbe = 2'd1,
    WalkWrite = 2'd2,
    WalkTage  = 2'd3
  } walk_state_e;

  typedef logic [VpcSlotWidth-1:0] slot_t;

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

  logic                                         accept;
  logic                                         start;
  slot_t                                        predicted_slot;

  assign accept = state_q == WalkIdle && commit_valid_i && gen_ready_i;
  assign start = accept && walk_block;

  // A correct prediction without a winning slot used slot 0's target
  assign predicted_slot = commit_i.meta.vpc.win ? commit_i.meta.vpc.win_slot : '0;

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
    end
  end

  // Build the BTB operation of one virtual slot
  function automatic btb_op_t slot_op(input btb_op_kind_e kind, input slot_t slot);
    btb_op_t op;
    op        = '0;
    op.kind   = kind;
    op.slot   = slot;
    op.tag    = btb_tag_of(vpc_region(region_q, slot));
    op.asid   = asid_q;
    op.priv   = priv_q;
    op.offset = offset_q;
    op.btype  = slot == '0 ? btype_q : BrVirt;
    op.rvc    = rvc_q;
    op.target = target_q;
    return op;
  endfunction

  // Summarize a probed set for its slot
  function automatic vpc_probe_t summarize(input slot_t slot, input logic [BtbTagWidth-1:0] tag,
                                           input btb_set_t row);
    vpc_probe_t summary;
    summary = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (row.valid[w] && row.way[w].tag == tag && row.way[w].asid == asid_q &&
          row.way[w].priv == priv_q && row.way[w].offset == offset_q &&
          (row.way[w].btype == BrVirt) == (slot != '0)) begin
        summary.hit    = 1'b1;
        summary.match  = row.way[w].target == target_q;
        summary.useful = row.useful[w];
      end
    end
    return summary;
  endfunction

  // -------------------------------------------------------------------------
  // Probe every slot of a mispredicted branch
  // -------------------------------------------------------------------------

  slot_t                     probe_slot_q;
  logic                      probe_sent_q;
  logic       [VpcSlots-1:0] probed_q;
  vpc_probe_t [VpcSlots-1:0] probe_q;
  logic                      probe_insert;
  logic                      probe_capture;

  // Wait for the generator to finish the real block, so its usefulness increment has landed
  assign probe_insert  = state_q == WalkProbe && !probe_sent_q && !gen_busy_i && btb_ins_ready_i;
  assign probe_capture = state_q == WalkProbe && probe_valid_i && probe_op_i.kind == BtbOpProbe;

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
      if (probe_insert) begin
        probe_slot_q <= probe_slot_q + slot_t'(1);
        if (probe_slot_q == slot_t'(VpcSlots - 1)) probe_sent_q <= 1'b1;
      end
      if (probe_capture) probed_q[probe_op_i.slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_capture)
      probe_q[probe_op_i.slot] <= summarize(probe_op_i.slot, probe_op_i.tag, probe_row_i);
  end

  // -------------------------------------------------------------------------
  // Decide the trained slot
  // -------------------------------------------------------------------------

  logic  decide;
  logic  found;
  slot_t found_slot;
  slot_t least_slot;
  logic  all_useful;

  assign decide = state_q == WalkProbe && probed_q == '1;

  // Take the first slot that holds the target, else the least useful with ties to the highest
  always_comb begin
    found      = 1'b0;
    found_slot = '0;
    least_slot = '0;
    all_useful = 1'b1;
    for (int s = VpcSlots - 1; s >= 0; s--) begin
      if (probe_q[s].match) begin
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

  slot_t                  winner_q;
  logic                   replace_q;
  logic                   winner_sent_q;
  logic    [VpcSlots-1:0] decay_q;
  logic                   write_insert;
  slot_t                  decay_slot;
  btb_op_t                write_op;
  logic                   new_target_q;

  always_comb begin
    decay_slot = '0;
    for (int s = VpcSlots - 1; s >= 0; s--) begin
      if (decay_q[s]) decay_slot = slot_t'(s);
    end
  end

  assign write_insert = state_q == WalkWrite && !gen_busy_i && btb_ins_ready_i;

  always_comb begin
    if (!winner_sent_q) write_op = slot_op(replace_q ? BtbOpReplace : BtbOpRaise, winner_q);
    else write_op = slot_op(BtbOpDecay, decay_slot);
  end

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
        winner_q  <= found ? found_slot : least_slot;
        replace_q <= !found;
        decay_q   <= (!found && all_useful) ? ~(VpcSlots'(1) << least_slot) : '0;
      end
      if (write_insert) begin
        if (!winner_sent_q) winner_sent_q <= 1'b1;
        else decay_q[decay_slot] <= 1'b0;
      end
    end
  end

  logic write_last;

  assign write_last = write_insert &&
      (winner_sent_q ? decay_q == (VpcSlots'(1) << decay_slot) : decay_q == '0);

  // -------------------------------------------------------------------------
  // Train TAGE for slots 0 to the winner, one generator block per slot
  // -------------------------------------------------------------------------

  slot_t       tage_slot_q;
  ftq_commit_t slot_block;
  logic        slot_taken;

  assign slot_taken = tage_slot_q == winner_q;

  // The slot trains as a conditional at the branch's offset in its virtual region. Its
  // alternate is its provider, so only the counter and the allocation follow the outcome.
  always_comb begin
    slot_block                             = '0;
    slot_block.idx                         = idx_q;
    slot_block.block.start_pc              = {vpc_region(region_q, tage_slot_q), offset_q};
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
    slot_block.block.rec[0].pred_taken     = provider_taken_q[tage_slot_q];
    slot_block.block.rec[0].btb_hit        = 1'b1;
    slot_block.meta.tage[0].taken          = provider_taken_q[tage_slot_q];
    slot_block.meta.tage[0].provider       = provider_q[tage_slot_q];
    slot_block.meta.tage[0].alt            = provider_q[tage_slot_q];
    slot_block.meta.tage[0].provider_taken = provider_taken_q[tage_slot_q];
    slot_block.meta.tage[0].alt_taken      = provider_taken_q[tage_slot_q];
    slot_block.ckpt.hist                   = hist_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tage_slot_q <= '0;
    else if (state_q != WalkTage) tage_slot_q <= '0;
    else if (gen_ready_i) tage_slot_q <= tage_slot_q + slot_t'(1);
  end

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    case (state_q)
      WalkIdle:  if (start) state_d = exit_mispredict ? WalkProbe : WalkWrite;
      WalkProbe: if (decide) state_d = WalkWrite;
      WalkWrite: if (write_last) state_d = WalkTage;
      default:   if (gen_ready_i && slot_taken) state_d = WalkIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= WalkIdle;
    else state_q <= state_d;
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------

  always_comb begin
    gen_valid_o    = commit_valid_i;
    gen_commit_o   = commit_i;
    gen_vparity_o  = 1'b0;
    gen_btb_skip_o = '0;
    if (walk_block) begin
      case (commit_i.block.exit_rec)
        RecSlot1: gen_btb_skip_o[1] = 1'b1;
        RecCorr:  gen_btb_skip_o[2] = 1'b1;
        default:  gen_btb_skip_o[0] = 1'b1;
      endcase
    end
    if (state_q != WalkIdle) begin
      gen_valid_o    = state_q == WalkTage;
      gen_commit_o   = slot_block;
      gen_vparity_o  = tage_slot_q[0];
      gen_btb_skip_o = '1;
    end
  end

  assign commit_ready_o  = state_q == WalkIdle && gen_ready_i;
  assign btb_ins_valid_o = probe_insert || write_insert;
  assign btb_ins_op_o    = probe_insert ? slot_op(BtbOpProbe, probe_slot_q) : write_op;
  assign btb_ins_bank_o  = bank_of(region_q, btb_ins_op_o.slot[0]);
  assign btb_ins_row_o   = btb_set_of(vpc_region(region_q, btb_ins_op_o.slot));
  assign new_target_o    = new_target_q;
  assign busy_o          = state_q != WalkIdle;

  // Checks
  `MBP_ASSERT_NEVER(VpcProbeOutsideWalk,
                    probe_valid_i && probe_op_i.kind == BtbOpProbe && state_q != WalkProbe, clk_i,
                    rst_ni)
  `MBP_ASSERT_NEVER(VpcProbeTwice, probe_capture && probed_q[probe_op_i.slot], clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcInsertNotReady, btb_ins_valid_o && !btb_ins_ready_i, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcDecayWinner, decay_q[winner_q], clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(VpcKnownOutputs, {commit_ready_o, gen_valid_o, btb_ins_valid_o, new_target_o,
                                      busy_o}, clk_i, rst_ni)

endmodule
