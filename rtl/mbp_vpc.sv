// VPC prediction walk

module mbp_vpc
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Virtual slot 1 beside the block's own lookup
    input logic        s1_want_i,   // the s1 block may read it, issued or not
    input logic        s1_read_i,
    // The start offset of the lookup plays no part in a walk
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_req_t lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input offset_t     s1_offset_i,

    // Walk start at s2, progress at s3
    input  vpc_start_t                 start_i,
    input  logic                       start_act_i,  // the block moves to s3 with its walk
    input  logic                       abort_i,      // the walk ends without a decision
    input  tage_pred_t  [NumSlots-1:0] tage_pred_i,
    input  bank_steal_t                steal_i,
    output logic                       busy_o,
    output vpc_result_t                result_o,

    // Banks that the walk reads this cycle, which the lookup must leave alone
    output logic  [1:0] walk_read_o,
    output bank_t       walk_bank_o,

    // Virtual-branch reads
    output vpc_lookup_t       vpc_lookup_o,
    output offset_t           vpc_offset_o,
    // Usefulness is read by training only
    /* verilator lint_off UNUSEDSIGNAL */
    input  btb_set_t    [1:0] btb_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tage_pred_t  [1:0] vpc_pred_i,
    output logic              active_o
);

  `include "mbp_assert.svh"

  localparam int unsigned NumLanes = 2;
  localparam int unsigned CountWidth = VpcSlotWidth + 1;

  typedef logic [VpcSlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam count_t SlotEnd = count_t'(VpcSlots);
  localparam slot_t LastSlot = slot_t'(VpcSlots - 1);

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------

  logic       active_q;
  logic       first_q;  // the next evaluation also holds virtual slot 0
  count_t     next_q;
  count_t     next_d;
  logic       s1_read_q;
  region_t    region_q;
  offset_t    offset_q;
  bank_t      bank_q;
  hist_ckpt_t hist_q;
  asid_t      asid_q;
  priv_t      priv_q;
  logic       slot_q;
  pc_t        btb_target_q;
  pc_t        s2_target_q;
  vpc_meta_t  meta_q;
  vpc_meta_t  meta_d;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  logic       start_read;
  logic       more_read;
  logic       pair_stolen;
  logic       pair_read;
  logic       walk_end;
  count_t     read_from;
  bank_t      read_bank;

  assign start_read  = start_i.valid && !active_q;
  assign more_read   = active_q && (next_q < SlotEnd);
  assign read_bank   = active_q ? bank_q : start_i.bank;
  assign read_from   = active_q ? next_q : count_t'(2);

  // A bank that training takes this cycle delays the whole pair. The two banks of a pair differ
  // in bit 0 only.
  assign pair_stolen = steal_i.valid && (steal_i.bank[1] == read_bank[1]);
  assign pair_read   = (start_read || more_read) && !pair_stolen;

  // Note the lanes of the walk's own reads, which the lookup's bank choice sees
  always_comb begin
    count_t slot;
    walk_read_o = '0;
    for (int i = 0; i < NumLanes; i++) begin
      slot = read_from + count_t'(i);
      if (pair_read && (slot < SlotEnd)) walk_read_o[slot[0]] = 1'b1;
    end
  end

  // Give the lanes to the walk first, so the lookup's slot-1 read never delays it. A slot-1 read
  // comes only while no walk runs or starts, so the payload is picked from registers and the
  // start valid, and the late read request drives the valid bit alone.
  always_comb begin
    count_t slot;
    vpc_lookup_o = '0;
    slot         = '0;
    if (active_q || start_i.valid) begin
      vpc_lookup_o.region = active_q ? region_q : start_i.region;
      vpc_lookup_o.offset = active_q ? offset_q : start_i.offset;
      vpc_lookup_o.bank   = read_bank;
      vpc_lookup_o.hist   = active_q ? hist_q : start_i.hist;
      vpc_lookup_o.asid   = active_q ? asid_q : start_i.asid;
      vpc_lookup_o.priv   = active_q ? priv_q : start_i.priv;

      // Even slots go to lane 0 and odd ones to lane 1
      for (int i = 0; i < NumLanes; i++) begin
        slot = read_from + count_t'(i);
        vpc_lookup_o.slot[slot[0]] = slot_t'(slot);
        if (pair_read && (slot < SlotEnd)) vpc_lookup_o.valid[slot[0]] = 1'b1;
      end
    end else begin
      vpc_lookup_o.valid[1] = s1_read_i;
      vpc_lookup_o.slot[1]  = slot_t'(1);
      vpc_lookup_o.region   = lookup_i.region;
      vpc_lookup_o.offset   = s1_offset_i;
      vpc_lookup_o.bank     = lookup_i.bank;
      vpc_lookup_o.hist     = lookup_i.hist;
      vpc_lookup_o.asid     = lookup_i.asid;
      vpc_lookup_o.priv     = lookup_i.priv;
    end
  end

  assign walk_bank_o  = read_bank;

  // The tag compare runs in the data cycle, when the branch offset of a walk that started at s2
  // is only just known.
  assign vpc_offset_o = active_q ? offset_q : start_i.offset;

  // ---------------------------------------------------------------------------
  // Data cycle: match the BTB ways on everything but the offset
  // ---------------------------------------------------------------------------

  logic    [NumLanes-1:0]              read_valid_q;
  logic                                read_walk_q;
  slot_t   [NumLanes-1:0]              read_slot_q;
  region_t                             read_region_q;
  asid_t                               read_asid_q;
  priv_t                               read_priv_q;

  logic    [NumLanes-1:0]              eval_valid_q;
  logic                                eval_walk_q;
  logic    [NumLanes-1:0]              eval_use;
  slot_t   [NumLanes-1:0]              eval_slot_q;
  logic    [NumLanes-1:0][BtbWays-1:0] eval_match_q;
  offset_t [NumLanes-1:0][BtbWays-1:0] eval_offset_q;
  pc_t     [NumLanes-1:0][BtbWays-1:0] eval_target_q;

  logic    [NumLanes-1:0][BtbWays-1:0] way_match;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [BtbTagWidth-1:0] tag;
      tag = btb_tag_of(vpc_region(read_region_q, read_slot_q[lane]));
      for (int w = 0; w < BtbWays; w++) begin
        way_match[lane][w] = btb_rsp_i[lane].valid[w]
            && (btb_rsp_i[lane].way[w].tag == tag)
            && (btb_rsp_i[lane].way[w].asid == read_asid_q)
            && (btb_rsp_i[lane].way[w].priv == read_priv_q)
            && (btb_rsp_i[lane].way[w].btype == BrVirt);
      end
    end
  end

  // Drop the reads of a walk that ends, so that a later walk never takes their data for its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_walk_q  <= 1'b0;
      eval_valid_q <= '0;
      eval_walk_q  <= 1'b0;
    end else begin
      read_valid_q <= (walk_end && pair_read) ? '0 : vpc_lookup_o.valid;
      read_walk_q  <= pair_read;
      if (walk_end && read_walk_q) begin
        eval_valid_q <= '0;
      end else begin
        eval_valid_q <= read_valid_q;
      end
      eval_walk_q <= read_walk_q;
    end
  end

  // A slot-1 read beside a lookup belongs to the walk only in its first selection cycle. In any
  // other cycle it was made for a younger block.
  assign eval_use = eval_valid_q & {NumLanes{eval_walk_q || first_q}};

  // Read and evaluation payloads need no reset because their valid bits qualify them
  always_ff @(posedge clk_i) begin
    read_slot_q   <= vpc_lookup_o.slot;
    read_region_q <= vpc_lookup_o.region;
    read_asid_q   <= vpc_lookup_o.asid;
    read_priv_q   <= vpc_lookup_o.priv;
    eval_slot_q   <= read_slot_q;
    eval_match_q  <= way_match;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int w = 0; w < BtbWays; w++) begin
        eval_offset_q[lane][w] <= btb_rsp_i[lane].way[w].offset;
        eval_target_q[lane][w] <= btb_rsp_i[lane].way[w].target;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection cycle: offset compare, direction and the first taken slot
  // ---------------------------------------------------------------------------

  logic [     NumLanes-1:0] lane_hit;
  pc_t  [     NumLanes-1:0] lane_target;
  logic [     NumLanes-1:0] lane_differs;
  logic [     NumLanes-1:0] lane_win;
  logic [     NumLanes-1:0] lane_first;  // lane holds the lower slot of the two
  logic [     NumLanes-1:0] lane_kept;  // lane is recorded in the metadata
  logic                     slot0_win;
  logic                     any_lane_win;
  logic                     last_eval;
  logic                     decide;
  logic [     NumLanes-1:0] lane_pick;
  logic                     slot0_taken;
  logic [ProviderWidth-1:0] slot0_provider;
  logic                     slot0_provider_taken;

  // Take the lowest matching way of each lane
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_hit[lane]     = 1'b0;
      lane_target[lane]  = '0;
      lane_differs[lane] = 1'b0;
      for (int w = BtbWays - 1; w >= 0; w--) begin
        if (eval_match_q[lane][w] && (eval_offset_q[lane][w] == offset_q)) begin
          lane_hit[lane]     = 1'b1;
          lane_target[lane]  = eval_target_q[lane][w];
          lane_differs[lane] = eval_target_q[lane][w] != s2_target_q;
        end
      end
      lane_win[lane] = active_q && eval_use[lane] && lane_hit[lane] && vpc_pred_i[lane].taken;
    end

    lane_first[0] = !eval_use[1] || (eval_slot_q[0] < eval_slot_q[1]);
    lane_first[1] = !lane_first[0];
  end

  // Slot 0 comes from the main path in the first selection cycle
  assign walk_end             = active_q && (decide || abort_i);
  assign slot0_taken          = tage_pred_i[slot_q].taken;
  assign slot0_provider       = tage_pred_i[slot_q].provider;
  assign slot0_provider_taken = tage_pred_i[slot_q].provider_taken;
  assign slot0_win            = active_q && first_q && slot0_taken;

  // Pick the first winner in slot order
  always_comb begin
    lane_pick[0] = !slot0_win && lane_win[0] && (lane_first[0] || !lane_win[1]);
    lane_pick[1] = !slot0_win && lane_win[1] && (lane_first[1] || !lane_win[0]);
    any_lane_win = |lane_win;
    last_eval    = eval_use[1] && (eval_slot_q[1] == LastSlot);
    decide       = active_q && (slot0_win || any_lane_win || last_eval);

    // Record every slot up to the winner
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_kept[lane] = active_q && eval_use[lane] && !slot0_win
          && !(lane_pick[1-lane] && lane_first[1-lane]);
    end
  end

  // Collect the per-slot metadata of this cycle
  always_comb begin
    meta_d = meta_q;
    if (first_q) begin
      meta_d.provider[0]       = slot0_provider;
      meta_d.provider_taken[0] = slot0_provider_taken;
      meta_d.btb_hit[0]        = 1'b1;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_kept[lane]) begin
        meta_d.provider[eval_slot_q[lane]]       = vpc_pred_i[lane].provider;
        meta_d.provider_taken[eval_slot_q[lane]] = vpc_pred_i[lane].provider_taken;
        meta_d.btb_hit[eval_slot_q[lane]]        = lane_hit[lane];
      end
    end
    meta_d.valid = 1'b1;
    meta_d.win = slot0_win || any_lane_win;
    meta_d.win_slot = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_pick[lane]) meta_d.win_slot = eval_slot_q[lane];
    end
  end

  // Give the winner's target, or the branch's own BTB target when no slot is taken
  always_comb begin
    result_o         = '0;
    result_o.valid   = decide;
    result_o.target  = btb_target_q;
    result_o.differs = btb_target_q != s2_target_q;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_pick[lane]) begin
        result_o.target  = lane_target[lane];
        result_o.differs = lane_differs[lane];
      end
    end
    result_o.meta = meta_d;
  end

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------

  always_comb begin
    next_d = next_q;
    if (start_act_i) next_d = pair_read ? read_from + count_t'(2) : read_from;
    else if (more_read && pair_read) next_d = next_q + count_t'(2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      first_q   <= 1'b0;
      next_q    <= '0;
      s1_read_q <= 1'b0;
    end else begin
      active_q  <= start_act_i || (active_q && !decide && !abort_i);
      first_q   <= start_act_i;
      next_q    <= next_d;
      s1_read_q <= s1_read_i;
    end
  end

  // Walk payloads need no reset because active_q qualifies them
  always_ff @(posedge clk_i) begin
    if (start_act_i) begin
      region_q     <= start_i.region;
      offset_q     <= start_i.offset;
      bank_q       <= start_i.bank;
      hist_q       <= start_i.hist;
      asid_q       <= start_i.asid;
      priv_q       <= start_i.priv;
      slot_q       <= start_i.slot;
      btb_target_q <= start_i.btb_target;
      s2_target_q  <= start_i.s2_target;
      meta_q       <= '0;
    end else if (active_q) begin
      meta_q <= meta_d;
    end
  end

  // Announce the walk from the s1 cycle of a block that may start one, so that no steal lands
  // on its first pair
  assign busy_o   = active_q;
  assign active_o = s1_want_i || start_i.valid || (active_q && (next_q < SlotEnd));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MBP_ASSERT_NEVER(StartActWhileActive, start_act_i && active_q, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(S1ReadWithWalkRead, s1_read_i && pair_read, clk_i, rst_ni)
  `MBP_ASSERT(S1ReadNeedsWant, s1_read_i |-> s1_want_i, clk_i, rst_ni)
  `MBP_ASSERT(S1ReadWithoutWalk, s1_read_i |-> !active_q && !start_i.valid, clk_i, rst_ni)
  `MBP_ASSERT(StartActNeedsStart, start_act_i |-> start_i.valid, clk_i, rst_ni)
  `MBP_ASSERT(StartAfterS1Read, start_i.valid && !active_q |-> s1_read_q, clk_i, rst_ni)
  `MBP_ASSERT(OneWinner, $onehot0(lane_pick), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      LaneInStolenBank,
      steal_i.valid && ((vpc_lookup_o.valid[0] && (steal_i.bank == vpc_lookup_o.bank)) || (vpc_lookup_o.valid[1] && (steal_i.bank == (vpc_lookup_o.bank ^ 2'b01)))),
      clk_i, rst_ni)
  `MBP_ASSERT(LaneParity, vpc_lookup_o.valid[0] |-> !vpc_lookup_o.slot[0][0], clk_i, rst_ni)
  `MBP_ASSERT(LastDecides, active_q && last_eval |-> decide, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(ResultValidKnown, {result_o.valid, busy_o, active_o, vpc_lookup_o.valid},
                    clk_i, rst_ni)

endmodule
