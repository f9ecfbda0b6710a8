// Fetch target generator

module mbp_fetch_gen
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the micro-BTB, TAGE, VPC and return-stack enables are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pc_t  reset_pc_i,
    input logic init_busy_i,
    input logic hold_i,
    input logic flush_i,

    // Restart from the FTQ
    input restart_t restart_i,

    // Table lookup
    input  bank_steal_t                steal_i,
    output lookup_req_t                lookup_o,
    output bank_t                      next_bank_o,
    // The usefulness counters in the response are read by training only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  btb_set_t                   btb_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bim_row_t                   bim_row_i,
    input  bim_count_t                 bim_count_i,
    output tage_slots_t                tage_slots_o,
    input  tage_pred_t  [NumSlots-1:0] tage_pred_i,

    // History and return stack
    input  hist_ckpt_t    hist_ckpt_i,
    output hist_upd_t     hist_upd_o,
    output hist_restore_t hist_restore_o,
    input  ras_ckpt_t     ras_ckpt_i,
    output ras_upd_t      ras_upd_o,
    output ras_restore_t  ras_restore_o,

    // FTQ write
    output ftq_enq_t ftq_enq_o,
    input  logic     ftq_enq_ready_i,
    output logic     ftq_offer_o,
    output logic     ftq_enq_wait_o,
    output ftq_fin_t ftq_fin_o,
    input  logic     ftq_squash_i,

    // VPC walk
    output logic                       vpc_s1_want_o,
    output logic                       vpc_s1_read_o,
    output offset_t                    vpc_s1_offset_o,
    output vpc_start_t                 vpc_start_o,
    output logic                       vpc_start_act_o,
    output logic                       vpc_abort_o,
    input  logic                       vpc_busy_i,
    input  vpc_result_t                vpc_result_i,
    input  logic        [         1:0] vpc_walk_read_i,
    input  bank_t                      vpc_walk_bank_i,
    output tage_pred_t  [NumSlots-1:0] s3_tage_o,
    // Confidence-cost decision on the s3 block
    output conf_s3_t                   conf_s3_o,
    input  conf_slot_t  [NumSlots-1:0] conf_s3_i,

    output events_t events_o
);

  `include "mbp_assert.svh"

  localparam priv_t ResetPriv = priv_t'(3);

  // A walk reads VpcSlots/2 pairs of virtual slots. The bound leaves room for training steals
  // that delay each pair read.
  localparam int unsigned WaitBound = 4 * VpcSlots;

  // Exit of a shape as the history sees it
  function automatic hist_exit_t hist_exit_of(input pc_t start_pc, input exit_kind_e kind,
                                              input offset_t offset, input pc_t target);
    hist_exit_t result;
    result.taken  = kind == ExitTaken;
    result.br_pc  = {region_of(start_pc), offset};
    result.target = target;
    return result;
  endfunction

  // Return-stack action of a shape. The push address adds only to the offset and picks the
  // next region on a carry, so no 47-bit adder follows the micro-BTB read at s1.
  function automatic ras_action_t ras_action_of(input pc_t start_pc, input exit_kind_e kind,
                                                input offset_t offset, input br_type_e btype,
                                                input logic rvc);
    ras_action_t                 result;
    logic        [OffsetWidth:0] sum;
    sum = {1'b0, offset} + (OffsetWidth + 1)'(rvc ? 1 : 2);
    result.op = (kind == ExitTaken) ? ras_op_of(btype) : RasNone;
    result.push_addr = {
      sum[OffsetWidth] ? region_of(start_pc) + 1'b1 : region_of(start_pc), sum[OffsetWidth-1:0]
    };
    return result;
  endfunction

  // Bank read by the VPC walk in this cycle
  function automatic logic walk_reads(input logic [1:0] lanes, input bank_t walk_bank,
                                      input bank_t bank);
    return (lanes[0] && (walk_bank == bank)) || (lanes[1] && ((walk_bank ^ 2'b01) == bank));
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic                       s1_valid_q;
  logic                       s1_valid_d;
  logic                       s1_repeat_q;  // repeated at s2 for a walk that s1 did not expect
  logic                       s1_repeat_d;
  pc_t                        s1_pc_q;
  pc_t                        s1_pc_d;
  asid_t                      s1_asid_q;
  asid_t                      s1_asid_d;
  priv_t                      s1_priv_q;
  priv_t                      s1_priv_d;

  logic                       s2_valid_q;
  logic                       s2_valid_d;
  pc_t                        s2_pc_q;
  pc_t                        s2_pc_d;
  asid_t                      s2_asid_q;
  asid_t                      s2_asid_d;
  priv_t                      s2_priv_q;
  priv_t                      s2_priv_d;
  blk_shape_t                 s2_pred_shape_q;  // shape the younger stream follows
  blk_shape_t                 s2_pred_shape_d;
  logic                       s2_pred_hit_q;  // micro-BTB gave that shape for this PC
  logic                       s2_pred_hit_d;
  logic                       s2_pred_walk_q;  // walk bit that s1 read
  logic                       s2_pred_walk_d;
  logic                       s2_may_walk_q;  // s1 read virtual slot 1 for it
  logic                       s2_may_walk_d;
  logic                       s2_repeated_q;  // s1 took it as a repeat
  logic                       s2_repeated_d;
  ckpt_t                      s2_ckpt_q;
  ckpt_t                      s2_ckpt_d;

  logic                       s3_valid_q;
  logic                       s3_valid_d;
  pc_t                        s3_pc_q;
  asid_t                      s3_asid_q;
  priv_t                      s3_priv_q;
  blk_shape_t                 s3_pred_shape_q;
  logic                       s3_pred_hit_q;
  logic                       s3_pred_walk_q;
  logic                       s3_walk_bit_q;
  blk_shape_t                 s3_s2_shape_q;
  ckpt_t                      s3_ckpt_q;
  ftq_rec_t    [NumSlots-1:0] s3_slot_q;
  bim_row_t                   s3_bim_row_q;
  bim_count_t                 s2_bim_count_q;
  bim_count_t                 s3_bim_count_q;
  pc_t         [NumSlots-1:0] s3_slot_target_q;
  logic                       s3_third_valid_q;
  offset_t                    s3_third_offset_q;
  logic                       s3_walk_q;
  logic                       s3_walk_slot_q;
  logic                       s3_walk_abort_q;

  // Block written into the FTQ before its walk decided
  logic                       walk_wait_q;
  pc_t                        walk_pc_q;
  asid_t                      walk_asid_q;
  priv_t                      walk_priv_q;
  blk_shape_t                 walk_shape_q;
  ckpt_t                      walk_ckpt_q;
  ras_action_t                walk_ras_act_q;
  ras_age_t                   walk_age_q;  // cycles since its s1 cycle
  logic                       walk_late;

  // ---------------------------------------------------------------------------
  // s1: micro-BTB prediction
  // ---------------------------------------------------------------------------

  logic                       ubtb_hit;
  blk_shape_t                 ubtb_shape;
  logic                       ubtb_walk;
  logic                       ubtb_wr_valid;
  pc_t                        ubtb_wr_pc;
  blk_shape_t                 ubtb_wr_shape;
  logic                       ubtb_wr_walk;
  logic                       s1_hit;
  logic                       s1_walk_bit;
  blk_shape_t                 s1_shape;
  region_t                    s1_region;
  bank_t                      s1_bank;
  lookup_req_t                s1_lookup;

  assign s1_region = region_of(s1_pc_q);
  assign s1_bank   = bank_of(s1_region, 1'b0);
  assign s1_hit    = cfg_i.ubtb_en && ubtb_hit;
  assign s1_walk_bit = s1_hit && ubtb_walk;

  // Note a cached indirect exit, which makes virtual slot 1 worth reading with the lookup
  logic s1_indirect;

  assign s1_indirect = s1_hit && (ubtb_shape.exit_kind == ExitTaken)
      && (ubtb_shape.exit_type inside {BrInd, BrICall});

  // Use the cached shape on a hit, else fall through to the next region
  always_comb begin
    if (s1_hit) begin
      s1_shape = ubtb_shape;
      if (cfg_i.ras_en && (ubtb_shape.exit_kind == ExitTaken)
          && (ubtb_shape.exit_type inside {BrRet, BrCoret})) begin
        s1_shape.target = ras_ckpt_i.top;
      end
    end else begin
      s1_shape            = '0;
      s1_shape.exit_kind  = ExitFall;
      s1_shape.end_offset = offset_t'(RegionHalfwords - 1);
      s1_shape.target     = region_base(s1_region + 1'b1);
    end
  end

  always_comb begin
    s1_lookup              = '0;
    s1_lookup.valid        = 1'b1;
    s1_lookup.region       = s1_region;
    s1_lookup.start_offset = offset_of(s1_pc_q);
    s1_lookup.bank         = s1_bank;
    s1_lookup.hist         = hist_ckpt_i;
    s1_lookup.asid         = s1_asid_q;
    s1_lookup.priv         = s1_priv_q;
  end

  // ---------------------------------------------------------------------------
  // s2: block from the BTB set and the bimodal row
  // ---------------------------------------------------------------------------

  ftq_rec_t    [NumSlots-1:0] s2_slot;
  pc_t         [NumSlots-1:0] s2_slot_target;
  logic                       s2_third_valid;
  offset_t                    s2_third_offset;
  blk_shape_t                 s2_shape;
  logic                       s2_split;
  logic                       s2_differs;
  hist_exit_t                 s2_hist_exit;
  ras_action_t                s2_ras_act;
  logic        [ BtbWays-1:0] s2_exit_sel;
  logic        [ BtbWays-1:0] s2_split_sel;
  logic                       s2_walk_found;
  logic                       s2_walk_slot;

  // Every exit candidate is formed from the ways in parallel, and the BTB hits only pick one
  mbp_fetch_s2 u_s2 (
      .start_pc_i    (s2_pc_q),
      .asid_i        (s2_asid_q),
      .priv_i        (s2_priv_q),
      .btb_set_i     (btb_rsp_i),
      .bim_row_i     (bim_row_i),
      .ras_top_i     (s2_ckpt_q.ras.top),
      .ras_en_i      (cfg_i.ras_en),
      .vpc_en_i      (cfg_i.vpc_en),
      .pred_hit_i    (s2_pred_hit_q),
      .pred_shape_i  (s2_pred_shape_q),
      .slot_o        (s2_slot),
      .slot_target_o (s2_slot_target),
      .third_valid_o (s2_third_valid),
      .third_offset_o(s2_third_offset),
      .shape_o       (s2_shape),
      .split_o       (s2_split),
      .differs_o     (s2_differs),
      .hist_exit_o   (s2_hist_exit),
      .ras_act_o     (s2_ras_act),
      .exit_sel_o    (s2_exit_sel),
      .split_sel_o   (s2_split_sel),
      .walk_o        (s2_walk_found),
      .walk_slot_o   (s2_walk_slot)
  );

  // Tagged tables compare their tags on the s2 data with these offsets. An indirect jump or call
  // is predicted too, as virtual slot 0 of its walk.
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      tage_slots_o.valid[k] = s2_valid_q && s2_slot[k].valid
          && ((s2_slot[k].btype == BrCond)
          || (cfg_i.vpc_en && (s2_slot[k].btype inside {BrInd, BrICall})));
      tage_slots_o.offset[k] = s2_slot[k].offset;
    end
  end

  // Start a walk for an indirect jump or call that can be the exit, when s1 read virtual slot 1
  // for the block. Repeat it from s1 when s1 did not.
  logic s2_walk;
  logic s2_repeat_want;

  assign s2_walk = s2_valid_q && cfg_i.vpc_en && s2_walk_found && s2_may_walk_q;
  assign s2_repeat_want = s2_valid_q && cfg_i.vpc_en && s2_walk_found && !s2_may_walk_q
      && !s2_repeated_q;

  // ---------------------------------------------------------------------------
  // s3: final shape from the tagged-table directions
  // ---------------------------------------------------------------------------

  localparam int unsigned NumExits = NumSlots + 1;

  ftq_rec_t   [NumSlots-1:0]               s3_slot;
  logic       [NumSlots-1:0]               s3_taken;
  ftq_rec_t   [NumExits-1:0][NumSlots-1:0] s3_cand_slot;
  blk_shape_t [NumExits-1:0]               s3_cand_shape;
  exit_rec_e  [NumExits-1:0]               s3_cand_rec;
  logic       [NumExits-1:0]               s3_cand_split;
  logic       [NumExits-1:0]               s3_cand_differs;
  logic       [NumExits-1:0]               s3_pick;
  blk_shape_t                              s3_shape;
  exit_rec_e                               s3_exit_rec;
  logic                                    s3_split;
  logic                                    s3_differs;

  tage_pred_t [NumSlots-1:0]               s3_tage;
  blk_shape_t [NumSlots-1:0]               s3_cand_bare;
  logic       [NumSlots-1:0]               s3_cand_bare_differs;
  blk_shape_t                              s3_s2_bare;
  logic                                    s3_walk_exit;
  logic                                    s3_walk_now;

  assign s3_tage = tage_pred_i;

  // Apply the tagged-table directions
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      s3_slot[k] = s3_slot_q[k];
      if (cfg_i.tage_en && s3_slot_q[k].valid && (s3_slot_q[k].btype == BrCond)) begin
        s3_slot[k].pred_taken = s3_tage[k].taken;
      end
      s3_taken[k] = s3_slot[k].valid && s3_slot[k].pred_taken;
    end
  end

  // Form the shape for an exit at slot 0, at slot 1 and for none from registers alone, so the
  // late TAGE directions only pick one of them.
  for (genvar e = 0; e < NumExits; e++) begin : g_s3_cand
    always_comb begin
      for (int k = 0; k < NumSlots; k++) begin
        s3_cand_slot[e][k]            = s3_slot_q[k];
        s3_cand_slot[e][k].pred_taken = k == e;
      end
    end

    mbp_fetch_shape u_shape (
        .start_pc_i    (s3_pc_q),
        .slot_i        (s3_cand_slot[e]),
        .slot_target_i (s3_slot_target_q),
        .third_valid_i (s3_third_valid_q),
        .third_offset_i(s3_third_offset_q),
        .shape_o       (s3_cand_shape[e]),
        .exit_rec_o    (s3_cand_rec[e]),
        .split_o       (s3_cand_split[e])
    );

    assign s3_cand_differs[e] = s3_cand_shape[e] != s3_s2_shape_q;
  end

  // Compare the slot exits without the target, which a walk replaces late in the cycle
  always_comb begin
    s3_s2_bare        = s3_s2_shape_q;
    s3_s2_bare.target = '0;
    for (int k = 0; k < NumSlots; k++) begin
      s3_cand_bare[k]         = s3_cand_shape[k];
      s3_cand_bare[k].target  = '0;
      s3_cand_bare_differs[k] = s3_cand_bare[k] != s3_s2_bare;
    end
  end

  // Pick the first taken slot
  always_comb begin
    s3_pick[0] = s3_taken[0];
    s3_pick[1] = !s3_taken[0] && s3_taken[1];
    s3_pick[2] = !s3_taken[0] && !s3_taken[1];
    s3_shape    = '0;
    s3_exit_rec = RecSlot0;
    s3_split    = 1'b0;
    s3_differs  = 1'b0;
    for (int e = 0; e < NumExits; e++) begin
      s3_shape |= s3_pick[e] ? s3_cand_shape[e] : '0;
      s3_exit_rec = s3_pick[e] ? s3_cand_rec[e] : s3_exit_rec;
      s3_split |= s3_pick[e] && s3_cand_split[e];
      s3_differs |= s3_pick[e] && s3_cand_differs[e];
    end

    // Take the walk target when the walk decides in this cycle, else keep the one s2 gave
    s3_walk_exit = s3_walk_q && (s3_walk_slot_q ? s3_pick[1] : s3_pick[0]);
    s3_walk_now  = s3_walk_exit && vpc_result_i.valid;
    if (s3_walk_now) begin
      s3_shape.target = vpc_result_i.target;
      s3_differs = vpc_result_i.differs
          || (s3_walk_slot_q ? s3_cand_bare_differs[1] : s3_cand_bare_differs[0]);
    end
  end

  mbp_ubtb u_ubtb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .lookup_pc_i(s1_pc_q),
      .hit_o      (ubtb_hit),
      .shape_o    (ubtb_shape),
      .walk_o     (ubtb_walk),
      .wr_valid_i (ubtb_wr_valid),
      .wr_pc_i    (ubtb_wr_pc),
      .wr_shape_i (ubtb_wr_shape),
      .wr_walk_i  (ubtb_wr_walk)
  );

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------

  logic       restart;
  logic       flush_replay;
  logic       walk_decide;
  logic       walk_override;
  logic       walk_final;
  logic       walk_redirect;
  logic       walk_drop;
  blk_shape_t walk_shape;
  logic       s3_act;
  logic       s3_walk_abort;
  logic       s3_enq_wait;
  logic       s3_replay;
  logic       s3_write;
  logic       s3_override;
  logic       s2_act;
  logic       s2_live;
  logic       s2_repeat;
  logic       s2_remainder;
  logic       s2_remainder_fields;
  logic       s2_override;
  logic       s1_act;
  logic       s1_stolen;
  logic       s1_vpc_want;
  logic       s1_walk_wait;
  logic       s1_advance;
  logic       s1_load;
  logic       early_restore;
  region_t    s2_region;
  bank_t      s2_bank;
  logic       repeat_stolen;
  pc_t        oldest_pc;
  asid_t      oldest_asid;
  priv_t      oldest_priv;
  hist_ckpt_t oldest_hist;

  // A restart during the initialization walk is held by the FTQ, so it is ignored here.
  assign restart = restart_i.valid && !init_busy_i;

  // A context flush replays the oldest block in flight so that none writes a stale shape into
  // the cleared micro-BTB. A block that waits in the FTQ for its walk is the oldest.
  assign flush_replay = flush_i && !restart && (walk_wait_q || s2_valid_q || s3_valid_q);

  // Finalise the waiting entry when its walk decides, and override when the target changed.
  // A repair squash removes the waiting entry, so a decision in the squash cycle sends no
  // finalise and neither restores nor writes the micro-BTB. Its s1 redirect still goes ahead,
  // because the restart replaces it before a lookup, and keeping the late squash off the
  // pipeline controls keeps it off the s3-to-s1 path.
  assign walk_decide = walk_wait_q && vpc_result_i.valid && !restart && !flush_i;
  assign walk_override = walk_decide && vpc_result_i.differs;
  assign walk_final = walk_decide && !ftq_squash_i;
  assign walk_redirect = walk_override && !ftq_squash_i;
  assign walk_drop = walk_wait_q && flush_i && !restart;

  always_comb begin
    walk_shape        = walk_shape_q;
    walk_shape.target = vpc_result_i.target;
  end

  // s3 writes the FTQ or replays from s1 when the FTQ is full. A hold aborts a walk that has
  // not left s3, and the block is predicted again once prediction resumes.
  assign s3_act = s3_valid_q && !restart && !flush_i && !walk_override;
  assign s3_walk_abort = s3_walk_q && (hold_i || s3_walk_abort_q);
  assign s3_replay = s3_act && (s3_walk_abort || !ftq_enq_ready_i);
  assign s3_write = s3_act && !s3_walk_abort && ftq_enq_ready_i;
  assign ftq_offer_o = s3_act && !s3_walk_abort;
  assign s3_override = s3_write && s3_differs;
  assign s3_enq_wait = s3_write && s3_walk_exit && !vpc_result_i.valid;

  assign s2_live = s2_valid_q && !restart && !flush_i && !walk_override && !s3_replay
      && !s3_override;
  assign s2_act = s2_live;
  assign s2_repeat = s2_live && s2_repeat_want;

  // s2 overrides, or builds the remainder next cycle from a repeat of its own read
  assign s2_region = region_of(s2_pc_q);
  assign s2_bank = bank_of(s2_region, 1'b0);
  assign repeat_stolen = (steal_i.valid && (steal_i.bank == s2_bank)) || walk_reads(
      vpc_walk_read_i, vpc_walk_bank_i, s2_bank
  );
  assign s2_remainder = s2_act && s2_differs && s2_split && !hold_i && !repeat_stolen
      && (s2_pred_shape_q.exit_kind != ExitTaken);
  assign s2_override = s2_act && s2_differs && !s2_remainder && !s2_repeat;

  // Pick the lookup fields without the redirects of s3 and the walk. Each of them also stops the
  // s1 lookup, so the fields are read only where this choice equals s2_remainder.
  assign s2_remainder_fields = s2_valid_q && s2_differs && s2_split && !hold_i
      && !repeat_stolen && (s2_pred_shape_q.exit_kind != ExitTaken);

  // s1 issues its lookup unless held, squashed or its bank is taken. A block that would read
  // virtual slot 1 also waits for a steal of that bank.
  assign s1_act = s1_valid_q && !init_busy_i && !hold_i && !flush_i && ftq_enq_ready_i
      && !restart && !walk_override && !s3_replay && !s3_override && !s2_override
      && !s2_remainder && !s2_repeat && !s1_walk_wait;
  assign s1_vpc_want = cfg_i.vpc_en && (!s1_hit || s1_indirect || s1_walk_bit || s1_repeat_q);

  // Keep a block that may walk out of s1 until an older walk has decided. Its lookup then
  // comes after the older walk's reads, so its own walk starts in the next cycle.
  assign s1_walk_wait = s1_vpc_want && (s2_walk || vpc_busy_i);
  assign s1_stolen = (steal_i.valid && (steal_i.bank == s1_bank)) || walk_reads(
      vpc_walk_read_i, vpc_walk_bank_i, s1_bank
  ) || (s1_vpc_want && !(|vpc_walk_read_i) && steal_i.valid && (steal_i.bank == (s1_bank ^ 2'b01)));
  assign s1_advance = s1_act && !s1_stolen;

  // Pick the oldest block in flight for a flush replay
  always_comb begin
    if (walk_wait_q) begin
      oldest_pc   = walk_pc_q;
      oldest_asid = walk_asid_q;
      oldest_priv = walk_priv_q;
      oldest_hist = walk_ckpt_q.hist;
    end else if (s3_valid_q) begin
      oldest_pc   = s3_pc_q;
      oldest_asid = s3_asid_q;
      oldest_priv = s3_priv_q;
      oldest_hist = s3_ckpt_q.hist;
    end else begin
      oldest_pc   = s2_pc_q;
      oldest_asid = s2_asid_q;
      oldest_priv = s2_priv_q;
      oldest_hist = s2_ckpt_q.hist;
    end
  end

  // ---------------------------------------------------------------------------
  // Next-PC select
  // ---------------------------------------------------------------------------

  // Pick among the redirects that do not wait for the lookup data first. The s1 and s2 choices
  // exclude every older redirect by construction, so they take the last two legs and the BTB
  // data pass only those.
  pc_t   early_pc;
  asid_t early_asid;
  priv_t early_priv;

  always_comb begin
    s1_valid_d = s1_valid_q;
    early_pc   = s1_pc_q;
    early_asid = s1_asid_q;
    early_priv = s1_priv_q;
    if (init_busy_i) begin
      s1_valid_d = 1'b0;
      early_pc   = reset_pc_i;
      early_asid = '0;
      early_priv = ResetPriv;
    end else if (restart) begin
      s1_valid_d = 1'b1;
      early_pc   = restart_i.pc;
      early_asid = restart_i.asid;
      early_priv = restart_i.priv;
    end else if (!s1_valid_q) begin
      s1_valid_d = 1'b1;
      early_pc   = reset_pc_i;
      early_asid = '0;
      early_priv = ResetPriv;
    end else if (flush_replay) begin
      early_pc   = oldest_pc;
      early_asid = oldest_asid;
      early_priv = oldest_priv;
    end else if (walk_override) begin
      early_pc   = vpc_result_i.target;
      early_asid = walk_asid_q;
      early_priv = walk_priv_q;
    end else if (s3_replay) begin
      early_pc   = s3_pc_q;
      early_asid = s3_asid_q;
      early_priv = s3_priv_q;
    end else if (s3_override) begin
      early_pc   = s3_shape.target;
      early_asid = s3_asid_q;
      early_priv = s3_priv_q;
    end
  end

  always_comb begin
    s1_pc_d   = early_pc;
    s1_asid_d = early_asid;
    s1_priv_d = early_priv;
    if (s2_override) begin
      s1_pc_d   = s2_shape.target;
      s1_asid_d = s2_asid_q;
      s1_priv_d = s2_priv_q;
    end else if (s2_repeat) begin
      s1_pc_d   = s2_pc_q;
      s1_asid_d = s2_asid_q;
      s1_priv_d = s2_priv_q;
    end else if (s1_advance) begin
      s1_pc_d = s1_shape.target;
    end
  end

  // Flag a repeated block until its lookup issues or another next PC replaces it
  assign s1_load = init_busy_i || restart || !s1_valid_q || flush_replay || walk_override
      || s3_replay || s3_override || s2_override || s1_advance;
  assign s1_repeat_d = s2_repeat || (s1_repeat_q && !s1_load);

  // ---------------------------------------------------------------------------
  // History and return stack
  // ---------------------------------------------------------------------------

  always_comb begin
    hist_upd_o.valid = s1_advance;
    hist_upd_o.exit =
        hist_exit_of(s1_pc_q, s1_shape.exit_kind, s1_shape.exit_offset, s1_shape.target);
    ras_upd_o.valid = s1_advance;
    ras_upd_o.act = ras_action_of(s1_pc_q, s1_shape.exit_kind, s1_shape.exit_offset,
                                  s1_shape.exit_type, s1_shape.exit_rvc);
  end

  // Restore the checkpoint of the block that redirects, with its exit applied. The s2 override
  // takes the last leg of the mux and its payload is driven whenever nothing older restores, so
  // the BTB data pass one mux and only the valid bits wait for the override decision.
  assign early_restore = restart || flush_replay || walk_redirect || s3_replay || s3_override;

  always_comb begin
    hist_restore_o.valid = early_restore || s2_override || s2_repeat;
    hist_restore_o.ckpt  = s2_ckpt_q.hist;
    hist_restore_o.exit  = s2_repeat_want ? '0 : s2_hist_exit;
    ras_restore_o.valid  = early_restore || s2_override || s2_repeat;
    ras_restore_o.age    = ras_age_t'(1);
    ras_restore_o.ckpt   = s2_ckpt_q.ras;
    ras_restore_o.act    = s2_repeat_want ? '0 : s2_ras_act;
    if (restart) begin
      hist_restore_o.ckpt = restart_i.hist;
      hist_restore_o.exit = restart_i.hist_exit;
      ras_restore_o.age   = '0;
      ras_restore_o.ckpt  = restart_i.ras;
      ras_restore_o.act   = restart_i.ras_act;
    end else if (flush_replay) begin
      hist_restore_o.ckpt = oldest_hist;
      hist_restore_o.exit = '0;
      ras_restore_o.valid = 1'b0;
    end else if (walk_override) begin
      hist_restore_o.ckpt = walk_ckpt_q.hist;
      hist_restore_o.exit = hist_exit_of(walk_pc_q, walk_shape_q.exit_kind,
                                         walk_shape_q.exit_offset, vpc_result_i.target);
      ras_restore_o.age = walk_late ? '0 : walk_age_q;
      ras_restore_o.ckpt = walk_ckpt_q.ras;
      ras_restore_o.act = walk_ras_act_q;
    end else if (s3_replay) begin
      hist_restore_o.ckpt = s3_ckpt_q.hist;
      hist_restore_o.exit = '0;
      ras_restore_o.age   = ras_age_t'(2);
      ras_restore_o.ckpt  = s3_ckpt_q.ras;
      ras_restore_o.act   = '0;
    end else if (s3_override) begin
      hist_restore_o.ckpt = s3_ckpt_q.hist;
      hist_restore_o.exit =
          hist_exit_of(s3_pc_q, s3_shape.exit_kind, s3_shape.exit_offset, s3_shape.target);
      ras_restore_o.age = ras_age_t'(2);
      ras_restore_o.ckpt = s3_ckpt_q.ras;
      ras_restore_o.act = ras_action_of(s3_pc_q, s3_shape.exit_kind, s3_shape.exit_offset,
                                        s3_shape.exit_type, s3_shape.exit_rvc);
    end

    // The return stack resets on a context flush, so nothing is restored in that cycle.
    if (flush_i) ras_restore_o = '0;
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------

  // A remainder repeats the s2 read in place of the s1 lookup. It is taken only when s1 used a
  // not-taken shape, so the history is still the block's own and only the region, bank and
  // start offset wait for the BTB data.
  always_comb begin
    lookup_o       = s1_lookup;
    lookup_o.valid = s1_advance || s2_remainder;
    if (s2_remainder_fields) begin
      lookup_o.region       = s2_region;
      lookup_o.start_offset = s2_third_offset;
      lookup_o.bank         = s2_bank;
      lookup_o.asid         = s2_asid_q;
      lookup_o.priv         = s2_priv_q;
    end
  end

  // Expect the next lookup in the region after the s1 block, or in the s1 bank while a remainder
  // holds s1. The bank hash reads only the low region bits, so the increment stops there.
  localparam int unsigned BankHashBits = 6;

  logic  [BankHashBits-1:0] s1_next_low;
  bank_t                    s1_next_bank;

  assign s1_next_low = s1_region[BankHashBits-1:0] + 1'b1;
  assign s1_next_bank = bank_of(region_t'(s1_next_low), 1'b0);

  // Let the late remainder choice only mask a correction of the guess. As a mux select it changed
  // how synthesis buffered the select that it shares with the lookup fields.
  assign next_bank_o = s1_next_bank ^ ({BankWidth{s2_remainder_fields}} & (s1_next_bank ^ s1_bank));

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  always_comb begin
    s2_valid_d      = 1'b0;
    s2_pc_d         = s2_pc_q;
    s2_asid_d       = s2_asid_q;
    s2_priv_d       = s2_priv_q;
    s2_pred_shape_d = s2_pred_shape_q;
    s2_pred_hit_d   = s2_pred_hit_q;
    s2_pred_walk_d  = s2_pred_walk_q;
    s2_may_walk_d   = s2_may_walk_q;
    s2_repeated_d   = s2_repeated_q;
    s2_ckpt_d       = s2_ckpt_q;
    if (s2_remainder) begin
      // The remainder keeps the checkpoint because its not-taken slots leave history unchanged.
      // It was never looked up in the micro-BTB, so s3 always writes its shape.
      s2_valid_d     = 1'b1;
      s2_pc_d        = {s2_region, s2_third_offset};
      s2_pred_hit_d  = 1'b0;
      s2_pred_walk_d = 1'b0;
      s2_may_walk_d  = 1'b0;
      s2_repeated_d  = 1'b0;
    end else if (s1_advance) begin
      s2_valid_d      = 1'b1;
      s2_pc_d         = s1_pc_q;
      s2_asid_d       = s1_asid_q;
      s2_priv_d       = s1_priv_q;
      s2_pred_shape_d = s1_shape;
      s2_pred_hit_d   = s1_hit;
      s2_pred_walk_d  = s1_walk_bit;
      s2_may_walk_d   = s1_vpc_want;
      s2_repeated_d   = s1_repeat_q;
      s2_ckpt_d.hist  = hist_ckpt_i;
      s2_ckpt_d.ras   = ras_ckpt_i;
    end
  end

  assign s3_valid_d = s2_act && !s2_repeat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_repeat_q <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
    end else begin
      s1_valid_q  <= s1_valid_d;
      s1_repeat_q <= s1_repeat_d;
      s2_valid_q  <= s2_valid_d;
      s3_valid_q  <= s3_valid_d;
    end
  end

  // Note the block that waits in the FTQ for its walk until the walk decides or ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= 1'b0;
    end else if (s3_enq_wait) begin
      walk_wait_q <= 1'b1;
    end else if (restart || flush_i || ftq_squash_i || vpc_result_i.valid) begin
      walk_wait_q <= 1'b0;
    end
  end

  // Count the waiting block's cycles since its checkpoint, which its return-stack restore names.
  // A walk decides within RasHoldCycles unless training steals its banks, which the training unit
  // never does during an announced walk. A later walk restores by the FTQ restart's rule (age 0),
  // which needs no held write.
  assign walk_late = walk_age_q > ras_age_t'(RasHoldCycles);

  always_ff @(posedge clk_i) begin
    if (s3_enq_wait) begin
      walk_age_q <= ras_age_t'(3);
    end else if (walk_wait_q && (walk_age_q != '1)) begin
      walk_age_q <= walk_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_enq_wait) begin
      walk_pc_q <= s3_pc_q;
      walk_asid_q <= s3_asid_q;
      walk_priv_q <= s3_priv_q;
      walk_shape_q <= s3_shape;
      walk_ckpt_q <= s3_ckpt_q;
      walk_ras_act_q <= ras_action_of(
          s3_pc_q, s3_shape.exit_kind, s3_shape.exit_offset, s3_shape.exit_type, s3_shape.exit_rvc
      );
    end
  end

  // Block payloads need no reset because their valid bits qualify them
  always_ff @(posedge clk_i) begin
    s1_pc_q         <= s1_pc_d;
    s1_asid_q       <= s1_asid_d;
    s1_priv_q       <= s1_priv_d;
    s2_pc_q         <= s2_pc_d;
    s2_asid_q       <= s2_asid_d;
    s2_priv_q       <= s2_priv_d;
    s2_pred_shape_q <= s2_pred_shape_d;
    s2_pred_hit_q   <= s2_pred_hit_d;
    s2_pred_walk_q  <= s2_pred_walk_d;
    s2_may_walk_q   <= s2_may_walk_d;
    s2_repeated_q   <= s2_repeated_d;
    s2_ckpt_q       <= s2_ckpt_d;
    if (s2_act) begin
      s3_pc_q           <= s2_pc_q;
      s3_asid_q         <= s2_asid_q;
      s3_priv_q         <= s2_priv_q;
      s3_pred_shape_q   <= s2_pred_shape_q;
      s3_pred_hit_q     <= s2_pred_hit_q;
      s3_pred_walk_q    <= s2_pred_walk_q;
      s3_walk_bit_q     <= s2_walk_found;
      s3_s2_shape_q     <= s2_shape;
      s3_ckpt_q         <= s2_ckpt_q;
      s3_slot_q         <= s2_slot;
      s3_slot_target_q  <= s2_slot_target;
      s3_third_valid_q  <= s2_third_valid;
      s3_third_offset_q <= s2_third_offset;
      s3_walk_q         <= s2_walk;
      s3_walk_slot_q    <= s2_walk_slot;
      s3_walk_abort_q   <= s2_walk && hold_i;
    end
  end

  // Register the bimodal row without an enable, because it arrives late from the macro read.
  // s3 holds a block only in the cycle after s2 acts, so the row always belongs to that block.
  always_ff @(posedge clk_i) begin
    s3_bim_row_q <= bim_row_i;
  end

  // Sample the training unit's bimodal write count in every cycle. s2 holds a block only in the
  // cycle after its lookup, so the count that reaches s3 is the one of the lookup cycle, which
  // counts exactly the writes that the lookup's read saw.
  always_ff @(posedge clk_i) begin
    s2_bim_count_q <= bim_count_i;
    s3_bim_count_q <= s2_bim_count_q;
  end

  assign s3_tage_o = s3_tage;

  // ---------------------------------------------------------------------------
  // VPC walk
  // ---------------------------------------------------------------------------

  // Read virtual slot 1 beside the lookup when the block may end in an indirect jump and the
  // walk leaves the lanes free
  assign vpc_s1_want_o = s1_valid_q && s1_vpc_want;
  assign vpc_s1_read_o = s1_advance && s1_vpc_want && !(|vpc_walk_read_i);
  assign vpc_s1_offset_o = (s1_hit && (ubtb_shape.exit_kind == ExitTaken)) ?
      ubtb_shape.exit_offset : '0;

  always_comb begin
    vpc_start_o            = '0;
    vpc_start_o.valid      = s2_walk;
    vpc_start_o.region     = s2_region;
    vpc_start_o.offset     = s2_slot[s2_walk_slot].offset;
    vpc_start_o.bank       = s2_bank;
    vpc_start_o.hist       = s2_ckpt_q.hist;
    vpc_start_o.asid       = s2_asid_q;
    vpc_start_o.priv       = s2_priv_q;
    vpc_start_o.slot       = s2_walk_slot;
    vpc_start_o.btb_target = btb_rsp_i.way[s2_slot[s2_walk_slot].btb_way].target;
    vpc_start_o.s2_target  = s2_slot_target[s2_walk_slot];
  end

  assign vpc_start_act_o = s2_walk && s2_act && !hold_i;

  // End the walk when its block is not written with the walk's branch as the exit, or a repair
  // squashes, or the pipeline restarts
  assign vpc_abort_o = restart || flush_i || ftq_squash_i
      || (s3_valid_q && s3_walk_q && !(s3_write && s3_walk_exit));

  // ---------------------------------------------------------------------------
  // Micro-BTB update and FTQ write
  // ---------------------------------------------------------------------------

  // A miss counts as a different shape. A walk that overrides writes the shape of its own
  // block, which then always differs from the one s1 used.
  assign ubtb_wr_valid = cfg_i.ubtb_en && (walk_redirect || (s3_write && (!s3_pred_hit_q
      || (s3_shape != s3_pred_shape_q) || (s3_walk_bit_q != s3_pred_walk_q))));
  assign ubtb_wr_pc = walk_override ? walk_pc_q : s3_pc_q;
  assign ubtb_wr_shape = walk_override ? walk_shape : s3_shape;
  assign ubtb_wr_walk = walk_override || s3_walk_bit_q;

  always_comb begin
    ftq_enq_o                  = '0;
    ftq_enq_o.valid            = s3_write;
    ftq_enq_o.block.start_pc   = s3_pc_q;
    ftq_enq_o.block.end_offset = s3_shape.end_offset;
    ftq_enq_o.block.straddle   = s3_shape.straddle;
    ftq_enq_o.block.exit_kind  = s3_shape.exit_kind;
    ftq_enq_o.block.exit_rec   = s3_exit_rec;
    ftq_enq_o.block.target     = s3_shape.target;
    ftq_enq_o.block.asid       = s3_asid_q;
    ftq_enq_o.block.priv       = s3_priv_q;

    // Keep the slots up to the exit
    for (int k = 0; k < NumSlots; k++) begin
      if ((s3_exit_rec == RecSlot0) && (k > 0)) begin
        ftq_enq_o.block.rec[k] = '0;
      end else begin
        ftq_enq_o.block.rec[k] = s3_slot[k];
      end
    end

    // Keep the bimodal row of every block, and the predictions and decisions of conditional
    // slots up to the exit
    ftq_enq_o.meta.bim_row   = s3_bim_row_q;
    ftq_enq_o.meta.bim_count = s3_bim_count_q;
    for (int k = 0; k < NumSlots; k++) begin
      ftq_enq_o.meta.conf[k] = ConfNone;
      if (ftq_enq_o.block.rec[k].valid && (s3_slot[k].btype == BrCond)) begin
        ftq_enq_o.meta.tage[k] = s3_tage[k];
        ftq_enq_o.meta.tage[k].taken = s3_slot[k].pred_taken;
        ftq_enq_o.meta.conf[k] = conf_s3_i[k].conf;
        ftq_enq_o.meta.mp[k] = conf_s3_i[k].mp;
        ftq_enq_o.hint[k] = conf_s3_i[k].hint;
      end
    end
    ftq_enq_o.meta.vpc = s3_walk_now ? vpc_result_i.meta : '0;

    ftq_enq_o.ckpt = s3_ckpt_q;
  end

  assign ftq_enq_wait_o = s3_enq_wait;

  // Finalise the waiting entry, or drop it on a context flush
  always_comb begin
    ftq_fin_o          = '0;
    ftq_fin_o.valid    = walk_final;
    ftq_fin_o.redirect = walk_redirect;
    ftq_fin_o.drop     = walk_drop;
    ftq_fin_o.target   = vpc_result_i.target;
    ftq_fin_o.vpc      = vpc_result_i.meta;
  end

  // Present the s3 block to the confidence-cost unit
  always_comb begin
    conf_s3_o          = '0;
    conf_s3_o.valid    = s3_valid_q;
    conf_s3_o.start_pc = s3_pc_q;
    conf_s3_o.hist     = s3_ckpt_q.hist;
    for (int k = 0; k < NumSlots; k++) begin
      conf_s3_o.cond[k]   = s3_slot_q[k].valid && (s3_slot_q[k].btype == BrCond);
      conf_s3_o.offset[k] = s3_slot_q[k].offset;
      conf_s3_o.tage[k]   = s3_tage[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_comb begin
    events_o               = '0;
    events_o.block_enq     = s3_write;
    events_o.ubtb_hit      = s1_advance && s1_hit;
    events_o.s2_override   = s2_override || s2_repeat;
    events_o.s3_override   = s3_override || walk_redirect;
    events_o.remainder     = s2_remainder;
    events_o.lookup_replay = s1_act && s1_stolen;
    events_o.vpc_walk      = vpc_start_act_o;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic lookup_walk_bank;
  logic lookup_issued_q;

  assign lookup_walk_bank = walk_reads(vpc_walk_read_i, vpc_walk_bank_i, lookup_o.bank);
  logic chain_valid_q;
  pc_t  chain_pc_q;

  // Track the start PC that the next FTQ block must have
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_issued_q <= 1'b0;
      chain_valid_q   <= 1'b0;
      chain_pc_q      <= '0;
    end else begin
      lookup_issued_q <= lookup_o.valid;
      if (init_busy_i) begin
        chain_valid_q <= 1'b0;
      end else if (restart) begin
        chain_valid_q <= 1'b1;
        chain_pc_q    <= restart_i.pc;
      end else if (!s1_valid_q) begin
        chain_valid_q <= 1'b1;
        chain_pc_q    <= reset_pc_i;
      end else if (walk_drop) begin
        chain_pc_q <= walk_pc_q;
      end else if (walk_override) begin
        chain_pc_q <= vpc_result_i.target;
      end else if (ftq_enq_o.valid) begin
        chain_pc_q <= ftq_enq_o.block.target;
      end
    end
  end

  `MBP_ASSERT(EnqChainsToPrevious,
              ftq_enq_o.valid |-> chain_valid_q && (ftq_enq_o.block.start_pc == chain_pc_q), clk_i,
              rst_ni)
