// Fetch target generator unit testbench

module tb_fetch_gen;
  import mbp_pkg::*;

  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned StallLimit = 2000;
  localparam int unsigned RecentBlocks = 16;
  localparam int unsigned CodeRegions = 40;
  localparam region_t CodeBase = region_t'('h1000);
  localparam region_t DirectedBase = region_t'('h2400);
  localparam asid_t MainAsid = asid_t'(0);
  localparam asid_t AltAsid = asid_t'(5);
  localparam priv_t MachinePriv = priv_t'(3);
  localparam pc_t ResetPc = {CodeBase, 4'd0};

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t                         cfg;
  logic                         init_busy;
  logic                         hold;
  logic                         flush;
  restart_t                     restart;
  bank_steal_t                  steal;
  lookup_req_t                  lookup;
  bank_t                        next_bank;
  btb_set_t                     btb_rsp;
  bim_row_t                     bim_row;
  bim_count_t                   bim_count;
  tage_slots_t                  tage_slots;
  tage_pred_t    [NumSlots-1:0] tage_pred;
  hist_ckpt_t                   hist_ckpt;
  hist_upd_t                    hist_upd;
  hist_restore_t                hist_restore;
  ras_ckpt_t                    ras_ckpt;
  ras_upd_t                     ras_upd;
  ras_restore_t                 ras_restore;
  ftq_enq_t                     ftq_enq;
  logic                         ftq_ready;
  conf_s3_t                     conf_s3;
  conf_slot_t    [NumSlots-1:0] conf_decision;
  events_t                      events;
  logic                         vpc_s1_want;
  logic                         vpc_s1_read;
  offset_t                      vpc_s1_offset;
  vpc_start_t                   vpc_start;
  logic                         vpc_start_act;
  logic                         vpc_abort;
  logic                         ftq_enq_wait;
  ftq_fin_t                     ftq_fin;
  logic                         vpc_busy;
  vpc_result_t                  vpc_result;
  vpc_lookup_t                  vpc_lookup;
  offset_t                      vpc_offset;
  btb_set_t      [         1:0] vpc_btb_rsp;
  tage_pred_t    [         1:0] vpc_pred;
  logic                         vpc_active;
  logic          [         1:0] vpc_walk_read;
  bank_t                        vpc_walk_bank;
  tage_pred_t    [NumSlots-1:0] s3_tage;

  mbp_fetch_gen dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .reset_pc_i     (ResetPc),
      .init_busy_i    (init_busy),
      .hold_i         (hold),
      .flush_i        (flush),
      .restart_i      (restart),
      .steal_i        (steal),
      .lookup_o       (lookup),
      .next_bank_o    (next_bank),
      .btb_rsp_i      (btb_rsp),
      .bim_row_i      (bim_row),
      .bim_count_i    (bim_count),
      .tage_slots_o   (tage_slots),
      .tage_pred_i    (tage_pred),
      .hist_ckpt_i    (hist_ckpt),
      .hist_upd_o     (hist_upd),
      .hist_restore_o (hist_restore),
      .ras_ckpt_i     (ras_ckpt),
      .ras_upd_o      (ras_upd),
      .ras_restore_o  (ras_restore),
      .ftq_enq_o      (ftq_enq),
      .ftq_enq_ready_i(ftq_ready),
      .ftq_enq_wait_o (ftq_enq_wait),
      .ftq_fin_o      (ftq_fin),
      .ftq_squash_i   (1'b0),
      .vpc_s1_want_o  (vpc_s1_want),
      .vpc_s1_read_o  (vpc_s1_read),
      .vpc_s1_offset_o(vpc_s1_offset),
      .vpc_start_o    (vpc_start),
      .vpc_start_act_o(vpc_start_act),
      .vpc_abort_o    (vpc_abort),
      .vpc_busy_i     (vpc_busy),
      .vpc_result_i   (vpc_result),
      .vpc_walk_read_i(vpc_walk_read),
      .vpc_walk_bank_i(vpc_walk_bank),
      .s3_tage_o      (s3_tage),
      .conf_s3_o      (conf_s3),
      .conf_s3_i      (conf_decision),
      .events_o       (events)
  );

  mbp_vpc u_vpc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .s1_want_i   (vpc_s1_want),
      .s1_read_i   (vpc_s1_read),
      .lookup_i    (lookup),
      .s1_offset_i (vpc_s1_offset),
      .start_i     (vpc_start),
      .start_act_i (vpc_start_act),
      .abort_i     (vpc_abort),
      .tage_pred_i (s3_tage),
      .steal_i     (steal),
      .busy_o      (vpc_busy),
      .result_o    (vpc_result),
      .walk_read_o (vpc_walk_read),
      .walk_bank_o (vpc_walk_bank),
      .vpc_lookup_o(vpc_lookup),
      .vpc_offset_o(vpc_offset),
      .btb_rsp_i   (vpc_btb_rsp),
      .vpc_pred_i  (vpc_pred),
      .active_o    (vpc_active)
  );

  // Stand in for the confidence-cost unit with a decision built from every field it reads, so
  // the block's metadata shows each field passing through s3
  function automatic conf_slot_t conf_stub(input pc_t start, input hist_ckpt_t hist,
                                           input offset_t offset, input tage_pred_t tage);
    conf_slot_t d;
    d               = '0;
    d.conf          = conf_e'((int'(offset) + int'(tage.provider_ctr)) % 3);
    d.mp.used       = 1'b1;
    d.mp.set        = start[MptSetWidth-1:0];
    d.mp.way        = offset[MptWayWidth-1:0];
    d.mp.gen        = tage.provider_ctr;
    d.hint.valid    = offset[0];
    d.hint.offset   = offset;
    d.hint.merge_pc = start;
    d.hint.distance = dist_t'(offset);
    d.hint.reg_vec  = reg_vec_t'(hist.fold_idx[3]);
    return d;
  endfunction

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      conf_decision[k] =
          conf_stub(conf_s3.start_pc, conf_s3.hist, conf_s3.offset[k], conf_s3.tage[k]);
      if (!conf_s3.cond[k]) conf_decision[k].conf = ConfNone;
    end
  end

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned blocks = 0;
  string       phase = "reset";

  task automatic fail(input string msg);
    errors++;
    $display("[%0d] ERROR (%s): %s", cycle, phase, msg);
    if (errors >= 20) begin
      $display("FAIL: too many errors, first ones shown above");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table models
  // ---------------------------------------------------------------------------

  btb_entry_t  btb_way           [NumBanks][BtbSetsPerBank] [BtbWays];
  logic        btb_valid         [NumBanks][BtbSetsPerBank] [BtbWays];
  bim_row_t    bim               [NumBanks][BimRowsPerBank];
  logic        forced_dir        [region_t][      offset_t];
  int unsigned tage_flip_mod = 8;

  function automatic logic [BimCtrWidth-1:0] bim_counter(input region_t region,
                                                         input offset_t offset);
    bim_row_t row;
    row = bim[bank_of(region, 1'b0)][bim_row_of(region)];
    return row[offset];
  endfunction

  function automatic logic bim_taken(input region_t region, input offset_t offset);
    logic [BimCtrWidth-1:0] counter;
    counter = bim_counter(region, offset);
    return counter[1];
  endfunction

  // Direction and provider fields of the tagged-table model
  function automatic tage_pred_t tage_model(input region_t region, input hist_ckpt_t hist,
                                            input offset_t offset);
    tage_pred_t pred;
    logic [31:0] key;
    key  = region[31:0] * 32'h9e37_79b1 ^ {hist.path, 6'd0, hist.ptr} ^ (32'(offset) << 20);
    key  = key ^ (key >> 15);
    key  = key * 32'h85eb_ca6b;
    key  = key ^ (key >> 13);
    pred = '0;
    if (forced_dir.exists(region) && forced_dir[region].exists(offset)) begin
      pred.taken = forced_dir[region][offset];
    end else begin
      pred.taken = bim_taken(region, offset) ^ ((key % tage_flip_mod) == 0);
    end
    pred.provider       = ProviderWidth'(key[7:4] % 9);
    pred.alt            = ProviderWidth'(key[11:8] % 9);
    pred.provider_taken = pred.taken;
    pred.alt_taken      = key[12];
    pred.provider_ctr   = key[15:13];
    pred.weak_new       = key[16];
    pred.used_alt       = key[17];
    return pred;
  endfunction

  // History model: any exact function of the taken exits serves
  function automatic hist_ckpt_t hist_apply(input hist_ckpt_t hist, input hist_exit_t exit_info);
    hist_ckpt_t result;
    logic [1:0] fp;
    result = hist;
    if (exit_info.taken) begin
      fp = footprint(exit_info.br_pc, exit_info.target);
      result.ptr = hist.ptr + 2'd2;
      result.path = {hist.path[PathWidth-2:0], path_bit(exit_info.br_pc)};
      for (int t = 0; t < NumTagged; t++) begin
        result.fold_idx[t] = {hist.fold_idx[t][5:0], hist.fold_idx[t][6]} ^ {5'd0, fp};
        result.fold_tag0[t] = {hist.fold_tag0[t][10:0], hist.fold_tag0[t][11]}
            ^ exit_info.target[11:0];
        result.fold_tag1[t] = hist.fold_tag1[t] ^ exit_info.br_pc[10:0];
      end
    end
    return result;
  endfunction

  // Return-stack model, pointer-and-top checkpoint
  typedef struct {
    logic [RasPtrWidth-1:0] tos;
    pc_t                    entry[RasDepth];
    logic                   known[RasDepth];
  } ras_model_t;

  function automatic void ras_reset(ref ras_model_t ras);
    ras.tos = '0;
    for (int i = 0; i < RasDepth; i++) begin
      ras.entry[i] = '0;
      ras.known[i] = 1'b1;
    end
  endfunction

  function automatic void ras_apply(ref ras_model_t ras, input ras_action_t act);
    case (act.op)
      RasPush: begin
        ras.tos = ras.tos + 1'b1;
        ras.entry[ras.tos] = act.push_addr;
        ras.known[ras.tos] = 1'b1;
      end
      RasPop:  ras.tos = ras.tos - 1'b1;
      RasPopPush: begin
        ras.entry[ras.tos] = act.push_addr;
        ras.known[ras.tos] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function automatic void ras_restore_model(ref ras_model_t ras, input ras_ckpt_t ckpt,
                                            input ras_action_t act);
    ras.tos = ckpt.tos;
    ras.entry[ras.tos] = ckpt.top;
    ras.known[ras.tos] = 1'b1;
    ras_apply(ras, act);
  endfunction

  // ---------------------------------------------------------------------------
  // Stand-ins for the BTB, tagged tables, history and return stack
  // ---------------------------------------------------------------------------

  logic        tage_lookup_valid_q;
  lookup_req_t tage_lookup_q;
  hist_ckpt_t  hist_q;
  ras_model_t  ras_unit;

  // Read data is only defined in the cycle after a lookup, so junk stands in otherwise.
  always @(posedge clk) begin
    btb_set_t set;
    bim_row_t row;
    if (lookup.valid) begin
      for (int w = 0; w < BtbWays; w++) begin
        set.way[w]    = btb_way[lookup.bank][btb_set_of(lookup.region)][w];
        set.valid[w]  = btb_valid[lookup.bank][btb_set_of(lookup.region)][w];
        set.useful[w] = BtbUsefulWidth'($urandom);
      end
      row = bim[lookup.bank][bim_row_of(lookup.region)];
    end else begin
      for (int i = 0; i < $bits(set); i++) set[i] = 1'($urandom);
      row = {$urandom, $urandom};
    end
    btb_rsp <= set;
    bim_row <= row;
  end

  // Drive a bimodal write count that names the looked-up block, and junk in other cycles, so the
  // metadata shows that s3 keeps the count of the lookup cycle
  function automatic bim_count_t count_of(input region_t region, input offset_t offset);
    return bim_count_t'(region * 37) ^ bim_count_t'(offset);
  endfunction

  always_comb begin
    if (lookup.valid) bim_count = count_of(lookup.region, lookup.start_offset);
    else bim_count = bim_count_t'(junk_count);
  end

  int unsigned junk_count;

  always @(posedge clk) junk_count <= $urandom;

  always @(posedge clk) begin
    tage_pred_t [NumSlots-1:0] pred;
    for (int k = 0; k < NumSlots; k++) begin
      if (tage_lookup_valid_q && tage_slots.valid[k]) begin
        pred[k] = tage_model(tage_lookup_q.region, tage_lookup_q.hist, tage_slots.offset[k]);
      end else begin
        pred[k] = tage_pred_t'($urandom);
      end
    end
    tage_pred <= pred;
    tage_lookup_valid_q <= lookup.valid;
    tage_lookup_q <= lookup;
  end

  // Walk lanes: BTB sets the cycle after a read, directions a cycle later with the offset that
  // the compare receives in the data cycle
  logic        [1:0] lane_valid_q;
  vpc_lookup_t       lane_read_q;

  always @(posedge clk) begin
    btb_set_t   [1:0] set;
    tage_pred_t [1:0] pred;
    for (int lane = 0; lane < 2; lane++) begin
      if (vpc_lookup.valid[lane]) begin
        region_t vregion;
        bank_t   bank;
        vregion = vpc_region(vpc_lookup.region, vpc_lookup.slot[lane]);
        bank    = vpc_lookup.bank ^ bank_t'(lane);
        for (int w = 0; w < BtbWays; w++) begin
          set[lane].way[w]    = btb_way[bank][btb_set_of(vregion)][w];
          set[lane].valid[w]  = btb_valid[bank][btb_set_of(vregion)][w];
          set[lane].useful[w] = BtbUsefulWidth'($urandom);
        end
      end else begin
        for (int i = 0; i < $bits(set[lane]); i++) set[lane][i] = 1'($urandom);
      end
      if (lane_valid_q[lane]) begin
        pred[lane] = tage_model(vpc_region(lane_read_q.region, lane_read_q.slot[lane]),
                                lane_read_q.hist, vpc_offset);
      end else begin
        pred[lane] = tage_pred_t'($urandom);
      end
    end
    vpc_btb_rsp  <= set;
    vpc_pred     <= pred;
    lane_valid_q <= vpc_lookup.valid;
    lane_read_q  <= vpc_lookup;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
    end else if (hist_restore.valid) begin
      hist_q <= hist_apply(hist_restore.ckpt, hist_restore.exit);
    end else if (hist_upd.valid) begin
      hist_q <= hist_apply(hist_q, hist_upd.exit);
    end
  end
  assign hist_ckpt = hist_q;

  // States of the stand-in at the start of the last RasHoldCycles cycles, newest first
  ras_model_t ras_past[RasHoldCycles];
  int unsigned ras_rewinds[RasHoldCycles+1];
  int unsigned ras_restarts;

  // Update through a copy so that the design samples the state before this edge. A rewind
  // (nonzero age) takes the whole stack back to the start of its checkpoint's cycle, and an FTQ
  // restart (age 0) restores only the pointer and the top entry.
  always @(posedge clk or negedge rst_n) begin
    ras_model_t next;
    ras_ckpt_t  named;
    next = ras_unit;
    if (!rst_n || flush) begin
      ras_reset(next);
    end else if (ras_restore.valid && ras_restore.age != '0) begin
      if (ras_restore.age > ras_age_t'(RasHoldCycles)) begin
        fail($sformatf("return-stack rewind of age %0d beyond the hold", ras_restore.age));
      end else begin
        next = ras_past[ras_restore.age-1];
        named.tos = next.tos;
        named.top = next.entry[next.tos];
        if (ras_restore.ckpt !== named) begin
          fail($sformatf(
               "return-stack rewind of age %0d names %0d/%h, the stack had %0d/%h",
               ras_restore.age,
               ras_restore.ckpt.tos,
               ras_restore.ckpt.top,
               named.tos,
               named.top
               ));
        end
        ras_apply(next, ras_restore.act);
        ras_rewinds[ras_restore.age]++;
      end
    end else if (ras_restore.valid) begin
      ras_restore_model(next, ras_restore.ckpt, ras_restore.act);
      ras_restarts++;
    end else if (ras_upd.valid) begin
      ras_apply(next, ras_upd.act);
    end

    // Shift the history, which restarts at every reset and flush
    if (!rst_n || flush) begin
      for (int j = 0; j < RasHoldCycles; j++) ras_past[j] <= next;
    end else begin
      for (int j = RasHoldCycles - 1; j > 0; j--) ras_past[j] <= ras_past[j-1];
      ras_past[0] <= ras_unit;
    end
    ras_unit <= next;
  end
  assign ras_ckpt.tos = ras_unit.tos;
  assign ras_ckpt.top = ras_unit.entry[ras_unit.tos];

  // Initialization walk of the tagged tables
  int unsigned init_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_count <= InitWalkCycles;
    else if (init_count != 0) init_count <= init_count - 1;
  end
  assign init_busy = !rst_n || (init_count != 0);

  // ---------------------------------------------------------------------------
  // Reference model of the block stream
  // ---------------------------------------------------------------------------

  pc_t         model_pc;
  asid_t       model_asid;
  priv_t       model_priv;
  hist_ckpt_t  model_hist;
  ras_model_t  model_ras;
  logic        model_live;

  ftq_enq_t    recent       [RecentBlocks];
  int unsigned recent_count;
  int unsigned recent_next;

  // Expected FTQ entry for the block at model_pc, from the block-formation rules
  function automatic ftq_enq_t expected_block(input pc_t top);
    ftq_enq_t                enq;
    region_t                 region;
    offset_t                 start;
    bank_t                   bank;
    int                      hit_way   [$];
    int                      order     [$];
    int                      exit_slot;
    int                      num_slots;
    logic     [NumSlots-1:0] dir;

    region = region_of(model_pc);
    start  = offset_of(model_pc);
    bank   = bank_of(region, 1'b0);

    // Collect matching entries at or after the start
    for (int w = 0; w < BtbWays; w++) begin
      btb_entry_t e;
      e = btb_way[bank][btb_set_of(region)][w];
      if (btb_valid[bank][btb_set_of(
              region
          )][w] && e.tag == btb_tag_of(
              region
          ) && e.asid == model_asid && e.priv == model_priv && e.btype != BrVirt &&
              e.offset >= start) begin
        hit_way.push_back(w);
      end
    end

    // Sort by offset
    while (hit_way.size() > 0) begin
      int best;
      best = 0;
      for (int i = 1; i < hit_way.size(); i++) begin
        if (btb_way[bank][btb_set_of(
                region
            )][hit_way[i]].offset < btb_way[bank][btb_set_of(
                region
            )][hit_way[best]].offset) begin
          best = i;
        end
      end
      order.push_back(hit_way[best]);
      hit_way.delete(best);
    end

    enq = '0;
    enq.valid = 1'b1;
    enq.block.start_pc = model_pc;
    enq.block.asid = model_asid;
    enq.block.priv = model_priv;
    enq.block.exit_rec = RecNone;
    enq.ckpt.hist = model_hist;
    enq.ckpt.ras.tos = model_ras.tos;
    enq.ckpt.ras.top = top;
    enq.meta.conf[0] = ConfNone;
    enq.meta.conf[1] = ConfNone;
    enq.meta.bim_row = bim[bank][bim_row_of(region)];
    enq.meta.bim_count = count_of(region, offset_of(model_pc));

    num_slots = (order.size() < NumSlots) ? order.size() : NumSlots;
    exit_slot = -1;
    for (int k = 0; k < num_slots; k++) begin
      btb_entry_t e;
      e = btb_way[bank][btb_set_of(region)][order[k]];
      if (e.btype != BrCond) dir[k] = 1'b1;
      else if (cfg.tage_en) dir[k] = tage_model(region, model_hist, e.offset).taken;
      else dir[k] = bim_taken(region, e.offset);
      if (exit_slot < 0) begin
        enq.block.rec[k].valid = 1'b1;
        enq.block.rec[k].offset = e.offset;
        enq.block.rec[k].btype = e.btype;
        enq.block.rec[k].rvc = e.rvc;
        enq.block.rec[k].pred_taken = dir[k];
        enq.block.rec[k].btb_hit = 1'b1;
        enq.block.rec[k].btb_way = BtbWayWidth'(order[k]);
        if (e.btype == BrCond) begin
          conf_slot_t d;
          enq.meta.tage[k] = tage_model(region, model_hist, e.offset);
          enq.meta.tage[k].taken = dir[k];
          d = conf_stub(model_pc, model_hist, e.offset, enq.meta.tage[k]);
          enq.meta.conf[k] = d.conf;
          enq.meta.mp[k] = d.mp;
          enq.hint[k] = d.hint;
        end
        if (dir[k]) exit_slot = k;
      end
    end

    if (exit_slot >= 0) begin
      btb_entry_t e;
      e = btb_way[bank][btb_set_of(region)][order[exit_slot]];
      enq.block.exit_kind = ExitTaken;
      enq.block.exit_rec = (exit_slot == 0) ? RecSlot0 : RecSlot1;
      enq.block.end_offset = (e.rvc || e.offset == 15) ? e.offset : e.offset + 1;
      enq.block.straddle = !e.rvc && (e.offset == 15);
      if (cfg.ras_en && (e.btype == BrRet || e.btype == BrCoret)) enq.block.target = top;
      else enq.block.target = e.target;
      if (cfg.vpc_en && (e.btype == BrInd || e.btype == BrICall)) begin
        expected_walk(region, e, enq.block.target, enq.meta.vpc);
      end
    end else if (order.size() > NumSlots) begin
      offset_t third;
      third = btb_way[bank][btb_set_of(region)][order[NumSlots]].offset;
      enq.block.exit_kind = ExitFall;
      enq.block.end_offset = third - 1;
      enq.block.target = {region, third};
    end else begin
      enq.block.exit_kind = ExitFall;
      enq.block.end_offset = 15;
      enq.block.target = {region + 1'b1, 4'd0};
    end
    return enq;
  endfunction

  // Walk of the virtual slots in order: the first slot predicted taken that hits gives the target
  function automatic void expected_walk(input region_t region, input btb_entry_t e,
                                        inout pc_t target, output vpc_meta_t meta);
    meta = '0;
    meta.valid = 1'b1;
    for (int k = 0; k < VpcSlots; k++) begin
      region_t    vregion;
      bank_t      bank;
      tage_pred_t pred;
      logic       hit;
      pc_t        vtarget;
      vregion = vpc_region(region, VpcSlotWidth'(k));
      bank    = bank_of(region, 1'b0) ^ bank_t'(k % 2);
      pred    = tage_model(vregion, model_hist, e.offset);
      hit     = 1'b0;
      vtarget = '0;
      if (k == 0) begin
        hit     = 1'b1;
        vtarget = e.target;
      end else begin
        for (int w = BtbWays - 1; w >= 0; w--) begin
          btb_entry_t v;
          v = btb_way[bank][btb_set_of(vregion)][w];
          if (btb_valid[bank][btb_set_of(
                  vregion
              )][w] && v.tag == btb_tag_of(
                  vregion
              ) && v.asid == model_asid && v.priv == model_priv && v.btype == BrVirt &&
                  v.offset == e.offset) begin
            hit     = 1'b1;
            vtarget = v.target;
          end
        end
      end
      meta.provider[k]       = pred.provider;
      meta.provider_taken[k] = pred.provider_taken;
      meta.btb_hit[k]        = hit;
      if (hit && pred.taken) begin
        meta.win      = 1'b1;
        meta.win_slot = VpcSlotWidth'(k);
        target        = vtarget;
        return;
      end
    end
    target = e.target;
  endfunction

  task automatic model_reset();
    model_pc   = ResetPc;
    model_asid = MainAsid;
    model_priv = MachinePriv;
    model_hist = '0;
    ras_reset(model_ras);
  endtask

  // Check one FTQ write and move the model past it
  task automatic model_check(input ftq_enq_t got);
    ftq_enq_t    want;
    pc_t         top;
    int unsigned exit_idx;
    hist_exit_t  hexit;
    ras_action_t act;

    // Entries that a squashed wrong path may have overwritten are taken as found
    if (model_ras.known[model_ras.tos]) begin
      top = model_ras.entry[model_ras.tos];
    end else begin
      top = got.ckpt.ras.top;
      model_ras.entry[model_ras.tos] = top;
      model_ras.known[model_ras.tos] = 1'b1;
    end

    want = expected_block(top);
    if (got !== want) begin
      fail($sformatf(
           "block %0d at pc %h: got start %h end %0d exit %0d rec %0d target %h",
           blocks,
           {
             model_pc, 1'b0
           },
           {
             got.block.start_pc, 1'b0
           },
           got.block.end_offset,
           got.block.exit_kind,
           got.block.exit_rec,
           {
             got.block.target, 1'b0
           }
           ));
      $display("      want start %h end %0d exit %0d rec %0d target %h straddle %b/%b", {
               want.block.start_pc, 1'b0}, want.block.end_offset, want.block.exit_kind,
               want.block.exit_rec, {want.block.target, 1'b0}, got.block.straddle,
               want.block.straddle);
      if (got.block.rec !== want.block.rec) $display("      records differ");
      if (got.meta !== want.meta) begin
        $display("      metadata differs:%s%s%s%s%s%s",
                 (got.meta.bim_row !== want.meta.bim_row) ? " bim_row" : "",
                 (got.meta.bim_count !== want.meta.bim_count) ? " bim_count" : "",
                 (got.meta.tage !== want.meta.tage) ? " tage" : "",
                 (got.meta.vpc !== want.meta.vpc) ? " vpc" : "",
                 (got.meta.conf !== want.meta.conf) ? " conf" : "",
                 (got.meta.mp !== want.meta.mp) ? " mp" : "");
        if (got.meta.vpc !== want.meta.vpc) begin
          $display("      vpc got %h", got.meta.vpc);
          $display("      vpc want %h", want.meta.vpc);
        end
      end
      if (got.ckpt.hist !== want.ckpt.hist) $display("      history checkpoint differs");
      if (got.ckpt.ras !== want.ckpt.ras) begin
        $display("      return-stack checkpoint differs: got %0d/%h want %0d/%h", got.ckpt.ras.tos,
                 got.ckpt.ras.top, want.ckpt.ras.tos, want.ckpt.ras.top);
      end
    end
    blocks++;

    // Advance along the expected exit
    exit_idx = (want.block.exit_rec == RecSlot1) ? 1 : 0;
    hexit.taken = want.block.exit_kind == ExitTaken;
    hexit.br_pc = {region_of(model_pc), want.block.rec[exit_idx].offset};
    hexit.target = want.block.target;
    act.op = hexit.taken ? ras_op_of(want.block.rec[exit_idx].btype) : RasNone;
    act.push_addr = link_addr(hexit.br_pc, want.block.rec[exit_idx].rvc);
    model_hist = hist_apply(model_hist, hexit);
    ras_apply(model_ras, act);
    model_pc = want.block.target;

    recent[recent_next] = want;
    recent_next = (recent_next + 1) % RecentBlocks;
    if (recent_count < RecentBlocks) recent_count++;
  endtask

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------

  int unsigned since_write;
  int unsigned write_cycle         [       $];
  int unsigned s2_overrides;
  int unsigned s3_overrides;
  int unsigned remainders;
  logic        follow_valid = 1'b0;
  int unsigned follow_cycle;
  region_t     follow_region;
  bank_t       follow_bank;
  logic        follow_remainder;
  int unsigned follows;
  int unsigned remainder_follows;
  int unsigned ubtb_hits;
  int unsigned replays;
  int unsigned walk_waits;
  int unsigned repeats;
  int unsigned walk_lookup_of      [region_t];
  logic        walk_open = 1'b0;
  logic        walk_stolen = 1'b0;
  region_t     walk_region;
  bank_t       walk_bank;
  int unsigned walk_lookup_at;
  int unsigned walks_timed;
  int unsigned walks_late;
  logic        repeat_check = 1'b0;
  pc_t         repeat_pc;
  int unsigned walks;
  int unsigned walk_wins;
  int unsigned walk_blocks;
  int unsigned walk_moved;
  pc_t         watch_pc;
  int unsigned watch_lookup        [       $];
  int unsigned watch_latency       [       $];
  int unsigned watch_restores;
  ckpt_t       watch_ckpt;
  logic        restart_pending;
  pc_t         restart_pc;
  ftq_enq_t    pending             [       $];
  int unsigned pending_lookup;
  int unsigned walk_finals;
  int unsigned walk_drops;
  int unsigned watch_ubtb_flush;

  // Check the history restore of a walk override on the watched block
  task automatic check_walk_restore(input hist_ckpt_t ckpt, input pc_t target,
                                    input offset_t offset);
    if (!hist_restore.valid || hist_restore.ckpt != ckpt || !hist_restore.exit.taken
        || hist_restore.exit.target != target
        || hist_restore.exit.br_pc != {region_of(
            watch_pc
        ), offset}) begin
      fail("walk override did not restore the block's history with the walk target");
    end else begin
      watch_restores++;
    end
  endtask

  logic trace;
  initial trace = $test$plusargs("trace");

  // Print the port activity of every cycle
  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display(
          "[%0d] lk %b %h rs %b hr %b ru %b/%0d rr %b/%0d/%0d enq %b %h rdy %b st %b/%0d hold %b fl %b tos %0d",
          cycle + 1, lookup.valid, {lookup.region, lookup.start_offset, 1'b0}, restart.valid,
          hist_restore.valid, ras_upd.valid, ras_upd.act.op, ras_restore.valid,
          ras_restore.ckpt.tos, ras_restore.act.op, ftq_enq.valid, {ftq_enq.block.start_pc, 1'b0},
          ftq_ready, steal.valid, steal.bank, hold, flush, ras_unit.tos);
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n && !init_busy) begin
      since_write++;
      // Queue the lookups of the watched block, since the next one can come before the write
      if (lookup.valid && ({lookup.region, lookup.start_offset} == watch_pc)) begin
        watch_lookup.push_back(cycle);
      end
      if (events.vpc_walk) walks++;

      // Check a block that waited for its walk with the finalise write, and the blocks held
      // behind it once the walk keeps their path
      if (ftq_fin.drop) begin
        if (pending.size() == 0) fail("walk drop without a waiting block");
        if (!flush) fail("walk drop outside a context flush");
        walk_drops++;
        pending.delete();
      end
      if (ftq_fin.valid) begin
        if (restart.valid || flush) fail("finalise write in a restart or flush cycle");
        if (ftq_fin.drop) fail("finalise write and drop together");
        if (pending.size() == 0) begin
          fail("finalise write without a waiting block");
        end else begin
          ftq_enq_t head;
          head = pending.pop_front();
          if (head.meta.vpc.valid) fail("waiting block written with walk metadata");
          if (ftq_fin.redirect != (ftq_fin.target != head.block.target)) begin
            fail("walk override does not follow a changed target");
          end
          // A younger block in s3 can override in the cycle of a confirming decision
          if (ftq_fin.redirect != (events.s3_override && !dut.s3_override)) begin
            fail("walk override not counted");
          end
          head.block.target = ftq_fin.target;
          head.meta.vpc = ftq_fin.vpc;
          walk_finals++;
          walk_blocks++;
          if (ftq_fin.vpc.win) walk_wins++;
          if (head.block.start_pc == watch_pc) begin
            watch_latency.push_back(cycle - pending_lookup + 1);
            if (ftq_fin.redirect) begin
              check_walk_restore(head.ckpt.hist, ftq_fin.target, head.block.rec[0].offset);
            end
          end
          model_check(head);
          if (ftq_fin.redirect) pending.delete();
          while (pending.size() != 0) model_check(pending.pop_front());
        end
      end

      if (ftq_enq.valid) begin
        if (!ftq_ready) fail("FTQ write while the FTQ is full");
        if (restart.valid) fail("FTQ write in a restart cycle");
        if (ftq_enq_wait && pending.size() != 0) fail("second waiting block before a finalise");
        if (ftq_enq.meta.vpc.valid) begin
          walk_blocks++;
          if (ftq_enq.meta.vpc.win) walk_wins++;

          // Count walk exits that moved to another branch with the same target, which must
          // override
          if ((dut.s3_shape.target == dut.s3_s2_shape_q.target)
              && (dut.s3_shape != dut.s3_s2_shape_q)) begin
            walk_moved++;
            if (!events.s3_override) fail("walk exit moved with the same target and no override");
          end
        end

        // Time a watched block from its lookup to its walk's decision, and check the restore of
        // a walk override
        if (ftq_enq.block.start_pc == watch_pc) begin
          if (watch_lookup.size() == 0) fail("watched block written without a lookup");
          else if (ftq_enq_wait) pending_lookup = watch_lookup.pop_front();
          else watch_latency.push_back(cycle - watch_lookup.pop_front() + 1);
          watch_ckpt = ftq_enq.ckpt;
          if (events.s3_override && !ftq_enq_wait) begin
            check_walk_restore(ftq_enq.ckpt.hist, ftq_enq.block.target,
                               ftq_enq.block.rec[0].offset);
          end
        end
        if (ftq_enq_wait || pending.size() != 0) pending.push_back(ftq_enq);
        else model_check(ftq_enq);
        write_cycle.push_back(cycle);
        since_write = 0;
      end
      if (events.s2_override) s2_overrides++;
      if (events.s3_override) s3_overrides++;
      if (events.remainder) remainders++;

      // Check the bank expected for the next lookup whenever that lookup reads the next region
      if (follow_valid && follow_cycle + 1 == cycle && lookup.valid &&
          lookup.region == follow_region + 1'b1) begin
        follows++;
        if (follow_remainder) remainder_follows++;
        if (lookup.bank != follow_bank) begin
          fail($sformatf(
               "lookup of region %h in bank %0d, expected bank %0d",
               lookup.region,
               lookup.bank,
               follow_bank
               ));
        end
      end
      follow_valid     = lookup.valid;
      follow_cycle     = cycle;
      follow_region    = lookup.region;
      follow_bank      = next_bank;
      follow_remainder = events.remainder;

      if (events.lookup_replay) replays++;
      if (dut.s1_valid_q && dut.s1_walk_wait && !restart.valid) walk_waits++;

      // Count the blocks repeated from s1 for a walk that s1 did not expect, and check that
      // the repeat comes back as the next lookup's block
      if (dut.s2_repeat) begin
        repeats++;
        if (lookup.valid) fail("lookup issued in the cycle of a repeat");
        repeat_check = 1'b1;
        repeat_pc = dut.s2_pc_q;
      end else if (repeat_check) begin
        repeat_check = 1'b0;
        if (dut.s1_pc_q != repeat_pc && !restart.valid && !flush) begin
          fail("repeated block not in s1 after its repeat");
        end
      end
      if (dut.s2_walk && !u_vpc.s1_read_q) fail("walk started without its slot-1 read");

      // Time every walk with a winner from its block's latest lookup. This testbench steals banks
      // whatever vpc_active says, so a walk whose pair was stolen is not timed.
      if (walk_open && steal.valid && (steal.bank[1] == walk_bank[1])) walk_stolen = 1'b1;
      if (vpc_result.valid && walk_open) begin
        walk_open = 1'b0;
        if (vpc_result.meta.win && !walk_stolen) begin
          walks_timed++;
          if (cycle - walk_lookup_at + 1 > walk_bound(vpc_result.meta.win_slot)) begin
            walks_late++;
            fail($sformatf(
                 "walk at region %h decided slot %0d in cycle %0d from its lookup",
                 walk_region,
                 vpc_result.meta.win_slot,
                 cycle - walk_lookup_at + 1
                 ));
          end
        end
      end
      if (vpc_abort) walk_open = 1'b0;
      if (vpc_start_act && walk_lookup_of.exists(vpc_start.region)) begin
        walk_open = 1'b1;
        walk_region = vpc_start.region;
        walk_bank = vpc_start.bank;
        walk_stolen = steal.valid && (steal.bank[1] == vpc_start.bank[1]);
        walk_lookup_at = walk_lookup_of[vpc_start.region];
      end
      if (lookup.valid) walk_lookup_of[lookup.region] = cycle;
      // No block predicted after a flush reaches s3 within three cycles, so no hit is possible
      if (events.ubtb_hit) begin
        ubtb_hits++;
        if (watch_ubtb_flush != 0) fail("micro-BTB hit right after a flush");
      end
      if (watch_ubtb_flush != 0) watch_ubtb_flush--;
      if (events.block_enq != ftq_enq.valid) fail("block_enq event differs from the FTQ write");

      // Check the first lookup after a restart
      if (restart_pending) begin
        restart_pending = 1'b0;
        if (!hold && ftq_ready && !(steal.valid && steal.bank == bank_of(
                region_of(restart_pc), 0
            )) && !events.lookup_replay && !restart.valid && !flush) begin
          if (!lookup.valid || {lookup.region, lookup.start_offset} != restart_pc) begin
            fail($sformatf("restart pc %h not looked up in the next cycle", {restart_pc, 1'b0}));
          end
        end
      end

      // Apply flush and restart to the model. Only an FTQ restart leaves wrong-path writes below
      // the top, because a rewind takes back every entry.
      if (ras_restore.valid && ras_restore.age == '0) begin
        for (int i = 0; i < RasDepth; i++) model_ras.known[i] = 1'b0;
      end
      if (flush) begin
        ras_reset(model_ras);
        watch_ubtb_flush = 3;
      end
      if (restart.valid) begin
        pending.delete();
        watch_lookup.delete();
        model_pc   = restart.pc;
        model_asid = restart.asid;
        model_priv = restart.priv;
        model_hist = hist_apply(restart.hist, restart.hist_exit);
        if (!flush) ras_restore_model(model_ras, restart.ras, restart.ras_act);
        restart_pending = 1'b1;
        restart_pc = restart.pc;
      end
      if (since_write > StallLimit) begin
        $display("FAIL: watchdog, no FTQ write for %0d cycles", StallLimit);
        $fatal(1);
      end
    end else begin
      since_write = 0;
    end
    if (cycle > MaxCycles) begin
      $display("FAIL: watchdog, cycle limit %0d reached", MaxCycles);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Program generation
  // ---------------------------------------------------------------------------

  function automatic pc_t code_pc();
    return {CodeBase + region_t'($urandom_range(CodeRegions - 1)), offset_t'($urandom)};
  endfunction

  function automatic void clear_tables();
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < BtbSetsPerBank; s++) begin
        for (int w = 0; w < BtbWays; w++) begin
          btb_valid[b][s][w] = 1'b0;
          btb_way[b][s][w]   = btb_entry_t'({$urandom, $urandom, $urandom});
        end
      end
      for (int r = 0; r < BimRowsPerBank; r++) bim[b][r] = {$urandom, $urandom};
    end
    forced_dir.delete();
  endfunction

  // Place an entry in the lowest free way of its set
  function automatic logic add_branch(input region_t region, input btb_entry_t e);
    bank_t bank;
    bank = bank_of(region, 1'b0);
    for (int w = 0; w < BtbWays; w++) begin
      if (!btb_valid[bank][btb_set_of(region)][w]) begin
        btb_valid[bank][btb_set_of(region)][w] = 1'b1;
        btb_way[bank][btb_set_of(region)][w]   = e;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic btb_entry_t make_entry(input region_t region, input offset_t offset,
                                            input br_type_e btype, input logic rvc,
                                            input pc_t target, input asid_t asid);
    btb_entry_t e;
    e.tag = btb_tag_of(region);
    e.asid = asid;
    e.priv = MachinePriv;
    e.offset = offset;
    e.btype = btype;
    e.rvc = rvc;
    e.target = target;
    return e;
  endfunction

  // Place a virtual entry for slot k of the branch at offset in region
  function automatic logic add_virtual(input region_t region, input int unsigned k,
                                       input offset_t offset, input pc_t target, input asid_t asid);
    region_t vregion;
    bank_t   bank;
    vregion = vpc_region(region, VpcSlotWidth'(k));
    bank    = bank_of(region, 1'b0) ^ bank_t'(k % 2);
    for (int w = 0; w < BtbWays; w++) begin
      if (!btb_valid[bank][btb_set_of(vregion)][w]) begin
        btb_valid[bank][btb_set_of(vregion)][w] = 1'b1;
        btb_way[bank][btb_set_of(vregion)][w] =
            make_entry(vregion, offset, BrVirt, 1'b0, target, asid);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Give an indirect branch some virtual targets, and a few entries that must never match
  function automatic void add_virtual_targets(input region_t region, input offset_t offset,
                                              input asid_t asid);
    for (int k = 1; k < VpcSlots; k++) begin
      int unsigned pick;
      pick = $urandom_range(9);
      if (pick < 4) begin
        void'(add_virtual(region, k, offset, code_pc(), asid));
      end else if (pick == 4) begin
        void'(add_virtual(region, k, offset + 1'b1, code_pc(), asid));
      end else if (pick == 5) begin
        void'(add_virtual(region, k, offset, code_pc(), asid ^ 16'h0040));
      end
    end
  endfunction

  function automatic br_type_e random_type();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 50) return BrCond;
    if (pick < 62) return BrJump;
    if (pick < 74) return BrCall;
    if (pick < 86) return BrRet;
    if (pick < 91) return BrInd;
    if (pick < 96) return BrICall;
    return BrCoret;
  endfunction

  task automatic gen_program();
    clear_tables();
    for (int r = 0; r < CodeRegions; r++) begin
      region_t region;
      int unsigned count;
      logic [15:0] used;
      region = CodeBase + region_t'(r);
      count  = $urandom_range(4);
      used   = '0;
      for (int i = 0; i < count; i++) begin
        offset_t  offset;
        asid_t    asid;
        br_type_e btype;
        offset = offset_t'($urandom);
        if (used[offset]) continue;
        used[offset] = 1'b1;
        asid = ($urandom_range(7) == 0) ? AltAsid : MainAsid;
        btype = random_type();
        if (add_branch(
                region, make_entry(region, offset, btype, 1'($urandom), code_pc(), asid)
            ) && (btype inside {BrInd, BrICall})) begin
          add_virtual_targets(region, offset, asid);
        end
      end

      // Add entries that must never match
      if ($urandom_range(2) == 0) begin
        btb_entry_t e;
        e = make_entry(region, offset_t'($urandom), BrJump, 1'b1, code_pc(), MainAsid);
        case ($urandom_range(
            3
        ))
          0: e.tag = e.tag ^ 1;
          1: e.asid = e.asid ^ 16'h0100;
          2: e.priv = priv_t'(1);
          default: e.btype = BrVirt;
        endcase
        void'(add_branch(region, e));
      end

      // Bias the counters toward strong states
      for (int o = 0; o < RegionHalfwords; o++) begin
        int unsigned pick;
        pick = $urandom_range(9);
        bim[bank_of(region, 1'b0)][bim_row_of(region)][o] = (pick < 4) ?
            2'd0 : (pick < 5) ? 2'd1 : (pick < 6) ? 2'd2 : 2'd3;
      end
    end

    // Keep the stream inside the code window
    void'(add_branch(
        CodeBase + CodeRegions - 1,
        make_entry(
            CodeBase + CodeRegions - 1, 4'd15, BrJump, 1'b1, ResetPc, MainAsid)
    ));
    void'(add_branch(
        CodeBase + CodeRegions - 1,
        make_entry(
            CodeBase + CodeRegions - 1, 4'd15, BrJump, 1'b1, ResetPc, AltAsid)
    ));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic        random_stim;
  int unsigned ready_pct;
  int unsigned steal_pct;
  int unsigned restart_permille;
  int unsigned hold_permille;
  int unsigned hold_left;
  logic        hold_flush;
  logic        stall_burst;

  // Restart from a recent block with a random exit
  function automatic restart_t random_restart();
    restart_t r;
    ftq_enq_t b;
    b = recent[$urandom_range(recent_count-1)];
    r = '0;
    r.valid = 1'b1;
    r.pc = code_pc();
    r.asid = b.block.asid;
    r.priv = b.block.priv;
    if ($urandom_range(9) == 0) r.asid = (r.asid == MainAsid) ? AltAsid : MainAsid;
    r.hist = b.ckpt.hist;
    r.hist_exit.taken = 1'($urandom);
    r.hist_exit.br_pc = {region_of(b.block.start_pc), offset_t'($urandom)};
    r.hist_exit.target = r.pc;
    r.ras = b.ckpt.ras;
    case ($urandom_range(
        9
    ))
      0: r.ras_act.op = RasPush;
      1: r.ras_act.op = RasPop;
      2: r.ras_act.op = RasPopPush;
      default: r.ras_act.op = RasNone;
    endcase
    r.ras_act.push_addr = link_addr(r.hist_exit.br_pc, 1'($urandom));
    return r;
  endfunction

  // Restart at pc with the model's own state
  function automatic restart_t plain_restart(input pc_t pc, input asid_t asid);
    restart_t r;
    r = '0;
    r.valid = 1'b1;
    r.pc = pc;
    r.asid = asid;
    r.priv = MachinePriv;
    r.hist = model_hist;
    r.ras.tos = model_ras.tos;
    r.ras.top = model_ras.entry[model_ras.tos];
    return r;
  endfunction

  logic change_req;

  // The tasks below drive these ports while random stimulus is off
  always @(negedge clk) begin
    if (random_stim && rst_n) begin
      restart = '0;
      flush   = 1'b0;
      if ($urandom_range(99) < 3) stall_burst = !stall_burst;
      ftq_ready   = !stall_burst && ($urandom_range(99) < ready_pct);
      steal.valid = $urandom_range(99) < steal_pct;
      steal.bank  = bank_t'($urandom);
      if (hold_left != 0) begin
        hold_left--;
        hold  = 1'b1;
        flush = hold_flush && (hold_left == 0);
      end else if (!init_busy && $urandom_range(999) < hold_permille) begin
        hold_left = $urandom_range(1, 6);
        hold_flush = 1'($urandom);
        hold = 1'b1;
        flush = hold_flush && (hold_left == 0);
      end else begin
        hold = 1'b0;
      end
      if (!init_busy && recent_count != 0 && $urandom_range(999) < restart_permille) begin
        restart = random_restart();
      end

      // Change tables and modes only together with a restart, which squashes every block in
      // flight.
      if (change_req && !init_busy && hold_left == 0 && recent_count != 0) begin
        change_req = 1'b0;
        gen_program();
        cfg.ubtb_en = $urandom_range(3) != 0;
        cfg.tage_en = $urandom_range(3) != 0;
        cfg.ras_en = $urandom_range(3) != 0;
        cfg.vpc_en = $urandom_range(3) != 0;
        tage_flip_mod = $urandom_range(3, 12);
        hold = 1'b0;
        restart = random_restart();
        $display("[%0d] %s: new program, ubtb %0b tage %0b ras %0b vpc %0b", cycle, phase,
                 cfg.ubtb_en, cfg.tage_en, cfg.ras_en, cfg.vpc_en);
      end
    end
  end

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic quiet_stimulus();
    random_stim = 1'b0;
    @(negedge clk);
    restart = '0;
    flush = 1'b0;
    ftq_ready = 1'b1;
    steal = '0;
    hold = 1'b0;
    hold_left = 0;
    stall_burst = 1'b0;
    change_req = 1'b0;
  endtask

  // Clear the micro-BTB the way the control unit does
  task automatic context_flush();
    @(negedge clk);
    hold = 1'b1;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    hold  = 1'b0;
  endtask

  task automatic restart_at(input pc_t pc);
    @(negedge clk);
    restart   = plain_restart(pc, MainAsid);
    ftq_ready = 1'b1;
    @(negedge clk);
    restart = '0;
  endtask

  // Keep every block out of the FTQ so that the tables can change before a restart
  task automatic freeze();
    @(negedge clk);
    ftq_ready = 1'b0;
    wait_cycles(4);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    restart = '0;
    flush = 1'b0;
    hold = 1'b0;
    steal = '0;
    ftq_ready = 1'b1;
    repeat (3) @(negedge clk);
    model_reset();
    recent_count = 0;
    recent_next = 0;
    rst_n = 1'b1;
    wait (!init_busy);
  endtask

  // ---------------------------------------------------------------------------
  // Directed bubble checks
  // ---------------------------------------------------------------------------

  // Measure the gaps between FTQ writes over the next n writes
  task automatic measure_gaps(input int unsigned n, output int unsigned min_gap,
                              output int unsigned max_gap);
    int unsigned start;
    start = write_cycle.size();
    while (write_cycle.size() < start + n + 1) @(posedge clk);
    min_gap = '1;
    max_gap = 0;
    for (int i = start + 1; i <= start + n; i++) begin
      int unsigned gap;
      gap = write_cycle[i] - write_cycle[i-1];
      if (gap < min_gap) min_gap = gap;
      if (gap > max_gap) max_gap = gap;
    end
  endtask

  // Two regions that jump to each other
  task automatic setup_jump_loop(input br_type_e btype);
    region_t a;
    region_t b;
    clear_tables();
    a = DirectedBase;
    b = DirectedBase + 9;
    void'(add_branch(a, make_entry(a, 4'd5, btype, 1'b1, {b, 4'd2}, MainAsid)));
    void'(add_branch(b, make_entry(b, 4'd11, btype, 1'b0, {a, 4'd0}, MainAsid)));
    bim[bank_of(a, 1'b0)][bim_row_of(a)] = '0;
    bim[bank_of(b, 1'b0)][bim_row_of(b)] = '0;
    forced_dir[a][4'd5] = 1'b1;
    forced_dir[b][4'd11] = 1'b1;
  endtask

  task automatic expect_gaps(input string what, input int unsigned gap);
    int unsigned min_gap;
    int unsigned max_gap;
    measure_gaps(24, min_gap, max_gap);
    if (min_gap != gap || max_gap != gap) begin
      fail($sformatf("%s: FTQ write gap %0d..%0d cycles, expected %0d", what, min_gap, max_gap, gap
           ));
    end else begin
      $display("[%0d] %s: one block every %0d cycles (%0d bubbles)", cycle, what, gap, gap - 1);
    end
  endtask

  task automatic directed_bubbles();
    int unsigned before_hits;
    int unsigned before_s2;
    int unsigned before_s3;
    int unsigned before_rem;
    int unsigned min_gap;
    int unsigned max_gap;
    quiet_stimulus();

    // Taken jumps, warm micro-BTB
    phase = "ubtb-hit";
    cfg.ubtb_en = 1'b1;
    freeze();
    setup_jump_loop(BrJump);
    context_flush();
    restart_at({DirectedBase, 4'd0});
    wait_cycles(30);
    before_hits = ubtb_hits;
    expect_gaps("taken jump on a micro-BTB hit", 1);
    if (ubtb_hits - before_hits < 24) fail("loop did not hit in the micro-BTB");

    // Flush clears the micro-BTB
    phase = "flush";
    context_flush();
    wait_cycles(40);
    expect_gaps("taken jump after warming again", 1);

    // Taken jumps found by the main BTB
    phase = "btb-hit";
    cfg.ubtb_en = 1'b0;
    restart_at({DirectedBase, 4'd0});
    wait_cycles(10);
    before_s2 = s2_overrides;
    expect_gaps("taken jump on a main-BTB hit", 2);
    if (s2_overrides - before_s2 < 24) fail("main-BTB hits did not override at s2");

    // Taken conditionals that only the tagged tables predict
    phase = "tage-override";
    freeze();
    setup_jump_loop(BrCond);
    restart_at({DirectedBase, 4'd0});
    wait_cycles(10);
    before_s3 = s3_overrides;
    expect_gaps("taken conditional on a TAGE override", 3);
    if (s3_overrides - before_s3 < 24) fail("TAGE did not override at s3");
    cfg.ubtb_en = 1'b1;
    restart_at({DirectedBase, 4'd0});
    wait_cycles(30);
    expect_gaps("taken conditional on a micro-BTB hit", 1);

    // Four not-taken conditionals in one region
    phase = "remainder";
    freeze();
    clear_tables();
    cfg.ubtb_en = 1'b0;
    for (int r = 0; r < 3; r++) begin
      region_t region;
      region = DirectedBase + 20 + r;
      bim[bank_of(region, 1'b0)][bim_row_of(region)] = '0;
      for (int i = 0; i < 4; i++) begin
        void'(add_branch(
            region, make_entry(region, offset_t'(2 + 3 * i), BrCond, 1'b0, code_pc(), MainAsid)
        ));
        forced_dir[region][offset_t'(2+3*i)] = 1'b0;
      end
    end
    void'(add_branch(
        DirectedBase + 23,
        make_entry(
            DirectedBase + 23, 4'd0, BrJump, 1'b1, {DirectedBase + 20, 4'd0}, MainAsid)
    ));
    restart_at({DirectedBase + 20, 4'd0});
    wait_cycles(10);
    before_rem = remainders;
    before_s2  = s2_overrides;
    measure_gaps(28, min_gap, max_gap);

    // A pass is seven blocks with three remainders, and only its closing jump costs a bubble
    if (remainders - before_rem < 11) fail("split blocks did not build a remainder");
    if (s2_overrides - before_s2 > 5) fail("remainders caused extra overrides");
    if (min_gap != 1 || max_gap != 2) begin
      fail($sformatf("remainder stream gaps %0d..%0d cycles, expected 1..2", min_gap, max_gap));
    end
    $display("[%0d] remainder: %0d remainders, gaps %0d..%0d cycles", cycle,
             remainders - before_rem, min_gap, max_gap);

    // Once the micro-BTB holds the split shapes, the same loop runs at one block per cycle
    phase = "remainder-warm";
    cfg.ubtb_en = 1'b1;
    restart_at({DirectedBase + 20, 4'd0});
    wait_cycles(40);
    before_rem = remainders;
    expect_gaps("split blocks on micro-BTB hits", 1);
    if (remainders != before_rem) fail("warm split blocks still redirected at s2");
    cfg.ubtb_en = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed walks
  // ---------------------------------------------------------------------------

  localparam region_t WalkRegion = DirectedBase + 40;
  localparam region_t ReturnRegion = DirectedBase + 49;
  localparam region_t WinRegion = DirectedBase + 58;
  localparam offset_t WalkOffset = 4'd5;

  // Dispatch loop whose target sits in virtual slot win (0 to 7), or in none for 8
  task automatic setup_walk(input int unsigned win);
    clear_tables();
    void'(add_branch(
        WalkRegion, make_entry(WalkRegion, WalkOffset, BrInd, 1'b1, {ReturnRegion, 4'd0}, MainAsid)
    ));
    void'(add_branch(
        ReturnRegion, make_entry(ReturnRegion, 4'd3, BrJump, 1'b1, {WalkRegion, 4'd0}, MainAsid)
    ));
    void'(add_branch(
        WinRegion, make_entry(WinRegion, 4'd7, BrJump, 1'b1, {WalkRegion, 4'd0}, MainAsid)
    ));
    forced_dir[ReturnRegion][4'd3] = 1'b1;
    forced_dir[WinRegion][4'd7]    = 1'b1;
    forced_dir[WalkRegion][WalkOffset] = win == 0;

    // Earlier slots miss in the BTB or are predicted not taken, later ones would win
    for (int k = 1; k < VpcSlots; k++) begin
      region_t vregion;
      vregion = vpc_region(WalkRegion, VpcSlotWidth'(k));
      if (k < win && k % 2 == 0) begin
        forced_dir[vregion][WalkOffset] = 1'b1;
      end else begin
        void'(add_virtual(
            WalkRegion,
            k,
            WalkOffset,
            (k == win) ? {WinRegion, 4'd0} : {ReturnRegion, 4'd8},
            MainAsid
        ));
        forced_dir[vregion][WalkOffset] = k >= win;
      end
    end
  endtask

  // Counting the lookup cycle as cycle 1, virtual slot k + 1 is decided within ceil((k+1)/2)+2
  function automatic int unsigned walk_bound(input int unsigned win);
    int unsigned slot;
    slot = (win >= VpcSlots) ? VpcSlots : win + 1;
    return (slot + 1) / 2 + 2;
  endfunction

  task automatic measure_walk(input int unsigned win, input logic ubtb);
    int unsigned bound;
    int unsigned worst;
    int unsigned best;
    int unsigned before_walks;
    int unsigned before_restores;
    int unsigned before_writes;
    int unsigned before_replays;
    int unsigned before_waits;
    int unsigned start_cycle;
    int unsigned span;
    int unsigned written;
    phase = $sformatf(
        "walk-%s-%s",
        (win >= VpcSlots) ? "none" : $sformatf(
            "slot%0d", win + 1
        ),
        ubtb ? "ubtb" : "no-ubtb"
    );
    freeze();
    setup_walk(win);
    cfg.ubtb_en = ubtb;
    context_flush();
    watch_pc = {WalkRegion, 4'd0};
    restart_at({WalkRegion, 4'd0});
    wait_cycles(60);
    watch_latency.delete();
    before_walks = walks;
    before_restores = watch_restores;
    before_replays = replays;
    before_waits = walk_waits;
    before_writes = write_cycle.size();
    while (watch_latency.size() < 12) @(posedge clk);
    start_cycle = write_cycle[before_writes];
    span = write_cycle[write_cycle.size()-1] - start_cycle;
    written = write_cycle.size() - 1 - before_writes;
    bound = walk_bound(win);
    worst = 0;
    best = '1;
    foreach (watch_latency[i]) begin
      if (watch_latency[i] > worst) worst = watch_latency[i];
      if (watch_latency[i] < best) best = watch_latency[i];
    end
    $display(
        "[%0d] %s: decided in %0d..%0d cycles, bound ceil(%0d/2)+2 = %0d, %0d walks, %0d restores",
        cycle, phase, best, worst, (win >= VpcSlots) ? VpcSlots : win + 1, bound,
        walks - before_walks, watch_restores - before_restores);
    if (worst > bound || best != bound) begin
      fail($sformatf("walk decided in %0d..%0d cycles, expected exactly %0d", best, worst, bound));
    end

    // Report the block rate of the loop. A walk that keeps the micro-BTB target may cost lookup
    // replays and cycles in which the next walk block waits in s1 for it, and nothing else,
    // whatever its decision cycle.
    $display("[%0d] %s: %0d blocks written in %0d cycles, %0d lookup replays, %0d s1 walk waits",
             cycle, phase, written, span, replays - before_replays, walk_waits - before_waits);
    if (ubtb && span - written > replays - before_replays + walk_waits - before_waits) begin
      fail($sformatf(
           "%0d bubbles with %0d lookup replays and %0d s1 walk waits",
           span - written,
           replays - before_replays,
           walk_waits - before_waits
           ));
    end
    // The first block timed started its walk before the count began
    if (walks - before_walks + 1 < watch_latency.size())
      fail("dispatch blocks did not start walks");

    // Without the micro-BTB the s2 shape has the BTB target, so a walk winner elsewhere overrides
    if (!ubtb && win > 0 && win < VpcSlots && watch_restores - before_restores < 12) begin
      fail("walk target did not override with a history restore");
    end
    watch_pc = '1;
  endtask

  // Abort walks in flight with restarts and holds, and hold a walk whose block has been written
  task automatic abort_walks();
    int unsigned written;
    int unsigned finals;
    int unsigned held;
    phase = "walk-abort";
    freeze();
    setup_walk(7);
    cfg.ubtb_en = 1'b1;
    context_flush();
    restart_at({WalkRegion, 4'd0});
    wait_cycles(40);
    written = walk_blocks;
    held = 0;
    for (int i = 0; i < 24; i++) begin
      if (i % 3 == 0) begin
        // Restart while the written block waits for its walk
        do @(negedge clk); while (!dut.walk_wait_q);
        restart = plain_restart({WalkRegion, 4'd0}, MainAsid);
        @(negedge clk);
        restart = '0;
        if (u_vpc.busy_o) fail("walk still busy the cycle after a restart");
      end else if (i % 3 == 1) begin
        // Hold while the walked block is in s3
        do @(negedge clk); while (!(dut.s3_valid_q && dut.s3_walk_q && u_vpc.busy_o));
        hold = 1'b1;
        @(negedge clk);
        if (u_vpc.busy_o) fail("walk still busy the cycle after a hold");
        if (ftq_enq.valid) fail("FTQ write while held after an aborted walk");
        @(negedge clk);
        hold = 1'b0;
      end else begin
        // Hold after the block has been written, which the walk outlives
        do @(negedge clk); while (!dut.walk_wait_q);
        finals = walk_finals;
        hold   = 1'b1;
        repeat (8) @(negedge clk);
        hold = 1'b0;
        if (walk_finals == finals) fail("held walk did not finalise its block");
        else held++;
      end
      wait_cycles(3 + i % 5);
    end
    wait_cycles(40);
    if (walk_blocks - written < 10) fail("dispatch blocks stopped after the aborted walks");
    $display(
        "[%0d] walk-abort: 16 walks aborted, %0d finalised under hold, %0d walk blocks written since",
        cycle, held, walk_blocks - written);
  endtask

  // Clear the tables while a written block waits for its walk. The block is dropped from the
  // FTQ and predicted again from its start PC.
  task automatic flush_waiting_walks();
    int unsigned drops;
    phase = "walk-flush";
    freeze();
    setup_walk(7);
    cfg.ubtb_en = 1'b1;
    context_flush();
    restart_at({WalkRegion, 4'd0});
    wait_cycles(40);
    drops = walk_drops;
    for (int i = 0; i < 8; i++) begin
      do @(negedge clk); while (!dut.walk_wait_q);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      if (u_vpc.busy_o) fail("walk still busy the cycle after a flush");
      if (dut.s1_pc_q != {WalkRegion, 4'd0}) fail("flush did not replay the waiting block");
      wait_cycles(6 + i);
    end
    wait_cycles(40);
    if (walk_drops - drops != 8) fail("flush during a waiting walk did not drop its block");
    $display("[%0d] walk-flush: %0d waiting blocks dropped", cycle, walk_drops - drops);
  endtask

  // A range check at slot 0 to the label that the jump at slot 1 also reaches through its own BTB
  // target. The bimodal row takes the check at s2 and TAGE falls through it at s3, so the exit
  // moves to the jump with the same target and the walk must override.
  task automatic moved_exit_walks();
    int unsigned moved;
    int unsigned overrides;
    phase = "walk-moved-exit";
    freeze();
    clear_tables();
    void'(add_branch(
        WalkRegion, make_entry(WalkRegion, 4'd2, BrCond, 1'b1, {ReturnRegion, 4'd0}, MainAsid)
    ));
    void'(add_branch(
        WalkRegion, make_entry(WalkRegion, WalkOffset, BrInd, 1'b1, {ReturnRegion, 4'd0}, MainAsid)
    ));
    void'(add_branch(
        ReturnRegion, make_entry(ReturnRegion, 4'd3, BrJump, 1'b1, {WalkRegion, 4'd0}, MainAsid)
    ));
    bim[bank_of(WalkRegion, 1'b0)][bim_row_of(WalkRegion)] = '1;
    forced_dir[WalkRegion][4'd2] = 1'b0;
    forced_dir[WalkRegion][WalkOffset] = 1'b1;
    forced_dir[ReturnRegion][4'd3] = 1'b1;
    cfg.ubtb_en = 1'b0;
    context_flush();
    moved = walk_moved;
    overrides = s3_overrides;
    restart_at({WalkRegion, 4'd0});
    wait_cycles(60);
    $display("[%0d] %s: %0d walk exits moved with the same target, %0d s3 overrides", cycle, phase,
             walk_moved - moved, s3_overrides - overrides);
    if (walk_moved - moved < 8) fail("too few walk exits moved to the jump with the same target");
    cfg.ubtb_en = 1'b1;
  endtask

  // The walked block jumps to a block with a conditional at slot 0 ahead of an indirect jump at
  // slot 1, which TAGE takes on about half the visits. Its micro-BTB entry has the walk bit set,
  // so it waits in s1 behind the older walk and reads virtual slot 1 beside its lookup.
  task automatic held_walks();
    int unsigned waits;
    int unsigned written;
    int unsigned timed;
    int unsigned repeated;
    phase = "walk-held";
    freeze();
    clear_tables();
    void'(add_branch(
        WalkRegion, make_entry(WalkRegion, WalkOffset, BrInd, 1'b1, {WinRegion, 4'd0}, MainAsid)
    ));
    void'(add_branch(
        WinRegion, make_entry(WinRegion, 4'd2, BrCond, 1'b1, {WalkRegion, 4'd0}, MainAsid)
    ));
    void'(add_branch(
        WinRegion, make_entry(WinRegion, 4'd6, BrInd, 1'b1, {ReturnRegion, 4'd0}, MainAsid)
    ));
    void'(add_branch(
        ReturnRegion, make_entry(ReturnRegion, 4'd3, BrJump, 1'b1, {WalkRegion, 4'd0}, MainAsid)
    ));
    for (int k = 1; k < VpcSlots; k++) begin
      void'(add_virtual(WinRegion, k, 4'd6, {ReturnRegion, 4'(k)}, MainAsid));
    end
    bim[bank_of(WinRegion, 1'b0)][bim_row_of(WinRegion)] = '1;
    forced_dir[WalkRegion][WalkOffset] = 1'b1;
    forced_dir[ReturnRegion][4'd3] = 1'b1;
    tage_flip_mod = 2;
    cfg.ubtb_en = 1'b1;
    context_flush();
    restart_at({WalkRegion, 4'd0});
    wait_cycles(100);
    waits    = walk_waits;
    written  = write_cycle.size();
    timed    = walks_timed;
    repeated = repeats;
    wait_cycles(300);
    $display(
        "[%0d] %s: %0d blocks written, %0d s1 walk waits, %0d walks timed, %0d repeats after warm-up",
        cycle, phase, write_cycle.size() - written, walk_waits - waits, walks_timed - timed,
        repeats - repeated);
    if (walk_waits - waits < 8) fail("too few cycles with a walk block held in s1");
    if (walks_timed - timed < 8) fail("too few walks with a winner behind a conditional slot 0");
    if (repeats != repeated) fail("blocks with a set walk bit were repeated");
    if (write_cycle.size() - written < 40) fail("too few blocks written behind held walks");
    tage_flip_mod = 8;
  endtask

  // The BTB learns an indirect jump at slot 1 after the micro-BTB has cached its block with the
  // walk bit clear. The block is repeated from s1 until its entry has the bit, and not after.
  task automatic stale_walk_bit();
    int unsigned repeated;
    int unsigned entry;
    logic        found;
    phase = "walk-stale-bit";
    freeze();
    clear_tables();
    void'(add_branch(
        WalkRegion, make_entry(WalkRegion, 4'd4, BrJump, 1'b1, {WinRegion, 4'd0}, MainAsid)
    ));
    void'(add_branch(
        WinRegion, make_entry(WinRegion, 4'd2, BrCond, 1'b1, {WalkRegion, 4'd0}, MainAsid)
    ));
    forced_dir[WalkRegion][4'd4] = 1'b1;
    forced_dir[WinRegion][4'd2] = 1'b1;
    cfg.ubtb_en = 1'b1;
    context_flush();
    restart_at({WalkRegion, 4'd0});
    wait_cycles(40);
    repeated = repeats;
    if (!add_branch(
            WinRegion, make_entry(WinRegion, 4'd6, BrInd, 1'b1, {ReturnRegion, 4'd0}, MainAsid)
        )) begin
      fail("no free way for the learned indirect jump");
    end
    wait_cycles(40);
    $display("[%0d] %s: %0d repeats after the BTB learned the indirect jump", cycle, phase,
             repeats - repeated);
    if (repeats == repeated) fail("a stale walk bit caused no repeat");
    if (repeats - repeated > 3) fail("a stale walk bit kept repeating its block");
    repeated = repeats;
    wait_cycles(40);
    if (repeats != repeated) fail("repeats went on after the walk bit was written");
    found = 1'b0;
    entry = 0;
    for (int i = 0; i < UbtbEntries; i++) begin
      if (dut.u_ubtb.valid_q[i] && dut.u_ubtb.tag_q[i] == {WinRegion, 4'd0}) begin
        found = 1'b1;
        entry = i;
      end
    end
    if (!found) fail("repeated block has no micro-BTB entry");
    else if (!dut.u_ubtb.walk_q[entry])
      fail("micro-BTB entry of the repeated block has no walk bit");
  endtask

  task automatic directed_walks();
    quiet_stimulus();
    cfg.vpc_en = 1'b1;
    for (int win = 0; win <= VpcSlots; win++) begin
      measure_walk(win, 1'b1);
      measure_walk(win, 1'b0);
    end
    moved_exit_walks();
    held_walks();
    stale_walk_bit();
    abort_walks();
    flush_waiting_walks();
    cfg.ubtb_en = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  task automatic random_traffic(input int unsigned n);
    int unsigned last_report;
    int unsigned target;
    target = blocks + n;
    last_report = blocks;
    random_stim = 1'b1;
    while (blocks < target) begin
      @(posedge clk);
      if (blocks >= last_report + 2000) begin
        last_report = blocks;
        $display("[%0d] %s: %0d blocks, %0d s2 and %0d s3 overrides, %0d remainders, %0d ubtb hits",
                 cycle, phase, blocks, s2_overrides, s3_overrides, remainders, ubtb_hits);
      end

      if ($urandom_range(2999) == 0) change_req = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned traffic;
    traffic = 20000;
    void'($value$plusargs("blocks=%d", traffic));
    $display("tb_fetch_gen: %0d random blocks", traffic);

    cfg = '0;
    cfg.ubtb_en = 1'b1;
    cfg.tage_en = 1'b1;
    cfg.vpc_en = 1'b1;
    cfg.ras_en = 1'b1;
    random_stim = 1'b0;
    ready_pct = 85;
    steal_pct = 10;
    restart_permille = 8;
    hold_permille = 3;
    hold_left = 0;
    stall_burst = 1'b0;
    restart_pending = 1'b0;
    watch_ubtb_flush = 0;
    watch_pc = '1;
    watch_restores = 0;
    walks = 0;
    walk_wins = 0;
    walk_blocks = 0;
    change_req = 1'b0;
    steal = '0;
    ftq_ready = 1'b1;

    // Start from reset and run a short program
    gen_program();
    apply_reset();
    phase = "start";
    $display("[%0d] reset done", cycle);
    wait_cycles(200);
    if (blocks == 0) fail("no block after reset");

    directed_bubbles();
    directed_walks();

    // Random traffic with backpressure, steals, restarts and flushes
    phase = "random";
    freeze();
    gen_program();
    restart_at(ResetPc);
    random_traffic(traffic / 2);

    // Reset in mid-traffic, then restart in the first cycle the walk is over
    phase = "mid-reset";
    $display("[%0d] reset in mid-traffic", cycle);
    quiet_stimulus();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    recent_count = 0;
    recent_next = 0;
    rst_n = 1'b1;
    ftq_ready = 1'b1;
    steal = '0;
    hold = 1'b0;
    hold_left = 0;
    wait (!init_busy);
    @(negedge clk);
    restart = plain_restart(code_pc(), MainAsid);
    @(negedge clk);
    restart = '0;
    phase   = "random";
    random_traffic(traffic / 2);
    quiet_stimulus();
    wait_cycles(20);

    $display("tb_fetch_gen: %0d blocks, %0d s2 overrides, %0d s3 overrides, %0d remainders",
             blocks, s2_overrides, s3_overrides, remainders);
    $display("tb_fetch_gen: %0d micro-BTB hits, %0d lookup replays", ubtb_hits, replays);
    $display("tb_fetch_gen: %0d walk exits moved to another branch with the same target",
             walk_moved);
    $display("tb_fetch_gen: %0d blocks repeated from s1 for a walk that s1 did not expect",
             repeats);
    $display("tb_fetch_gen: %0d walks with a winner timed from their lookup, %0d past the bound",
             walks_timed, walks_late);
    $display("tb_fetch_gen: %0d walks, %0d walk blocks written, %0d won by a virtual slot", walks,
             walk_blocks, walk_wins);
    $display(
        "tb_fetch_gen: return-stack rewinds of age 1 to %0d: %0d %0d %0d %0d %0d, %0d restarts",
        RasHoldCycles, ras_rewinds[1], ras_rewinds[2], ras_rewinds[3], ras_rewinds[4],
        ras_rewinds[5], ras_restarts);
    $display(
        "tb_fetch_gen: %0d lookups of the next region checked against the expected bank, %0d after a remainder",
        follows, remainder_follows);
    if (walk_wins < 100) fail("random traffic gave too few walk winners");
    if (follows == 0 || remainder_follows == 0) begin
      fail("no lookup of the next region followed a lookup, or none followed a remainder");
    end
    if (ras_rewinds[1] == 0 || ras_rewinds[2] == 0) fail("no return-stack rewind of age 1 or 2");
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
