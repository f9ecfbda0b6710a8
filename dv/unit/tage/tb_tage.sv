// TAGE unit testbench

module tb_tage;
  import mbp_pkg::*;

  localparam int unsigned ClockHalf = 5;
  localparam int unsigned NumContexts = 24;
  localparam int unsigned InitReadCycles = NumBanks * TageSetsPerBank;
  localparam int unsigned MaxCycles = 200000;

  typedef logic [TageTagMaxWidth-1:0] tag_t;
  typedef logic [TageCtrWidth-1:0] ctr_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                             clk;
  logic                             rst_n;
  cfg_t                             cfg;
  logic                             init_busy;
  lookup_req_t                      lookup;
  bim_row_t                         bim_row;
  tage_slots_t                      slots;
  tage_pred_t       [ NumSlots-1:0] pred;
  bim_addr_t                        bim_rd;
  bim_row_t                         bim_rd_data;
  bim_wr_t                          bim_wr;
  tage_addr_t       [NumTagged-1:0] tag_rd;
  tage_row_t        [NumTagged-1:0] tag_rd_data;
  tage_wr_t         [NumTagged-1:0] tag_wr;
  tage_addr_t       [NumTagged-1:0] useful_rd;
  tage_useful_row_t [NumTagged-1:0] useful_rd_data;
  tage_useful_wr_t  [NumTagged-1:0] useful_wr;
  use_alt_upd_t                     use_alt_upd;
  logic                             age;
  vpc_lookup_t                      vpc_lookup;
  offset_t                          vpc_offset;
  tage_pred_t       [          1:0] vpc_pred;

  mbp_tage dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .init_busy_o     (init_busy),
      .lookup_i        (lookup),
      .bim_row_o       (bim_row),
      .slots_i         (slots),
      .pred_o          (pred),
      .vpc_lookup_i    (vpc_lookup),
      .vpc_offset_i    (vpc_offset),
      .vpc_pred_o      (vpc_pred),
      .bim_rd_i        (bim_rd),
      .bim_rd_data_o   (bim_rd_data),
      .bim_wr_i        (bim_wr),
      .tag_rd_i        (tag_rd),
      .tag_rd_data_o   (tag_rd_data),
      .tag_wr_i        (tag_wr),
      .useful_rd_i     (useful_rd),
      .useful_rd_data_o(useful_rd_data),
      .useful_wr_i     (useful_wr),
      .use_alt_upd_i   (use_alt_upd),
      .age_i           (age)
  );

  initial clk = 1'b0;
  always #(ClockHalf) clk = !clk;

  // ---------------------------------------------------------------------------
  // Reference model of the tables
  // ---------------------------------------------------------------------------

  bim_row_t                         model_bim   [ NumBanks][BimRowsPerBank];
  tage_row_t                        model_tag   [NumTagged][      NumBanks] [TageSetsPerBank];
  tage_useful_row_t                 model_useful[NumTagged][      NumBanks] [TageSetsPerBank];

  // Usefulness reads answer a cycle later from the last valid address, as of that cycle
  tage_addr_t       [NumTagged-1:0] useful_last;
  logic             [NumTagged-1:0] useful_seen;

  always @(posedge clk) begin
    for (int t = 0; t < NumTagged; t++) begin
      if (!rst_n) begin
        useful_last[t] <= '0;
        useful_seen[t] <= 1'b1;
      end else if (useful_rd[t].valid) begin
        useful_last[t] <= useful_rd[t];
        useful_seen[t] <= 1'b1;
      end
    end
  end
  int unsigned model_use_alt;
  logic        model_age_high;

  function automatic tag_t tag_mask(int unsigned t);
    return tag_t'((1 << tage_tag_width(t)) - 1);
  endfunction

  // Clear what reset and the initialization walk clear
  task automatic model_reset();
    for (int b = 0; b < NumBanks; b++) begin
      for (int r = 0; r < BimRowsPerBank; r++) model_bim[b][r] = '0;
      for (int t = 0; t < NumTagged; t++) begin
        for (int s = 0; s < TageSetsPerBank; s++) begin
          model_tag[t][b][s]    = '0;
          model_useful[t][b][s] = '0;
        end
      end
    end
    model_use_alt  = 8;
    model_age_high = 1'b1;
  endtask

  // Everything a lookup sees, taken in its own cycle
  typedef struct {
    region_t          region;
    hist_ckpt_t       hist;
    bim_row_t         bim;
    tage_row_t        rows[NumTagged];
    tage_useful_row_t useful[NumTagged];
    logic             use_alt_high;
    tage_slots_t      slots;
  } lookup_rec_t;

  function automatic lookup_rec_t model_snapshot(region_t region, hist_ckpt_t hist, bank_t bank,
                                                 tage_slots_t slot_req);
    lookup_rec_t rec;
    rec.region = region;
    rec.hist   = hist;
    rec.bim    = model_bim[bank][bim_row_of(region)];
    for (int t = 0; t < NumTagged; t++) begin
      rec.rows[t]   = model_tag[t][bank][tage_set_of(region, hist, t)];
      rec.useful[t] = model_useful[t][bank][tage_set_of(region, hist, t)];
    end
    rec.use_alt_high = model_use_alt >= 8;
    rec.slots        = slot_req;
    return rec;
  endfunction

  // Provider, alternate and final direction of one slot
  function automatic tage_pred_t model_predict(lookup_rec_t rec, int slot, logic tage_en);
    tage_pred_t       p;
    int               hit_table [$];
    ctr_t             hit_ctr   [$];
    logic       [1:0] hit_useful[$];
    logic       [1:0] bim_ctr;
    logic             bim_taken;

    bim_ctr   = rec.bim[rec.slots.offset[slot]];
    bim_taken = bim_ctr[1];

    // Collect hits from the longest history down, lowest way first
    if (tage_en && rec.slots.valid[slot]) begin
      for (int t = NumTagged - 1; t >= 0; t--) begin
        tag_t want;
        want = tage_tag_of(rec.region, rec.hist, rec.slots.offset[slot], t);
        for (int w = 0; w < TageWays; w++) begin
          if ((rec.rows[t][w].tag & tag_mask(t)) == want) begin
            hit_table.push_back(t);
            hit_ctr.push_back(rec.rows[t][w].ctr);
            hit_useful.push_back(rec.useful[t][w]);
            break;
          end
        end
      end
    end

    p = '0;
    if (hit_table.size() == 0) begin
      p.provider       = '0;
      p.alt            = '0;
      p.provider_taken = bim_taken;
      p.alt_taken      = bim_taken;
      p.provider_ctr   = ctr_t'(bim_ctr);
      p.weak_new       = 1'b0;
    end else begin
      p.provider       = ProviderWidth'(hit_table[0] + 1);
      p.provider_taken = hit_ctr[0] >= 4;
      p.provider_ctr   = hit_ctr[0];
      p.weak_new       = (hit_ctr[0] == 3 || hit_ctr[0] == 4) && hit_useful[0] == 0;
      if (hit_table.size() > 1) begin
        p.alt       = ProviderWidth'(hit_table[1] + 1);
        p.alt_taken = hit_ctr[1] >= 4;
      end else begin
        p.alt       = '0;
        p.alt_taken = bim_taken;
      end
    end
    p.used_alt = p.weak_new && rec.use_alt_high;
    p.taken    = p.used_alt ? p.alt_taken : p.provider_taken;
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------

  region_t                     ctx_region       [NumContexts];
  hist_ckpt_t                  ctx_hist         [NumContexts];
  bank_t                       ctx_bank         [NumContexts];
  offset_t                     ctx_offset       [NumContexts] [NumSlots];

  int unsigned                 cycle;
  int unsigned                 errors;
  int unsigned                 lookups_checked;
  int unsigned                 reads_checked;
  int unsigned                 tagged_providers;
  int unsigned                 alt_uses;
  int unsigned                 weak_news;
  int unsigned                 shared_reads;
  int unsigned                 ages;

  // Pipeline of expectations
  logic                        s2_valid;
  lookup_rec_t                 s2_rec;
  logic                        s3_valid;
  lookup_rec_t                 s3_rec;
  logic                        s3_tage_en;
  logic                        bim_rd_pending;
  bim_row_t                    bim_rd_expect;
  logic        [NumTagged-1:0] tag_rd_pending;
  tage_row_t                   tag_rd_expect    [  NumTagged];

  function automatic hist_ckpt_t random_hist();
    hist_ckpt_t h;
    for (int i = 0; i < $bits(hist_ckpt_t); i++) h[i] = 1'($urandom);
    return h;
  endfunction

  function automatic region_t random_region();
    return {11'($urandom), $urandom};
  endfunction

  task automatic make_contexts();
    for (int c = 0; c < NumContexts; c++) begin
      ctx_region[c] = random_region();
      ctx_hist[c]   = random_hist();
      ctx_bank[c]   = bank_of(ctx_region[c], 1'($urandom));
      for (int s = 0; s < NumSlots; s++) ctx_offset[c][s] = offset_t'($urandom);
    end
  endtask

  task automatic fail(string what);
    errors++;
    $display("FAIL: cycle %0d: %s", cycle, what);
  endtask

  task automatic drive_idle();
    lookup      = '0;
    vpc_lookup  = '0;
    vpc_offset  = '0;
    slots       = '0;
    bim_rd      = '0;
    bim_wr      = '0;
    tag_rd      = '0;
    tag_wr      = '0;
    useful_rd   = '0;
    useful_wr   = '0;
    use_alt_upd = '0;
    age         = 1'b0;
  endtask

  task automatic clear_pipeline();
    s2_valid       = 1'b0;
    s3_valid       = 1'b0;
    bim_rd_pending = 1'b0;
    tag_rd_pending = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks made at the falling edge, before new inputs are driven
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    if (s3_valid) begin
      for (int s = 0; s < NumSlots; s++) begin
        tage_pred_t want;
        want = model_predict(s3_rec, s, s3_tage_en);
        if (pred[s] !== want) begin
          fail($sformatf("slot %0d prediction %p, expected %p", s, pred[s], want));
        end
        if (want.provider != 0) tagged_providers++;
        if (want.used_alt) alt_uses++;
        if (want.weak_new) weak_news++;
      end
      lookups_checked++;
    end
    if (s2_valid && bim_row !== s2_rec.bim) begin
      fail($sformatf("bimodal row %h, expected %h", bim_row, s2_rec.bim));
    end
    if (bim_rd_pending) begin
      reads_checked++;
      if (bim_rd_data !== bim_rd_expect) begin
        fail($sformatf("bimodal read %h, expected %h", bim_rd_data, bim_rd_expect));
      end
    end
    for (int t = 0; t < NumTagged; t++) begin
      if (tag_rd_pending[t]) begin
        reads_checked++;
        if (tag_rd_data[t] !== tag_rd_expect[t]) begin
          fail($sformatf("table %0d read %h, expected %h", t, tag_rd_data[t], tag_rd_expect[t]));
        end
      end
      if (useful_seen[t]) begin
        reads_checked++;
        if (useful_rd_data[t] !== model_useful[t][useful_last[t].bank][useful_last[t].set]) begin
          fail($sformatf(
               "table %0d usefulness %b at bank %0d set %0d, expected %b",
               t,
               useful_rd_data[t],
               useful_last[t].bank,
               useful_last[t].set,
               model_useful[t][useful_last[t].bank][useful_last[t].set]
               ));
        end
      end
    end
  endtask

  // Advance the expectation pipeline by one cycle
  task automatic shift_pipeline(logic lookup_now, lookup_rec_t rec_now);
    s3_valid   = s2_valid;
    s3_rec     = s2_rec;
    s3_tage_en = cfg.tage_en;
    s2_valid   = lookup_now;
    s2_rec     = rec_now;
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of random traffic
  // ---------------------------------------------------------------------------

  function automatic tage_row_t random_row(int t, int c);
    tage_row_t row;
    for (int w = 0; w < TageWays; w++) begin
      // Aim half of the ways at a context slot so lookups hit
      if (c >= 0 && $urandom_range(1, 0) == 1) begin
        row[w].tag =
            tage_tag_of(ctx_region[c], ctx_hist[c], ctx_offset[c][$urandom_range(1, 0)], t);
      end else begin
        row[w].tag = tag_t'($urandom) & tag_mask(t);
      end
      row[w].ctr = ctr_t'($urandom);
    end
    return row;
  endfunction

  task automatic random_cycle(int unsigned lookup_pct, int unsigned train_pct);
    logic        lookup_now;
    int          c;
    bank_t       lookup_bank;
    lookup_rec_t rec;
    tage_slots_t slot_req;

    check_outputs();
    drive_idle();

    // Slots of the lookup now at s2
    if (s2_valid) slots = s2_rec.slots;

    // Lookup at s1
    lookup_now = $urandom_range(99, 0) < lookup_pct;
    c = $urandom_range(NumContexts - 1, 0);
    lookup_bank = ctx_bank[c];
    if (lookup_now) begin
      lookup.valid        = 1'b1;
      lookup.region       = ctx_region[c];
      lookup.start_offset = ctx_offset[c][0];
      lookup.bank         = lookup_bank;
      lookup.hist         = ctx_hist[c];
      lookup.asid         = AsidWidth'($urandom);
      lookup.priv         = PrivWidth'($urandom);
      slot_req.valid      = NumSlots'($urandom);
      for (int s = 0; s < NumSlots; s++) begin
        slot_req.offset[s] = ($urandom_range(3, 0) == 0) ? offset_t'($urandom) : ctx_offset[c][s];
      end
      rec = model_snapshot(ctx_region[c], ctx_hist[c], lookup_bank, slot_req);
    end

    // Bimodal write and read in banks the lookup leaves free
    bim_rd_pending = 1'b0;
    if ($urandom_range(99, 0) < train_pct) begin
      int    wc;
      bank_t wbank;
      wc = $urandom_range(NumContexts - 1, 0);
      wbank = ($urandom_range(1, 0) == 1) ? ctx_bank[wc] : bank_t'($urandom);
      if (!(lookup_now && wbank == lookup_bank)) begin
        bim_wr.valid = 1'b1;
        bim_wr.bank = wbank;
        bim_wr.row = ($urandom_range(1, 0) == 1) ? bim_row_of(ctx_region[wc]) :
            BimRowWidth'($urandom);
        for (int i = 0; i < RegionHalfwords; i++) bim_wr.data[i] = BimCtrWidth'($urandom);
      end
    end
    if ($urandom_range(99, 0) < train_pct) begin
      bank_t rbank;
      logic  share;
      share = lookup_now && $urandom_range(2, 0) == 0;
      rbank = share ? lookup_bank : bank_t'($urandom);
      if (!(bim_wr.valid && rbank == bim_wr.bank) && !(lookup_now && !share && rbank == lookup_bank)) begin
        bim_rd.valid = 1'b1;
        bim_rd.bank  = rbank;
        bim_rd.row   = share ? bim_row_of(ctx_region[c]) : BimRowWidth'($urandom);
        if (share) shared_reads++;
        bim_rd_pending = 1'b1;
        bim_rd_expect  = model_bim[bim_rd.bank][bim_rd.row];
      end
    end

    // Tagged-table writes, reads and usefulness
    tag_rd_pending = '0;
    for (int t = 0; t < NumTagged; t++) begin
      if ($urandom_range(99, 0) < train_pct) begin
        int    wc;
        bank_t wbank;
        wc = $urandom_range(NumContexts - 1, 0);
        wbank = ($urandom_range(3, 0) != 0) ? ctx_bank[wc] : bank_t'($urandom);
        if (!(lookup_now && wbank == lookup_bank)) begin
          tag_wr[t].valid = 1'b1;
          tag_wr[t].bank = wbank;
          tag_wr[t].set = ($urandom_range(3, 0) != 0) ?
              tage_set_of(ctx_region[wc], ctx_hist[wc], t) : TageSetWidth'($urandom);
          tag_wr[t].data = random_row(t, ($urandom_range(3, 0) != 0) ? wc : -1);
        end
      end
      if ($urandom_range(99, 0) < train_pct) begin
        bank_t rbank;
        logic  share;
        share = lookup_now && $urandom_range(2, 0) == 0;
        rbank = share ? lookup_bank : bank_t'($urandom);
        if (!(tag_wr[t].valid && rbank == tag_wr[t].bank) &&
            !(lookup_now && !share && rbank == lookup_bank)) begin
          tag_rd[t].valid = 1'b1;
          tag_rd[t].bank = rbank;
          tag_rd[t].set = share ? tage_set_of(ctx_region[c], ctx_hist[c], t) :
              TageSetWidth'($urandom);
          if (share) shared_reads++;
          tag_rd_pending[t] = 1'b1;
          tag_rd_expect[t]  = model_tag[t][tag_rd[t].bank][tag_rd[t].set];
        end
      end
      if ($urandom_range(99, 0) < train_pct) begin
        int uc;
        uc = $urandom_range(NumContexts - 1, 0);
        useful_wr[t].valid = 1'b1;
        useful_wr[t].bank = ($urandom_range(3, 0) != 0) ? ctx_bank[uc] : bank_t'($urandom);
        useful_wr[t].set = ($urandom_range(3, 0) != 0) ?
            tage_set_of(ctx_region[uc], ctx_hist[uc], t) : TageSetWidth'($urandom);
        useful_wr[t].mask = TageWays'($urandom);
        for (int w = 0; w < TageWays; w++) begin
          // Favour zero so that weak new entries appear
          useful_wr[t].useful[w] = ($urandom_range(1, 0) == 1) ? '0 : TageUsefulWidth'($urandom);
        end
      end
      useful_rd[t].valid = 1'b1;
      useful_rd[t].bank  = bank_t'($urandom);
      useful_rd[t].set   = TageSetWidth'($urandom);
    end

    // Use-alt counter and aging
    if ($urandom_range(99, 0) < train_pct) begin
      use_alt_upd.valid = 1'b1;
      use_alt_upd.inc   = 1'($urandom);
    end
    age = $urandom_range(199, 0) == 0;


    // Apply this cycle's writes to the model
    if (bim_wr.valid) model_bim[bim_wr.bank][bim_wr.row] = bim_wr.data;
    for (int t = 0; t < NumTagged; t++) begin
      if (tag_wr[t].valid) model_tag[t][tag_wr[t].bank][tag_wr[t].set] = tag_wr[t].data;
      if (useful_wr[t].valid) begin
        for (int w = 0; w < TageWays; w++) begin
          if (useful_wr[t].mask[w]) begin
            model_useful[t][useful_wr[t].bank][useful_wr[t].set][w] = useful_wr[t].useful[w];
          end
        end
      end
    end
    if (age) begin
      ages++;
      for (int t = 0; t < NumTagged; t++) begin
        for (int b = 0; b < NumBanks; b++) begin
          for (int s = 0; s < TageSetsPerBank; s++) begin
            for (int w = 0; w < TageWays; w++) begin
              model_useful[t][b][s][w][model_age_high?1 : 0] = 1'b0;
            end
          end
        end
      end
      model_age_high = !model_age_high;
    end
    if (use_alt_upd.valid) begin
      if (use_alt_upd.inc && model_use_alt < 15) model_use_alt++;
      if (!use_alt_upd.inc && model_use_alt > 0) model_use_alt--;
    end

    shift_pipeline(lookup_now, rec);
    @(negedge clk);
  endtask

  // Let the pipeline drain with idle ports
  task automatic idle_cycles(int n);
    lookup_rec_t none;
    for (int i = 0; i < n; i++) begin
      check_outputs();
      drive_idle();
      if (s2_valid) slots = s2_rec.slots;
      bim_rd_pending = 1'b0;
      tag_rd_pending = '0;
      shift_pipeline(1'b0, none);
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and initialization walk
  // ---------------------------------------------------------------------------

  task automatic wait_init_walk();
    int unsigned busy_cycles;
    busy_cycles = 0;
    while (init_busy === 1'b1) begin
      busy_cycles++;
      if (busy_cycles > 4 * InitWalkCycles) begin
        fail("initialization walk does not end");
        return;
      end
      @(negedge clk);
    end
    if (busy_cycles != InitWalkCycles) begin
      fail($sformatf(
           "initialization walk took %0d cycles, expected %0d", busy_cycles, InitWalkCycles));
    end
    $display("cycle %0d: initialization walk ended after %0d cycles", cycle, busy_cycles);
  endtask

  task automatic apply_reset(int unsigned low_cycles);
    rst_n = 1'b0;
    drive_idle();
    clear_pipeline();
    model_reset();
    repeat (low_cycles) @(negedge clk);
    if (init_busy !== 1'b1) fail("init_busy low during reset");
    rst_n = 1'b1;
  endtask

  // Read every row of every bank through the training ports and compare with the model
  task automatic check_all_rows(string what);
    lookup_rec_t none;
    for (int i = 0; i <= InitReadCycles; i++) begin
      check_outputs();
      drive_idle();
      bim_rd_pending = 1'b0;
      tag_rd_pending = '0;
      if (i < InitReadCycles) begin
        bim_rd.valid   = 1'b1;
        bim_rd.bank    = bank_t'(i / BimRowsPerBank);
        bim_rd.row     = BimRowWidth'(i % BimRowsPerBank);
        bim_rd_pending = 1'b1;
        bim_rd_expect  = model_bim[bim_rd.bank][bim_rd.row];
        for (int t = 0; t < NumTagged; t++) begin
          tag_rd[t].valid    = 1'b1;
          tag_rd[t].bank     = bank_t'(i / TageSetsPerBank);
          tag_rd[t].set      = TageSetWidth'(i % TageSetsPerBank);
          tag_rd_pending[t]  = 1'b1;
          tag_rd_expect[t]   = model_tag[t][tag_rd[t].bank][tag_rd[t].set];
          useful_rd[t].valid = 1'b1;
          useful_rd[t].bank  = tag_rd[t].bank;
          useful_rd[t].set   = tag_rd[t].set;
        end
      end
      shift_pipeline(1'b0, none);
      @(negedge clk);
    end
    $display("cycle %0d: every bimodal and tagged row matches the model %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // Directed use-alt and aging checks
  // ---------------------------------------------------------------------------

  // Put one weak new entry in front of a lookup and watch used_alt follow the counter
  task automatic directed_use_alt();
    int          c;
    int unsigned set;
    bank_t       bank;
    lookup_rec_t rec;
    tage_slots_t slot_req;
    logic        seen_alt;
    logic        seen_provider;

    c    = 0;
    bank = ctx_bank[c];
    set  = tage_set_of(ctx_region[c], ctx_hist[c], NumTagged - 1);

    // Write a weak entry in the longest table, usefulness zero
    drive_idle();
    tag_wr[NumTagged-1].valid = 1'b1;
    tag_wr[NumTagged-1].bank = bank;
    tag_wr[NumTagged-1].set = TageSetWidth'(set);
    tag_wr[NumTagged-1].data[0].tag =
        tage_tag_of(ctx_region[c], ctx_hist[c], ctx_offset[c][0], NumTagged - 1);
    tag_wr[NumTagged-1].data[0].ctr = 3'd4;
    tag_wr[NumTagged-1].data[1] = '0;
    useful_wr[NumTagged-1].valid = 1'b1;
    useful_wr[NumTagged-1].bank = bank;
    useful_wr[NumTagged-1].set = TageSetWidth'(set);
    useful_wr[NumTagged-1].mask = '1;
    useful_wr[NumTagged-1].useful = '0;
    model_tag[NumTagged-1][bank][set] = tag_wr[NumTagged-1].data;
    model_useful[NumTagged-1][bank][set] = '0;
    @(negedge clk);
    drive_idle();

    seen_alt = 1'b0;
    seen_provider = 1'b0;
    slot_req.valid = 2'b01;
    slot_req.offset = {ctx_offset[c][1], ctx_offset[c][0]};

    // Probe the counter as it is, then sweep it down to zero and up to fifteen
    for (int step = 0; step < 35; step++) begin
      logic inc;
      inc = step >= 18;
      drive_idle();
      lookup.valid = 1'b1;
      lookup.region = ctx_region[c];
      lookup.bank = bank;
      lookup.hist = ctx_hist[c];
      rec = model_snapshot(ctx_region[c], ctx_hist[c], bank, slot_req);
      if (step > 0) begin
        use_alt_upd.valid = 1'b1;
        use_alt_upd.inc   = inc;
        if (inc && model_use_alt < 15) model_use_alt++;
        if (!inc && model_use_alt > 0) model_use_alt--;
      end
      @(negedge clk);
      drive_idle();
      slots = slot_req;
      @(negedge clk);
      drive_idle();
      #1;
      begin
        tage_pred_t want;
        want = model_predict(rec, 0, 1'b1);
        if (pred[0] !== want)
          fail($sformatf("use-alt step %0d: %p, expected %p", step, pred[0], want));
        if (!want.weak_new) fail("use-alt step did not see a weak new provider");
        if (want.used_alt) seen_alt = 1'b1;
        else seen_provider = 1'b1;
        lookups_checked++;
      end
      @(negedge clk);
    end
    if (!seen_alt || !seen_provider) fail("use-alt sweep did not reach both sides of eight");
    $display("cycle %0d: use-alt sweep done, counter at %0d", cycle, model_use_alt);
  endtask

  // Fill one set with usefulness three in every table
  task automatic fill_useful(bank_t bank, int unsigned set);
    drive_idle();
    for (int t = 0; t < NumTagged; t++) begin
      useful_wr[t].valid  = 1'b1;
      useful_wr[t].bank   = bank;
      useful_wr[t].set    = TageSetWidth'(set);
      useful_wr[t].mask   = '1;
      useful_wr[t].useful = '1;
      model_useful[t][bank][set] = '1;
    end
    @(negedge clk);
  endtask

  // Age from the reset phase: high plane, low plane, then high again
  task automatic directed_aging();
    localparam int unsigned Set = 5;
    localparam bank_t Bank = 2;
    logic [TageUsefulWidth-1:0] want[3];
    want = '{2'b01, 2'b00, 2'b01};

    if (model_age_high !== 1'b1) fail("aging check must start from the reset phase");
    fill_useful(Bank, Set);
    for (int pulse = 0; pulse < 3; pulse++) begin
      if (pulse == 2) fill_useful(Bank, Set);
      drive_idle();
      age = 1'b1;
      ages++;
      for (int t = 0; t < NumTagged; t++) begin
        for (int b = 0; b < NumBanks; b++) begin
          for (int s = 0; s < TageSetsPerBank; s++) begin
            for (int w = 0; w < TageWays; w++)
            model_useful[t][b][s][w][model_age_high?1 : 0] = 1'b0;
          end
        end
      end
      model_age_high = !model_age_high;
      @(negedge clk);
      drive_idle();
      for (int t = 0; t < NumTagged; t++) begin
        useful_rd[t].valid = 1'b1;
        useful_rd[t].bank  = Bank;
        useful_rd[t].set   = TageSetWidth'(Set);
      end
      @(negedge clk);
      drive_idle();
      for (int t = 0; t < NumTagged; t++) begin
        for (int w = 0; w < TageWays; w++) begin
          if (useful_rd_data[t][w] !== want[pulse]) begin
            fail($sformatf(
                 "aging pulse %0d table %0d way %0d: %b, expected %b",
                 pulse,
                 t,
                 w,
                 useful_rd_data[t][w],
                 want[pulse]
                 ));
          end
        end
      end
    end
    drive_idle();
    @(negedge clk);
    $display("cycle %0d: aging cleared the high plane, the low plane, then the high plane", cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("FAIL: cycle watchdog expired after %0d cycles", MaxCycles);
      $fatal(1, "watchdog");
    end
  end

  // Back-to-back walk reads on both lanes. One lane of each read lands on rows that the random
  // traffic trained, because the base region is chosen so that its virtual region is a context.
  int unsigned vpc_checked;
  int unsigned vpc_tagged;

  task automatic directed_vpc_lanes(int unsigned n);
    lookup_rec_t rec_data[2];
    lookup_rec_t rec_pred[2];
    logic [1:0] valid_data;
    logic [1:0] valid_pred;

    $display("cycle %0d: walk reads, %0d cycles", cycle, n);
    valid_data = '0;
    valid_pred = '0;
    for (int i = 0; i < n + 2; i++) begin
      int          c;
      int unsigned k;
      region_t     base;
      bank_t       base_bank;
      offset_t     offset;

      // Check the reads whose directions are out now
      for (int lane = 0; lane < 2; lane++) begin
        if (valid_pred[lane]) begin
          tage_pred_t want;
          want = model_predict(rec_pred[lane], 0, cfg.tage_en);
          vpc_checked++;
          if (want.provider != 0) vpc_tagged++;
          if (vpc_pred[lane] !== want) begin
            fail($sformatf("walk lane %0d prediction %p, expected %p", lane, vpc_pred[lane], want));
          end
        end
      end
      drive_idle();

      // Give the reads in their data cycle the branch offset
      c = $urandom_range(NumContexts - 1, 0);
      offset = ($urandom_range(3, 0) == 0) ? offset_t'($urandom) : ctx_offset[c][0];
      vpc_offset = offset;
      valid_pred = valid_data;
      for (int lane = 0; lane < 2; lane++) begin
        rec_pred[lane] = rec_data[lane];
        rec_pred[lane].slots.valid[0] = 1'b1;
        rec_pred[lane].slots.offset[0] = offset;
      end

      // Issue a new pair
      valid_data = '0;
      if (i < n) begin
        k = $urandom_range(VpcSlots - 1, 0);
        if ((k % 2) != ((ctx_bank[c] ^ bank_of(ctx_region[c], 1'b0)) & 1)) k = k ^ 1;
        base = vpc_region(ctx_region[c], VpcSlotWidth'(k));
        base_bank = bank_of(base, 1'b0);
        vpc_lookup.valid = 2'b11;
        vpc_lookup.slot[0] = VpcSlotWidth'(k & ~1);
        vpc_lookup.slot[1] = VpcSlotWidth'(k | 1);
        vpc_lookup.region = base;
        vpc_lookup.bank = base_bank;
        vpc_lookup.hist = ctx_hist[c];
        valid_data = 2'b11;
        for (int lane = 0; lane < 2; lane++) begin
          rec_data[lane] = model_snapshot(vpc_region(base, vpc_lookup.slot[lane]), ctx_hist[c],
                                          base_bank ^ bank_t'(lane), '0);
        end
      end
      @(negedge clk);
    end
  endtask

  task automatic phase(string name, int unsigned cycles, int unsigned lookup_pct,
                       int unsigned train_pct);
    $display("cycle %0d: %s, %0d cycles", cycle, name, cycles);
    for (int i = 0; i < cycles; i++) random_cycle(lookup_pct, train_pct);
    idle_cycles(3);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    lookups_checked = 0;
    reads_checked = 0;
    tagged_providers = 0;
    alt_uses = 0;
    weak_news = 0;
    shared_reads = 0;
    ages = 0;
    vpc_checked = 0;
    vpc_tagged = 0;
    cfg = '0;
    cfg.tage_en = 1'b1;
    rst_n = 1'b1;
    drive_idle();
    clear_pipeline();
    make_contexts();

    // Reset from whatever state the simulator gave, then walk
    #1;
    apply_reset(3);
    wait_init_walk();
    check_all_rows("after the walk, all zero");
    directed_aging();
    directed_use_alt();

    // Random traffic with every port busy
    phase("random traffic", 4000, 80, 60);
    directed_use_alt();
    cfg.tage_en = 1'b0;
    phase("bimodal only", 800, 80, 60);
    cfg.tage_en = 1'b1;
    phase("dense lookups", 2000, 100, 40);
    check_all_rows("after traffic");
    idle_cycles(3);
    directed_vpc_lanes(600);
    cfg.tage_en = 1'b0;
    directed_vpc_lanes(100);
    cfg.tage_en = 1'b1;

    // Reset in mid-traffic, then traffic from the first cycle after the walk
    $display("cycle %0d: reset under traffic", cycle);
    for (int i = 0; i < 137; i++) random_cycle(90, 60);
    #2;
    apply_reset(2);
    wait_init_walk();
    phase("traffic right after the walk", 1000, 90, 60);
    check_all_rows("after reset and traffic");
    make_contexts();
    phase("random traffic, new contexts", 3000, 80, 60);

    $display("checked %0d lookups, %0d training reads (%0d shared with a lookup)", lookups_checked,
             reads_checked, shared_reads);
    $display("slots with a tagged provider %0d, weak new %0d, alternate used %0d, aging pulses %0d",
             tagged_providers, weak_news, alt_uses, ages);
    $display("checked %0d walk-lane predictions, %0d with a tagged provider", vpc_checked,
             vpc_tagged);
    if (tagged_providers == 0 || weak_news == 0 || alt_uses == 0 || shared_reads == 0 ||
        vpc_tagged == 0) begin
      fail("random traffic missed a case it must reach");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d mismatches", errors);
    $finish;
  end

  // Check that a failure also ends the run with a non-zero exit
  final begin
    if (errors != 0) $fatal(1, "tb_tage failed");
  end

endmodule
