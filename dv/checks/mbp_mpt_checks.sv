// Merge-point table checks

module mbp_mpt_checks
  import mbp_pkg::*;
(
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               flush_i,
    input logic         [          MptSets-1:0][ MptWays-1:0] valid_q,
    input mpt_gen_t     [          MptSets-1:0][ MptWays-1:0] gen_q,
    input logic                                               insert_write,
    input mpt_set_t                                           insert_set,
    input mpt_way_t                                           insert_way,
    input ftq_enq_t                                           enq_i,
    input logic                                               enq_ready_i,
    input ftq_idx_t                                           enq_idx_i,
    input retire_t      [      RetireWidth-1:0]               retire_i,
    input logic         [         FtqDepth-1:0][NumSlots-1:0] used_q,
    input mpt_rec_t     [         FtqDepth-1:0][NumSlots-1:0] rec_q,
    input mp_meta_t     [      RetireWidth-1:0]               cand_q,
    input logic         [      RetireWidth-1:0]               check,
    input mpt_alloc_t   [ UpdateListAllocs-1:0]               alloc,
    input logic         [ UpdateListAllocs-1:0]               alloc_taken,
    input mp_meta_t     [UpdateListEntries-1:0]               list_target,
    input logic         [UpdateListEntries-1:0]               target_live,
    input mpt_outcome_t [UpdateListEntries-1:0]               outcome,
    input logic         [UpdateListEntries-1:0]               update_ok
);

  // Number every write to a way without bound, so that a payload is named by its write and
  // never by a value that repeats. A record whose way did not hold its generation at the
  // enqueue is one that no lookup makes, and it is not followed.
  int unsigned way_serial   [          MptSets] [ MptWays];
  int unsigned record_serial[         FtqDepth] [NumSlots];
  bit          record_real  [         FtqDepth] [NumSlots];
  int unsigned cand_serial_d[      RetireWidth];
  int unsigned cand_serial_q[      RetireWidth];
  bit          cand_real_d  [      RetireWidth];
  bit          cand_real_q  [      RetireWidth];
  int unsigned entry_serial [UpdateListEntries];
  bit          entry_real   [UpdateListEntries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (way_serial[s, w]) way_serial[s][w] <= 0;
    end else if (insert_write) begin
      way_serial[insert_set][insert_way] <= way_serial[insert_set][insert_way] + 1;
    end
  end

  // Name each recorded slot by the write its lookup saw
  always_ff @(posedge clk_i) begin
    if (enq_i.valid && enq_ready_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        record_serial[enq_idx_i][s] <= way_serial[enq_i.meta.mp[s].set][enq_i.meta.mp[s].way];
        record_real[enq_idx_i][s] <= valid_q[enq_i.meta.mp[s].set][enq_i.meta.mp[s].way]
            && gen_q[enq_i.meta.mp[s].set][enq_i.meta.mp[s].way] == enq_i.meta.mp[s].gen;
      end
    end
  end

  // Follow each candidate to its check, taking its slot by the unit's slot rule
  always_comb begin
    for (int l = 0; l < RetireWidth; l++) begin
      ftq_idx_t idx;
      idx = retire_i[l].ftq_idx;
      cand_serial_d[l] = 0;
      cand_real_d[l] = 1'b0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (retire_i[l].valid && used_q[idx][s] && rec_q[idx][s].offset == offset_of(
                retire_i[l].pc
            )) begin
          cand_serial_d[l] = record_serial[idx][s];
          cand_real_d[l]   = record_real[idx][s];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_serial_q <= cand_serial_d;
    cand_real_q   <= cand_real_d;
  end

  // Give the k-th taken port the k-th free entry, lowest first
  always_ff @(posedge clk_i) begin
    int k;
    k = 0;
    for (int e = 0; e < UpdateListEntries; e++) begin
      if (!list_target[e].used) begin
        if (k < UpdateListAllocs && alloc_taken[k]) begin
          entry_serial[e] <= cand_serial_q[alloc[k].lane];
          entry_real[e]   <= cand_real_q[alloc[k].lane];
        end
        k++;
      end
    end
  end

  for (genvar l = 0; l < RetireWidth; l++) begin : g_lane
    CandidateOfCurrentPayload_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        check[l] && cand_real_q[l] |-> way_serial[cand_q[l].set][cand_q[l].way] == cand_serial_q[l])
    else $error("assertion CandidateOfCurrentPayload_A failed");
  end

  for (genvar e = 0; e < UpdateListEntries; e++) begin : g_entry
    EntryOfCurrentPayload_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        list_target[e].used && target_live[e] && entry_real[e]
        |-> way_serial[list_target[e].set][list_target[e].way] == entry_serial[e])
    else $error("assertion EntryOfCurrentPayload_A failed");

    OutcomeOfCurrentPayload_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        update_ok[e] && entry_real[e] |-> way_serial[outcome[e].set][outcome[e].way] == entry_serial[e])
    else $error("assertion OutcomeOfCurrentPayload_A failed");
  end

endmodule
