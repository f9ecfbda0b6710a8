// Main BTB

module mbp_btb
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    // Only the bank and region of a lookup select the set
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_req_t lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output btb_set_t    lookup_rsp_o,

    // Only the lanes, slots, region and bank of a walk read select the sets
    /* verilator lint_off UNUSEDSIGNAL */
    input  vpc_lookup_t       vpc_lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output btb_set_t    [1:0] vpc_rsp_o,

    input  btb_addr_t      train_rd_i,
    output btb_set_t       train_rd_data_o,
    input  btb_wr_t        train_wr_i,
    input  btb_useful_wr_t useful_wr_i
);

  `include "mbp_assert.svh"

  localparam int unsigned EntryWidth = $bits(btb_entry_t);
  localparam int unsigned WordWidth = BtbWays * EntryWidth;

  typedef logic [BtbSetWidth-1:0] btb_set_idx_t;
  typedef logic [BtbWays-1:0] way_valid_t;
  typedef logic [BtbWays-1:0][BtbUsefulWidth-1:0] way_useful_t;

  btb_set_idx_t lookup_set;
  assign lookup_set = btb_set_of(lookup_i.region);

  // Hash the virtual-branch sets, lane 1 in the other bank of the pair
  btb_set_idx_t [1:0] vpc_set;
  bank_t        [1:0] vpc_bank;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      vpc_set[lane]  = btb_set_of(vpc_region(vpc_lookup_i.region, vpc_lookup_i.slot[lane]));
      vpc_bank[lane] = vpc_lookup_i.bank ^ bank_t'(lane);
    end
  end

  // Valid and usefulness flops. They take every change one cycle late. A lookup or walk read
  // samples them in two steps, because the walk's set comes late in the read cycle: the read cycle
  // takes the sixteen rows of the low set bits, with the change still in flight from the delay
  // registers, and the cycle after picks one of them by the high set bits. A training read samples
  // them in the cycle after, through its registered address, when they hold every change of its
  // read cycle.
  way_valid_t     [NumBanks-1:0][BtbSetsPerBank-1:0] valid_q;
  way_useful_t    [NumBanks-1:0][BtbSetsPerBank-1:0] useful_q;
  logic                                              flush_q;
  logic                                              wr_valid_q;
  bank_t                                             wr_bank_q;
  btb_set_idx_t                                      wr_set_q;
  way_valid_t                                        wr_way_valid_q;
  btb_useful_wr_t                                    useful_wr_q;

  // Split of the sample set between the read cycle and the cycle after
  localparam int unsigned PickWidth = 4;
  localparam int unsigned PickRows = 2 ** PickWidth;

  // Per-bank macro words, read flags and the flop bits sampled with a lookup or walk read
  logic         [NumBanks-1:0][WordWidth-1:0] macro_rdata;
  logic         [NumBanks-1:0]                read;
  logic         [NumBanks-1:0]                sampling;
  btb_set_idx_t [NumBanks-1:0]                sample_set;
  way_valid_t   [NumBanks-1:0][ PickRows-1:0] pick_valid_q;
  way_useful_t  [NumBanks-1:0][ PickRows-1:0] pick_useful_q;
  way_valid_t   [NumBanks-1:0]                held_valid_q;
  way_useful_t  [NumBanks-1:0]                held_useful_q;
  way_valid_t   [NumBanks-1:0]                sample_valid;
  way_useful_t  [NumBanks-1:0]                sample_useful;

  // Delay the flop updates by a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q     <= 1'b0;
      wr_valid_q  <= 1'b0;
      useful_wr_q <= '0;
    end else begin
      flush_q     <= flush_i;
      wr_valid_q  <= train_wr_i.valid;
      useful_wr_q <= useful_wr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_bank_q      <= train_wr_i.bank;
    wr_set_q       <= train_wr_i.set;
    wr_way_valid_q <= train_wr_i.way_valid;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic                        lookup_hit;
    logic         [         1:0] vpc_hit;
    logic                        read_hit;
    logic                        write_hit;
    logic                        req;
    btb_set_idx_t                addr;
    logic                        sample;
    btb_set_idx_t                sample_addr;
    way_valid_t   [PickRows-1:0] pick_valid;
    way_useful_t  [PickRows-1:0] pick_useful;
    logic         [PickRows-1:0] pick_q;
    logic                        keep_q;
    way_useful_t                 useful_next;

    assign lookup_hit = lookup_i.valid && (lookup_i.bank == bank_t'(bank));
    assign vpc_hit[0] = vpc_lookup_i.valid[0] && (vpc_bank[0] == bank_t'(bank));
    assign vpc_hit[1] = vpc_lookup_i.valid[1] && (vpc_bank[1] == bank_t'(bank));
    assign read_hit = train_rd_i.valid && (train_rd_i.bank == bank_t'(bank));
    assign write_hit = train_wr_i.valid && (train_wr_i.bank == bank_t'(bank));
    assign req = lookup_hit || (|vpc_hit) || read_hit || write_hit;

    // Select the bank address, write first
    always_comb begin
      if (write_hit) addr = train_wr_i.set;
      else if (lookup_hit) addr = lookup_set;
      else if (vpc_hit[0]) addr = vpc_set[0];
      else if (vpc_hit[1]) addr = vpc_set[1];
      else addr = train_rd_i.set;
    end

    mbp_ram_1rw #(
        .Macro(1'b1),
        .Hold (1'b0),
        .Depth(BtbSetsPerBank),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (write_hit),
        .addr_i (addr),
        .wdata_i(train_wr_i.way),
        .rdata_o(macro_rdata[bank])
    );

    assign read[bank] = req && !write_hit;

    assign sample = lookup_hit || (|vpc_hit);
    assign sampling[bank] = sample;
    assign sample_set[bank] = sample_addr;

    // Select the sample address by bank, so the late slot-1 request only enables the sample. A
    // lane takes its bank unless a lookup shares that bank while the walk lanes are idle. Outside
    // a walk lane 0 carries the lookup's own set and lane 1 the other bank of the pair, and walk
    // lanes read in pairs, so lane 0 tells whether lane 1 reads.
    logic walk_lanes;
    logic lookup_in_bank;

    assign walk_lanes = vpc_lookup_i.valid[0];
    assign lookup_in_bank = lookup_i.bank == bank_t'(bank);

    always_comb begin
      sample_addr = lookup_set;
      if ((vpc_bank[0] == bank_t'(bank)) && (walk_lanes || !lookup_in_bank))
        sample_addr = vpc_set[0];
      if ((vpc_bank[1] == bank_t'(bank)) && (walk_lanes || !lookup_in_bank))
        sample_addr = vpc_set[1];
    end

    `MBP_ASSERT(SampleAtReadAddr, sample && !write_hit |-> sample_addr == addr, clk_i, rst_ni)

    // Read the sixteen rows that the low set bits of the sample select, with the flush or write
    // that the flops take in this cycle
    always_comb begin
      for (int row = 0; row < PickRows; row++) begin
        btb_set_idx_t set;

        set = {PickWidth'(row), sample_addr[BtbSetWidth-PickWidth-1:0]};
        if (flush_q) begin
          pick_valid[row] = '0;
        end else if (wr_valid_q && (wr_bank_q == bank_t'(bank)) && (wr_set_q == set)) begin
          pick_valid[row] = wr_way_valid_q;
        end else begin
          pick_valid[row] = valid_q[bank][set];
        end

        if (useful_wr_q.valid && (useful_wr_q.bank == bank_t'(bank)) && (useful_wr_q.set == set)) begin
          pick_useful[row] = useful_next;
        end else begin
          pick_useful[row] = useful_q[bank][set];
        end
      end
    end

    // Register the rows and a one-hot pick of the high set bits
    always_ff @(posedge clk_i) begin
      pick_valid_q[bank]  <= pick_valid;
      pick_useful_q[bank] <= pick_useful;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_q <= '0;
        keep_q <= 1'b1;
      end else begin
        for (int row = 0; row < PickRows; row++) begin
          pick_q[row] <= sample && (sample_addr[BtbSetWidth-1-:PickWidth] == PickWidth'(row));
        end
        keep_q <= !sample;
      end
    end

    // Pick the sampled row in the cycle after the read, then hold it until the next lookup or walk
    // read of the bank
    always_comb begin
      sample_valid[bank]  = keep_q ? held_valid_q[bank] : '0;
      sample_useful[bank] = keep_q ? held_useful_q[bank] : '0;
      for (int row = 0; row < PickRows; row++) begin
        sample_valid[bank] |= pick_q[row] ? pick_valid_q[bank][row] : '0;
        sample_useful[bank] |= pick_q[row] ? pick_useful_q[bank][row] : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_valid_q[bank]  <= '0;
        held_useful_q[bank] <= '0;
      end else begin
        held_valid_q[bank]  <= sample_valid[bank];
        held_useful_q[bank] <= sample_useful[bank];
      end
    end

    // Clear on flush, which wins over a write in the same cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[bank] <= '0;
      end else if (flush_q) begin
        valid_q[bank] <= '0;
      end else if (wr_valid_q && (wr_bank_q == bank_t'(bank))) begin
        valid_q[bank][wr_set_q] <= wr_way_valid_q;
      end
    end

    // Update usefulness of masked ways
    for (genvar way = 0; way < BtbWays; way++) begin : g_way
      logic [BtbUsefulWidth-1:0] useful_cur;
      logic [BtbUsefulWidth-1:0] useful_inc;

      // Increment saturates at the top count
      assign useful_cur = useful_q[bank][useful_wr_q.set][way];
      assign useful_inc = (useful_cur == '1) ? useful_cur : useful_cur + 1'b1;

      always_comb begin
        if (!useful_wr_q.mask[way]) useful_next[way] = useful_cur;
        else if (useful_wr_q.inc) useful_next[way] = useful_inc;
        else useful_next[way] = useful_wr_q.useful[way];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        useful_q[bank] <= '0;
      end else if (useful_wr_q.valid && (useful_wr_q.bank == bank_t'(bank))) begin
        useful_q[bank][useful_wr_q.set] <= useful_next;
      end
    end

`ifndef SYNTHESIS
    // Keep flops that take every change at once and are sampled with the read, and compare
    // their sample with the lookup or walk sample and with the training read
    way_valid_t  [BtbSetsPerBank-1:0] ref_valid_q;
    way_useful_t [BtbSetsPerBank-1:0] ref_useful_q;
    way_valid_t                       ref_sample_valid_q;
    way_useful_t                      ref_sample_useful_q;
    logic                             ref_sampled_q;
    logic                             ref_train_read_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ref_valid_q         <= '0;
        ref_useful_q        <= '0;
        ref_sample_valid_q  <= '0;
        ref_sample_useful_q <= '0;
        ref_sampled_q       <= 1'b0;
        ref_train_read_q    <= 1'b0;
      end else begin
        ref_sampled_q    <= sample;
        ref_train_read_q <= read_hit;
        if (req && !write_hit) begin
          ref_sample_valid_q  <= ref_valid_q[addr];
          ref_sample_useful_q <= ref_useful_q[addr];
        end
        if (flush_i) ref_valid_q <= '0;
        else if (write_hit) ref_valid_q[train_wr_i.set] <= train_wr_i.way_valid;
        if (useful_wr_i.valid && (useful_wr_i.bank == bank_t'(bank))) begin
          for (int way = 0; way < BtbWays; way++) begin
            if (useful_wr_i.mask[way] && !useful_wr_i.inc) begin
              ref_useful_q[useful_wr_i.set][way] <= useful_wr_i.useful[way];
            end else if (useful_wr_i.mask[way] && (ref_useful_q[useful_wr_i.set][way] != '1)) begin
              ref_useful_q[useful_wr_i.set][way] <= ref_useful_q[useful_wr_i.set][way] + 1'b1;
            end
          end
        end
      end
    end

    `MBP_ASSERT(SampleAsRead,
                ref_sampled_q |->
                {sample_valid[bank], sample_useful[bank]} ==
                {ref_sample_valid_q, ref_sample_useful_q},
                clk_i, rst_ni)
    `MBP_ASSERT(TrainReadAsRead,
                ref_train_read_q |->
                {train_rd_data_o.valid, train_rd_data_o.useful} ==
                {ref_sample_valid_q, ref_sample_useful_q},
                clk_i, rst_ni)
`endif
  end

  // Remember which bank each reader used, and the set of the training read
  bank_t              lookup_bank_q;
  bank_t              read_bank_q;
  btb_set_idx_t       read_set_q;
  bank_t        [1:0] vpc_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_bank_q <= '0;
      read_bank_q   <= '0;
      read_set_q    <= '0;
      vpc_bank_q    <= '0;
    end else begin
      if (lookup_i.valid) lookup_bank_q <= lookup_i.bank;
      if (train_rd_i.valid) begin
        read_bank_q <= train_rd_i.bank;
        read_set_q  <= train_rd_i.set;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (vpc_lookup_i.valid[lane]) vpc_bank_q[lane] <= vpc_bank[lane];
      end
    end
  end

  // Readers of the macro words: the lookup, the two walk lanes and training
  localparam int unsigned Readers = 4;
  localparam int unsigned SliceWidth = 32;
  localparam int unsigned Slices = (WordWidth + SliceWidth - 1) / SliceWidth;

  bank_t [Readers-1:0]                reader_bank;
  logic  [Readers-1:0][WordWidth-1:0] reader_way;

  assign reader_bank[0] = lookup_i.valid ? lookup_i.bank : lookup_bank_q;
  assign reader_bank[1] = vpc_lookup_i.valid[0] ? vpc_bank[0] : vpc_bank_q[0];
  assign reader_bank[2] = vpc_lookup_i.valid[1] ? vpc_bank[1] : vpc_bank_q[1];
  assign reader_bank[3] = train_rd_i.valid ? train_rd_i.bank : read_bank_q;

  // A bank's word is the macro output in the cycle after a read of the bank and the held word
  // after any other cycle. Each reader chooses between the eight in one AND-OR level, with selects
  // registered a cycle ahead. The lookup's selects are copied for every 32-bit slice and the
  // training read's for every two, so none waits for a buffer tree of the whole word. The walk
  // lanes have time for one copy.
  logic [NumBanks-1:0][   Slices-1:0] read_q;
  logic [NumBanks-1:0][WordWidth-1:0] hold_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) read_q[bank] <= {Slices{read[bank]}};
    end
  end

  // Keep the word of every bank read in the cycle before
  for (genvar slice = 0; slice < Slices; slice++) begin : g_hold
    localparam int unsigned Low = slice * SliceWidth;
    localparam int unsigned Bits = (WordWidth - Low < SliceWidth) ? WordWidth - Low : SliceWidth;

    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_word
      always_ff @(posedge clk_i) begin
        if (read_q[bank][slice]) hold_q[bank][Low+:Bits] <= macro_rdata[bank][Low+:Bits];
      end
    end
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : g_reader
    localparam int unsigned Copies = (reader == 0) ? Slices : (reader == 3) ? (Slices + 1) / 2 : 1;

    logic [Copies-1:0][NumBanks-1:0] live_q;
    logic [Copies-1:0][NumBanks-1:0] held_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q <= '0;
        held_q <= {Copies{NumBanks'(1)}};
      end else begin
        for (int copy = 0; copy < Copies; copy++) begin
          for (int bank = 0; bank < NumBanks; bank++) begin
            live_q[copy][bank] <= (reader_bank[reader] == bank_t'(bank)) && read[bank];
            held_q[copy][bank] <= (reader_bank[reader] == bank_t'(bank)) && !read[bank];
          end
        end
      end
    end

    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      localparam int unsigned Low = slice * SliceWidth;
      localparam int unsigned Bits = (WordWidth - Low < SliceWidth) ? WordWidth - Low : SliceWidth;
      localparam int unsigned Copy = slice * Copies / Slices;

      always_comb begin
        reader_way[reader][Low+:Bits] = '0;
        for (int bank = 0; bank < NumBanks; bank++) begin
          reader_way[reader][Low+:Bits] |=
              ({Bits{live_q[Copy][bank]}} & macro_rdata[bank][Low+:Bits]) |
              ({Bits{held_q[Copy][bank]}} & hold_q[bank][Low+:Bits]);
        end
      end
    end
  end

  // Pick the lookup's flop bits in one AND-OR level as well, with the bank folded into the selects
  logic        [NumBanks-1:0][PickRows-1:0] lookup_pick_q;
  logic        [NumBanks-1:0]               lookup_keep_q;
  way_valid_t                               lookup_valid;
  way_useful_t                              lookup_useful;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_pick_q <= '0;
      lookup_keep_q <= NumBanks'(1);
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int row = 0; row < PickRows; row++) begin
          lookup_pick_q[bank][row] <= (reader_bank[0] == bank_t'(bank)) && sampling[bank] &&
              (sample_set[bank][BtbSetWidth-1-:PickWidth] == PickWidth'(row));
        end
        lookup_keep_q[bank] <= (reader_bank[0] == bank_t'(bank)) && !sampling[bank];
      end
    end
  end

  always_comb begin
    lookup_valid  = '0;
    lookup_useful = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      lookup_valid |= lookup_keep_q[bank] ? held_valid_q[bank] : '0;
      lookup_useful |= lookup_keep_q[bank] ? held_useful_q[bank] : '0;
      for (int row = 0; row < PickRows; row++) begin
        lookup_valid |= lookup_pick_q[bank][row] ? pick_valid_q[bank][row] : '0;
        lookup_useful |= lookup_pick_q[bank][row] ? pick_useful_q[bank][row] : '0;
      end
    end
  end

  // Return whole sets
  assign lookup_rsp_o.way = reader_way[0];
  assign lookup_rsp_o.valid = lookup_valid;
  assign lookup_rsp_o.useful = lookup_useful;

  for (genvar lane = 0; lane < 2; lane++) begin : g_vpc_rsp
    assign vpc_rsp_o[lane].way = reader_way[lane+1];
    assign vpc_rsp_o[lane].valid = sample_valid[vpc_bank_q[lane]];
    assign vpc_rsp_o[lane].useful = sample_useful[vpc_bank_q[lane]];
  end

  // A training read takes the flops in the cycle after, when they hold every change of its read
  // cycle
  assign train_rd_data_o.way = reader_way[3];
  assign train_rd_data_o.valid = valid_q[read_bank_q][read_set_q];
  assign train_rd_data_o.useful = useful_q[read_bank_q][read_set_q];

  // Check port rules
  `MBP_ASSERT_NEVER(LookupWriteSameBank,
                    lookup_i.valid && train_wr_i.valid && (lookup_i.bank == train_wr_i.bank),
                    clk_i, rst_ni)
  `MBP_ASSERT_NEVER(ReadWriteSameBank,
                    train_rd_i.valid && train_wr_i.valid && (train_rd_i.bank == train_wr_i.bank),
                    clk_i, rst_ni)
  `MBP_ASSERT(
      SharedReadSameSet,
      lookup_i.valid && train_rd_i.valid && (lookup_i.bank == train_rd_i.bank) |-> (train_rd_i.set == lookup_set),
      clk_i, rst_ni)
  // Walk reads use banks that neither the lookup nor training touches in that cycle
  logic [1:0] vpc_meets_lookup;
  logic [1:0] vpc_meets_train;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      vpc_meets_lookup[lane] = vpc_lookup_i.valid[lane] && lookup_i.valid
          && (vpc_bank[lane] == lookup_i.bank);
      vpc_meets_train[lane] = vpc_lookup_i.valid[lane]
          && ((train_rd_i.valid && (vpc_bank[lane] == train_rd_i.bank))
          || (train_wr_i.valid && (vpc_bank[lane] == train_wr_i.bank)));
    end
  end

  `MBP_ASSERT_NEVER(VpcLookupSameBank, |vpc_meets_lookup, clk_i, rst_ni)
  `MBP_ASSERT(VpcLanesPairedBesideLookup,
              (lookup_i.bank == vpc_bank[1]) |-> (vpc_lookup_i.valid[0] == vpc_lookup_i.valid[1]),
              clk_i, rst_ni)
  `MBP_ASSERT_NEVER(VpcTrainSameBank, |vpc_meets_train, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(VpcValidKnown, vpc_lookup_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(LookupValidKnown, lookup_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(TrainRdValidKnown, train_rd_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(TrainWrValidKnown, train_wr_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(UsefulWrValidKnown, useful_wr_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(FlushKnown, flush_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(LookupAddrKnown, lookup_i.valid ? {lookup_i.bank, lookup_set} : '0, clk_i,
                    rst_ni)
  `MBP_ASSERT_KNOWN(TrainWrAddrKnown, train_wr_i.valid ? {train_wr_i.bank, train_wr_i.set} : '0,
                    clk_i, rst_ni)

endmodule
