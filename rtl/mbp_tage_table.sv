// TAGE tagged table

module mbp_tage_table
  import mbp_pkg::*;
#(
    parameter int unsigned Table = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization walk
    input logic                    init_i,
    input logic [TageSetWidth-1:0] init_set_i,

    // Lookup at s1, slots and hits at s2
    // Only the region, bank and history of a lookup reach this table
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_req_t                                     lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tage_slots_t                                     slots_i,
    output logic        [NumSlots-1:0]                      hit_o,
    output logic        [NumSlots-1:0][   TageCtrWidth-1:0] ctr_o,
    output logic        [NumSlots-1:0][TageUsefulWidth-1:0] useful_o,

    // Walk reads, with the hits for every branch offset in the data cycle
    // The ASID, privilege and read-time offset of a walk read play no part here
    /* verilator lint_off UNUSEDSIGNAL */
    input  vpc_lookup_t                                                 vpc_lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [1:0][RegionHalfwords-1:0]                      vpc_hit_o,
    output logic        [1:0][RegionHalfwords-1:0][   TageCtrWidth-1:0] vpc_ctr_o,
    output logic        [1:0][RegionHalfwords-1:0][TageUsefulWidth-1:0] vpc_useful_o,

    // Training
    input  tage_addr_t       rd_i,
    output tage_row_t        rd_data_o,
    input  tage_wr_t         wr_i,
    // Usefulness read, data the cycle after
    input  tage_addr_t       useful_rd_i,
    output tage_useful_row_t useful_rd_data_o,
    input  tage_useful_wr_t  useful_wr_i,

    // Aging clears one usefulness bit plane
    input logic age_i,
    input logic age_plane_i
);

  `include "mbp_assert.svh"

  localparam int unsigned TagWidth = tage_tag_width(Table);
  localparam int unsigned WayWidth = TagWidth + TageCtrWidth;
  localparam int unsigned WordWidth = TageWays * WayWidth;
  localparam logic [TageTagMaxWidth-1:0] TagMask = TageTagMaxWidth'((1 << TagWidth) - 1);

  typedef logic [TageSetWidth-1:0] set_idx_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [TageCtrWidth-1:0] ctr_t;

  typedef struct packed {
    tag_t tag;
    ctr_t ctr;
  } way_word_t;

  typedef way_word_t [TageWays-1:0] row_word_t;

  // Hash the lookup set and the offset-free tag at s1
  set_idx_t lookup_set;
  tag_t     lookup_tag_base;

  assign lookup_set = tage_set_of(lookup_i.region, lookup_i.hist, Table);
  assign lookup_tag_base = tag_t'(tage_tag_of(lookup_i.region, lookup_i.hist, '0, Table));

  // Hash the virtual-branch sets, lane 1 in the other bank of the pair
  set_idx_t [1:0] vpc_set;
  bank_t    [1:0] vpc_bank;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      vpc_set[lane] = tage_set_of(vpc_region(vpc_lookup_i.region, vpc_lookup_i.slot[lane]),
                                  vpc_lookup_i.hist, Table);
      vpc_bank[lane] = vpc_lookup_i.bank ^ bank_t'(lane);
    end
  end

  // Narrow the training write to the stored tag width
  row_word_t wr_word;
  logic      wr_tag_wide;

  always_comb begin
    wr_tag_wide = 1'b0;
    for (int way = 0; way < TageWays; way++) begin
      wr_word[way].tag = tag_t'(wr_i.data[way].tag);
      wr_word[way].ctr = wr_i.data[way].ctr;
      wr_tag_wide |= (wr_i.data[way].tag & ~TagMask) != '0;
    end
  end

  // Usefulness flops
  tage_useful_row_t [       NumBanks-1:0][TageSetsPerBank-1:0] useful_q;
  tage_useful_row_t [       NumBanks-1:0][TageSetsPerBank-1:0] useful_next;
  logic                                                        useful_write;
  logic             [TageUsefulWidth-1:0]                      age_keep;
  logic                                                        useful_write_q;
  bank_t                                                       useful_wr_bank_q;
  set_idx_t                                                    useful_wr_set_q;
  logic             [       TageWays-1:0]                      useful_wr_mask_q;
  tage_useful_row_t                                            useful_wr_data_q;
  logic             [TageUsefulWidth-1:0]                      age_keep_q;

  assign useful_write = useful_wr_i.valid && !init_i;
  assign age_keep = age_i ? ~(TageUsefulWidth'(1) << age_plane_i) : '1;

  // Hold each write and aging pulse for a cycle. The flops take them a cycle late, so that a
  // walk can sample its row in the data cycle from a registered set and still see the row as of
  // its read cycle. Readers in their own cycle read useful_next, which applies the held change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      useful_write_q   <= 1'b0;
      useful_wr_bank_q <= '0;
      useful_wr_set_q  <= '0;
      useful_wr_mask_q <= '0;
      useful_wr_data_q <= '0;
      age_keep_q       <= '1;
    end else begin
      useful_write_q <= useful_write;
      age_keep_q     <= age_keep;
      if (useful_write) begin
        useful_wr_bank_q <= useful_wr_i.bank;
        useful_wr_set_q  <= useful_wr_i.set;
        useful_wr_mask_q <= useful_wr_i.mask;
        useful_wr_data_q <= useful_wr_i.useful;
      end
    end
  end

  // Write masked usefulness, then clear the aged plane
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int set = 0; set < TageSetsPerBank; set++) begin
        for (int way = 0; way < TageWays; way++) begin
          if (useful_write_q && (useful_wr_bank_q == bank_t'(bank)) &&
              (useful_wr_set_q == set_idx_t'(set)) && useful_wr_mask_q[way]) begin
            useful_next[bank][set][way] = useful_wr_data_q[way] & age_keep_q;
          end else begin
            useful_next[bank][set][way] = useful_q[bank][set][way] & age_keep_q;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) useful_q <= '0;
    else useful_q <= useful_next;
  end

  // Banks
  row_word_t [NumBanks-1:0] bank_rdata;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic            lookup_hit;
    logic      [1:0] vpc_hit;
    logic            read_hit;
    logic            write_hit;
    logic            req;
    logic            we;
    set_idx_t        addr;
    row_word_t       wdata;

    assign lookup_hit = lookup_i.valid && (lookup_i.bank == bank_t'(bank));
    assign vpc_hit[0] = vpc_lookup_i.valid[0] && (vpc_bank[0] == bank_t'(bank));
    assign vpc_hit[1] = vpc_lookup_i.valid[1] && (vpc_bank[1] == bank_t'(bank));
    assign read_hit = rd_i.valid && (rd_i.bank == bank_t'(bank));
    assign write_hit = wr_i.valid && (wr_i.bank == bank_t'(bank));

    // Give the walk every bank and refuse other accesses meanwhile
    assign req = init_i || lookup_hit || (|vpc_hit) || read_hit || write_hit;
    assign we = init_i || write_hit;
    assign wdata = init_i ? '0 : wr_word;

    always_comb begin
      if (init_i) addr = init_set_i;
      else if (write_hit) addr = wr_i.set;
      else if (lookup_hit) addr = lookup_set;
      else if (vpc_hit[0]) addr = vpc_set[0];
      else if (vpc_hit[1]) addr = vpc_set[1];
      else addr = rd_i.set;
    end

    mbp_ram_1rw #(
        .Macro(1'b1),
        .Depth(TageSetsPerBank),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[bank])
    );
  end

  // Register the s1 state that s2 needs. Usefulness is sampled with the RAM read, so a
  // write or aging pulse in the lookup cycle is not seen, as for the RAM itself.
  bank_t            lookup_bank_q;
  tag_t             tag_base_q;
  tage_useful_row_t lookup_useful_q;
  bank_t            read_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_bank_q   <= '0;
      tag_base_q      <= '0;
      lookup_useful_q <= '0;
      read_bank_q     <= '0;
    end else begin
      if (lookup_i.valid && !init_i) begin
        lookup_bank_q   <= lookup_i.bank;
        tag_base_q      <= lookup_tag_base;
        lookup_useful_q <= useful_next[lookup_i.bank][lookup_set];
      end
      if (rd_i.valid && !init_i) read_bank_q <= rd_i.bank;
    end
  end

  // Compare stored tags against each slot offset at s2
  row_word_t                                     lookup_row;
  logic      [NumSlots-1:0]                      slot_hit;
  ctr_t      [NumSlots-1:0]                      slot_ctr;
  logic      [NumSlots-1:0][TageUsefulWidth-1:0] slot_useful;

  assign lookup_row = bank_rdata[lookup_bank_q];

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_hit[slot]    = 1'b0;
      slot_ctr[slot]    = '0;
      slot_useful[slot] = '0;
      // Take the lowest matching way
      for (int way = TageWays - 1; way >= 0; way--) begin
        if (slots_i.valid[slot] &&
            ((lookup_row[way].tag ^ tag_base_q) == tag_t'(slots_i.offset[slot]))) begin
          slot_hit[slot]    = 1'b1;
          slot_ctr[slot]    = lookup_row[way].ctr;
          slot_useful[slot] = lookup_useful_q[way];
        end
      end
    end
  end

  assign hit_o    = slot_hit;
  assign ctr_o    = slot_ctr;
  assign useful_o = slot_useful;

  tag_t vpc_fold_tag;

  // Fold the two history parts of the tag, which arrive late
  always_comb begin
    hist_ckpt_t hist;
    hist                  = '0;
    hist.fold_tag0[Table] = vpc_lookup_i.hist.fold_tag0[Table];
    hist.fold_tag1[Table] = vpc_lookup_i.hist.fold_tag1[Table];
    vpc_fold_tag          = tag_t'(tage_tag_of('0, hist, '0, Table));
  end

  // Register the walk set and the fields of its tag. The rest of the tag hash and the
  // usefulness row read then run in the data cycle beside the RAM read, and useful_q holds the
  // row as of the read cycle there. The payload is taken in every cycle, because a slot-1 read
  // beside a lookup is requested late in the cycle.
  bank_t    [1:0]                   vpc_bank_q;
  set_idx_t [1:0]                   vpc_set_q;
  logic     [1:0][VpcSlotWidth-1:0] vpc_slot_q;
  tag_t                             vpc_tag_region_q;
  tag_t                             vpc_fold_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vpc_bank_q       <= '0;
      vpc_set_q        <= '0;
      vpc_slot_q       <= '0;
      vpc_tag_region_q <= '0;
      vpc_fold_tag_q   <= '0;
    end else begin
      vpc_bank_q       <= vpc_bank;
      vpc_set_q        <= vpc_set;
      vpc_slot_q       <= vpc_lookup_i.slot;
      vpc_tag_region_q <= vpc_lookup_i.region[TageTagRegionLow+:TagWidth];
      vpc_fold_tag_q   <= vpc_fold_tag;
    end
  end

  // Hash the walk tags from the registered fields
  tag_t [1:0] vpc_tag_base;

  always_comb begin
    region_t region;
    region                             = '0;
    region[TageTagRegionLow+:TagWidth] = vpc_tag_region_q;
    for (int lane = 0; lane < 2; lane++) begin
      vpc_tag_base[lane] =
          tag_t'(tage_tag_of(vpc_region(region, vpc_slot_q[lane]), '0, '0, Table)) ^ vpc_fold_tag_q;
    end
  end

  // Compare the walk rows against every branch offset, lowest matching way
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      tage_useful_row_t useful_row;
      useful_row = useful_q[vpc_bank_q[lane]][vpc_set_q[lane]];
      for (int offset = 0; offset < RegionHalfwords; offset++) begin
        vpc_hit_o[lane][offset]    = 1'b0;
        vpc_ctr_o[lane][offset]    = '0;
        vpc_useful_o[lane][offset] = '0;
        for (int way = TageWays - 1; way >= 0; way--) begin
          if ((bank_rdata[vpc_bank_q[lane]][way].tag ^ vpc_tag_base[lane]) ==
              tag_t'(offset_t'(offset))) begin
            vpc_hit_o[lane][offset]    = 1'b1;
            vpc_ctr_o[lane][offset]    = bank_rdata[vpc_bank_q[lane]][way].ctr;
            vpc_useful_o[lane][offset] = useful_row[way];
          end
        end
      end
    end
  end

  // Return training reads with the tag zero-extended
  always_comb begin
    for (int way = 0; way < TageWays; way++) begin
      rd_data_o[way].tag = TageTagMaxWidth'(bank_rdata[read_bank_q][way].tag);
      rd_data_o[way].ctr = bank_rdata[read_bank_q][way].ctr;
    end
  end

  // Register the usefulness read address. The data shows every write up to the cycle
  // before it, the read cycle included.
  bank_t    useful_rd_bank_q;
  set_idx_t useful_rd_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      useful_rd_bank_q <= '0;
      useful_rd_set_q  <= '0;
    end else if (useful_rd_i.valid) begin
      useful_rd_bank_q <= useful_rd_i.bank;
      useful_rd_set_q  <= useful_rd_i.set;
    end
  end

  assign useful_rd_data_o = useful_next[useful_rd_bank_q][useful_rd_set_q];

  // Check port rules
  `MBP_ASSERT_NEVER(LookupWriteSameBank,
                    lookup_i.valid && wr_i.valid && (lookup_i.bank == wr_i.bank), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(ReadWriteSameBank, rd_i.valid && wr_i.valid && (rd_i.bank == wr_i.bank), clk_i,
                    rst_ni)
  `MBP_ASSERT(
      SharedReadSameSet,
      lookup_i.valid && rd_i.valid && (lookup_i.bank == rd_i.bank) |-> (rd_i.set == lookup_set),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      VpcLookupSameBank,
      lookup_i.valid && ((vpc_lookup_i.valid[0] && (vpc_bank[0] == lookup_i.bank)) || (vpc_lookup_i.valid[1] && (vpc_bank[1] == lookup_i.bank))),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      VpcWriteSameBank,
      wr_i.valid && ((vpc_lookup_i.valid[0] && (vpc_bank[0] == wr_i.bank)) || (vpc_lookup_i.valid[1] && (vpc_bank[1] == wr_i.bank))),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      VpcReadSameBank,
      rd_i.valid && ((vpc_lookup_i.valid[0] && (vpc_bank[0] == rd_i.bank)) || (vpc_lookup_i.valid[1] && (vpc_bank[1] == rd_i.bank))),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(WriteTagTooWide, wr_i.valid && wr_tag_wide, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(LookupHashKnown, lookup_i.valid ? {lookup_set, lookup_tag_base} : '0, clk_i,
                    rst_ni)
  `MBP_ASSERT_KNOWN(WriteAddrKnown, wr_i.valid ? {wr_i.bank, wr_i.set} : '0, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(UsefulWriteKnown,
                    useful_wr_i.valid ? {useful_wr_i.bank, useful_wr_i.set, useful_wr_i.mask} : '0,
                    clk_i, rst_ni)

endmodule