`endif

  `MBP_ASSERT_NEVER(EnqWhileFull, ftq_enq_o.valid && !ftq_enq_ready_i, clk_i, rst_ni)
  `MBP_ASSERT(EnqOnlyFromS3, ftq_enq_o.valid |-> s3_valid_q, clk_i, rst_ni)
  `MBP_ASSERT(EnqEndAfterStart, ftq_enq_o.valid |-> ftq_enq_o.block.end_offset >= offset_of(s3_pc_q
                                ), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(HistUpdateAndRestore, hist_upd_o.valid && hist_restore_o.valid, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RasUpdateAndRestore, ras_upd_o.valid && ras_restore_o.valid, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RasRestoreInFlush, ras_restore_o.valid && flush_i, clk_i, rst_ni)
  `MBP_ASSERT(RasAgeWithinHold,
              ras_restore_o.valid |-> ras_restore_o.age <= ras_age_t'(RasHoldCycles), clk_i, rst_ni)
  `MBP_COVER(WalkRestoreLate, walk_redirect && walk_late, clk_i, rst_ni)
  `MBP_ASSERT(WalkAgeKnown, walk_wait_q |-> !$isunknown(walk_age_q), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(LookupInStolenBank,
                    lookup_o.valid && steal_i.valid && (steal_i.bank == lookup_o.bank), clk_i,
                    rst_ni)
  `MBP_ASSERT_NEVER(LookupWhileHeld, lookup_o.valid && (hold_i || init_busy_i), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RestartDuringInit, restart_i.valid && init_busy_i, clk_i, rst_ni)
  `MBP_ASSERT(OneRedirect, $onehot0({flush_replay, walk_override, s3_replay, s3_override,
                                     s2_override, s2_repeat}), clk_i, rst_ni)
  `MBP_ASSERT(S2OneCandidate, s2_valid_q |-> $onehot0({s2_exit_sel, s2_split_sel}), clk_i, rst_ni)
  `MBP_ASSERT(S2ExitIsTaken, s2_valid_q && (|s2_exit_sel) |-> s2_shape.exit_kind == ExitTaken,
              clk_i, rst_ni)
  `MBP_ASSERT(
      S2SplitAfterTwoSlots,
      s2_valid_q && s2_split |-> s2_slot[1].valid && s2_third_valid && (s2_shape.target == {region_of(
      s2_pc_q), s2_third_offset}), clk_i, rst_ni)
  `MBP_ASSERT(RemainderFields, lookup_o.valid |-> s2_remainder_fields == s2_remainder, clk_i,
              rst_ni)
  `MBP_ASSERT(RemainderOnlyOnSplit, s2_remainder |-> s2_split && s2_slot[1].valid, clk_i, rst_ni)
  `MBP_ASSERT(RemainderSameCheckpoint,
              s2_remainder |-> (hist_ckpt_i == s2_ckpt_q.hist) && (ras_ckpt_i == s2_ckpt_q.ras),
              clk_i, rst_ni)
  `MBP_ASSERT(S3OnePick, s3_valid_q |-> $onehot(s3_pick), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(LookupInWalkBank, lookup_o.valid && lookup_walk_bank, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(WalkStartWhileBusy, s2_walk && vpc_busy_i, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RepeatAndSplit, s2_repeat && s2_remainder, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RepeatTwice, s2_repeat && s2_repeated_q, clk_i, rst_ni)
  `MBP_ASSERT(OverrideOnShape, s3_write |-> s3_override == (s3_shape != s3_s2_shape_q), clk_i,
              rst_ni)
  `MBP_ASSERT(WalkMetaOnWalkExit, ftq_enq_o.valid && ftq_enq_o.meta.vpc.valid |-> s3_walk_now,
              clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TwoWaiting, s3_enq_wait && walk_wait_q, clk_i, rst_ni)
  `MBP_ASSERT(WaitingWalkRuns, walk_wait_q |-> vpc_busy_i, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(DecideInSquash, ftq_squash_i && (ftq_fin_o.valid || ftq_enq_wait_o), clk_i,
                    rst_ni)
  `MBP_ASSERT(WaitBounded, walk_wait_q |-> ##[1:WaitBound] !walk_wait_q, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(WriteWithWalkOverride, ftq_enq_o.valid && walk_override, clk_i, rst_ni)
  `MBP_ASSERT(WalkExitIsIndirect,
              s3_valid_q && s3_walk_exit |-> s3_shape.exit_type inside {BrInd, BrICall}, clk_i,
              rst_ni)
  `MBP_ASSERT(SplitEndsAtThird, s3_valid_q && s3_split |-> s3_shape.target == {region_of(s3_pc_q
                                ), s3_third_offset_q}, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(ValidsKnown, {lookup_o.valid, ftq_enq_o.valid, hist_upd_o.valid,
                                  hist_restore_o.valid, ras_upd_o.valid, ras_restore_o.valid},
                    clk_i, rst_ni)
`ifndef SYNTHESIS
  `MBP_ASSERT(S2DataFromRead, s2_valid_q |-> lookup_issued_q, clk_i, rst_ni)

  // Note a steal of the bank pair of a block that walks, from its s2 cycle to its decision
  logic s3_pair_stolen_q;
  logic walk_pair_stolen_q;
  logic s2_pair_stolen;
  logic s3_pair_stolen;

  assign s2_pair_stolen = steal_i.valid && (steal_i.bank[1] == s2_bank[1]);
  assign s3_pair_stolen = s3_pair_stolen_q || (steal_i.valid && (steal_i.bank[1] == bank_of(
      region_of(s3_pc_q), 1'b0
  ) [1]));

  always_ff @(posedge clk_i) begin
    if (s2_act) s3_pair_stolen_q <= s2_pair_stolen;
    if (s3_enq_wait) begin
      walk_pair_stolen_q <= s3_pair_stolen;
    end else if (walk_wait_q && steal_i.valid && (steal_i.bank[1] == bank_of(
            region_of(walk_pc_q), 1'b0
        ) [1])) begin
      walk_pair_stolen_q <= 1'b1;
    end
  end

  // Only a steal of its banks makes a walk decide past the return stack's hold
  `MBP_ASSERT(WalkLateOnlyStolen, walk_redirect && walk_late |-> walk_pair_stolen_q, clk_i, rst_ni)
`endif

endmodule
