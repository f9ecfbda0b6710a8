// Merge-point table and update list testbench

module tb_mpt;
  import mbp_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned NumBranches = 24;
  localparam int unsigned HotSets = 6;
  localparam int unsigned StreamHigh = 96;

  // -------------------------------------------------------------------------
  // Unit under test
  // -------------------------------------------------------------------------

  logic                            clk;
  logic                            rst_n;
  cfg_t                            cfg;
  logic                            flush;
  logic          [   NumSlots-1:0] lookup_valid;
  pc_t           [   NumSlots-1:0] lookup_pc;
  mp_lookup_t    [   NumSlots-1:0] lookup;
  mp_insert_t                      insert;
  ftq_enq_t                        enq;
  logic                            enq_ready;
  ftq_idx_t                        enq_idx;
  retire_t       [RetireWidth-1:0] retire;
  event_counts_t                   counts;
  mpt_change_t                     change;

  mbp_mpt dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .flush_i       (flush),
      .lookup_valid_i(lookup_valid),
      .lookup_pc_i   (lookup_pc),
      .lookup_o      (lookup),
      .insert_i      (insert),
      .enq_i         (enq),
      .enq_ready_i   (enq_ready),
      .enq_idx_i     (enq_idx),
      .retire_i      (retire),
      .event_counts_o(counts),
      .change_o      (change)
  );

  int unsigned cycle;
  int unsigned checks;

  // Clock and watchdog
  `include "mbp_tb_clock.svh"

  function automatic void fail(input string what);
    $display("FAIL: cycle %0d: %s", cycle, what);
    $fatal(1);
  endfunction

  // -------------------------------------------------------------------------
  // Behavioural model, written from the guide's table and update-list rules
  // -------------------------------------------------------------------------

  typedef struct {
    bit        valid;
    mpt_tag_t  tag;
    pc_t       merge_pc;
    dist_t     distance;
    reg_vec_t  reg_vec;
    mpt_conf_t conf;
    mpt_gen_t  gen;
  } model_entry_t;

  typedef struct {
    bit       used;
    bit       written;
    offset_t  offset;
    mpt_set_t set;
    mpt_way_t way;
    mpt_gen_t gen;
  } model_rec_t;

  typedef struct {
    bit       valid;
    bit       written;
    bit       match;
    int       lane;
    mpt_set_t set;
    mpt_way_t way;
    mpt_gen_t gen;
  } model_cand_t;

  typedef struct {
    bit       valid;
    pc_t      pc;
    bit       rd_valid;
    reg_idx_t rd;
  } model_lane_t;

  typedef struct {
    pc_t      merge_pc;
    int       distance;
    reg_vec_t reg_vec;
    int       counted;
    int       skip_to;   // lanes up to this one are not counted in the first group
    mpt_set_t set;
    mpt_way_t way;
    mpt_gen_t gen;
  } model_list_t;

  typedef struct {
    bit       right;
    mpt_set_t set;
    mpt_way_t way;
    mpt_gen_t gen;
  } model_outcome_t;

  typedef struct {
    bit       valid;
    mpt_set_t set;
    mpt_tag_t tag;
    pc_t      merge_pc;
    dist_t    distance;
    reg_vec_t reg_vec;
  } model_insert_t;

  typedef struct {
    bit         flush;
    bit         insert;
    mpt_set_t   insert_set;
    mpt_way_t   insert_way;
    mpt_entry_t insert_entry;
    int         conf_count;
    int         conf_key[UpdateListEntries];
    mpt_conf_t  conf_value[UpdateListEntries];
    int         drops;
    int         ups;
    int         downs;
    int         drops_stale;
    int         drops_full;
    int         drops_insert;
  } model_change_t;

  model_entry_t   tbl                       [    MptSets] [ MptWays];
  model_rec_t     rec                       [   FtqDepth] [NumSlots];
  model_insert_t  pending;
  model_cand_t    cands                     [RetireWidth];
  model_lane_t    alloc_group               [RetireWidth];
  model_lane_t    count_group               [RetireWidth];
  model_list_t    list                      [          $];
  model_outcome_t outcomes                  [          $];
  longint         totals                    [          3];
  model_change_t  last_change;

  // Coverage of the rules, each of which must be reached
  int unsigned    seen_right;
  int unsigned    seen_wrong_write;
  int unsigned    seen_wrong_distance;
  int unsigned    seen_drop_generation;
  int unsigned    seen_drop_full;
  int unsigned    seen_drop_fifth;
  int unsigned    seen_drop_insert;
  int unsigned    seen_drop_late_generation;
  int unsigned    seen_drop_marked;
  int unsigned    seen_removed;
  int unsigned    seen_two_on_one;
  int unsigned    seen_saturate_high;
  int unsigned    seen_victim_by_conf;
  int unsigned    seen_conf_kept;
  int unsigned    seen_distance_kept;
  int unsigned    seen_refresh;
  int unsigned    seen_refresh_after_write;
  int unsigned    seen_insert_after_write;
  int unsigned    seen_refresh_update;
  int unsigned    seen_flush_live;
  int unsigned    seen_same_group;
  int unsigned    seen_list_full;
  int unsigned    retirements;
  int unsigned    outcome_count;

  function automatic void model_reset();
    for (int s = 0; s < MptSets; s++) begin
      for (int w = 0; w < MptWays; w++) begin
        tbl[s][w].valid = 1'b0;
        tbl[s][w].conf  = '0;
        tbl[s][w].gen   = '0;
      end
    end
    for (int i = 0; i < FtqDepth; i++) begin
      for (int s = 0; s < NumSlots; s++) rec[i][s].used = 1'b0;
    end
    pending.valid = 1'b0;
    for (int l = 0; l < RetireWidth; l++) begin
      cands[l].valid       = 1'b0;
      alloc_group[l].valid = 1'b0;
      count_group[l].valid = 1'b0;
    end
    list.delete();
    outcomes.delete();
    for (int e = 0; e < 3; e++) totals[e] = 0;
    last_change = '{default: 0};
  endfunction

  function automatic bit model_hit(input pc_t pc, output mpt_way_t way);
    mpt_set_t set = mpt_set_of(pc);
    way = '0;
    for (int w = 0; w < MptWays; w++) begin
      if (tbl[set][w].valid && tbl[set][w].tag == mpt_tag_of(pc)) begin
        way = mpt_way_t'(w);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Check the lookups of this cycle against the table as it stands
  function automatic void check_lookups();
    for (int p = 0; p < NumSlots; p++) begin
      mp_lookup_t expected = '0;
      mpt_way_t   way;
      if (lookup_valid[p] && model_hit(lookup_pc[p], way)) begin
        mpt_set_t set = mpt_set_of(lookup_pc[p]);
        expected.hit      = 1'b1;
        expected.way      = way;
        expected.merge_pc = tbl[set][way].merge_pc;
        expected.distance = tbl[set][way].distance;
        expected.reg_vec  = tbl[set][way].reg_vec;
        expected.conf     = tbl[set][way].conf;
        expected.gen      = tbl[set][way].gen;
      end
      checks++;
      if (lookup[p] !== expected) begin
        fail($sformatf("lookup %0d of %h: got %p, expected %p", p, lookup_pc[p], lookup[p], expected
             ));
      end
    end
  endfunction

  // Check the change net, which shows the previous cycle's changes
  function automatic void check_change();
    int matched = 0;
    checks++;
    if (change.flush !== last_change.flush || change.insert !== last_change.insert) begin
      fail($sformatf(
           "change flush %b insert %b, expected %b %b",
           change.flush,
           change.insert,
           last_change.flush,
           last_change.insert
           ));
    end
    if (!last_change.insert && (change.insert_set !== '0 || change.insert_way !== '0
        || change.insert_entry !== '0)) begin
      fail($sformatf(
           "insert fields set %0d way %0d %p without an insert, expected zero",
           change.insert_set,
           change.insert_way,
           change.insert_entry
           ));
    end
    if (last_change.insert && (change.insert_set !== last_change.insert_set
        || change.insert_way !== last_change.insert_way
        || change.insert_entry !== last_change.insert_entry)) begin
      fail($sformatf(
           "insert at set %0d way %0d %p, expected set %0d way %0d %p",
           change.insert_set,
           change.insert_way,
           change.insert_entry,
           last_change.insert_set,
           last_change.insert_way,
           last_change.insert_entry
           ));
    end
    for (int i = 0; i < UpdateListEntries; i++) begin
      if (change.conf_wr[i].valid === 1'b1) begin
        int key = int'(change.conf_wr[i].set) * MptWays + int'(change.conf_wr[i].way);
        bit found = 1'b0;
        for (int j = 0; j < last_change.conf_count; j++) begin
          if (last_change.conf_key[j] == key) begin
            found = 1'b1;
            if (change.conf_wr[i].conf !== last_change.conf_value[j]) begin
              fail($sformatf(
                   "confidence of set %0d way %0d written %0d, expected %0d",
                   change.conf_wr[i].set,
                   change.conf_wr[i].way,
                   change.conf_wr[i].conf,
                   last_change.conf_value[j]
                   ));
            end
          end
        end
        if (!found) begin
          fail($sformatf(
               "unexpected confidence write to set %0d way %0d",
               change.conf_wr[i].set,
               change.conf_wr[i].way
               ));
        end
        for (int j = 0; j < i; j++) begin
          if (change.conf_wr[j].valid === 1'b1 && change.conf_wr[j].set == change.conf_wr[i].set
              && change.conf_wr[j].way == change.conf_wr[i].way) begin
            fail("two confidence writes to one entry in one cycle");
          end
        end
        matched++;
      end else if (change.conf_wr[i].valid !== 1'b0) begin
        fail("confidence write valid is unknown");
      end
    end
    if (matched != last_change.conf_count) begin
      fail($sformatf("%0d confidence writes, expected %0d", matched, last_change.conf_count));
    end
    if (int'(change.drops) != last_change.drops || int'(change.ups) != last_change.ups
        || int'(change.downs) != last_change.downs) begin
      fail($sformatf(
           "drops %0d ups %0d downs %0d, expected %0d %0d %0d",
           change.drops,
           change.ups,
           change.downs,
           last_change.drops,
           last_change.ups,
           last_change.downs
           ));
    end
    if (int'(change.drops_stale) != last_change.drops_stale
        || int'(change.drops_full) != last_change.drops_full
        || int'(change.drops_insert) != last_change.drops_insert) begin
      fail($sformatf(
           "drops stale %0d full %0d insert %0d, expected %0d %0d %0d",
           change.drops_stale,
           change.drops_full,
           change.drops_insert,
           last_change.drops_stale,
           last_change.drops_full,
           last_change.drops_insert
           ));
    end
  endfunction

  // Check the event counts, which carry the previous cycle's occurrences whole
  function automatic void check_counts();
    checks++;
    if (int'(counts.update_drop) != last_change.drops || int'(counts.mp_conf_up) != last_change.ups
        || int'(counts.mp_conf_down) != last_change.downs || $isunknown(
            counts
        )) begin
      fail($sformatf(
           "event counts drop %0d up %0d down %0d, expected %0d %0d %0d",
           counts.update_drop,
           counts.mp_conf_up,
           counts.mp_conf_down,
           last_change.drops,
           last_change.ups,
           last_change.downs
           ));
    end
    totals[0] += counts.update_drop;
    totals[1] += counts.mp_conf_up;
    totals[2] += counts.mp_conf_down;
  endfunction

  // Check that no tag is held by two valid ways of a set
  function automatic void check_tags();
    checks++;
    for (int s = 0; s < MptSets; s++) begin
      for (int w = 0; w < MptWays; w++) begin
        for (int v = w + 1; v < MptWays; v++) begin
          if (dut.valid_q[s][w] && dut.valid_q[s][v] && dut.tag_q[s][w] == dut.tag_q[s][v]) begin
            fail($sformatf("set %0d holds tag %h in ways %0d and %0d", s, dut.tag_q[s][w], w, v));
          end
        end
      end
    end
  endfunction

  // Advance the model by one cycle with the inputs now on the ports
  function automatic void model_step();
    model_change_t  next_change = '{default: 0};
    model_outcome_t new_outcomes                [              $];
    model_list_t    kept                        [              $];
    model_cand_t    new_cands                   [    RetireWidth];
    int             free_entries;
    int             allocated;
    int             candidates;
    int             passed;
    int             rises                       [MptSets*MptWays];
    int             falls                       [MptSets*MptWays];
    bit             touched                     [MptSets*MptWays];
    mpt_way_t       insert_way = '0;
    model_entry_t   inserted;
    bit             refresh = 1'b0;

    next_change.flush = flush;

    // Candidates of the group now on the port, from the records before this cycle's enqueue
    for (int l = 0; l < RetireWidth; l++) begin
      new_cands[l].valid = 1'b0;
      new_cands[l].lane  = l;
      if (retire[l].valid) begin
        for (int s = NumSlots - 1; s >= 0; s--) begin
          model_rec_t r = rec[retire[l].ftq_idx][s];
          if (r.used && r.offset == offset_of(retire[l].pc)) begin
            new_cands[l].valid   = 1'b1;
            new_cands[l].written = r.written;
            new_cands[l].match   = tbl[r.set][r.way].valid && tbl[r.set][r.way].gen == r.gen;
            new_cands[l].set     = r.set;
            new_cands[l].way     = r.way;
            new_cands[l].gen     = r.gen;
          end
        end
      end
    end

    if (!flush) begin
      // Insert presented in the previous cycle
      if (pending.valid) begin
        bit hit = 1'b0;
        bit found_invalid = 1'b0;
        for (int w = 0; w < MptWays; w++) begin
          if (tbl[pending.set][w].valid && tbl[pending.set][w].tag == pending.tag) begin
            hit        = 1'b1;
            insert_way = mpt_way_t'(w);
          end
        end
        if (!hit) begin
          for (int w = MptWays - 1; w >= 0; w--) begin
            if (!tbl[pending.set][w].valid) begin
              insert_way    = mpt_way_t'(w);
              found_invalid = 1'b1;
            end
          end
          if (!found_invalid) begin
            int lowest = 8;
            for (int w = 0; w < MptWays; w++) begin
              if (int'(tbl[pending.set][w].conf) < lowest) begin
                lowest     = int'(tbl[pending.set][w].conf);
                insert_way = mpt_way_t'(w);
              end
            end
            if (insert_way != 0) seen_victim_by_conf++;
          end
        end
        inserted.valid    = 1'b1;
        inserted.tag      = pending.tag;
        inserted.merge_pc = pending.merge_pc;
        inserted.distance = pending.distance;
        inserted.reg_vec  = pending.reg_vec;
        inserted.conf     = '0;
        inserted.gen      = tbl[pending.set][insert_way].gen + 1'b1;
        if (hit) begin
          if (cfg.update_max && tbl[pending.set][insert_way].distance > pending.distance) begin
            inserted.distance = tbl[pending.set][insert_way].distance;
            seen_distance_kept++;
          end
          if (tbl[pending.set][insert_way].merge_pc == pending.merge_pc) begin
            inserted.conf = tbl[pending.set][insert_way].conf;
            if (inserted.conf != 0) seen_conf_kept++;
          end
        end
        // An insert that leaves the payload as it is writes nothing
        refresh = hit && tbl[pending.set][insert_way].merge_pc == inserted.merge_pc
            && tbl[pending.set][insert_way].distance == inserted.distance
            && tbl[pending.set][insert_way].reg_vec == inserted.reg_vec;
        if (last_change.insert && last_change.insert_set == pending.set) begin
          seen_insert_after_write++;
          if (refresh && last_change.insert_way == insert_way) seen_refresh_after_write++;
        end
        if (refresh) begin
          seen_refresh++;
        end else begin
          next_change.insert = 1'b1;
          next_change.insert_set = pending.set;
          next_change.insert_way = insert_way;
          next_change.insert_entry = '{
              valid: 1'b1,
              tag: inserted.tag,
              merge_pc: inserted.merge_pc,
              distance: inserted.distance,
              reg_vec: inserted.reg_vec,
              conf: inserted.conf,
              gen: inserted.gen
          };
        end
      end

      // Confidence from the outcomes found in the previous cycle
      for (int k = 0; k < MptSets * MptWays; k++) begin
        rises[k]   = 0;
        falls[k]   = 0;
        touched[k] = 1'b0;
      end
      foreach (outcomes[i]) begin
        model_outcome_t o = outcomes[i];
        int key = int'(o.set) * MptWays + int'(o.way);
        bit applied = tbl[o.set][o.way].valid && tbl[o.set][o.way].gen == o.gen;
        if (applied && next_change.insert && pending.set == o.set && insert_way == o.way) begin
          applied = 1'b0;
          seen_drop_insert++;
          next_change.drops_insert++;
        end else if (!applied) begin
          seen_drop_late_generation++;
          next_change.drops_stale++;
        end else if (refresh && pending.set == o.set && insert_way == o.way) begin
          seen_refresh_update++;
        end
        if (!applied) begin
          next_change.drops++;
        end else begin
          if (touched[key]) seen_two_on_one++;
          touched[key] = 1'b1;
          if (o.right) begin
            rises[key]++;
            next_change.ups++;
          end else begin
            falls[key]++;
            next_change.downs++;
          end
        end
      end
      for (int k = 0; k < MptSets * MptWays; k++) begin
        if (touched[k]) begin
          int level = int'(tbl[k/MptWays][k%MptWays].conf) + rises[k] - falls[k];
          if (level > 7) seen_saturate_high++;
          level = (level < 0) ? 0 : (level > 7) ? 7 : level;
          next_change.conf_key[next_change.conf_count] = k;
          next_change.conf_value[next_change.conf_count] = mpt_conf_t'(level);
          next_change.conf_count++;
        end
      end

      // Count the group of two cycles ago in every live entry whose way is still unwritten
      foreach (list[i]) begin
        model_list_t e = list[i];
        bit decided = 1'b0;
        if (!(tbl[e.set][e.way].valid && tbl[e.set][e.way].gen == e.gen)) begin
          seen_removed++;
          next_change.drops++;
          next_change.drops_stale++;
          continue;
        end
        for (int l = 0; l < RetireWidth && !decided; l++) begin
          if (count_group[l].valid && l > e.skip_to) begin
            e.counted++;
            if (count_group[l].pc == e.merge_pc && e.counted <= e.distance) begin
              decided = 1'b1;
              new_outcomes.push_back('{right: 1'b1, set: e.set, way: e.way, gen: e.gen});
              seen_right++;
            end else if (count_group[l].rd_valid && count_group[l].rd != 0
                         && !e.reg_vec[count_group[l].rd]) begin
              decided = 1'b1;
              new_outcomes.push_back('{right: 1'b0, set: e.set, way: e.way, gen: e.gen});
              seen_wrong_write++;
            end else if (e.counted >= e.distance) begin
              decided = 1'b1;
              new_outcomes.push_back('{right: 1'b0, set: e.set, way: e.way, gen: e.gen});
              seen_wrong_distance++;
            end
          end
        end
        if (!decided) begin
          e.skip_to = -1;
          kept.push_back(e);
        end else if (e.skip_to >= 0) begin
          seen_same_group++;
        end
      end

      // Allocate from the candidates of the previous cycle into entries free at its start
      free_entries = UpdateListEntries - list.size();
      if (free_entries == 0) seen_list_full++;
      allocated  = 0;
      candidates = 0;
      passed     = 0;
      for (int l = 0; l < RetireWidth; l++) begin
        model_cand_t c = cands[l];
        if (c.valid) begin
          candidates++;
          // The way is compared with the table a cycle early, then with the write since
          if (c.written || !c.match || (last_change.insert && last_change.insert_set == c.set
              && last_change.insert_way == c.way)) begin
            if (c.written && tbl[c.set][c.way].valid && tbl[c.set][c.way].gen == c.gen) begin
              seen_drop_marked++;
            end
            seen_drop_generation++;
            next_change.drops_stale++;
          end else begin
            passed++;
            if (passed > UpdateListAllocs) begin
              seen_drop_fifth++;
              next_change.drops_full++;
            end else if (allocated >= free_entries) begin
              seen_drop_full++;
              next_change.drops_full++;
            end else begin
              allocated++;
              kept.push_back('{merge_pc: tbl[c.set][c.way].merge_pc,
                             distance: int'(tbl[c.set][c.way].distance),
                             reg_vec: tbl[c.set][c.way].reg_vec, counted: 0, skip_to: l,
                             set: c.set, way: c.way, gen: c.gen});
            end
          end
        end
      end
      next_change.drops += candidates - allocated;
    end else if (list.size() != 0 || outcomes.size() != 0) begin
      seen_flush_live++;
    end

    // Update the state at the clock edge
    if (flush) begin
      for (int s = 0; s < MptSets; s++) begin
        for (int w = 0; w < MptWays; w++) tbl[s][w].valid = 1'b0;
      end
      list.delete();
      outcomes.delete();
      pending.valid = 1'b0;
      for (int l = 0; l < RetireWidth; l++) begin
        cands[l].valid       = 1'b0;
        alloc_group[l].valid = 1'b0;
        count_group[l].valid = 1'b0;
      end
    end else begin
      for (int j = 0; j < next_change.conf_count; j++) begin
        int k = next_change.conf_key[j];
        tbl[k/MptWays][k%MptWays].conf = next_change.conf_value[j];
      end
      if (next_change.insert) tbl[pending.set][insert_way] = inserted;
      list = kept;
      outcomes = new_outcomes;
      outcome_count += new_outcomes.size();
      count_group = alloc_group;
      for (int l = 0; l < RetireWidth; l++) begin
        alloc_group[l] = '{
            valid: retire[l].valid,
            pc: retire[l].pc,
            rd_valid: retire[l].rd_valid,
            rd: retire[l].rd
        };
        if (retire[l].valid) retirements++;
      end
      cands            = new_cands;
      pending.valid    = insert.valid;
      pending.set      = mpt_set_of(insert.br_pc);
      pending.tag      = mpt_tag_of(insert.br_pc);
      pending.merge_pc = insert.merge_pc;
      pending.distance = insert.distance;
      pending.reg_vec  = insert.reg_vec;
    end
    // Mark the records of the way written at the end of the previous cycle, then enqueue
    if (last_change.insert) begin
      for (int i = 0; i < FtqDepth; i++) begin
        for (int s = 0; s < NumSlots; s++) begin
          if (rec[i][s].used && rec[i][s].set == last_change.insert_set
              && rec[i][s].way == last_change.insert_way) begin
            rec[i][s].written = 1'b1;
          end
        end
      end
    end
    if (enq.valid && enq_ready) begin
      for (int s = 0; s < NumSlots; s++) begin
        rec[enq_idx][s] = '{
            used: enq.meta.mp[s].used,
            written: 1'b0,
            offset: enq.block.rec[s].offset,
            set: enq.meta.mp[s].set,
            way: enq.meta.mp[s].way,
            gen: enq.meta.mp[s].gen
        };
      end
    end
    last_change = next_change;
  endfunction

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  pc_t         branch_pc       [NumBranches];
  pc_t         merge_a         [NumBranches];
  pc_t         merge_b         [NumBranches];
  retire_t     stream          [          $];
  int unsigned next_idx;
  bit          full_rate;
  int unsigned lane_density;
  int unsigned insert_rate;
  int unsigned flush_rate;
  bit          long_hammocks;
  mp_insert_t  previous_insert;
  retire_t     deferred        [          $];
  int unsigned deferred_left   [          $];

  function automatic pc_t pc_in_set(input int unsigned set);
    pc_t pc = pc_t'({$urandom, $urandom}) & pc_t'(47'h0000_3fff_fffe);
    pc[4:0] = 5'(set) ^ pc[9:5];
    return pc;
  endfunction

  function automatic pc_t random_pc();
    return pc_t'({$urandom, $urandom}) & pc_t'(47'h0000_3fff_fffe);
  endfunction

  task automatic make_pool();
    int unsigned sets[HotSets];
    for (int s = 0; s < HotSets; s++) sets[s] = $urandom_range(MptSets - 1);
    for (int b = 0; b < NumBranches; b++) begin
      branch_pc[b] = pc_in_set(sets[b%HotSets]);
      merge_a[b]   = random_pc();
      merge_b[b]   = random_pc();
    end
  endtask

  function automatic void idle();
    flush        = 1'b0;
    lookup_valid = '0;
    lookup_pc    = '0;
    insert       = '0;
    enq          = '0;
    enq_ready    = 1'b1;
    enq_idx      = '0;
    retire       = '0;
  endfunction

  // Register vector with a given share of set bits out of 64
  function automatic reg_vec_t random_vec(input int unsigned density);
    reg_vec_t vec;
    for (int i = 0; i < RegVecWidth; i++) vec[i] = $urandom_range(63) < density;
    return vec;
  endfunction

  function automatic dist_t random_distance();
    int unsigned pick = $urandom_range(99);
    if (long_hammocks) return dist_t'($urandom_range(MergeWindow, 20));
    if (pick < 60) return dist_t'($urandom_range(12, 1));
    if (pick < 90) return dist_t'($urandom_range(MergeWindow, 13));
    if (pick < 95) return '0;
    return dist_t'($urandom_range(127, MergeWindow + 1));
  endfunction

  function automatic void random_insert();
    int unsigned b = $urandom_range(NumBranches - 1);
    mpt_way_t    way;
    insert.valid    = 1'b1;
    insert.br_pc    = ($urandom_range(9) == 0) ? random_pc() : branch_pc[b];
    insert.merge_pc = ($urandom_range(9) < 7) ? merge_a[b] : merge_b[b];
    insert.distance = random_distance();
    insert.reg_vec  = ($urandom_range(9) == 0 || long_hammocks) ? '1 : random_vec(48);

    // Find the same merge again for a third of the branches that hit
    if (model_hit(insert.br_pc, way) && $urandom_range(2) == 0) begin
      model_entry_t e = tbl[mpt_set_of(insert.br_pc)][way];
      insert.merge_pc = e.merge_pc;
      insert.reg_vec = e.reg_vec;
      insert.distance = (cfg.update_max && $urandom_range(1) == 0) ?
          dist_t'($urandom_range(e.distance)) : e.distance;
    end
  endfunction

  // Instruction between a branch and its merge point
  function automatic retire_t filler(input ftq_idx_t idx, input reg_vec_t vec);
    retire_t r = '0;
    int unsigned pick = $urandom_range(99);
    r.valid   = 1'b1;
    r.pc      = random_pc();
    r.ftq_idx = idx;
    if (pick < 75) begin
      int unsigned start = $urandom_range(RegVecWidth - 1);
      r.rd_valid = 1'b1;
      r.rd       = reg_idx_t'(start);
      for (int i = 0; i < RegVecWidth; i++) begin
        if (vec[(start+i)%RegVecWidth]) begin
          r.rd = reg_idx_t'((start + i) % RegVecWidth);
          break;
        end
      end
    end else if (pick < 88) begin
      r.rd_valid = 1'b0;
    end else if (pick < 94) begin
      r.rd_valid = 1'b1;
      r.rd       = '0;
    end else begin
      r.rd_valid = 1'b1;
      r.rd       = reg_idx_t'($urandom);
    end
    return r;
  endfunction

  // Queue one retirement, and any merge point that falls due behind it
  function automatic void push_stream(input retire_t r);
    stream.push_back(r);
    for (int i = deferred.size() - 1; i >= 0; i--) begin
      if (deferred_left[i] <= 1) begin
        stream.push_back(deferred[i]);
        deferred.delete(i);
        deferred_left.delete(i);
      end else begin
        deferred_left[i]--;
      end
    end
  endfunction

  // Enqueue a block of one or two pool branches and queue their retirements
  function automatic void enqueue_block();
    int unsigned count = long_hammocks ? 2 : $urandom_range(2, 1);
    int unsigned b[2];
    b[0] = $urandom_range(NumBranches - 1);
    b[1] = $urandom_range(NumBranches - 1);
    if (offset_of(branch_pc[b[1]]) == offset_of(branch_pc[b[0]])) count = 1;
    enq = '0;
    enq.valid = 1'b1;
    enq_idx = ftq_idx_t'(next_idx);
    next_idx = (next_idx + 1) % FtqDepth;
    for (int s = 0; s < NumSlots; s++) begin
      enq.block.rec[s].offset = offset_t'($urandom);
    end
    for (int s = 0; s < int'(count); s++) begin
      mpt_way_t    way;
      bit          hit = model_hit(branch_pc[b[s]], way);
      mpt_set_t    set = mpt_set_of(branch_pc[b[s]]);
      int unsigned pick = $urandom_range(99);
      int unsigned fill;
      pc_t         merge_pc = merge_a[b[s]];
      int          distance = 6;
      reg_vec_t    vec = '1;
      retire_t     r = '0;
      enq.block.rec[s].offset = offset_of(branch_pc[b[s]]);
      if (hit) begin
        enq.meta.mp[s] = '{used: pick < 92, set: set, way: way, gen: tbl[set][way].gen};
        if (pick >= 87 && pick < 92) enq.meta.mp[s].gen = tbl[set][way].gen + 1'b1;
        merge_pc = tbl[set][way].merge_pc;
        distance = int'(tbl[set][way].distance);
        vec      = tbl[set][way].reg_vec;
      end else if (pick < 20) begin
        enq.meta.mp[s] = '{
            used: 1'b1,
            set: set,
            way: mpt_way_t'($urandom),
            gen: mpt_gen_t'($urandom)
        };
      end
      // Branch, then instructions up to the merge point
      r.valid   = 1'b1;
      r.pc      = branch_pc[b[s]];
      r.ftq_idx = enq_idx;
      push_stream(r);
      if (long_hammocks) fill = $urandom_range(distance, distance / 2);
      else if (distance > 14 && $urandom_range(3) != 0) fill = $urandom_range(8);
      else fill = $urandom_range(distance + 1);
      if (long_hammocks) begin
        // Later blocks' instructions stand in for the hammock body, so hammocks overlap
        r = filler(enq_idx, vec);
        r.pc = merge_pc;
        deferred.push_back(r);
        deferred_left.push_back(fill);
        push_stream(filler(enq_idx, vec));
        push_stream(filler(enq_idx, vec));
        push_stream(filler(enq_idx, vec));
      end else begin
        for (int i = 0; i < int'(fill); i++) push_stream(filler(enq_idx, vec));
        if ($urandom_range(9) < 8) begin
          r = filler(enq_idx, vec);
          r.pc = merge_pc;
          push_stream(r);
        end
      end
    end
  endfunction

  // Random inputs for one cycle
  function automatic void random_cycle();
    idle();
    if (stream.size() < StreamHigh && (long_hammocks || $urandom_range(9) != 0)) enqueue_block();
    enq_ready = $urandom_range(19) != 0;
    if ($urandom_range(99) < insert_rate) random_insert();

    // Follow an insert with one into the same set, often the same branch and payload
    if (previous_insert.valid && $urandom_range(2) == 0) begin
      insert = previous_insert;
      if ($urandom_range(3) == 0)
        insert.br_pc = insert.br_pc ^ pc_t'(47'($urandom_range(7, 1)) << 10);
      else if ($urandom_range(3) == 0) insert.distance = random_distance();
    end
    previous_insert = insert;
    for (int p = 0; p < NumSlots; p++) begin
      lookup_valid[p] = $urandom_range(3) != 0;
      lookup_pc[p] = ($urandom_range(9) < 8) ? branch_pc[$urandom_range(NumBranches-1)] :
          random_pc();
    end
    for (int l = 0; l < RetireWidth; l++) begin
      if (full_rate || $urandom_range(99) < lane_density) begin
        if (stream.size() != 0) begin
          retire[l] = stream.pop_front();
        end else if (full_rate) begin
          retire[l] = filler(ftq_idx_t'($urandom), random_vec(32));
        end
      end
    end
    if (flush_rate != 0 && $urandom_range(flush_rate - 1) == 0) flush = 1'b1;
  endfunction

  // Check the outputs, advance the model with the inputs now set and wait for the next cycle
  task automatic tick();
    #1;
    if (rst_n) begin
      check_lookups();
      check_change();
      check_counts();
      check_tags();
      model_step();
    end
    @(negedge clk);
  endtask

  // -------------------------------------------------------------------------
  // Directed cases
  // -------------------------------------------------------------------------

  function automatic void enqueue_used(input ftq_idx_t idx, input pc_t pc, input int slot);
    mpt_way_t way;
    mpt_set_t set = mpt_set_of(pc);
    void'(model_hit(pc, way));
    enq = '0;
    enq.valid = 1'b1;
    enq_idx = idx;
    enq.block.rec[slot].offset = offset_of(pc);
    enq.block.rec[1-slot].offset = offset_of(pc) + 1'b1;
    enq.meta.mp[slot] = '{used: 1'b1, set: set, way: way, gen: tbl[set][way].gen};
  endfunction

  function automatic retire_t lane(input pc_t pc, input ftq_idx_t idx);
    retire_t r = '0;
    r.valid   = 1'b1;
    r.pc      = pc;
    r.ftq_idx = idx;
    return r;
  endfunction

  task automatic settle(input int unsigned n);
    repeat (n) begin
      idle();
      tick();
    end
  endtask

  task automatic insert_now(input pc_t br_pc, input pc_t merge_pc, input int distance,
                            input reg_vec_t vec);
    idle();
    insert = '{
        valid: 1'b1,
        br_pc: br_pc,
        merge_pc: merge_pc,
        distance: dist_t'(distance),
        reg_vec: vec
    };
    tick();
    settle(1);
  endtask

  task automatic expect_entry(input string what, input pc_t pc, input bit hit, input int way,
                              input int conf, input int gen, input int distance);
    idle();
    lookup_valid[0] = 1'b1;
    lookup_pc[0] = pc;
    #1;
    checks++;
    if (lookup[0].hit !== hit || (hit && (lookup[0].way !== mpt_way_t'(way)
        || lookup[0].conf !== mpt_conf_t'(conf) || lookup[0].gen !== mpt_gen_t'(gen)
        || lookup[0].distance !== dist_t'(distance)))) begin
      fail($sformatf(
           "%s: hit %b way %0d conf %0d gen %0d distance %0d, expected %b %0d %0d %0d %0d",
           what,
           lookup[0].hit,
           lookup[0].way,
           lookup[0].conf,
           lookup[0].gen,
           lookup[0].distance,
           hit,
           way,
           conf,
           gen,
           distance
           ));
    end
    tick();
  endtask

  // Enqueue a block for the branch, retire it with the merge point right behind, let it settle
  task automatic right_once(input pc_t pc, input pc_t merge_pc, input ftq_idx_t idx);
    idle();
    enqueue_used(idx, pc, 0);
    tick();
    idle();
    retire[0] = lane(pc, idx);
    retire[1] = lane(merge_pc, idx ^ 7'h40);
    tick();
    settle(4);
  endtask

  int unsigned counted[3];

  always @(posedge clk) begin
    if (rst_n) begin
      counted[0] <= counted[0] + int'(counts.update_drop);
      counted[1] <= counted[1] + int'(counts.mp_conf_up);
      counted[2] <= counted[2] + int'(counts.mp_conf_down);
    end
  end

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  pc_t         pc_a;
  pc_t         pc_b;
  pc_t         merge_1;
  pc_t         merge_2;
  reg_vec_t    alt_vec;
  pc_t         same_set          [MptWays+1];
  int unsigned cycles_run;
  int unsigned full_cycles;
  int unsigned start_retirements;
  int unsigned start_outcomes;
  int unsigned counted_before;
  int unsigned ups_before;
  pc_t         pc_u;
  pc_t         pc_v;
  pc_t         merge_u;
  mpt_gen_t    gen_before;
  int unsigned overload_cycles;
  int unsigned pulse_debt;
  int unsigned pulses;
  int unsigned expected_drops;

  initial begin
    cycle  = 0;
    checks = 0;
    cfg    = '0;
    idle();
    model_reset();
    make_pool();
    next_idx = 0;
    previous_insert = '0;
    long_hammocks = 1'b0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // An insert, lookups, an enqueue and a retirement in the first cycle after reset
    pc_a = pc_in_set(3);
    pc_b = pc_in_set(3) ^ pc_t'(47'h400_0000);
    merge_1 = pc_a + 47'h20;
    merge_2 = pc_a + 47'h40;
    alt_vec = ~reg_vec_t'(1 << 40);
    insert = '{valid: 1'b1, br_pc: pc_a, merge_pc: merge_1, distance: 7'd5, reg_vec: '1};
    lookup_valid = '1;
    lookup_pc[0] = pc_a;
    lookup_pc[1] = pc_b;
    enq.valid = 1'b1;
    enq_idx = 7'd1;
    enq.block.rec[0].offset = offset_of(pc_a);
    enq.meta.mp[0] = '{used: 1'b1, set: mpt_set_of(pc_a), way: '0, gen: '0};
    retire[0] = lane(pc_b, 7'd9);
    tick();
    expect_entry("insert not yet applied", pc_a, 1'b0, 0, 0, 0, 0);
    expect_entry("insert after reset", pc_a, 1'b1, 0, 0, 1, 5);
    $display("tb_mpt: access in the first cycle after reset");

    // Confidence rises once per right outcome
    for (int n = 1; n <= 3; n++) begin
      right_once(pc_a, merge_1, ftq_idx_t'(10 + n));
      expect_entry("right outcome", pc_a, 1'b1, 0, n, 1, 5);
    end
    if (counted[1] != 3) fail($sformatf("%0d mp_conf_up counted, expected 3", counted[1]));

    // Check that UPDATE_MAX keeps the larger distance, so the payload and generation stay, and
    // that an unchanged merge PC keeps confidence
    cfg.update_max = 1'b1;
    insert_now(pc_a, merge_1, 3, '1);
    expect_entry("update max", pc_a, 1'b1, 0, 3, 1, 5);
    cfg.update_max = 1'b0;
    insert_now(pc_a, merge_1, 3, '1);
    expect_entry("no update max", pc_a, 1'b1, 0, 3, 2, 3);
    insert_now(pc_a, merge_1, 3, '1);
    expect_entry("same payload", pc_a, 1'b1, 0, 3, 2, 3);
    insert_now(pc_a, merge_1, 3, alt_vec);
    expect_entry("new register vector", pc_a, 1'b1, 0, 3, 3, 3);
    insert_now(pc_a, merge_2, 4, '1);
    expect_entry("new merge PC", pc_a, 1'b1, 0, 0, 4, 4);
    $display("tb_mpt: insert rules");

    // A wrong outcome at zero stays at zero and still counts a fall
    idle();
    enqueue_used(7'd20, pc_a, 1);
    tick();
    idle();
    retire[0] = lane(pc_a, 7'd20);
    for (int l = 1; l < RetireWidth; l++) retire[l] = lane(merge_1 + 47'(l), 7'd21);
    tick();
    settle(4);
    expect_entry("wrong at zero", pc_a, 1'b1, 0, 0, 4, 4);
    if (counted[2] != 1) fail($sformatf("%0d mp_conf_down counted, expected 1", counted[2]));

    // Two right outcomes on one entry in one cycle give +2 in one write
    idle();
    enqueue_used(7'd30, pc_a, 0);
    tick();
    idle();
    enqueue_used(7'd31, pc_a, 0);
    tick();
    idle();
    retire[0] = lane(pc_a, 7'd30);
    retire[1] = lane(merge_2, 7'd100);
    retire[3] = lane(pc_a, 7'd31);
    retire[5] = lane(merge_2, 7'd100);
    tick();
    settle(4);
    expect_entry("two outcomes in one cycle", pc_a, 1'b1, 0, 2, 4, 4);

    // Meet an insert and a confidence update on one entry in one cycle, where the insert wins
    idle();
    enqueue_used(7'd32, pc_a, 0);
    tick();
    counted_before = counted[0];
    idle();
    retire[0] = lane(pc_a, 7'd32);
    retire[1] = lane(merge_2, 7'd100);
    tick();
    settle(1);
    insert_now(pc_a, merge_2, 4, alt_vec);
    settle(4);
    expect_entry("insert beats update", pc_a, 1'b1, 0, 2, 5, 4);
    if (counted[0] != counted_before + 1) fail("the dropped update was not counted");

    // Meet an insert of the same payload and a confidence update, where the update applies
    idle();
    enqueue_used(7'd34, pc_a, 0);
    tick();
    counted_before = counted[0];
    idle();
    retire[0] = lane(pc_a, 7'd34);
    retire[1] = lane(merge_2, 7'd100);
    tick();
    settle(1);
    insert_now(pc_a, merge_2, 4, alt_vec);
    settle(4);
    expect_entry("update beside a same-payload insert", pc_a, 1'b1, 0, 3, 5, 4);
    if (counted[0] != counted_before) fail("an update beside a same-payload insert was dropped");

    // A generation change between enqueue and retirement drops the candidate
    idle();
    enqueue_used(7'd33, pc_a, 0);
    tick();
    insert_now(pc_a, merge_2, 4, '1);
    settle(1);
    counted_before = counted[0];
    idle();
    retire[0] = lane(pc_a, 7'd33);
    retire[1] = lane(merge_2, 7'd100);
    tick();
    settle(4);
    expect_entry("stale generation", pc_a, 1'b1, 0, 3, 6, 4);
    if (counted[0] != counted_before + 1) fail("the stale candidate was not counted");
    $display("tb_mpt: same-cycle outcomes, insert against update, stale generation");

    // Check that the victim is the lowest invalid way, then the lowest confidence
    for (int w = 0; w <= MptWays; w++) same_set[w] = pc_in_set(9) ^ pc_t'(47'(w + 1) << 12);
    for (int w = 0; w < MptWays; w++) insert_now(same_set[w], merge_1 + 47'(w), 9, '1);
    settle(1);
    for (int w = 0; w < MptWays; w++) expect_entry("fill", same_set[w], 1'b1, w, 0, 1, 9);
    right_once(same_set[0], merge_1, 7'd40);
    right_once(same_set[2], merge_1 + 47'd2, 7'd41);
    right_once(same_set[3], merge_1 + 47'd3, 7'd42);
    insert_now(same_set[MptWays], merge_2, 9, '1);
    settle(1);
    expect_entry("victim by confidence", same_set[MptWays], 1'b1, 1, 0, 2, 9);
    expect_entry("other way kept", same_set[2], 1'b1, 2, 1, 1, 9);
    $display("tb_mpt: victim choice");

    // Present inserts of one branch in back-to-back cycles, then another tag of the same set
    // between two of them. Each insert must find the way written the cycle before.
    pc_u = pc_in_set(20);
    pc_v = pc_u ^ pc_t'(47'h1000);
    merge_u = pc_u + 47'h60;
    for (int k = 0; k < 3; k++) begin
      idle();
      insert = '{
          valid: 1'b1,
          br_pc: pc_u,
          merge_pc: merge_u + 47'(k),
          distance: 7'd8,
          reg_vec: '1
      };
      tick();
    end
    idle();
    insert = '{valid: 1'b1, br_pc: pc_v, merge_pc: merge_u, distance: 7'd8, reg_vec: '1};
    tick();
    idle();
    insert = '{valid: 1'b1, br_pc: pc_u, merge_pc: merge_u, distance: 7'd8, reg_vec: '1};
    tick();
    idle();
    insert = '{valid: 1'b1, br_pc: pc_v, merge_pc: merge_u, distance: 7'd8, reg_vec: '1};
    tick();
    settle(2);
    expect_entry("back-to-back inserts of one branch", pc_u, 1'b1, 0, 0, 4, 8);
    expect_entry("other tag beside them", pc_v, 1'b1, 1, 0, 1, 8);

    // Repeat the same branch with an insert cancelled by a flush in between
    idle();
    insert = '{
        valid: 1'b1,
        br_pc: pc_u,
        merge_pc: merge_u + 47'h8,
        distance: 7'd8,
        reg_vec: '1
    };
    tick();
    idle();
    flush  = 1'b1;
    insert = '{valid: 1'b1, br_pc: pc_u, merge_pc: merge_u + 47'h9, distance: 7'd8, reg_vec: '1};
    tick();
    idle();
    insert = '{
        valid: 1'b1,
        br_pc: pc_u,
        merge_pc: merge_u + 47'ha,
        distance: 7'd8,
        reg_vec: '1
    };
    tick();
    idle();
    insert = '{
        valid: 1'b1,
        br_pc: pc_u,
        merge_pc: merge_u + 47'hb,
        distance: 7'd8,
        reg_vec: '1
    };
    tick();
    settle(2);
    expect_entry("inserts after a flush", pc_u, 1'b1, 0, 0, 6, 8);
    expect_entry("other tag flushed", pc_v, 1'b0, 0, 0, 0, 0);
    $display("tb_mpt: one way per tag with back-to-back inserts of one branch");

    // Let an update-list entry wait while its way is written eight times, which brings the
    // generation back to the entry's own, then retire the merge point. The entry must have been
    // removed at the first write and counted as one drop.
    insert_now(pc_u, merge_u, 100, '1);
    settle(1);
    gen_before = tbl[mpt_set_of(pc_u)][0].gen;
    idle();
    enqueue_used(7'd60, pc_u, 0);
    tick();
    idle();
    retire[0] = lane(pc_u, 7'd60);
    tick();
    settle(3);
    if (list.size() != 1) fail($sformatf("%0d list entries wait, expected 1", list.size()));
    counted_before = counted[0];
    ups_before = counted[1];
    for (int k = 1; k <= 8; k++) insert_now(pc_u, (k == 8) ? merge_u : merge_u + 47'(k), 100, '1);
    settle(1);
    expect_entry("generation back after eight writes", pc_u, 1'b1, 0, 0, int'(gen_before), 100);
    idle();
    retire[0] = lane(merge_u, 7'd61);
    tick();
    settle(4);
    expect_entry("no outcome from a written way", pc_u, 1'b1, 0, 0, int'(gen_before), 100);
    insert_now(pc_u, merge_u + 47'h40, 100, '1);
    settle(4);
    if (counted[0] != counted_before + 1) begin
      fail($sformatf("%0d drops for the waiting entry, expected 1", counted[0] - counted_before));
    end
    if (counted[1] != ups_before) fail("a written way took a right outcome");
    if (list.size() != 0) fail("the waiting entry is still in the list");
    $display("tb_mpt: list entry removed at the first of nine writes to its way");

    // Let a record wait in the FTQ while its way is written eight times, then retire the branch
    // and its merge point. The candidate must fail the check although the generation matches.
    gen_before = tbl[mpt_set_of(pc_u)][0].gen;
    idle();
    enqueue_used(7'd62, pc_u, 0);
    tick();
    for (int k = 1; k <= 8; k++) insert_now(pc_u, merge_u + 47'(k + 16), 100, '1);
    settle(1);
    expect_entry("generation back for the record", pc_u, 1'b1, 0, 0, int'(gen_before), 100);
    counted_before = counted[0];
    ups_before = counted[1];
    idle();
    retire[0] = lane(pc_u, 7'd62);
    retire[1] = lane(merge_u + 47'd24, 7'd63);
    tick();
    settle(4);
    expect_entry("no allocation from a written record", pc_u, 1'b1, 0, 0, int'(gen_before), 100);
    if (counted[0] != counted_before + 1) fail("the written record's candidate was not dropped");
    if (counted[1] != ups_before) fail("a written record gave a right outcome");
    $display("tb_mpt: record marked by the writes to its way");

    // Flush with live list entries and an insert on its way
    idle();
    enqueue_used(7'd50, same_set[0], 0);
    tick();
    idle();
    retire[0] = lane(same_set[0], 7'd50);
    insert = '{valid: 1'b1, br_pc: pc_b, merge_pc: merge_1, distance: 7'd9, reg_vec: '1};
    tick();
    idle();
    flush = 1'b1;
    tick();
    settle(4);
    expect_entry("flushed", same_set[0], 1'b0, 0, 0, 0, 0);
    expect_entry("insert before flush dropped", pc_b, 1'b0, 0, 0, 0, 0);
    insert_now(same_set[0], merge_1, 9, '1);
    settle(1);
    expect_entry("generation survives flush", same_set[0], 1'b1, 0, 0, 2, 9);
    $display("tb_mpt: context flush");

    // Random traffic with gaps in the lanes, flushes and both distance policies
    insert_rate  = 12;
    lane_density = 70;
    flush_rate   = 3000;
    full_rate    = 1'b0;
    for (int n = 0; n < 30000; n++) begin
      if (n % 5000 == 0) cfg.update_max = $urandom_range(1);
      random_cycle();
      tick();
      if (n % 10000 == 9999) begin
        $display("tb_mpt: %0d random cycles, %0d outcomes, %0d checks", n + 1, outcome_count,
                 checks);
      end
    end

    // Reset in mid-traffic, then traffic again from the first cycle
    random_cycle();
    #2 rst_n = 1'b0;
    model_reset();
    stream.delete();
    deferred.delete();
    deferred_left.delete();
    @(negedge clk);
    idle();
    @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < 5000; n++) begin
      random_cycle();
      tick();
    end
    $display("tb_mpt: reset in mid-traffic");

    // Overload the drop count with eight stale candidates in every cycle, far past what a counter
    // of one pulse per cycle with at most 255 owed could carry
    for (int i = 0; i < RetireWidth; i++) begin
      idle();
      enqueue_used(ftq_idx_t'(80 + i), pc_u, 0);
      enq.meta.mp[0].gen = enq.meta.mp[0].gen + 1'b1;
      tick();
    end
    settle(2);
    counted_before = counted[0];
    overload_cycles = 1000;
    pulse_debt = 0;
    pulses = 0;
    for (int n = 0; n < int'(overload_cycles); n++) begin
      idle();
      for (int l = 0; l < RetireWidth; l++) retire[l] = lane(pc_u, ftq_idx_t'(80 + l));
      tick();
      if (n >= 1) begin
        pulse_debt = pulse_debt + counts.update_drop;
        if (pulse_debt > 255) pulse_debt = 255;
        if (pulse_debt != 0) begin
          pulses++;
          pulse_debt--;
        end
      end
    end
    settle(4);
    expected_drops = RetireWidth * overload_cycles;
    $display(
        "tb_mpt: overload: %0d drops counted in %0d cycles, %0d expected, %0d with one pulse per cycle and 255 owed",
        counted[0] - counted_before, overload_cycles, expected_drops, pulses + pulse_debt);
    if (counted[0] - counted_before != expected_drops) fail("drops lost under overload");
    if (pulses + pulse_debt >= expected_drops)
      fail("the overload stayed within one pulse per cycle");

    // Run eight retirements every cycle, first with short hammocks, then with long overlapping
    // ones that often fill the list
    insert_rate = 4;
    flush_rate  = 0;
    full_rate   = 1'b1;
    for (int phase = 0; phase < 2; phase++) begin
      long_hammocks = phase == 1;
      start_retirements = retirements;
      start_outcomes = outcome_count;
      full_cycles = 0;
      cycles_run = 10000;
      for (int n = 0; n < int'(cycles_run); n++) begin
        random_cycle();
        if (list.size() == UpdateListEntries) full_cycles++;
        tick();
      end
      $display("tb_mpt: %s hammocks: %0.2f retirements per cycle through the list over %0d cycles",
               long_hammocks ? "long" : "short",
               real'(retirements - start_retirements) / real'(cycles_run), cycles_run);
      $display("tb_mpt: %s hammocks: list full in %0.1f%% of cycles, %0d outcomes checked",
               long_hammocks ? "long" : "short", 100.0 * real'(full_cycles) / real'(cycles_run),
               outcome_count - start_outcomes);
      if (retirements - start_retirements != RetireWidth * cycles_run) begin
        fail("fewer than eight retirements per cycle were presented");
      end
      if (long_hammocks && full_cycles < cycles_run / 10) begin
        fail("the list was full in fewer than a tenth of the long-hammock cycles");
      end
    end
    settle(8);

    // Every rule must have been reached
    $display("tb_mpt: rights %0d, wrong by write %0d, wrong by distance %0d", seen_right,
             seen_wrong_write, seen_wrong_distance);
    $display(
        "tb_mpt: drops by generation %0d, full list %0d, fifth %0d, insert %0d, late generation %0d",
        seen_drop_generation, seen_drop_full, seen_drop_fifth, seen_drop_insert,
        seen_drop_late_generation);
    $display("tb_mpt: two outcomes on one entry %0d, saturated %0d, victim by confidence %0d",
             seen_two_on_one, seen_saturate_high, seen_victim_by_conf);
    $display("tb_mpt: confidence kept %0d, distance kept %0d, flush with live state %0d",
             seen_conf_kept, seen_distance_kept, seen_flush_live);
    $display("tb_mpt: same-payload inserts %0d, updates applied beside them %0d", seen_refresh,
             seen_refresh_update);
    $display("tb_mpt: decided in the allocating group %0d, allocation with the list full %0d",
             seen_same_group, seen_list_full);
    $display("tb_mpt: inserts into the set written the cycle before %0d, same payload %0d",
             seen_insert_after_write, seen_refresh_after_write);
    $display("tb_mpt: list entries removed %0d, candidates failed by their mark alone %0d",
             seen_removed, seen_drop_marked);
    $display("tb_mpt: totals from the event counts: %0d drops, %0d rises, %0d falls", totals[0],
             totals[1], totals[2]);
    if (seen_right == 0 || seen_wrong_write == 0 || seen_wrong_distance == 0
        || seen_drop_generation == 0 || seen_drop_full == 0 || seen_drop_fifth == 0
        || seen_drop_insert == 0 || seen_drop_late_generation == 0 || seen_two_on_one == 0
        || seen_saturate_high == 0 || seen_victim_by_conf == 0 || seen_conf_kept == 0
        || seen_distance_kept == 0 || seen_flush_live == 0 || seen_same_group == 0
        || seen_refresh == 0 || seen_refresh_update == 0
        || seen_insert_after_write == 0 || seen_refresh_after_write == 0
        || seen_list_full == 0 || seen_removed == 0 || seen_drop_marked == 0) begin
      fail("a rule was never reached");
    end

    $display("tb_mpt: %0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
