// Merge-point table

`include "mbp_assert.svh"

module mbp_mpt
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_t cfg_i,
    input logic flush_i,

    // Lookup at s3
    input  logic       [NumSlots-1:0] lookup_valid_i,
    input  pc_t        [NumSlots-1:0] lookup_pc_i,
    output mp_lookup_t [NumSlots-1:0] lookup_o,

    // Merge insert from the wrong-path buffer
    input mp_insert_t insert_i,

    // FTQ enqueue
    input ftq_enq_t enq_i,
    input logic     enq_ready_i,
    input ftq_idx_t enq_idx_i,

    // Retirement
    input retire_t [RetireWidth-1:0] retire_i,

    output event_counts_t event_counts_o,
    output mpt_change_t   change_o
);

  localparam int unsigned OutcomeCountWidth = $clog2(UpdateListEntries + 1);

  typedef logic [MptLaneWidth-1:0] lane_idx_t;
  typedef logic [MptLaneWidth:0] lane_count_t;
  typedef logic [OutcomeCountWidth-1:0] outcome_count_t;
  typedef logic [MptSets-1:0][MptWays-1:0] way_bits_t;
  typedef mpt_gen_t [MptSets-1:0][MptWays-1:0] way_gens_t;

  // Way is valid and holds the recorded generation. The used bit of the record is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic way_holds(input way_bits_t valid, input way_gens_t gen,
                                     input mp_meta_t meta);
    return valid[meta.set][meta.way] && gen[meta.set][meta.way] == meta.gen;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Table
  logic         [          MptSets-1:0][ MptWays-1:0] valid_q;
  mpt_conf_t    [          MptSets-1:0][ MptWays-1:0] conf_q;
  mpt_gen_t     [          MptSets-1:0][ MptWays-1:0] gen_q;
  mpt_tag_t     [          MptSets-1:0][ MptWays-1:0] tag_q;
  pc_t          [          MptSets-1:0][ MptWays-1:0] merge_pc_q;
  dist_t        [          MptSets-1:0][ MptWays-1:0] distance_q;
  reg_vec_t     [          MptSets-1:0][ MptWays-1:0] reg_vec_q;

  // Per-FTQ-entry record
  logic         [         FtqDepth-1:0][NumSlots-1:0] used_q;
  logic         [         FtqDepth-1:0][NumSlots-1:0] written_q;
  logic         [         FtqDepth-1:0][NumSlots-1:0] live_q;
  mpt_rec_t     [         FtqDepth-1:0][NumSlots-1:0] rec_q;

  // Retirement pipeline
  mp_meta_t     [      RetireWidth-1:0]               cand_d;
  mp_meta_t     [      RetireWidth-1:0]               cand_q;
  logic         [      RetireWidth-1:0]               cand_written_d;
  logic         [      RetireWidth-1:0]               cand_written_q;
  logic         [      RetireWidth-1:0]               cand_live_d;
  logic         [      RetireWidth-1:0]               cand_live_q;
  mpt_lane_t    [      RetireWidth-1:0]               lane_d;
  mpt_lane_t    [      RetireWidth-1:0]               lane_q;
  logic         [      RetireWidth-1:0]               cand_match;
  logic         [      RetireWidth-1:0]               check;
  mpt_alloc_t   [ UpdateListAllocs-1:0]               alloc;
  logic         [ UpdateListAllocs-1:0]               alloc_taken;
  mpt_outcome_t [UpdateListEntries-1:0]               outcome;
  mp_meta_t     [UpdateListEntries-1:0]               list_target;
  logic         [UpdateListEntries-1:0]               target_live;
  logic         [UpdateListEntries-1:0]               removed;
  logic                                               inserted_q;
  mpt_set_t                                           inserted_set_q;
  mpt_way_t                                           inserted_way_q;
  logic                                               previous_q;
  mpt_set_t                                           previous_set_q;
  mpt_way_t                                           previous_way_q;
  mpt_gen_t                                           previous_gen_q;
  logic                                               flushed_q;
  logic                                               group_flushed_q;
  logic                                               mark_q;
  mpt_set_t                                           mark_set_q;
  mpt_way_t                                           mark_way_q;
  mpt_entry_t                                         inserted_entry_q;

  // Insert
  logic                                               insert_valid_q;
  mpt_set_t                                           insert_set_q;
  mpt_tag_t                                           insert_tag_q;
  pc_t                                                insert_merge_pc_q;
  dist_t                                              insert_distance_q;
  reg_vec_t                                           insert_reg_vec_q;
  logic                                               insert_apply;
  logic                                               insert_write;
  logic                                               insert_same;
  logic         [          MptWays-1:0]               port_hit;
  logic         [          MptWays-1:0]               port_fields_equal;
  logic         [          MptWays-1:0]               port_distance_equal;
  logic         [          MptWays-1:0]               port_distance_shorter;
  logic         [          MptWays-1:0]               port_hit_q;
  logic         [          MptWays-1:0]               port_fields_equal_q;
  logic         [          MptWays-1:0]               port_distance_equal_q;
  logic         [          MptWays-1:0]               port_distance_shorter_q;
  mpt_set_t                                           insert_set;
  mpt_tag_t                                           insert_tag;
  logic         [          MptWays-1:0]               insert_hit;
  mpt_way_t                                           insert_way;
  mpt_entry_t                                         insert_entry;

  // Confidence updates
  logic         [UpdateListEntries-1:0]               update_live;
  logic         [UpdateListEntries-1:0]               update_ok;
  logic         [UpdateListEntries-1:0]               update_lead;
  mpt_conf_t    [UpdateListEntries-1:0]               update_conf;

  // Events of the previous cycle
  logic         [      RetireWidth-1:0]               stale_cand_q;
  logic         [      RetireWidth-1:0]               passed_q;
  logic         [ UpdateListAllocs-1:0]               taken_q;
  logic         [UpdateListEntries-1:0]               stale_outcome_q;
  logic         [UpdateListEntries-1:0]               removed_q;
  logic         [UpdateListEntries-1:0]               clash_q;
  logic         [UpdateListEntries-1:0]               up_q;
  logic         [UpdateListEntries-1:0]               down_q;
  logic         [     MptDropWidth-1:0]               drops;
  logic         [     MptDropWidth-1:0]               drops_stale;
  logic         [     MptDropWidth-1:0]               drops_full;
  logic         [     MptDropWidth-1:0]               drops_insert;
  logic         [    MptCountWidth-1:0]               ups;
  logic         [    MptCountWidth-1:0]               downs;

  // Only the slot offsets and merge-point metadata of an enqueue are kept
  logic                                               unused_inputs;

  assign unused_inputs = ^{cfg_i, enq_i.block, enq_i.meta, enq_i.ckpt, enq_i.hint, retire_i};

  // -------------------------------------------------------------------------
  // Lookup
  // -------------------------------------------------------------------------

  // Compare the tag with every way and AND in the decoded set, so each entry has a one-hot
  // select and the payload does not wait for a set mux, a compare and a way mux in turn. A tag
  // sits in at most one valid way of a set, so the selects are ORed without a priority.
  for (genvar p = 0; p < NumSlots; p++) begin : g_lookup
    mpt_tag_t                            tag;
    logic     [MptSets-1:0]              set_select;
    logic     [MptSets-1:0][MptWays-1:0] match;
    logic     [MptSets-1:0][MptWays-1:0] select;
    logic     [MptSets-1:0]              set_hit;
    logic     [MptWays-1:0]              hit;

    always_comb begin
      tag = mpt_tag_of(lookup_pc_i[p]);
      hit = '0;
      for (int unsigned s = 0; s < MptSets; s++) begin
        set_select[s] = lookup_valid_i[p] && mpt_set_of(lookup_pc_i[p]) == mpt_set_t'(s);
        for (int unsigned w = 0; w < MptWays; w++) begin
          match[s][w]  = valid_q[s][w] && tag_q[s][w] == tag;
          select[s][w] = set_select[s] && match[s][w];
        end
        // Take the hit from an OR per set, away from the selects that drive every payload bit
        set_hit[s] = set_select[s] && match[s] != '0;
        hit = hit | select[s];
      end
    end

    always_comb begin
      mp_lookup_t entry;
      lookup_o[p] = '0;
      for (int unsigned s = 0; s < MptSets; s++) begin
        for (int unsigned w = 0; w < MptWays; w++) begin
          entry          = '0;
          entry.way      = mpt_way_t'(w);
          entry.merge_pc = merge_pc_q[s][w];
          entry.distance = distance_q[s][w];
          entry.reg_vec  = reg_vec_q[s][w];
          entry.conf     = conf_q[s][w];
          entry.gen      = gen_q[s][w];
          lookup_o[p]    = lookup_o[p] | (select[s][w] ? entry : '0);
        end
      end
      lookup_o[p].hit = set_hit != '0;
    end

    `MBP_ASSERT(OneWayHits, $onehot0(hit), clk_i, rst_ni)
  end

  // -------------------------------------------------------------------------
  // Insert
  // -------------------------------------------------------------------------

  // Register the insert, with its set and tag, to keep the port off the table's write paths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_valid_q <= 1'b0;
    end else begin
      insert_valid_q <= insert_i.valid && !flush_i;
    end
  end

  // Compare the payload with the ways of its set as the port presents it. Only an insert written
  // in between can change those ways, and that case is taken from the written entry below.
  always_comb begin
    mpt_set_t set;
    mpt_tag_t tag;
    set = mpt_set_of(insert_i.br_pc);
    tag = mpt_tag_of(insert_i.br_pc);
    for (int unsigned w = 0; w < MptWays; w++) begin
      port_hit[w] = valid_q[set][w] && tag_q[set][w] == tag;
      port_fields_equal[w] = merge_pc_q[set][w] == insert_i.merge_pc
          && reg_vec_q[set][w] == insert_i.reg_vec;
      port_distance_equal[w] = distance_q[set][w] == insert_i.distance;
      port_distance_shorter[w] = insert_i.distance < distance_q[set][w];
    end
  end

  always_ff @(posedge clk_i) begin
    insert_set_q            <= mpt_set_of(insert_i.br_pc);
    insert_tag_q            <= mpt_tag_of(insert_i.br_pc);
    insert_merge_pc_q       <= insert_i.merge_pc;
    insert_distance_q       <= insert_i.distance;
    insert_reg_vec_q        <= insert_i.reg_vec;
    port_hit_q              <= port_hit;
    port_fields_equal_q     <= port_fields_equal;
    port_distance_equal_q   <= port_distance_equal;
    port_distance_shorter_q <= port_distance_shorter;
  end

  // Find the hitting way, or else the victim. Every way is compared in parallel and the result
  // is one-hot, so the new entry does not wait for the victim choice.
  always_comb begin
    logic [MptWays-1:0] invalid;
    logic [MptWays-1:0] first_invalid;
    logic [MptWays-1:0] least;
    logic [MptWays-1:0] target;

    insert_set   = insert_set_q;
    insert_tag   = insert_tag_q;
    insert_apply = insert_valid_q && !flush_i;

    for (int unsigned w = 0; w < MptWays; w++) begin
      insert_hit[w] = valid_q[insert_set][w] && tag_q[insert_set][w] == insert_tag;
      invalid[w]    = !valid_q[insert_set][w];
    end

    // Lowest invalid way, else lowest confidence with the lowest way on ties
    for (int unsigned w = 0; w < MptWays; w++) begin
      first_invalid[w] = invalid[w];
      least[w]         = 1'b1;
      for (int unsigned v = 0; v < MptWays; v++) begin
        if (v < w) begin
          if (invalid[v]) first_invalid[w] = 1'b0;
          if (conf_q[insert_set][v] <= conf_q[insert_set][w]) least[w] = 1'b0;
        end else if (v > w) begin
          if (conf_q[insert_set][v] < conf_q[insert_set][w]) least[w] = 1'b0;
        end
      end
    end
    if (insert_hit != '0) target = insert_hit;
    else if (invalid != '0) target = first_invalid;
    else target = least;

    // Build the new entry
    insert_way            = '0;
    insert_entry          = '0;
    insert_entry.valid    = 1'b1;
    insert_entry.tag      = insert_tag;
    insert_entry.merge_pc = insert_merge_pc_q;
    insert_entry.distance = insert_distance_q;
    insert_entry.reg_vec  = insert_reg_vec_q;
    for (int unsigned w = 0; w < MptWays; w++) begin
      if (target[w]) begin
        insert_way       = mpt_way_t'(w);
        insert_entry.gen = gen_q[insert_set][w] + mpt_gen_t'(1);
      end
      if (insert_hit[w] && cfg_i.update_max && distance_q[insert_set][w] > insert_distance_q) begin
        insert_entry.distance = distance_q[insert_set][w];
      end
      if (insert_hit[w] && merge_pc_q[insert_set][w] == insert_merge_pc_q) begin
        insert_entry.conf = conf_q[insert_set][w];
      end
    end

  end

  // Leave the way alone when the insert would rewrite its own payload. The generation then
  // stays, so the hints and list entries made from that payload are still checked against it.
  always_comb begin
    logic prior_in_set;
    logic prior_same_tag;
    logic prior_evicts;
    logic prior_distance_kept;

    prior_in_set = inserted_q && inserted_set_q == insert_set_q;
    prior_same_tag = prior_in_set && inserted_entry_q.tag == insert_tag_q;
    prior_evicts = prior_in_set && !prior_same_tag && port_hit_q[inserted_way_q];
    prior_distance_kept = inserted_entry_q.distance == insert_distance_q
        || (cfg_i.update_max && insert_distance_q < inserted_entry_q.distance);

    if (prior_same_tag) begin
      insert_same = inserted_entry_q.merge_pc == insert_merge_pc_q
          && inserted_entry_q.reg_vec == insert_reg_vec_q && prior_distance_kept;
    end else begin
      insert_same = !prior_evicts && (port_hit_q & port_fields_equal_q
          & (port_distance_equal_q | (cfg_i.update_max ? port_distance_shorter_q : '0))) != '0;
    end
    insert_write = insert_apply && !insert_same;
  end

  // -------------------------------------------------------------------------
  // Record of each FTQ entry's merge-point slots
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < FtqDepth; i++) begin
        for (int unsigned s = 0; s < NumSlots; s++) used_q[i][s] <= 1'b0;
      end
    end else if (enq_i.valid && enq_ready_i) begin
      for (int unsigned s = 0; s < NumSlots; s++) used_q[enq_idx_i][s] <= enq_i.meta.mp[s].used;
    end
  end

  // Keep a copy of the written way for the 256 record compares, away from the allocation path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q     <= 1'b0;
      mark_set_q <= '0;
      mark_way_q <= '0;
    end else begin
      mark_q     <= insert_write;
      mark_set_q <= insert_set;
      mark_way_q <= insert_way;
    end
  end

  // Mark the recorded slots of the way written in the previous cycle. The generation alone
  // repeats after eight writes, and a record can wait in the FTQ far longer than that. A record
  // written in this cycle was looked up after the write and keeps a clear mark.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int unsigned i = 0; i < FtqDepth; i++) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          if (enq_i.valid && enq_ready_i && enq_idx_i == ftq_idx_t'(i)) begin
            written_q[i][s] <= 1'b0;
          end else if (mark_q && used_q[i][s] && rec_q[i][s].mp.set == mark_set_q
              && rec_q[i][s].mp.way == mark_way_q) begin
            written_q[i][s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_i.valid && enq_ready_i) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        rec_q[enq_idx_i][s].offset <= enq_i.block.rec[s].offset;
        rec_q[enq_idx_i][s].mp     <= enq_i.meta.mp[s];
      end
    end
  end

  // Keep the last enqueue's slots to compare them with the table in the next cycle
  logic                    enqueued_q;
  ftq_idx_t                enqueued_idx_q;
  mp_meta_t [NumSlots-1:0] enqueued_mp_q;
  logic     [NumSlots-1:0] enqueued_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enqueued_q <= 1'b0;
    end else begin
      enqueued_q <= enq_i.valid && enq_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    enqueued_idx_q <= enq_idx_i;
    enqueued_mp_q  <= enq_i.meta.mp;
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      enqueued_live[s] = way_holds(valid_q, gen_q, enqueued_mp_q[s]);
    end
  end

  // Track whether each recorded slot still matches its way. The compare is made in the cycle
  // after the enqueue, and a later flush clears the bit. Writes to the way are left to the mark
  // and to the check, so the bit never waits for the table read of a retiring lane.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (flushed_q) begin
      live_q <= '0;
    end else if (enqueued_q) begin
      live_q[enqueued_idx_q] <= enqueued_live;
    end
  end

  // -------------------------------------------------------------------------
  // Retirement: candidates, check and allocation
  // -------------------------------------------------------------------------

  // Find retiring branches that used the table, slot 0 first
  always_comb begin
    for (int unsigned l = 0; l < RetireWidth; l++) begin
      ftq_idx_t idx;
      idx               = retire_i[l].ftq_idx;
      cand_d[l]         = '0;
      cand_written_d[l] = 1'b0;
      cand_live_d[l]    = 1'b0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (retire_i[l].valid && used_q[idx][s] && rec_q[idx][s].offset == offset_of(
                retire_i[l].pc
            )) begin
          cand_d[l] = rec_q[idx][s].mp;
          cand_d[l].used = 1'b1;
          cand_written_d[l] = written_q[idx][s];
          cand_live_d[l] = enqueued_q && idx == enqueued_idx_q ? enqueued_live[s] : live_q[idx][s];
        end
      end
      lane_d[l].valid = retire_i[l].valid;
      lane_d[l].pc = retire_i[l].pc;
      lane_d[l].rd_valid = retire_i[l].rd_valid;
      lane_d[l].rd = retire_i[l].rd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q         <= '0;
      cand_written_q <= '0;
      cand_live_q    <= '0;
      lane_q         <= '0;
    end else if (flush_i) begin
      cand_q         <= '0;
      cand_written_q <= '0;
      cand_live_q    <= '0;
      lane_q         <= '0;
    end else begin
      cand_q         <= cand_d;
      cand_written_q <= cand_written_d;
      cand_live_q    <= cand_live_d;
      lane_q         <= lane_d;
    end
  end

  // Keep the write and the flush of the cycle before the group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q      <= 1'b0;
      previous_set_q  <= '0;
      previous_way_q  <= '0;
      previous_gen_q  <= '0;
      flushed_q       <= 1'b0;
      group_flushed_q <= 1'b0;
    end else begin
      previous_q      <= inserted_q;
      previous_set_q  <= inserted_set_q;
      previous_way_q  <= inserted_way_q;
      previous_gen_q  <= inserted_entry_q.gen;
      flushed_q       <= flush_i;
      group_flushed_q <= flushed_q;
    end
  end

  // Check each candidate and give the first four ports. The way is valid with the recorded
  // generation at the start of the group's cycle when the record still matched it after the
  // flushes up to two cycles before, or when the write of the cycle before gave it that
  // generation. Comparing here keeps the table read off the retire port.
  always_comb begin
    lane_count_t rank;
    rank  = '0;
    alloc = '0;
    for (int unsigned l = 0; l < RetireWidth; l++) begin
      if (previous_q && previous_set_q == cand_q[l].set && previous_way_q == cand_q[l].way) begin
        cand_match[l] = previous_gen_q == cand_q[l].gen;
      end else begin
        cand_match[l] = cand_live_q[l] && !group_flushed_q;
      end
      check[l] = cand_q[l].used && !cand_written_q[l] && cand_match[l]
          && !(inserted_q && inserted_set_q == cand_q[l].set && inserted_way_q == cand_q[l].way);
      for (int unsigned k = 0; k < UpdateListAllocs; k++) begin
        if (check[l] && rank == lane_count_t'(k)) begin
          alloc[k].valid = 1'b1;
          alloc[k].lane  = lane_idx_t'(l);
          alloc[k].set   = cand_q[l].set;
          alloc[k].way   = cand_q[l].way;
          alloc[k].gen   = cand_q[l].gen;
        end
      end
      rank = rank + lane_count_t'(check[l]);
    end
    for (int unsigned k = 0; k < UpdateListAllocs; k++) begin
      alloc[k].merge_pc = merge_pc_q[alloc[k].set][alloc[k].way];
      alloc[k].distance = distance_q[alloc[k].set][alloc[k].way];
      alloc[k].reg_vec  = reg_vec_q[alloc[k].set][alloc[k].way];
    end
  end

  mbp_mpt_ulist u_ulist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .alloc_i      (alloc),
      .group_i      (lane_q),
      .alloc_taken_o(alloc_taken),
      .target_o     (list_target),
      .target_live_i(target_live),
      .outcome_o    (outcome)
  );

  // Check every entry's way in every cycle and remove the entry once the way is written. A way
  // takes at most one write per cycle, so the generation compare sees each write. Applying an
  // outcome then needs only the insert made in the counting cycle.
  always_comb begin
    for (int unsigned e = 0; e < UpdateListEntries; e++) begin
      target_live[e] = way_holds(valid_q, gen_q, list_target[e]);
      removed[e] = list_target[e].used && !target_live[e];
    end
  end

  // Keep the entry written in each cycle, zero without a write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inserted_q       <= 1'b0;
      inserted_set_q   <= '0;
      inserted_way_q   <= '0;
      inserted_entry_q <= '0;
    end else if (insert_write) begin
      inserted_q       <= 1'b1;
      inserted_set_q   <= insert_set;
      inserted_way_q   <= insert_way;
      inserted_entry_q <= insert_entry;
    end else begin
      inserted_q       <= 1'b0;
      inserted_set_q   <= '0;
      inserted_way_q   <= '0;
      inserted_entry_q <= '0;
    end
  end

  // -------------------------------------------------------------------------
  // Confidence updates from the outcomes
  // -------------------------------------------------------------------------

  // Drop outcomes whose entry changed. An insert that writes its way, or a flush, drops every
  // outcome on it, so the sums leave both out and their own writes override the sums. This keeps
  // the victim choice, the payload compare and the flush input off the summing path.
  always_comb begin
    for (int unsigned i = 0; i < UpdateListEntries; i++) begin
      update_live[i] = outcome[i].valid
          && !(inserted_q && inserted_set_q == outcome[i].set && inserted_way_q == outcome[i].way);
      update_ok[i] = update_live[i] && !(insert_valid_q && !insert_same
          && insert_set == outcome[i].set && insert_way == outcome[i].way);
    end
  end

  // Sum the outcomes on one entry and let the lowest list entry write the result
  for (genvar i = 0; i < UpdateListEntries; i++) begin : g_update
    localparam logic [UpdateListEntries-1:0] Below = UpdateListEntries'((1 << i) - 1);

    logic           [UpdateListEntries-1:0] same;
    outcome_count_t                         rises;
    outcome_count_t                         falls;
    logic signed    [     MptConfWidth+1:0] level;

    always_comb begin
      rises = '0;
      falls = '0;
      for (int unsigned j = 0; j < UpdateListEntries; j++) begin
        same[j] = update_live[j] && outcome[j].set == outcome[i].set
            && outcome[j].way == outcome[i].way;
        rises = rises + outcome_count_t'(same[j] && outcome[j].right);
        falls = falls + outcome_count_t'(same[j] && !outcome[j].right);
      end
      update_lead[i] = update_live[i] && (same & Below) == '0;
      level = $signed({2'b00, conf_q[outcome[i].set][outcome[i].way]}) + $signed({1'b0, rises}) -
          $signed({1'b0, falls});
      if (level < 0) update_conf[i] = '0;
      else if (level > $signed((MptConfWidth + 2)'((1 << MptConfWidth) - 1))) update_conf[i] = '1;
      else update_conf[i] = mpt_conf_t'(level);
    end
  end

  // -------------------------------------------------------------------------
  // Table state
  // -------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < MptSets; s++) begin
        for (int unsigned w = 0; w < MptWays; w++) begin
          valid_q[s][w] <= 1'b0;
          conf_q[s][w]  <= '0;
          gen_q[s][w]   <= '0;
        end
      end
    end else if (flush_i) begin
      for (int unsigned s = 0; s < MptSets; s++) begin
        for (int unsigned w = 0; w < MptWays; w++) valid_q[s][w] <= 1'b0;
      end
    end else begin
      for (int unsigned i = 0; i < UpdateListEntries; i++) begin
        if (update_lead[i]) conf_q[outcome[i].set][outcome[i].way] <= update_conf[i];
      end
      // The insert comes last, so it overrides a confidence write to its entry
      if (insert_write) begin
        valid_q[insert_set][insert_way] <= 1'b1;
        conf_q[insert_set][insert_way]  <= insert_entry.conf;
        gen_q[insert_set][insert_way]   <= insert_entry.gen;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_write) begin
      tag_q[insert_set][insert_way]      <= insert_entry.tag;
      merge_pc_q[insert_set][insert_way] <= insert_entry.merge_pc;
      distance_q[insert_set][insert_way] <= insert_entry.distance;
      reg_vec_q[insert_set][insert_way]  <= insert_entry.reg_vec;
    end
  end

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------

  // Register each drop, rise and fall of the cycle on its own bit and count them in the next
  // cycle, which keeps the sums off the allocation and payload-compare paths. A flush cycle
  // counts none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_cand_q    <= '0;
      passed_q        <= '0;
      taken_q         <= '0;
      stale_outcome_q <= '0;
      removed_q       <= '0;
      clash_q         <= '0;
      up_q            <= '0;
      down_q          <= '0;
    end else begin
      for (int unsigned l = 0; l < RetireWidth; l++) begin
        stale_cand_q[l] <= cand_q[l].used && !check[l] && !flush_i;
        passed_q[l]     <= check[l] && !flush_i;
      end
      taken_q <= flush_i ? '0 : alloc_taken;
      for (int unsigned i = 0; i < UpdateListEntries; i++) begin
        stale_outcome_q[i] <= outcome[i].valid && !update_live[i] && !flush_i;
        removed_q[i]       <= removed[i] && !flush_i;
        clash_q[i]         <= update_live[i] && !update_ok[i] && !flush_i;
        up_q[i]            <= update_ok[i] && outcome[i].right && !flush_i;
        down_q[i]          <= update_ok[i] && !outcome[i].right && !flush_i;
      end
    end
  end

  always_comb begin
    drops_stale  = '0;
    drops_full   = '0;
    drops_insert = '0;
    ups          = '0;
    downs        = '0;
    for (int unsigned l = 0; l < RetireWidth; l++) begin
      drops_stale = drops_stale + MptDropWidth'(stale_cand_q[l]);
      drops_full  = drops_full + MptDropWidth'(passed_q[l]);
    end
    for (int unsigned k = 0; k < UpdateListAllocs; k++) begin
      drops_full = drops_full - MptDropWidth'(taken_q[k]);
    end
    for (int unsigned i = 0; i < UpdateListEntries; i++) begin
      drops_stale  = drops_stale + MptDropWidth'(stale_outcome_q[i]) + MptDropWidth'(removed_q[i]);
      drops_insert = drops_insert + MptDropWidth'(clash_q[i]);
      ups          = ups + MptCountWidth'(up_q[i]);
      downs        = downs + MptCountWidth'(down_q[i]);
    end
    drops = drops_stale + drops_full + drops_insert;
  end

  // Pass the counts on whole, so the counters stay exact at any rate
  always_comb begin
    event_counts_o              = '0;
    event_counts_o.update_drop  = drops;
    event_counts_o.mp_conf_up   = ups;
    event_counts_o.mp_conf_down = downs;
  end

  // Show the table changes of each cycle to the reference model in the next cycle
  mpt_change_t change_d;
  mpt_change_t change_q;

  always_comb begin
    change_d       = '0;
    change_d.flush = flush_i;
    for (int unsigned i = 0; i < UpdateListEntries; i++) begin
      change_d.conf_wr[i].valid = update_lead[i] && update_ok[i] && !flush_i;
      change_d.conf_wr[i].set   = outcome[i].set;
      change_d.conf_wr[i].way   = outcome[i].way;
      change_d.conf_wr[i].conf  = update_conf[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= '0;
    end else begin
      change_q <= change_d;
    end
  end

  // Add the insert and the counts of the same cycle from their own registers
  always_comb begin
    change_o              = change_q;
    change_o.insert       = inserted_q;
    change_o.insert_set   = inserted_set_q;
    change_o.insert_way   = inserted_way_q;
    change_o.insert_entry = inserted_entry_q;
    change_o.drops        = drops;
    change_o.ups          = ups;
    change_o.downs        = downs;
    change_o.drops_stale  = drops_stale;
    change_o.drops_full   = drops_full;
    change_o.drops_insert = drops_insert;
  end

  // -------------------------------------------------------------------------
  // Checks
  // -------------------------------------------------------------------------

  logic     update_on_insert;
  logic     direct_same;
  logic     check_insert_q;
  mpt_set_t check_set_q;
  mpt_way_t check_way_q;
  mpt_gen_t check_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_insert_q <= 1'b0;
    end else begin
      check_insert_q <= insert_write;
    end
  end

  assign update_on_insert = outcome[0].set == insert_set && outcome[0].way == insert_way;

  // Compare the payload with the table in the applying cycle, against the port's compare
  always_comb begin
    direct_same = 1'b0;
    for (int unsigned w = 0; w < MptWays; w++) begin
      if (insert_hit[w] && merge_pc_q[insert_set][w] == insert_merge_pc_q
          && distance_q[insert_set][w] == insert_entry.distance
          && reg_vec_q[insert_set][w] == insert_reg_vec_q) begin
        direct_same = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    check_set_q <= insert_set;
    check_way_q <= insert_way;
    check_gen_q <= gen_q[insert_set][insert_way] + mpt_gen_t'(1);
  end

  `MBP_ASSERT_INIT(SetsMatchWidth, MptSets == 2 ** MptSetWidth)
  `MBP_ASSERT_INIT(WaysMatchWidth, MptWays == 2 ** MptWayWidth)
  `MBP_ASSERT_INIT(DropsFit, 2 * RetireWidth < 2 ** MptDropWidth)
  `MBP_ASSERT_KNOWN(FlushKnown, flush_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(InsertValidKnown, insert_i.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(EnqKnown, enq_i.valid && enq_ready_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(RetireValidKnown, lane_d[0].valid, clk_i, rst_ni)
  `MBP_ASSERT(InsertKnown, insert_i.valid |-> !$isunknown(insert_i), clk_i, rst_ni)
  `MBP_ASSERT(EnqIdxKnown, enq_i.valid && enq_ready_i |-> !$isunknown(enq_idx_i), clk_i, rst_ni)
  `MBP_ASSERT(InsertHitsOneWay, $onehot0(insert_hit), clk_i, rst_ni)
  `MBP_ASSERT(InsertAdvancesGen, check_insert_q |-> gen_q[check_set_q][check_way_q] == check_gen_q,
              clk_i, rst_ni)
  `MBP_ASSERT(DropsNotNegative, drops <= MptDropWidth'(2 * RetireWidth), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(CountsKnown, event_counts_o, clk_i, rst_ni)
  `MBP_COVER(InsertMeetsUpdate, insert_apply && (outcome[0].valid || outcome[1].valid), clk_i,
             rst_ni)
  `MBP_ASSERT(SameAsTable, insert_apply |-> insert_same == direct_same, clk_i, rst_ni)
  `MBP_COVER(InsertLeavesPayload, insert_apply && insert_same, clk_i, rst_ni)
  `MBP_COVER(RefreshMeetsUpdate, insert_apply && insert_same && update_ok[0] && update_on_insert,
             clk_i, rst_ni)
  `MBP_COVER(TwoOutcomesOneEntry, update_ok[0] && update_ok[1] && !update_lead[1], clk_i, rst_ni)

  // A branch's merge-point state sits in one way of its set
  for (genvar s = 0; s < MptSets; s++) begin : g_set_check
    logic [MptWays-1:0][MptWays-1:0] twin;
    for (genvar w = 0; w < MptWays; w++) begin : g_way
      for (genvar v = 0; v < MptWays; v++) begin : g_other
        assign twin[w][v] = w < v && valid_q[s][w] && valid_q[s][v] && tag_q[s][w] == tag_q[s][v];
      end
    end
    `MBP_ASSERT_NEVER(TagInTwoWays, twin != '0, clk_i, rst_ni)
  end

  for (genvar l = 0; l < RetireWidth; l++) begin : g_lane_check
    logic table_match;
    logic split_match;

    // Compare the split check with a direct read of the table in the retire cycle
    always_comb begin
      table_match = way_holds(valid_q, gen_q, cand_d[l]);
      if (inserted_q && inserted_set_q == cand_d[l].set && inserted_way_q == cand_d[l].way) begin
        split_match = inserted_entry_q.gen == cand_d[l].gen;
      end else begin
        split_match = cand_live_d[l] && !flushed_q;
      end
    end

    `MBP_ASSERT_KNOWN(LaneValidKnown, retire_i[l].valid, clk_i, rst_ni)
    `MBP_ASSERT(RetireKnown,
                retire_i[l].valid |-> !$isunknown({retire_i[l].pc, retire_i[l].ftq_idx}), clk_i,
                rst_ni)
    `MBP_ASSERT(SplitCheckMatchesTable,
                cand_d[l].used && !cand_written_d[l] |-> split_match == table_match, clk_i, rst_ni)
  end

endmodule
