// Training arbiter

`include "mbp_assert.svh"

module mbp_train
  import mbp_pkg::*;
  import mbp_train_pkg::*;
#(
    parameter int unsigned AgeWidth = AgePeriodWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic init_busy_i,

    // Committed blocks from the FTQ
    input  logic        commit_valid_i,
    input  ftq_commit_t commit_i,
    output logic        commit_ready_o,

    // Lookup of this cycle, the bank expected for the next one, and the bank taken from it
    input  lookup_req_t lookup_i,
    input  bank_t       next_bank_i,
    output bank_steal_t steal_o,

    // VPC prediction walk: banks read this cycle, and whether a walk is in progress
    input vpc_lookup_t vpc_lookup_i,
    input logic        vpc_active_i,

    // Main BTB
    output btb_addr_t      btb_rd_o,
    input  btb_set_t       btb_rd_data_i,
    output btb_wr_t        btb_wr_o,
    output btb_useful_wr_t btb_useful_wr_o,

    // Bimodal table
    output bim_addr_t bim_rd_o,
    input bim_row_t bim_rd_data_i,
    output bim_wr_t bim_wr_o,
    output bim_count_t bim_count_o,

    // Tagged tables
    output tage_addr_t       [NumTagged-1:0] tag_rd_o,
    input  tage_row_t        [NumTagged-1:0] tag_rd_data_i,
    output tage_wr_t         [NumTagged-1:0] tag_wr_o,
    output tage_addr_t       [NumTagged-1:0] useful_rd_o,
    input  tage_useful_row_t [NumTagged-1:0] useful_rd_data_i,
    output tage_useful_wr_t  [NumTagged-1:0] useful_wr_o,
    output use_alt_upd_t                     use_alt_upd_o,
    output logic                             age_o,

    output logic                             idle_o,
    output train_drop_t                      drop_o,
    output logic        [TrainDropWidth-1:0] drop_count_o,
    output events_t                          events_o
);

  // Part 0 of every row is in a banked RAM, part 1 in flops without bank limits
  localparam logic [NumParts-1:0] RamPartOnly = NumParts'(1 << PartRam);

  logic enable;

  // The lookup's start offset, context and request valid-only fields are not needed here
  logic unused_lookup;

  assign unused_lookup = ^{lookup_i.start_offset, lookup_i.asid, lookup_i.priv, vpc_lookup_i.slot,
                           vpc_lookup_i.region, vpc_lookup_i.offset, vpc_lookup_i.hist,
                           vpc_lookup_i.asid, vpc_lookup_i.priv};

  // Training follows the recorded providers, so only the VPC enable and starvation limit matter
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.ubtb_en, cfg_i.tage_en, cfg_i.ras_en, cfg_i.mpp_en, cfg_i.update_max,
                        cfg_i.lat_threshold, cfg_i.lat_weight, cfg_i.hint_conf, cfg_i.pf_en,
                        cfg_i.pf_dist};

  // Banks a VPC prediction walk reads, closed to training reads and writes
  logic [NumBanks-1:0] walk_banks;

  always_comb begin
    walk_banks = '0;
    if (vpc_lookup_i.valid[0]) walk_banks[vpc_lookup_i.bank] = 1'b1;
    if (vpc_lookup_i.valid[1]) walk_banks[vpc_lookup_i.bank^bank_t'(1)] = 1'b1;
  end

  // Register the enable, because every queue choice depends on it and the port comes late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable <= 1'b0;
    else enable <= !init_busy_i;
  end

  // Decode the bank expected for the next lookup: the fetch generator's after a lookup, else the
  // bank of the lookup that waits. Both are decoded ahead of the late lookup valid, which only
  // selects.
  logic [NumBanks-1:0] next_banks;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      next_banks[b] = lookup_i.valid ? next_bank_i == bank_t'(b) : lookup_i.bank == bank_t'(b);
    end
  end

  // Lookup rows of every table
  logic [BtbSetWidth-1:0]                   lookup_btb_set;
  logic [BimRowWidth-1:0]                   lookup_bim_row;
  logic [  NumTagged-1:0][TageSetWidth-1:0] lookup_tag_set;

  assign lookup_btb_set = btb_set_of(lookup_i.region);
  assign lookup_bim_row = bim_row_of(lookup_i.region);

  always_comb begin
    for (int unsigned t = 0; t < NumTagged; t++) begin
      lookup_tag_set[t] = tage_set_of(lookup_i.region, lookup_i.hist, t);
    end
  end

  // -------------------------------------------------------------------------
  // Operation generator
  // -------------------------------------------------------------------------

  logic            [   NumTagged+1:0]                   queue_room;
  logic            [   NumQueues-1:0]                   queue_drop;
  logic                                                 gen_valid;
  ftq_commit_t                                          gen_commit;
  logic                                                 gen_vparity;
  logic                                                 gen_vslot;
  logic            [  NumRecords-1:0]                   gen_btb_skip;
  logic                                                 gen_ready;
  logic                                                 walk_busy;
  logic                                                 walk_new_target;
  logic                                                 walk_ins_valid;
  bank_t                                                walk_ins_bank;
  logic            [ BtbSetWidth-1:0]                   walk_ins_row;
  btb_op_t                                              walk_ins_op;
  logic                                                 walk_ins_ready;
  logic                                                 unused_btb_full;
  logic                                                 btb_apply_valid;
  logic                                                 btb_wr_granted;
  logic                                                 unused_btb_try;
  btb_op_t                                              btb_apply_op;
  btb_set_t                                             btb_apply_in;
  bank_t                                                ins_bank;
  logic                                                 btb_ins_valid;
  logic            [ BtbSetWidth-1:0]                   btb_ins_row;
  btb_op_t                                              btb_ins_op;
  logic                                                 bim_ins_valid;
  logic            [ BimRowWidth-1:0]                   bim_ins_row;
  bim_op_t                                              bim_ins_op;
  logic                                                 bim_ins_known;
  logic                                                 bim_ins_carries;
  bim_row_t                                             bim_ins_recorded;
  logic            [BimHistDepth-1:0]                   bim_ins_recent;
  logic                                                 bim_ins_near;
  bim_count_t                                           bim_count;
  bim_row_t                                             bim_ins_data;
  logic            [   NumTagged-1:0]                   tag_ins_valid;
  logic            [   NumTagged-1:0][TageSetWidth-1:0] tag_ins_row;
  tag_op_t         [   NumTagged-1:0]                   tag_ins_op;
  logic            [   NumTagged-1:0]                   tag_empty;
  logic            [   NumTagged-1:0]                   tag_drop;
  tage_addr_t      [   NumTagged-1:0]                   gen_useful_rd;
  logic            [   NumTagged-1:0]                   gen_useful_sample;
  tage_useful_wr_t [   NumTagged-1:0]                   gen_useful_wr;
  logic                                                 gen_busy;
  logic                                                 age_room;
  ftq_idx_t                                             gen_block_idx;
  logic                                                 unused_bim_probe;
  logic                                                 btb_set_busy;
  logic                                                 btb_useful_busy;
  btb_useful_wr_t                                       btb_inc;
  logic            [     NumTagged:0]                   gen_pair_queues;
  bim_addr_t                                            pair_bim;
  bim_op_t                                              pair_bim_op;
  logic            [   NumTagged-1:0]                   pair_tables;
  tage_addr_t                                           pair_tag;
  tag_op_t                                              pair_tag_op;

  mbp_train_vpc u_vpc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vpc_en_i       (cfg_i.vpc_en),
      .commit_valid_i (commit_valid_i),
      .commit_i       (commit_i),
      .commit_ready_o (commit_ready_o),
      .gen_valid_o    (gen_valid),
      .gen_commit_o   (gen_commit),
      .gen_vparity_o  (gen_vparity),
      .gen_vslot_o    (gen_vslot),
      .gen_btb_skip_o (gen_btb_skip),
      .gen_ready_i    (gen_ready),
      .queue_room_i   (queue_room),
      .pair_queues_o  (gen_pair_queues),
      .pair_bim_o     (pair_bim),
      .pair_bim_op_o  (pair_bim_op),
      .pair_tables_o  (pair_tables),
      .pair_tag_o     (pair_tag),
      .pair_tag_op_o  (pair_tag_op),
      .btb_ins_valid_o(walk_ins_valid),
      .btb_ins_bank_o (walk_ins_bank),
      .btb_ins_row_o  (walk_ins_row),
      .btb_ins_op_o   (walk_ins_op),
      .btb_ins_ready_i(walk_ins_ready),
      .probe_valid_i  (btb_apply_valid),
      .probe_op_i     (btb_apply_op),
      .probe_row_i    (btb_apply_in),
      .refused_i      (|queue_drop),
      .age_room_i     (age_room),
      .new_target_o   (walk_new_target),
      .busy_o         (walk_busy)
  );

  mbp_train_gen #(
      .AgeWidth(AgeWidth)
  ) u_gen (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable),
      .commit_valid_i   (gen_valid),
      .commit_i         (gen_commit),
      .vparity_i        (gen_vparity),
      .vslot_i          (gen_vslot),
      .btb_skip_i       (gen_btb_skip),
      .vpair_queues_i   (gen_pair_queues),
      .commit_ready_o   (gen_ready),
      .ins_bank_o       (ins_bank),
      .btb_ins_valid_o  (btb_ins_valid),
      .btb_ins_row_o    (btb_ins_row),
      .btb_ins_op_o     (btb_ins_op),
      .bim_ins_valid_o  (bim_ins_valid),
      .bim_ins_row_o    (bim_ins_row),
      .bim_ins_op_o     (bim_ins_op),
      .bim_ins_known_o  (bim_ins_carries),
      .bim_ins_data_o   (bim_ins_recorded),
      .bim_ins_recent_o (bim_ins_recent),
      .bim_ins_near_o   (bim_ins_near),
      .bim_count_i      (bim_count),
      .bim_counted_i    (bim_wr_o.valid),
      .tag_ins_valid_o  (tag_ins_valid),
      .tag_ins_row_o    (tag_ins_row),
      .tag_ins_op_o     (tag_ins_op),
      .tag_drop_i       (tag_drop),
      .tag_empty_i      (tag_empty),
      .btb_set_busy_i   (btb_set_busy),
      .btb_useful_busy_i(btb_useful_busy),
      .btb_inc_o        (btb_inc),
      .useful_rd_o      (gen_useful_rd),
      .useful_rd_data_i (useful_rd_data_i),
      .useful_sample_o  (gen_useful_sample),
      .useful_wr_o      (gen_useful_wr),
      .use_alt_upd_o    (use_alt_upd_o),
      .age_o            (age_o),
      .age_room_o       (age_room),
      .block_idx_o      (gen_block_idx),
      .busy_o           (gen_busy)
  );

  // -------------------------------------------------------------------------
  // Queues
  // -------------------------------------------------------------------------

  logic        [  NumQueues-1:0] queue_empty;
  bank_steal_t [  NumQueues-1:0] queue_starve;
  bank_steal_t                   steal_q;
  bank_steal_t                   steal_d;

  // Main BTB
  logic                          btb_rd_valid;
  bank_t                         btb_rd_bank;
  logic        [BtbSetWidth-1:0] btb_rd_set;
  logic                          btb_wr_valid;
  bank_t                         btb_wr_bank;
  logic        [BtbSetWidth-1:0] btb_wr_set;
  btb_set_t                      btb_wr_data;
  logic        [   NumParts-1:0] btb_wr_parts;
  btb_set_t                      btb_apply_out;
  logic        [   NumParts-1:0] btb_apply_changed;
  btb_set_t                      btb_rd_data;

  // Queue the walk's operations in cycles the generator leaves free. They wait for two free
  // entries instead of being refused, which leaves one for a block that passes the walk.
  logic                          btb_queue_ins_valid;
  bank_t                         btb_queue_ins_bank;
  logic        [BtbSetWidth-1:0] btb_queue_ins_row;
  btb_op_t                       btb_queue_ins_op;

  assign walk_ins_ready      = !btb_ins_valid && queue_room[0];
  assign btb_queue_ins_valid = btb_ins_valid || (walk_ins_valid && walk_ins_ready);
  assign btb_queue_ins_bank  = btb_ins_valid ? ins_bank : walk_ins_bank;
  assign btb_queue_ins_row   = btb_ins_valid ? btb_ins_row : walk_ins_row;
  assign btb_queue_ins_op    = btb_ins_valid ? btb_ins_op : walk_ins_op;

  mbp_train_queue #(
      .op_t        (btb_op_t),
      .row_t       (btb_set_t),
      .RowAddrWidth(BtbSetWidth),
      .BankedParts (RamPartOnly),
      .Depth       (BtbQueueDepth)
  ) u_btb_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .ins_valid_i    (btb_queue_ins_valid),
      .ins_bank_i     (btb_queue_ins_bank),
      .ins_row_i      (btb_queue_ins_row),
      .ins_op_i       (btb_queue_ins_op),
      .ins_pair_i     (1'b0),
      .ins_pair_bank_i('0),
      .ins_pair_row_i ('0),
      .ins_drop_o     (queue_drop[0]),
      .full_o         (unused_btb_full),
      .room_o         (queue_room[0]),
      .empty_o        (queue_empty[0]),
      .probe_bank_i   (ins_bank),
      .probe_row_i    (btb_ins_row),
      .probe_hit_o    (btb_set_busy),
      .lookup_valid_i (lookup_i.valid),
      .lookup_bank_i  (lookup_i.bank),
      .lookup_row_i   (lookup_btb_set),
      .next_banks_i   (next_banks),
      .steal_i        (steal_q),
      .steal_next_i   (steal_d),
      .walk_banks_i   (walk_banks),
      .starve_limit_i (cfg_i.starve_limit),
      .starve_o       (queue_starve[0]),
      .rd_valid_o     (btb_rd_valid),
      .rd_try_o       (unused_btb_try),
      .rd_bank_o      (btb_rd_bank),
      .rd_row_o       (btb_rd_set),
      .rd_data_i      (btb_rd_data),
      .wr_valid_o     (btb_wr_valid),
      .wr_bank_o      (btb_wr_bank),
      .wr_row_o       (btb_wr_set),
      .wr_data_o      (btb_wr_data),
      .wr_parts_o     (btb_wr_parts),
      .wr_granted_o   (btb_wr_granted),
      .apply_valid_o  (btb_apply_valid),
      .apply_op_o     (btb_apply_op),
      .apply_row_o    (btb_apply_in),
      .apply_row_i    (btb_apply_out),
      .apply_changed_i(btb_apply_changed)
  );

  mbp_train_btb_apply u_btb_apply (
      .op_i     (btb_apply_op),
      .row_i    (btb_apply_in),
      .row_o    (btb_apply_out),
      .changed_o(btb_apply_changed)
  );

  assign btb_rd_o.valid     = btb_rd_valid;
  assign btb_rd_o.bank      = btb_rd_bank;
  assign btb_rd_o.set       = btb_rd_set;
  assign btb_wr_o.valid     = btb_wr_valid && btb_wr_parts[PartRam];
  assign btb_wr_o.bank      = btb_wr_bank;
  assign btb_wr_o.set       = btb_wr_set;
  assign btb_wr_o.way       = btb_wr_data.way;
  assign btb_wr_o.way_valid = btb_wr_data.valid;

  // The queue's usefulness write wins over the generator's increment, which waits. The chosen
  // write counts even when a prediction walk holds it, to keep the walk's banks off this path.
  assign btb_useful_busy    = btb_wr_granted && btb_wr_parts[PartFlop];

  btb_useful_wr_t                                   btb_useful_wr;
  btb_useful_wr_t                                   btb_useful_wr_q;
  logic           [BtbWays-1:0]                     btb_forward_mask_q;
  logic                                             btb_forward_inc_q;
  logic           [BtbWays-1:0][BtbUsefulWidth-1:0] btb_forward_useful_q;
  logic                                             btb_forward_valid_q;

  always_comb begin
    btb_useful_wr = btb_inc;
    if (btb_wr_valid && btb_wr_parts[PartFlop]) begin
      btb_useful_wr        = '0;
      btb_useful_wr.valid  = 1'b1;
      btb_useful_wr.bank   = btb_wr_bank;
      btb_useful_wr.set    = btb_wr_set;
      btb_useful_wr.mask   = '1;
      btb_useful_wr.useful = btb_wr_data.useful;
    end
  end

  // Register the usefulness write, because the write choice follows the late lookup and the
  // flops sit behind a wide set decode. A read in the cycle the write lands samples the old
  // counts, so the write is replayed onto that read's data in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_useful_wr_q     <= '0;
      btb_forward_valid_q <= 1'b0;
    end else begin
      btb_useful_wr_q <= btb_useful_wr;
      btb_forward_valid_q <= btb_useful_wr_q.valid && btb_rd_valid &&
          btb_rd_bank == btb_useful_wr_q.bank && btb_rd_set == btb_useful_wr_q.set;
    end
  end

  always_ff @(posedge clk_i) begin
    btb_forward_mask_q   <= btb_useful_wr_q.mask;
    btb_forward_inc_q    <= btb_useful_wr_q.inc;
    btb_forward_useful_q <= btb_useful_wr_q.useful;
  end

  assign btb_useful_wr_o = btb_useful_wr_q;

  // Replay the landed write onto the set read
  always_comb begin
    btb_rd_data = btb_rd_data_i;
    for (int unsigned w = 0; w < BtbWays; w++) begin
      if (btb_forward_valid_q && btb_forward_mask_q[w]) begin
        if (!btb_forward_inc_q) begin
          btb_rd_data.useful[w] = btb_forward_useful_q[w];
        end else if (btb_rd_data_i.useful[w] != '1) begin
          btb_rd_data.useful[w] = btb_rd_data_i.useful[w] + BtbUsefulWidth'(1);
        end
      end
    end
  end

  // Bimodal table, with the row and operation of the second slot of a VPC pair, which the
  // generator inserts. The queue chooses the row after its entry compares.
  bim_op_t bim_queue_ins_op;

  assign bim_queue_ins_op = pair_bim.valid ? pair_bim_op : bim_ins_op;

  logic                    bim_wr_valid;
  logic                    unused_bim_apply;
  logic                    unused_bim_full;
  logic                    unused_bim_granted;
  logic                    unused_bim_try;
  logic     [NumParts-1:0] bim_wr_parts;
  bim_op_t                 bim_apply_op;
  bim_row_t                bim_apply_in;
  bim_row_t                bim_apply_out;
  logic     [NumParts-1:0] bim_apply_changed;

  mbp_train_queue #(
      .op_t        (bim_op_t),
      .row_t       (bim_row_t),
      .RowAddrWidth(BimRowWidth),
      .BankedParts (RamPartOnly),
      .GiveUpLevel (BimGiveUpLevel)
  ) u_bim_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .ins_valid_i    (bim_ins_valid),
      .ins_bank_i     (ins_bank),
      .ins_row_i      (bim_ins_row),
      .ins_op_i       (bim_queue_ins_op),
      .ins_pair_i     (pair_bim.valid),
      .ins_pair_bank_i(pair_bim.bank),
      .ins_pair_row_i (pair_bim.row),
      .ins_known_i    (bim_ins_known),
      .ins_data_i     (bim_ins_data),
      .ins_drop_o     (queue_drop[1]),
      .full_o         (unused_bim_full),
      .room_o         (queue_room[1]),
      .empty_o        (queue_empty[1]),
      .probe_bank_i   ('0),
      .probe_row_i    ('0),
      .probe_hit_o    (unused_bim_probe),
      .lookup_valid_i (lookup_i.valid),
      .lookup_bank_i  (lookup_i.bank),
      .lookup_row_i   (lookup_bim_row),
      .next_banks_i   (next_banks),
      .steal_i        (steal_q),
      .steal_next_i   (steal_d),
      .walk_banks_i   (walk_banks),
      .starve_limit_i (cfg_i.starve_limit),
      .starve_o       (queue_starve[1]),
      .rd_valid_o     (bim_rd_o.valid),
      .rd_try_o       (unused_bim_try),
      .rd_bank_o      (bim_rd_o.bank),
      .rd_row_o       (bim_rd_o.row),
      .rd_data_i      (bim_rd_data_i),
      .wr_valid_o     (bim_wr_valid),
      .wr_bank_o      (bim_wr_o.bank),
      .wr_row_o       (bim_wr_o.row),
      .wr_data_o      (bim_wr_o.data),
      .wr_parts_o     (bim_wr_parts),
      .wr_granted_o   (unused_bim_granted),
      .apply_valid_o  (unused_bim_apply),
      .apply_op_o     (bim_apply_op),
      .apply_row_o    (bim_apply_in),
      .apply_row_i    (bim_apply_out),
      .apply_changed_i(bim_apply_changed)
  );

  mbp_train_bim_apply u_bim_apply (
      .op_i     (bim_apply_op),
      .row_i    (bim_apply_in),
      .row_o    (bim_apply_out),
      .changed_o(bim_apply_changed)
  );

  assign bim_wr_o.valid = bim_wr_valid && bim_wr_parts[PartRam];

  // Take the row as it stands from the writes since the block's lookup. An operation carries it
  // with its steps applied only while every one of those writes is still in the history, and
  // reads otherwise. No other write of the row can follow before the operation's own, because
  // an older operation on the row would still be queued and a younger one links behind it.
  bim_row_t                bim_current;
  logic     [NumParts-1:0] unused_carried_changed;

  mbp_train_bim_history u_bim_history (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_i           (bim_wr_o),
      .count_o        (bim_count),
      .find_bank_i    (ins_bank),
      .find_row_i     (bim_ins_row),
      .find_recent_i  (bim_ins_recent),
      .find_recorded_i(bim_ins_recorded),
      .find_row_o     (bim_current)
  );

  mbp_train_bim_apply u_carry (
      .op_i     (bim_ins_op),
      .row_i    (bim_current),
      .row_o    (bim_ins_data),
      .changed_o(unused_carried_changed)
  );

  assign bim_ins_known = bim_ins_carries && bim_ins_near;
  assign bim_count_o   = bim_count;

  // Tagged tables
  for (genvar t = 0; t < NumTagged; t++) begin : g_tag
    logic                        rd_valid;
    bank_t                       rd_bank;
    logic     [TageSetWidth-1:0] rd_set;
    tag_row_t                    rd_data;
    logic                        wr_valid;
    bank_t                       wr_bank;
    logic     [TageSetWidth-1:0] wr_set;
    tag_row_t                    wr_data;
    logic     [    NumParts-1:0] wr_parts;
    tag_op_t                     apply_op;
    tag_row_t                    apply_in;
    tag_row_t                    apply_out;
    logic     [    NumParts-1:0] apply_changed;

    logic                        unused_probe;
    logic                        unused_apply;
    logic                        unused_full;
    logic                        wr_granted;
    logic                        rd_try;
    logic                        useful_gen_q;
    tag_op_t                     ins_op;

    // Take the operation of the second slot of a VPC pair, which the generator inserts. The
    // queue chooses between the two rows itself, after its entry compares.
    assign ins_op         = pair_tables[t] ? pair_tag_op : tag_ins_op[t];

    // Usefulness arrives with the row, both a cycle after the read
    assign rd_data.data   = tag_rd_data_i[t];
    assign rd_data.useful = useful_rd_data_i[t];

    mbp_train_queue #(
        .op_t        (tag_op_t),
        .row_t       (tag_row_t),
        .RowAddrWidth(TageSetWidth),
        .BankedParts (RamPartOnly)
    ) u_queue (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .enable_i       (enable),
        .ins_valid_i    (tag_ins_valid[t]),
        .ins_bank_i     (ins_bank),
        .ins_row_i      (tag_ins_row[t]),
        .ins_op_i       (ins_op),
        .ins_pair_i     (pair_tables[t]),
        .ins_pair_bank_i(pair_tag.bank),
        .ins_pair_row_i (pair_tag.set),
        .ins_drop_o     (queue_drop[t+2]),
        .full_o         (unused_full),
        .room_o         (queue_room[t+2]),
        .empty_o        (queue_empty[t+2]),
        .probe_bank_i   ('0),
        .probe_row_i    ('0),
        .probe_hit_o    (unused_probe),
        .lookup_valid_i (lookup_i.valid),
        .lookup_bank_i  (lookup_i.bank),
        .lookup_row_i   (lookup_tag_set[t]),
        .next_banks_i   (next_banks),
        .steal_i        (steal_q),
        .steal_next_i   (steal_d),
        .walk_banks_i   (walk_banks),
        .starve_limit_i (cfg_i.starve_limit),
        .starve_o       (queue_starve[t+2]),
        .rd_valid_o     (rd_valid),
        .rd_try_o       (rd_try),
        .rd_bank_o      (rd_bank),
        .rd_row_o       (rd_set),
        .rd_data_i      (rd_data),
        .wr_valid_o     (wr_valid),
        .wr_bank_o      (wr_bank),
        .wr_row_o       (wr_set),
        .wr_data_o      (wr_data),
        .wr_parts_o     (wr_parts),
        .wr_granted_o   (wr_granted),
        .apply_valid_o  (unused_apply),
        .apply_op_o     (apply_op),
        .apply_row_o    (apply_in),
        .apply_row_i    (apply_out),
        .apply_changed_i(apply_changed)
    );

    mbp_train_tag_apply u_apply (
        .op_i     (apply_op),
        .row_i    (apply_in),
        .row_o    (apply_out),
        .changed_o(apply_changed)
    );

    // Check that no write leaves a nonzero tag in two ways. The initialization walk leaves
    // the zero tag in every way.
    logic wr_twice;

    always_comb begin
      wr_twice = 1'b0;
      for (int unsigned v = 0; v < TageWays; v++) begin
        for (int unsigned w = v + 1; w < TageWays; w++) begin
          if (wr_data.data[v].tag == wr_data.data[w].tag && wr_data.data[v].tag != '0) begin
            wr_twice = 1'b1;
          end
        end
      end
    end

    `MBP_ASSERT_NEVER(TrainTagTwice, wr_valid && (|(wr_parts & RamPartOnly)) && wr_twice, clk_i,
                      rst_ni)

    assign tag_empty[t] = queue_empty[t+2];
    assign tag_drop[t] = queue_drop[t+2];

    assign tag_rd_o[t].valid = rd_valid;
    assign tag_rd_o[t].bank = rd_bank;
    assign tag_rd_o[t].set = rd_set;
    assign tag_wr_o[t].valid = wr_valid && wr_parts[PartRam];
    assign tag_wr_o[t].bank = wr_bank;
    assign tag_wr_o[t].set = wr_set;
    assign tag_wr_o[t].data = wr_data.data;

    // Read usefulness with every chosen row, or for the allocation sample while the queue is
    // quiet. The read stays on the port when the row read is cancelled, because nothing uses
    // its data then, and this keeps the lookup off the port.
    always_comb begin
      useful_rd_o[t] = gen_useful_rd[t];
      if (rd_try) begin
        useful_rd_o[t].valid = 1'b1;
        useful_rd_o[t].bank  = rd_bank;
        useful_rd_o[t].set   = rd_set;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) useful_gen_q <= 1'b0;
      else useful_gen_q <= !rd_try && gen_useful_rd[t].valid;
    end

    // Take the usefulness port for the chosen write, and let the late cancel reach only the
    // valid bit. The generator writes usefulness only while this queue is empty.
    always_comb begin
      useful_wr_o[t] = gen_useful_wr[t];
      if (wr_granted && wr_parts[PartFlop]) begin
        useful_wr_o[t].valid  = wr_valid;
        useful_wr_o[t].bank   = wr_bank;
        useful_wr_o[t].set    = wr_set;
        useful_wr_o[t].mask   = {TageWays{1'b1}};
        useful_wr_o[t].useful = wr_data.useful;
      end
    end

    // The allocation sample needs its own address on the port in the cycle before
    `MBP_ASSERT_NEVER(TrainUsefulSampleAddress, gen_useful_sample[t] && !useful_gen_q, clk_i,
                      rst_ni)

    // Usefulness is returned as of the cycle after the read, so nothing may write the set
    // in the read cycle
    `MBP_ASSERT_NEVER(TrainUsefulReadWrite,
                      rd_valid && useful_wr_o[t].valid && useful_wr_o[t].bank == rd_bank &&
                      useful_wr_o[t].set == rd_set,
                      clk_i, rst_ni)
    `MBP_ASSERT_NEVER(TrainUsefulReadAge, rd_valid && age_o, clk_i, rst_ni)
    `MBP_ASSERT_NEVER(TrainUsefulWriteShared,
                      wr_granted && wr_parts[PartFlop] && gen_useful_wr[t].valid, clk_i, rst_ni)
    `MBP_ASSERT_NEVER(TrainTagReadLookupBank,
                      tag_rd_o[t].valid && lookup_i.valid && tag_rd_o[t].bank == lookup_i.bank &&
                      tag_rd_o[t].set != lookup_tag_set[t] &&
                      !(steal_q.valid && steal_q.bank == tag_rd_o[t].bank),
                      clk_i, rst_ni)
    `MBP_ASSERT_NEVER(TrainTagWriteLookupBank,
                      tag_wr_o[t].valid && lookup_i.valid && tag_wr_o[t].bank == lookup_i.bank &&
                      !(steal_q.valid && steal_q.bank == tag_wr_o[t].bank),
                      clk_i, rst_ni)
    `MBP_ASSERT_NEVER(
        TrainTagReadWriteBank,
        tag_rd_o[t].valid && tag_wr_o[t].valid && tag_rd_o[t].bank == tag_wr_o[t].bank, clk_i,
        rst_ni)
  end

  // -------------------------------------------------------------------------
  // Bank steal
  // -------------------------------------------------------------------------

  // Take the bank of the first starving queue, never the same bank twice in a row
  always_comb begin
    steal_d = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (queue_starve[q].valid) steal_d = queue_starve[q];
    end
    if (!enable || vpc_active_i) steal_d.valid = 1'b0;
  end

  // Drive the port from a copy of the steal register that nothing else reads. steal_q reaches
  // every queue entry, and its buffer tree made the port miss its budget, so the copy is marked
  // to keep synthesis from joining the two.
  (* keep *) bank_steal_t steal_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steal_q     <= '0;
      steal_out_q <= '0;
    end else begin
      steal_q     <= steal_d;
      steal_out_q <= steal_d;
    end
  end

  assign steal_o = steal_out_q;

  // -------------------------------------------------------------------------
  // Drop accounting
  // -------------------------------------------------------------------------

  // Count the refusals of the cycle
  always_comb begin
    drop_count_o = '0;
    for (int unsigned q = 0; q < NumQueues; q++) drop_count_o += TrainDropWidth'(queue_drop[q]);
  end

  // Name each refusal in its own cycle, from the queues' insert ports
  assign drop_o.valid   = queue_drop;
  assign drop_o.ftq_idx = gen_block_idx;

  always_comb begin
    events_o                = '0;
    events_o.train_starve   = steal_q.valid;
    events_o.vpc_new_target = walk_new_target;
  end

  assign idle_o = !gen_busy && !walk_busy && (&queue_empty) && !commit_valid_i &&
      !btb_useful_wr_q.valid;

  // -------------------------------------------------------------------------
  // Checks
  // -------------------------------------------------------------------------

  logic [NumTagged-1:0] tag_access;
  logic [NumTagged-1:0] tag_walk_bank;

  // Only the tag rows sit in banked macros, the usefulness rows are flops
  always_comb begin
    for (int unsigned t = 0; t < NumTagged; t++) begin
      tag_access[t] = tag_rd_o[t].valid || tag_wr_o[t].valid || useful_rd_o[t].valid ||
          useful_wr_o[t].valid;
      tag_walk_bank[t] = (tag_rd_o[t].valid && walk_banks[tag_rd_o[t].bank]) ||
          (tag_wr_o[t].valid && walk_banks[tag_wr_o[t].bank]);
    end
  end

  `MBP_ASSERT_NEVER(
      TrainBtbWalkBank,
      (btb_rd_o.valid && walk_banks[btb_rd_o.bank]) || (btb_wr_o.valid && walk_banks[btb_wr_o.bank]),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      TrainBimWalkBank,
      (bim_rd_o.valid && walk_banks[bim_rd_o.bank]) || (bim_wr_o.valid && walk_banks[bim_wr_o.bank]),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainTagWalkBank, |tag_walk_bank, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainStealDuringWalk, steal_d.valid && vpc_active_i, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainWalkRefused, !btb_ins_valid && queue_drop[0], clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      TrainPairWithoutIssue,
      (pair_bim.valid && !bim_ins_valid) || (pair_tag.valid && (|(pair_tables & ~tag_ins_valid))),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainPairCarriesRow, bim_ins_valid && pair_bim.valid && bim_ins_known, clk_i,
                    rst_ni)
  `MBP_COVER(BimRowFromHistory, bim_ins_valid && bim_ins_known && bim_current != bim_ins_recorded,
             clk_i, rst_ni)
  `MBP_COVER(BimHistoryPassed, bim_ins_valid && bim_ins_carries && !bim_ins_known, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainStolenBankLooked,
                    steal_q.valid && lookup_i.valid && lookup_i.bank == steal_q.bank, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      TrainAccessDuringInit,
      init_busy_i && (btb_rd_o.valid || btb_wr_o.valid || btb_useful_wr_o.valid || bim_rd_o.valid || bim_wr_o.valid || (|tag_access) || steal_o.valid),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      TrainBtbReadLookupBank,
      btb_rd_o.valid && lookup_i.valid && btb_rd_o.bank == lookup_i.bank && btb_rd_o.set != lookup_btb_set && !(steal_q.valid && steal_q.bank == btb_rd_o.bank),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      TrainBtbWriteLookupBank,
      btb_wr_o.valid && lookup_i.valid && btb_wr_o.bank == lookup_i.bank && !(steal_q.valid && steal_q.bank == btb_wr_o.bank),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainBtbReadWriteBank,
                    btb_rd_o.valid && btb_wr_o.valid && btb_rd_o.bank == btb_wr_o.bank, clk_i,
                    rst_ni)
  `MBP_ASSERT_NEVER(
      TrainBimReadLookupBank,
      bim_rd_o.valid && lookup_i.valid && bim_rd_o.bank == lookup_i.bank && bim_rd_o.row != lookup_bim_row && !(steal_q.valid && steal_q.bank == bim_rd_o.bank),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      TrainBimWriteLookupBank,
      bim_wr_o.valid && lookup_i.valid && bim_wr_o.bank == lookup_i.bank && !(steal_q.valid && steal_q.bank == bim_wr_o.bank),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainBimReadWriteBank,
                    bim_rd_o.valid && bim_wr_o.valid && bim_rd_o.bank == bim_wr_o.bank, clk_i,
                    rst_ni)
  `MBP_ASSERT_INIT(TrainDropCountFits, NumQueues < (1 << TrainDropWidth))
  `MBP_ASSERT_NEVER(TrainIdleBusy, idle_o && !(&queue_empty), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainDropWithoutBlock, drop_o.valid != '0 && !gen_busy, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(TrainKnownDropIndex, drop_o.valid != '0 ? drop_o.ftq_idx : ftq_idx_t'(0),
                    clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(TrainKnownOutputs, {commit_ready_o, steal_o, btb_rd_o.valid, btb_wr_o.valid,
                                        bim_rd_o.valid, bim_wr_o.valid, idle_o, drop_o.valid,
                                        events_o}, clk_i, rst_ni)

endmodule
