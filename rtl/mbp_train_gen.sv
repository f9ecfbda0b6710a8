// Training operation generator

`include "mbp_assert.svh"

module mbp_train_gen
  import mbp_pkg::*;
  import mbp_train_pkg::*;
#(
    parameter int unsigned AgeWidth = AgePeriodWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Committed block, with the virtual-slot parity of its bank and the records whose BTB
    // steps a VPC walk takes instead
    input  logic                         commit_valid_i,
    input  ftq_commit_t                  commit_i,
    input  logic                         vparity_i,
    input  logic                         vslot_i,
    input  logic        [NumRecords-1:0] btb_skip_i,
    input  logic        [   NumTagged:0] vpair_queues_i,
    output logic                         commit_ready_o,

    // Operations, all in the block's bank
    output bank_t ins_bank_o,
    output logic btb_ins_valid_o,
    output logic [BtbSetWidth-1:0] btb_ins_row_o,
    output btb_op_t btb_ins_op_o,
    output logic bim_ins_valid_o,
    output logic [BimRowWidth-1:0] bim_ins_row_o,
    output bim_op_t bim_ins_op_o,
    output logic bim_ins_known_o,  // carries its row
    output bim_row_t bim_ins_data_o,  // as the lookup read it
    output logic [BimHistDepth-1:0] bim_ins_recent_o,  // history entries since the lookup
    output logic bim_ins_near_o,  // every write since is held
    input bim_count_t bim_count_i,
    input logic bim_counted_i,  // a write counts now
    output logic [NumTagged-1:0] tag_ins_valid_o,
    output logic [NumTagged-1:0][TageSetWidth-1:0] tag_ins_row_o,
    output tag_op_t [NumTagged-1:0] tag_ins_op_o,
    input logic [NumTagged-1:0] tag_drop_i,
    input logic [NumTagged-1:0] tag_empty_i,

    // BTB usefulness increment, held while the BTB queue holds the set
    input  logic           btb_set_busy_i,
    input  logic           btb_useful_busy_i,
    output btb_useful_wr_t btb_inc_o,

    // Usefulness for allocation, data the cycle after the address
    output tage_addr_t       [NumTagged-1:0] useful_rd_o,
    input  tage_useful_row_t [NumTagged-1:0] useful_rd_data_i,
    output logic             [NumTagged-1:0] useful_sample_o,
    output tage_useful_wr_t  [NumTagged-1:0] useful_wr_o,

    output use_alt_upd_t use_alt_upd_o,
    output logic         age_o,
    output logic         age_room_o,
    output ftq_idx_t     block_idx_o,
    output logic         busy_o
);

  // -------------------------------------------------------------------------
  // Decode the committed block
  // -------------------------------------------------------------------------

  ftq_block_t                                     block;
  region_t                                        region;
  rec_train_t                                     rec_train;
  logic       [NumRecords-1:0]                    false_hit;
  logic       [NumRecords-1:0]                    trained;
  logic       [NumRecords-1:0]                    outcome;
  logic       [NumRecords-1:0]                    cond;
  logic       [NumRecords-1:0][ProviderWidth-1:0] provider;
  logic       [NumRecords-1:0]                    mispredict;

  assign block     = commit_i.block;
  assign region    = region_of(block.start_pc);
  assign rec_train = rec_train_of(block);
  assign trained   = rec_train.trained;
  assign outcome   = rec_train.taken;
  assign cond      = rec_train.cond;

  // Select the providers of the trained records
  always_comb begin
    for (int unsigned r = 0; r < NumRecords; r++) begin
      false_hit[r]  = block.rec[r].false_hit;
      mispredict[r] = cond[r] && block.rec[r].pred_taken != outcome[r];
      // The corrected exit had no slot, so the bimodal table stands as its provider.
      provider[r]   = '0;
      if (r < NumSlots && commit_i.meta.tage[r].provider <= ProviderWidth'(NumTagged)) begin
        provider[r] = commit_i.meta.tage[r].provider;
      end
    end
  end

  // Provider and alternate predictions of the slots
  logic [NumSlots-1:0] disagree;
  logic [NumSlots-1:0] provider_right;
  logic [NumSlots-1:0] alt_right;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      disagree[s] = commit_i.meta.tage[s].provider_taken != commit_i.meta.tage[s].alt_taken;
      provider_right[s] = commit_i.meta.tage[s].provider_taken == outcome[s];
      alt_right[s] = commit_i.meta.tage[s].alt_taken == outcome[s];
    end
  end

  // Step the bimodal counter of every conditional record
  // A VPC virtual slot is no retired branch, so it steps the bimodal counter only as provider.
  bim_op_t                                       bim_op;
  logic    [NumRecords-1:0][RegionHalfwords-1:0] bim_rec_mask;

  always_comb begin
    bim_op = '0;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      bim_rec_mask[r] = '0;
      if (cond[r] && (!vslot_i || provider[r] == '0)) begin
        bim_rec_mask[r][block.rec[r].offset] = 1'b1;
        bim_op.mask[block.rec[r].offset]     = 1'b1;
        bim_op.taken[block.rec[r].offset]    = outcome[r];
      end
    end
  end

  // Update tagged providers, both slots of one set in one operation
  tag_op_t [NumTagged-1:0] tag_op;
  logic    [NumTagged-1:0] tag_op_valid;

  always_comb begin
    tag_op = '0;
    for (int unsigned t = 0; t < NumTagged; t++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (cond[s] && provider[s] == ProviderWidth'(t + 1)) begin
          tag_op[t].prov[s].valid = 1'b1;
          tag_op[t].prov[s].tag = tage_tag_of(region, commit_i.ckpt.hist, block.rec[s].offset, t);
          tag_op[t].prov[s].taken = outcome[s];
          tag_op[t].prov[s].useful_up = disagree[s] && provider_right[s];
          tag_op[t].prov[s].useful_down = disagree[s] && !provider_right[s];
        end
      end
      tag_op_valid[t] = tag_op[t].prov[0].valid || tag_op[t].prov[1].valid;
    end
  end

  // Move the use-alternate counter, slot 0 first
  logic [NumSlots-1:0] alt_valid;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      alt_valid[s] = cond[s] && provider[s] != '0 && commit_i.meta.tage[s].weak_new && disagree[s];
    end
  end

  // Request an allocation for the mispredicted conditional
  logic                                          alloc_req;
  logic [ProviderWidth-1:0]                      alloc_provider;
  logic                                          alloc_taken;
  logic [    NumTagged-1:0][TageTagMaxWidth-1:0] alloc_tags;

  always_comb begin
    alloc_req      = 1'b0;
    alloc_provider = '0;
    alloc_taken    = 1'b0;
    alloc_tags     = '0;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      if (mispredict[r] && provider[r] < ProviderWidth'(NumTagged)) begin
        alloc_req      = 1'b1;
        alloc_provider = provider[r];
        alloc_taken    = outcome[r];
        for (int unsigned t = 0; t < NumTagged; t++) begin
          alloc_tags[t] = tage_tag_of(region, commit_i.ckpt.hist, block.rec[r].offset, t);
        end
      end
    end
  end

  // Invalidate a false hit, place a new branch, retarget a repaired taken exit
  btb_op_t                   btb_op;
  logic    [ NumRecords-1:0] btb_cand;
  logic    [ NumRecords-1:0] btb_right;
  logic    [BtbWayWidth-1:0] btb_inc_way;

  always_comb begin
    for (int unsigned r = 0; r < NumRecords; r++) begin
      logic taken_hit;
      taken_hit = trained[r] && outcome[r] && block.rec[r].btb_hit;
      btb_cand[r] = !btb_skip_i[r] && (false_hit[r] || (trained[r] && !block.rec[r].btb_hit) ||
          (taken_hit && commit_i.resolve[r].mispredict &&
           !(block.rec[r].btype inside {BrRet, BrCoret})));
      btb_right[r] = !btb_skip_i[r] && taken_hit && !commit_i.resolve[r].mispredict;
    end
  end

  always_comb begin
    btb_op      = '0;
    btb_op.tag  = btb_tag_of(region);
    btb_op.asid = block.asid;
    btb_op.priv = block.priv;
    btb_inc_way = '0;
    for (int r = NumRecords - 1; r >= 0; r--) begin
      if (btb_cand[r]) begin
        btb_op.invalidate = false_hit[r];
        btb_op.offset     = block.rec[r].offset;
        btb_op.btype      = block.rec[r].btype;
        btb_op.rvc        = block.rec[r].rvc;
      end
      if (btb_right[r]) btb_inc_way = block.rec[r].btb_way;
    end
    btb_op.target = block.target;
  end

  // Sets of the block in every tagged table
  logic [NumTagged-1:0][TageSetWidth-1:0] tag_sets;

  always_comb begin
    for (int unsigned t = 0; t < NumTagged; t++) begin
      tag_sets[t] = tage_set_of(region, commit_i.ckpt.hist, t);
    end
  end

  // Latencies and prediction-only metadata train nothing here
  logic unused_commit;

  assign unused_commit = ^{commit_i.resolve, commit_i.meta.mp,
                           commit_i.meta.vpc, commit_i.ckpt.ras, block.straddle, block.rec};

  // -------------------------------------------------------------------------
  // Block stage
  // -------------------------------------------------------------------------

  logic                                                blk_valid_q;
  logic                                                issue_q;
  ftq_idx_t                                            block_idx_q;
  bank_t                                               bank_q;
  logic                                                btb_valid_q;
  logic       [  BtbSetWidth-1:0]                      btb_set_q;
  btb_op_t                                             btb_op_q;
  logic                                                btb_inc_q;
  logic       [  BtbWayWidth-1:0]                      btb_inc_way_q;
  logic                                                bim_pair_q;
  logic       [   NumRecords-1:0][RegionHalfwords-1:0] bim_rec_mask_q;
  logic       [    NumTagged-1:0]                      tag_pair_q;
  tage_pred_t [     NumSlots-1:0]                      pred_q;
  bim_row_t                                            bim_lookup_row_q;
  logic       [ BimHistDepth-1:0]                      bim_recent_q;
  logic                                                bim_near_q;
  conf_e      [     NumSlots-1:0]                      conf_q;
  logic                                                vslot_q;
  logic       [     NumSlots-1:0]                      outcome_q;
  logic       [     NumSlots-1:0]                      mispredict_q;
  logic       [  BimRowWidth-1:0]                      bim_row_q;
  bim_op_t                                             bim_op_q;
  logic       [    NumTagged-1:0]                      tag_refused_q;
  logic       [    NumTagged-1:0][   TageSetWidth-1:0] tag_sets_q;
  tag_op_t    [    NumTagged-1:0]                      tag_op_q;
  logic       [     NumSlots-1:0]                      alt_valid_q;
  logic       [     NumSlots-1:0]                      alt_inc_q;
  logic                                                alloc_req_q;
  logic                                                alloc_wait_q;
  logic       [ProviderWidth-1:0]                      alloc_provider_q;
  logic                                                alloc_taken_q;
  logic       [    NumTagged-1:0][TageTagMaxWidth-1:0] alloc_tags_q;
  logic       [   NumRecords-1:0]                      cond_q;
  logic                                                vpair_q;
  logic                                                age_pending_q;
  logic       [     AgeWidth-1:0]                      age_count_q;

  logic                                                issue;
  logic                                                accept;
  logic                                                done;

  assign issue = blk_valid_q && issue_q;

  // Tables above the provider take part in the allocation
  logic [NumTagged-1:0] above;
  logic                 decide;

  always_comb begin
    for (int unsigned t = 0; t < NumTagged; t++) begin
      above[t] = ProviderWidth'(t) >= alloc_provider_q;
    end
  end

  // Sample usefulness once those queues are empty, so every older change has landed, and
  // decide in the next cycle from the sampled rows. The read address is presented from the
  // issue cycle on, so the data of the sample cycle is already there. A queue that read in
  // the cycle before is not empty yet, so it never holds the port then.
  logic                             sample;
  logic                             sampled_q;
  tage_useful_row_t [NumTagged-1:0] useful_rows_q;

  assign sample = alloc_wait_q && !sampled_q && (&(tag_empty_i | ~above));
  assign decide = alloc_wait_q && sampled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q <= 1'b0;
    end else begin
      sampled_q <= sample;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample) useful_rows_q <= useful_rd_data_i;
  end

  // Choose the shortest table with a way of usefulness zero
  logic [NumTagged-1:0]               free_table;
  logic [NumTagged-1:0][TageWays-1:0] free_way;
  logic [NumTagged-1:0]               alloc_table;

  always_comb begin
    for (int unsigned t = 0; t < NumTagged; t++) begin
      free_way[t] = '0;
      for (int w = TageWays - 1; w >= 0; w--) begin
        if (useful_rows_q[t][w] == '0) free_way[t] = TageWays'(1 << w);
      end
      free_table[t] = above[t] && (|free_way[t]);
    end
  end

  assign alloc_table = free_table & ~(free_table - NumTagged'(1));

  // Remember the tables that refused the block's counter updates. The allocation is part of the
  // same operation on the set, so a refused table takes no allocation from this block either.
  logic [NumTagged-1:0] tag_refused_d;

  assign tag_refused_d = accept ? '0 : (tag_refused_q | (tag_drop_i & {NumTagged{issue}}));

  // Raise BTB usefulness once no queued operation can still rewrite the set
  logic inc_fire;

  assign inc_fire = blk_valid_q && btb_inc_q && !btb_set_busy_i && !btb_useful_busy_i;

  // Count trained conditionals, a virtual slot trained beside this block among them, and age
  // after every tagged queue has drained
  logic [AgeWidth:0] age_sum;
  logic [       2:0] block_conds;
  logic              age_fire;
  logic              age_pending_d;

  always_comb begin
    block_conds = 3'(vpair_q);
    for (int unsigned r = 0; r < NumRecords; r++) block_conds += 3'(cond_q[r]);
  end

  assign age_sum = {1'b0, age_count_q} + (AgeWidth + 1)'(block_conds);
  assign age_fire = age_pending_q && !issue && !alloc_wait_q && (&tag_empty_i);
  assign age_pending_d = (age_pending_q && !age_fire) || (issue && age_sum[AgeWidth]);

  // Leave room for the block in this stage, a block that passes a VPC walk and the walk's slots
  // before the count wraps, so that aging falls where commit order puts it
  localparam int unsigned PassMargin = 16;

  assign age_room_o = !age_pending_q &&
      {1'b0, age_count_q} + (AgeWidth + 1)'(PassMargin) < (AgeWidth + 1)'(1 << AgeWidth);

  // Release the block when all of its steps are done
  logic [NumSlots-1:0] alt_valid_d;
  logic                alloc_wait_d;
  logic                btb_inc_d;

  always_comb begin
    alt_valid_d = alt_valid_q;
    if (blk_valid_q) begin
      if (alt_valid_q[0]) alt_valid_d[0] = 1'b0;
      else alt_valid_d[1] = 1'b0;
    end
  end

  assign alloc_wait_d = (alloc_wait_q && !decide) || (issue && alloc_req_q);
  assign btb_inc_d = btb_inc_q && !inc_fire;
  assign done = blk_valid_q && alt_valid_d == '0 && !alloc_wait_d && !age_pending_d && !btb_inc_d;
  assign commit_ready_o = enable_i && (!blk_valid_q || done);
  assign accept = commit_valid_i && commit_ready_o;
  assign busy_o = blk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_valid_q   <= 1'b0;
      issue_q       <= 1'b0;
      alt_valid_q   <= '0;
      alloc_req_q   <= 1'b0;
      alloc_wait_q  <= 1'b0;
      btb_valid_q   <= 1'b0;
      btb_inc_q     <= 1'b0;
      bim_pair_q    <= 1'b0;
      tag_pair_q    <= '0;
      tag_refused_q <= '0;
      cond_q        <= '0;
      vpair_q       <= 1'b0;
      age_pending_q <= 1'b0;
      age_count_q   <= '0;
    end else begin
      alt_valid_q   <= alt_valid_d;
      alloc_wait_q  <= alloc_wait_d;
      btb_inc_q     <= btb_inc_d;
      age_pending_q <= age_pending_d;
      tag_refused_q <= tag_refused_d;
      if (issue) begin
        issue_q     <= 1'b0;
        age_count_q <= age_sum[AgeWidth-1:0];
      end
      if (done) blk_valid_q <= 1'b0;
      if (accept) begin
        blk_valid_q <= 1'b1;
        issue_q     <= 1'b1;
        alt_valid_q <= alt_valid;
        alloc_req_q <= alloc_req;
        btb_valid_q <= |btb_cand;
        btb_inc_q   <= |btb_right;
        bim_pair_q  <= vpair_queues_i[0];
        tag_pair_q  <= vpair_queues_i[NumTagged:1];
        cond_q      <= cond;
        vpair_q     <= |vpair_queues_i;
      end
    end
  end

  // Mark the history entries that will hold the writes made since the block's lookup when its
  // operation is inserted, in the next cycle. A write of this cycle shifts the history once more,
  // so both marks are formed from the count and the late write only chooses between them.
  bim_count_t                    bim_since;
  logic       [BimHistDepth-1:0] bim_recent;
  logic                          bim_near;

  assign bim_since = bim_count_i - commit_i.meta.bim_count;

  always_comb begin
    for (int unsigned i = 0; i < BimHistDepth; i++) begin
      bim_recent[i] = bim_counted_i ? bim_since >= bim_count_t'(i) : bim_since > bim_count_t'(i);
    end
  end

  assign bim_near = bim_counted_i ? bim_since < bim_count_t'(BimHistDepth) :
      bim_since <= bim_count_t'(BimHistDepth);

  always_ff @(posedge clk_i) begin
    if (accept) begin
      block_idx_q      <= commit_i.idx;
      bank_q           <= bank_of(region, vparity_i);
      btb_set_q        <= btb_set_of(region);
      btb_op_q         <= btb_op;
      btb_inc_way_q    <= btb_inc_way;
      bim_row_q        <= bim_row_of(region);
      bim_op_q         <= bim_op;
      bim_rec_mask_q   <= bim_rec_mask;
      pred_q           <= commit_i.meta.tage;
      bim_lookup_row_q <= commit_i.meta.bim_row;
      bim_recent_q     <= bim_recent;
      bim_near_q       <= bim_near;
      conf_q           <= commit_i.meta.conf;
      vslot_q          <= vslot_i;
      outcome_q        <= outcome[NumSlots-1:0];
      mispredict_q     <= mispredict[NumSlots-1:0];
      tag_sets_q       <= tag_sets;
      tag_op_q         <= tag_op;
      alt_inc_q        <= alt_right;
      alloc_provider_q <= alloc_provider;
      alloc_taken_q    <= alloc_taken;
      alloc_tags_q     <= alloc_tags;
    end
  end

  // Leave out steps that the prediction-time counters show to change nothing
  // The row and the TAGE metadata are registered first, because the FTQ's metadata arrives too
  // late to decide at the commit port. The bimodal row is recorded for every block, so every
  // conditional record checks its own counter. Only a slot that was conditional at prediction
  // carries real TAGE metadata. A VPC virtual slot trains every step.
  logic    [NumRecords-1:0] bim_needed;
  logic    [  NumSlots-1:0] tag_needed;
  bim_op_t                  bim_kept;
  tag_op_t [ NumTagged-1:0] tag_kept;

  always_comb begin
    bim_needed = '1;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      logic bim_saturated;
      bim_saturated = 1'b0;
      for (int unsigned h = 0; h < RegionHalfwords; h++) begin
        if (bim_rec_mask_q[r][h] && bim_lookup_row_q[h] == {BimCtrWidth{bim_op_q.taken[h]}}) begin
          bim_saturated = 1'b1;
        end
      end
      if (!vslot_q) bim_needed[r] = !bim_saturated;
    end
  end

  always_comb begin
    tag_needed = '1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic recorded;
      logic tag_saturated;
      recorded = !vslot_q && conf_q[s] != ConfNone;
      tag_saturated = pred_q[s].provider_ctr == {TageCtrWidth{outcome_q[s]}};
      if (recorded) begin
        tag_needed[s] = !tag_saturated || pred_q[s].provider_taken != pred_q[s].alt_taken ||
            mispredict_q[s];
      end
    end
  end

  always_comb begin
    bim_kept      = bim_op_q;
    bim_kept.mask = '0;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      if (bim_needed[r]) bim_kept.mask |= bim_rec_mask_q[r];
    end
    for (int unsigned t = 0; t < NumTagged; t++) begin
      tag_kept[t] = tag_op_q[t];
      for (int unsigned s = 0; s < NumSlots; s++) begin
        tag_kept[t].prov[s].valid = tag_op_q[t].prov[s].valid && tag_needed[s];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------

  assign block_idx_o      = block_idx_q;
  assign ins_bank_o       = bank_q;
  assign btb_ins_valid_o  = issue && btb_valid_q;
  assign btb_ins_row_o    = btb_set_q;
  assign btb_ins_op_o     = btb_op_q;
  assign bim_ins_valid_o  = issue && ((|bim_kept.mask) || bim_pair_q);
  assign bim_ins_row_o    = bim_row_q;
  assign bim_ins_op_o     = bim_kept;
  assign bim_ins_known_o  = !vslot_q && !bim_pair_q;
  assign bim_ins_data_o   = bim_lookup_row_q;
  assign bim_ins_recent_o = bim_recent_q;
  assign bim_ins_near_o   = bim_near_q;
  assign tag_ins_row_o    = tag_sets_q;

  // Insert provider updates first, the allocation once it is decided
  always_comb begin
    for (int unsigned t = 0; t < NumTagged; t++) begin
      tag_ins_valid_o[t] = (issue && (tag_kept[t].prov[0].valid || tag_kept[t].prov[1].valid ||
          tag_pair_q[t])) ||
          (decide && alloc_table[t] && !tag_refused_q[t]);
      tag_ins_op_o[t] = tag_kept[t];
      if (decide) begin
        tag_ins_op_o[t]             = '0;
        tag_ins_op_o[t].alloc       = 1'b1;
        tag_ins_op_o[t].alloc_way   = free_way[t];
        tag_ins_op_o[t].alloc_tag   = alloc_tags_q[t];
        tag_ins_op_o[t].alloc_taken = alloc_taken_q;
      end
    end
  end

  // Read usefulness ahead of the sample, decay it when no table has a free way
  always_comb begin
    for (int unsigned t = 0; t < NumTagged; t++) begin
      useful_rd_o[t].valid = blk_valid_q && alloc_req_q && above[t];
      useful_sample_o[t]   = sample && above[t];
      useful_rd_o[t].bank  = bank_q;
      useful_rd_o[t].set   = tag_sets_q[t];
      useful_wr_o[t].valid = decide && free_table == '0 && above[t];
      useful_wr_o[t].bank  = bank_q;
      useful_wr_o[t].set   = tag_sets_q[t];
      useful_wr_o[t].mask  = '1;
      for (int unsigned w = 0; w < TageWays; w++) begin
        useful_wr_o[t].useful[w] = useful_rows_q[t][w] == '0 ? '0 :
            useful_rows_q[t][w] - TageUsefulWidth'(1);
      end
    end
  end

  always_comb begin
    btb_inc_o       = '0;
    btb_inc_o.valid = inc_fire;
    btb_inc_o.bank  = bank_q;
    btb_inc_o.set   = btb_set_q;
    btb_inc_o.mask  = BtbWays'(1 << btb_inc_way_q);
    btb_inc_o.inc   = 1'b1;
  end

  // One use-alternate update per cycle, slot 0 first
  assign use_alt_upd_o.valid = blk_valid_q && (|alt_valid_q);
  assign use_alt_upd_o.inc   = alt_valid_q[0] ? alt_inc_q[0] : alt_inc_q[1];
  assign age_o               = age_fire;

  // Checks
`ifndef SYNTHESIS
  bim_count_t since_q;

  always_ff @(posedge clk_i) begin
    if (accept) since_q <= bim_since + bim_count_t'(bim_counted_i);
  end

  `MBP_ASSERT_NEVER(BimCountBound,
                    bim_ins_valid_o && bim_ins_known_o && since_q > bim_count_t'(BimCountMax),
                    clk_i, rst_ni)
`endif
  `MBP_ASSERT_NEVER(GenAllocQueueBusy, decide && (|(alloc_table & ~tag_empty_i)), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(GenAllocRefused, decide && (|(tag_drop_i & alloc_table)), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(GenIssueWithoutBlock, !blk_valid_q && issue_q, clk_i, rst_ni)
  `MBP_ASSERT(GenIssueOnce, issue |=> !issue_q || $past(accept), clk_i, rst_ni)
  `MBP_ASSERT(GenAcceptThenIssue, accept |=> issue, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(GenAcceptWhileBusy, accept && blk_valid_q && !done, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(GenTrainWhileInit, !enable_i && (accept || blk_valid_q), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(GenTwoBtbRecords, commit_valid_i && !$onehot0(btb_cand), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(GenBtbOpAndInc, commit_valid_i && (|btb_cand) && (|btb_right), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(GenTwoMispredicts, commit_valid_i && !$onehot0(mispredict), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(GenPairShared, accept && (|(vpair_queues_i &{tag_op_valid, |bim_op.mask})),
                    clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(GenKnownOutputs, {commit_ready_o, btb_ins_valid_o, bim_ins_valid_o,
                                      tag_ins_valid_o, btb_inc_o.valid, use_alt_upd_o.valid, age_o
                    }, clk_i, rst_ni)

endmodule
