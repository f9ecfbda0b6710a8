// TAGE direction predictor

module mbp_tage
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only the TAGE enable is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic init_busy_o,

    // Prediction pipeline
    // The start offset, ASID and privilege of a lookup play no part in the hashes
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_req_t                lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bim_row_t                   bim_row_o,
    input  tage_slots_t                slots_i,
    output tage_pred_t  [NumSlots-1:0] pred_o,

    // VPC walk reads, with the branch offset for the compare in the data cycle
    input  vpc_lookup_t       vpc_lookup_i,
    input  offset_t           vpc_offset_i,
    output tage_pred_t  [1:0] vpc_pred_o,

    // Bimodal training
    input  bim_addr_t bim_rd_i,
    output bim_row_t  bim_rd_data_o,
    input  bim_wr_t   bim_wr_i,

    // Tagged-table training
    input  tage_addr_t       [NumTagged-1:0] tag_rd_i,
    output tage_row_t        [NumTagged-1:0] tag_rd_data_o,
    input  tage_wr_t         [NumTagged-1:0] tag_wr_i,
    input  tage_addr_t       [NumTagged-1:0] useful_rd_i,
    output tage_useful_row_t [NumTagged-1:0] useful_rd_data_o,
    input  tage_useful_wr_t  [NumTagged-1:0] useful_wr_i,
    input  use_alt_upd_t                     use_alt_upd_i,
    input  logic                             age_i
);

  `include "mbp_assert.svh"

  localparam int unsigned BimRowBits = $bits(bim_row_t);
  localparam logic [UseAltWidth-1:0] UseAltReset = UseAltWidth'(1) << (UseAltWidth - 1);
  localparam logic [UseAltWidth-1:0] UseAltMax = '1;

  typedef logic [BimRowWidth-1:0] bim_idx_t;
  typedef logic [TageSetWidth-1:0] set_idx_t;
  typedef logic [TageCtrWidth-1:0] ctr_t;
  typedef logic [ProviderWidth-1:0] provider_t;

  // Provider and alternate from the tagged hits, longest history first
  function automatic tage_pred_t select_pred(
      input logic tage_en, input logic [NumTagged-1:0] hit, input ctr_t [NumTagged-1:0] ctr,
      input logic [NumTagged-1:0][TageUsefulWidth-1:0] useful,
      input logic [BimCtrWidth-1:0] bim_ctr, input logic use_alt);
    tage_pred_t pred;
    logic       provider_found;
    logic       alt_found;
    provider_t  provider;
    provider_t  alt;
    ctr_t       provider_ctr;
    ctr_t       alt_ctr;
    logic       provider_useless;
    logic       bim_taken;

    provider_found   = 1'b0;
    alt_found        = 1'b0;
    provider         = '0;
    alt              = '0;
    provider_ctr     = '0;
    alt_ctr          = '0;
    provider_useless = 1'b0;

    // Scan from the longest history down
    for (int t = NumTagged - 1; t >= 0; t--) begin
      if (tage_en && hit[t]) begin
        if (!provider_found) begin
          provider_found   = 1'b1;
          provider         = provider_t'(t + 1);
          provider_ctr     = ctr[t];
          provider_useless = useful[t] == '0;
        end else if (!alt_found) begin
          alt_found = 1'b1;
          alt       = provider_t'(t + 1);
          alt_ctr   = ctr[t];
        end
      end
    end

    bim_taken = bim_ctr[BimCtrWidth-1];

    pred.provider = provider;
    pred.alt = alt;
    pred.provider_taken = provider_found ? provider_ctr[TageCtrWidth-1] : bim_taken;
    pred.alt_taken = alt_found ? alt_ctr[TageCtrWidth-1] : bim_taken;
    pred.provider_ctr = provider_found ? provider_ctr : ctr_t'(bim_ctr);

    // Counters 3 and 4 are the two weakest states of a tagged entry
    pred.weak_new = provider_found && provider_useless &&
        ((provider_ctr == ctr_t'(3)) || (provider_ctr == ctr_t'(4)));
    pred.used_alt = pred.weak_new && use_alt;
    pred.taken = pred.used_alt ? pred.alt_taken : pred.provider_taken;
    return pred;
  endfunction

  // Initialization walk over every row, all banks at once
  logic     init_busy_q;
  set_idx_t init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + set_idx_t'(1);
      if (init_row_q == set_idx_t'(InitWalkCycles - 1)) init_busy_q <= 1'b0;
    end
  end

  assign init_busy_o = init_busy_q;

  // Bimodal banks
  bim_idx_t                lookup_bim_row;
  bim_row_t [NumBanks-1:0] bim_rdata;

  assign lookup_bim_row = bim_row_of(lookup_i.region);

  // Walk rows, lane 1 in the other bank of the pair
  bim_idx_t [1:0] vpc_bim_row;
  bank_t    [1:0] vpc_bank;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      vpc_bim_row[lane] = bim_row_of(vpc_region(vpc_lookup_i.region, vpc_lookup_i.slot[lane]));
      vpc_bank[lane]    = vpc_lookup_i.bank ^ bank_t'(lane);
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bim_bank
    logic           lookup_hit;
    logic     [1:0] vpc_hit;
    logic           read_hit;
    logic           write_hit;
    logic           req;
    logic           we;
    bim_idx_t       addr;
    bim_row_t       wdata;

    assign lookup_hit = lookup_i.valid && (lookup_i.bank == bank_t'(bank));
    assign vpc_hit[0] = vpc_lookup_i.valid[0] && (vpc_bank[0] == bank_t'(bank));
    assign vpc_hit[1] = vpc_lookup_i.valid[1] && (vpc_bank[1] == bank_t'(bank));
    assign read_hit = bim_rd_i.valid && (bim_rd_i.bank == bank_t'(bank));
    assign write_hit = bim_wr_i.valid && (bim_wr_i.bank == bank_t'(bank));

    // Give the walk every bank and refuse other accesses meanwhile
    assign req = init_busy_q || lookup_hit || (|vpc_hit) || read_hit || write_hit;
    assign we = init_busy_q || write_hit;
    assign wdata = init_busy_q ? '0 : bim_wr_i.data;

    always_comb begin
      if (init_busy_q) addr = bim_idx_t'(init_row_q);
      else if (write_hit) addr = bim_wr_i.row;
      else if (lookup_hit) addr = lookup_bim_row;
      else if (vpc_hit[0]) addr = vpc_bim_row[0];
      else if (vpc_hit[1]) addr = vpc_bim_row[1];
      else addr = bim_rd_i.row;
    end

    mbp_ram_1rw #(
        .Macro(1'b1),
        .Depth(BimRowsPerBank),
        .Width(BimRowBits)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bim_rdata[bank])
    );
  end

  // Tagged tables
  logic [NumTagged-1:0][NumSlots-1:0]                                           table_hit;
  ctr_t [NumTagged-1:0][NumSlots-1:0]                                           table_ctr;
  logic [NumTagged-1:0][NumSlots-1:0][TageUsefulWidth-1:0]                      table_useful;
  logic [NumTagged-1:0][         1:0][RegionHalfwords-1:0]                      vpc_table_hit;
  ctr_t [NumTagged-1:0][         1:0][RegionHalfwords-1:0]                      vpc_table_ctr;
  logic [NumTagged-1:0][         1:0][RegionHalfwords-1:0][TageUsefulWidth-1:0] vpc_table_useful;
  logic                                                                         age;
  logic                                                                         age_high_q;

  assign age = age_i && !init_busy_q;

  for (genvar t = 0; t < NumTagged; t++) begin : g_table
    mbp_tage_table #(
        .Table(t)
    ) u_table (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .init_i          (init_busy_q),
        .init_set_i      (init_row_q),
        .lookup_i        (lookup_i),
        .slots_i         (slots_i),
        .hit_o           (table_hit[t]),
        .ctr_o           (table_ctr[t]),
        .useful_o        (table_useful[t]),
        .vpc_lookup_i    (vpc_lookup_i),
        .vpc_hit_o       (vpc_table_hit[t]),
        .vpc_ctr_o       (vpc_table_ctr[t]),
        .vpc_useful_o    (vpc_table_useful[t]),
        .rd_i            (tag_rd_i[t]),
        .rd_data_o       (tag_rd_data_o[t]),
        .wr_i            (tag_wr_i[t]),
        .useful_rd_i     (useful_rd_i[t]),
        .useful_rd_data_o(useful_rd_data_o[t]),
        .useful_wr_i     (useful_wr_i[t]),
        .age_i           (age),
        .age_plane_i     (age_high_q)
    );
  end

  // Alternate the aged plane, high plane first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) age_high_q <= 1'b1;
    else if (age) age_high_q <= !age_high_q;
  end

  // Count use-alt-on-new-allocation, saturating
  logic [UseAltWidth-1:0] use_alt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_alt_q <= UseAltReset;
    end else if (use_alt_upd_i.valid && !init_busy_q) begin
      if (use_alt_upd_i.inc && (use_alt_q != UseAltMax)) use_alt_q <= use_alt_q + 1'b1;
      else if (!use_alt_upd_i.inc && (use_alt_q != '0)) use_alt_q <= use_alt_q - 1'b1;
    end
  end

  // Carry the lookup through s2 and s3. The use-alt sign is sampled at s1 like every table,
  // so an update in the lookup cycle is not seen.
  logic  s2_valid_q;
  bank_t s2_bank_q;
  logic  s2_use_alt_q;
  bank_t read_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_bank_q    <= '0;
      s2_use_alt_q <= 1'b0;
      read_bank_q  <= '0;
    end else begin
      s2_valid_q <= lookup_i.valid && !init_busy_q;
      if (lookup_i.valid && !init_busy_q) begin
        s2_bank_q    <= lookup_i.bank;
        s2_use_alt_q <= use_alt_q[UseAltWidth-1];
      end
      if (bim_rd_i.valid && !init_busy_q) read_bank_q <= bim_rd_i.bank;
    end
  end

  assign bim_row_o = bim_rdata[s2_bank_q];
  assign bim_rd_data_o = bim_rdata[read_bank_q];

  // Select provider and alternate at s2 and hold the prediction for s3. The s3 decision then
  // starts from registers, and a control write never reaches the prediction in its own cycle.
  tage_pred_t [NumSlots-1:0] s2_pred;
  tage_pred_t [NumSlots-1:0] s3_pred_q;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic [NumTagged-1:0]                      hit;
      ctr_t [NumTagged-1:0]                      ctr;
      logic [NumTagged-1:0][TageUsefulWidth-1:0] useful;
      for (int t = 0; t < NumTagged; t++) begin
        hit[t]    = table_hit[t][slot];
        ctr[t]    = table_ctr[t][slot];
        useful[t] = table_useful[t][slot];
      end
      s2_pred[slot] = select_pred(cfg_i.tage_en, hit, ctr, useful, bim_row_o[slots_i.offset[slot]],
                                  s2_use_alt_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_pred_q <= '0;
    end else if (s2_valid_q) begin
      s3_pred_q <= s2_pred;
    end
  end

  assign pred_o = s3_pred_q;

  // Carry the walk reads to the data cycle
  logic  [1:0] vpc_valid_q;
  bank_t [1:0] vpc_bank_q;
  logic  [1:0] vpc_use_alt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vpc_valid_q   <= '0;
      vpc_bank_q    <= '0;
      vpc_use_alt_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        // Take the payload in every cycle, so the late slot-1 read request gates no register
        vpc_valid_q[lane]   <= vpc_lookup_i.valid[lane] && !init_busy_q;
        vpc_bank_q[lane]    <= vpc_bank[lane];
        vpc_use_alt_q[lane] <= use_alt_q[UseAltWidth-1];
      end
    end
  end

  // Select provider and alternate of each walk lane in the data cycle, so the prediction
  // leaves a register. The branch offset arrives late in that cycle, so a prediction is
  // selected for every offset beside the RAM read and the offset picks one.
  tage_pred_t [1:0][RegionHalfwords-1:0] vpc_offset_pred;
  tage_pred_t [1:0]                      vpc_pred;
  tage_pred_t [1:0]                      vpc_pred_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int offset = 0; offset < RegionHalfwords; offset++) begin
        logic [  NumTagged-1:0]                      hit;
        ctr_t [  NumTagged-1:0]                      ctr;
        logic [  NumTagged-1:0][TageUsefulWidth-1:0] useful;
        logic [BimCtrWidth-1:0]                      bim_ctr;
        for (int t = 0; t < NumTagged; t++) begin
          hit[t]    = vpc_table_hit[t][lane][offset];
          ctr[t]    = vpc_table_ctr[t][lane][offset];
          useful[t] = vpc_table_useful[t][lane][offset];
        end
        bim_ctr = bim_rdata[vpc_bank_q[lane]][offset];
        vpc_offset_pred[lane][offset] =
            select_pred(cfg_i.tage_en, hit, ctr, useful, bim_ctr, vpc_use_alt_q[lane]);
      end
      vpc_pred[lane] = vpc_offset_pred[lane][vpc_offset_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vpc_pred_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (vpc_valid_q[lane]) vpc_pred_q[lane] <= vpc_pred[lane];
      end
    end
  end

  assign vpc_pred_o = vpc_pred_q;

  // Check port rules
  `MBP_ASSERT_NEVER(LookupDuringInit, init_busy_q && lookup_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcReadDuringInit, init_busy_q && (vpc_lookup_i.valid != '0), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      VpcBimWriteSameBank,
      bim_wr_i.valid && ((vpc_lookup_i.valid[0] && (vpc_bank[0] == bim_wr_i.bank)) || (vpc_lookup_i.valid[1] && (vpc_bank[1] == bim_wr_i.bank))),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      VpcBimReadSameBank,
      bim_rd_i.valid && ((vpc_lookup_i.valid[0] && (vpc_bank[0] == bim_rd_i.bank)) || (vpc_lookup_i.valid[1] && (vpc_bank[1] == bim_rd_i.bank))),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(BimAccessDuringInit, init_busy_q && (bim_rd_i.valid || bim_wr_i.valid), clk_i,
                    rst_ni)
  logic [NumTagged-1:0] tag_access;

  always_comb begin
    for (int t = 0; t < NumTagged; t++) begin
      tag_access[t] = tag_rd_i[t].valid || tag_wr_i[t].valid || useful_wr_i[t].valid;
    end
  end

  `MBP_ASSERT_NEVER(TagAccessDuringInit, init_busy_q && (tag_access != '0), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TrainUpdateDuringInit, init_busy_q && (use_alt_upd_i.valid || age_i), clk_i,
                    rst_ni)
  `MBP_ASSERT_NEVER(BimLookupWriteSameBank,
                    lookup_i.valid && bim_wr_i.valid && (lookup_i.bank == bim_wr_i.bank), clk_i,
                    rst_ni)
  `MBP_ASSERT_NEVER(BimReadWriteSameBank,
                    bim_rd_i.valid && bim_wr_i.valid && (bim_rd_i.bank == bim_wr_i.bank), clk_i,
                    rst_ni)
  `MBP_ASSERT(
      BimSharedReadSameRow,
      lookup_i.valid && bim_rd_i.valid && (lookup_i.bank == bim_rd_i.bank) |-> (bim_rd_i.row == lookup_bim_row),
      clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(InitBusyKnown, init_busy_q, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(LookupValidKnown, lookup_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(SlotsKnown, s2_valid_q ? slots_i : '0, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(PredKnown, pred_o, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(VpcValidKnown, vpc_lookup_i.valid, clk_i, rst_ni)

endmodule
