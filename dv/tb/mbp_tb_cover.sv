// Test plan cover points

`include "mbp_assert.svh"

module mbp_tb_cover
  import mbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             fetch_valid_i,
    input logic                             fetch_ready_i,
    input fetch_target_t                    fetch_i,
    input logic                             pf_valid_i,
    input logic                             pf_ready_i,
    input prefetch_t                        pf_i,
    input predecode_t                       predecode_i,
    input resolve_t      [ResolveWidth-1:0] resolve_i,
    input retire_t       [ RetireWidth-1:0] retire_i,
    input mp_stream_t                       mp_stream_i,
    input be_redirect_t                     be_redirect_i,
    input events_t                          events_i,

    input lookup_req_t lookup_i,
    input logic        ftq_enq_ready_i,
    input logic        train_idle_i,
    input logic        context_flush_i,
    input logic        vpc_active_i,
    input mp_insert_t  mp_insert_i,
    input train_drop_t train_drop_i,
    input cfg_t        cfg_i,
    input ftq_squash_t ftq_squash_i,

    // Prefetch fills and uses in the testbench's I-cache model
    input logic pf_fill_i,
    input logic pf_used_i
);

  logic                         out_of_reset_q;
  logic                         stream_open_q;
  asid_t                        asid_q;
  logic                         mispredict_q;
  ftq_idx_t                     mispredict_idx_q;

  logic                         first_cycle;
  logic      [ResolveWidth-1:0] mispredict;
  logic                         requests_after_reset;
  logic                         other_entry_mispredict;
  logic                         all_retired;
  logic                         fence;

  // Prefetch request of the cycle before, and what could withdraw it
  logic                         pf_wait_q;
  logic                         pf_seen_q;
  prefetch_t                    pf_q;
  logic                         pf_by_fetch_q;
  logic                         pf_by_squash_q;
  logic                         pf_by_pf_en_q;

  logic                         pf_withdrawn;
  logic                         pf_new;
  ftq_idx_t                     pf_squash_offset;
  ftq_ptr_t                     pf_squash_span;
  logic                         pf_squashed;
  logic      [ PfDistWidth-1:0] pf_farthest;

  // Follow reset, the open stream, the context and the last mispredict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q   <= 1'b0;
      stream_open_q    <= 1'b0;
      asid_q           <= '0;
      mispredict_q     <= 1'b0;
      mispredict_idx_q <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (mp_stream_i.valid) begin
        stream_open_q <= !mp_stream_i.last;
      end
      if (lookup_i.valid) begin
        asid_q <= lookup_i.asid;
      end
      mispredict_q <= |mispredict;
      if (mispredict[0]) begin
        mispredict_idx_q <= resolve_i[0].ftq_idx;
      end else if (mispredict[1]) begin
        mispredict_idx_q <= resolve_i[1].ftq_idx;
      end
    end
  end

  // Follow the prefetch port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_wait_q      <= 1'b0;
      pf_seen_q      <= 1'b0;
      pf_q           <= '0;
      pf_by_fetch_q  <= 1'b0;
      pf_by_squash_q <= 1'b0;
      pf_by_pf_en_q  <= 1'b0;
    end else begin
      pf_wait_q      <= pf_valid_i && !pf_ready_i;
      pf_by_fetch_q  <= fetch_valid_i && fetch_ready_i && fetch_i.ftq_idx == pf_i.ftq_idx;
      pf_by_squash_q <= pf_squashed;
      pf_by_pf_en_q  <= !cfg_i.pf_en;
      if (pf_valid_i) begin
        pf_seen_q <= 1'b1;
        pf_q      <= pf_i;
      end
    end
  end

  always_comb begin
    pf_squash_span = ftq_squash_i.last - ftq_squash_i.first;
    pf_squash_offset = pf_i.ftq_idx - ftq_squash_i.first[FtqIdxWidth-1:0];
    pf_squashed = ftq_squash_i.valid && FtqPtrWidth'(pf_squash_offset) < pf_squash_span;
    pf_withdrawn = pf_wait_q && !pf_valid_i;
    pf_new = pf_valid_i && !(pf_wait_q && pf_i == pf_q);
    pf_farthest = (cfg_i.pf_dist == '0) ? '0 : cfg_i.pf_dist - 1'b1;
  end

  // Decode the port requests
  always_comb begin
    first_cycle = !out_of_reset_q;
    for (int lane = 0; lane < ResolveWidth; lane++) begin
      mispredict[lane] = resolve_i[lane].valid && resolve_i[lane].mispredict;
    end
    requests_after_reset = first_cycle && predecode_i.valid && resolve_i[0].valid
        && mp_stream_i.valid && be_redirect_i.valid;
    other_entry_mispredict = 1'b0;
    for (int lane = 0; lane < ResolveWidth; lane++) begin
      if (mispredict_q && mispredict[lane] && resolve_i[lane].ftq_idx != mispredict_idx_q) begin
        other_entry_mispredict = 1'b1;
      end
    end
    all_retired = 1'b1;
    for (int lane = 0; lane < RetireWidth; lane++) begin
      all_retired &= retire_i[lane].valid;
    end
    fence = be_redirect_i.valid
        && (be_redirect_i.flush == FlushFencei || be_redirect_i.flush == FlushBoth);
  end

  // Fetch side
  `MBP_COVER(FetchBackpressure, fetch_valid_i && !fetch_ready_i, clk_i, rst_ni)
  `MBP_COVER(StraddleSent, fetch_valid_i && fetch_ready_i && fetch_i.straddle, clk_i, rst_ni)
  `MBP_COVER(FtqFull, !ftq_enq_ready_i, clk_i, rst_ni)

  // Repairs
  `MBP_COVER(TwoMispredictsOneEntry, &mispredict && resolve_i[0].ftq_idx == resolve_i[1].ftq_idx,
             clk_i, rst_ni)
  `MBP_COVER(MispredictAfterMispredict, other_entry_mispredict, clk_i, rst_ni)
  `MBP_COVER(RequestsAfterReset, requests_after_reset, clk_i, rst_ni)
  `MBP_COVER(FenceWithTrainingBusy, fence && !train_idle_i, clk_i, rst_ni)

  // Context changes
  `MBP_COVER(AsidChangeInStream,
             be_redirect_i.valid && be_redirect_i.asid != asid_q && stream_open_q, clk_i, rst_ni)
  `MBP_COVER(FlushDuringWalk, context_flush_i && vpc_active_i, clk_i, rst_ni)

  // Training
  `MBP_COVER(TrainingDrop, |train_drop_i.valid, clk_i, rst_ni)
  `MBP_COVER(VpcNewTarget, events_i.vpc_new_target, clk_i, rst_ni)

  // Instruction prefetch
  `MBP_COVER(PfWithdrawnByFetch, pf_withdrawn && pf_by_fetch_q, clk_i, rst_ni)
  `MBP_COVER(PfWithdrawnBySquash, pf_withdrawn && pf_by_squash_q, clk_i, rst_ni)
  `MBP_COVER(PfWithdrawnByPfEn, pf_withdrawn && pf_by_pf_en_q, clk_i, rst_ni)
  `MBP_COVER(PfFiltered, events_i.pf_filtered, clk_i, rst_ni)
  `MBP_COVER(PfSecondLine,
             pf_new && pf_seen_q && pf_i.ftq_idx == pf_q.ftq_idx && pf_i.line == pf_q.line + 1'b1,
             clk_i, rst_ni)
  `MBP_COVER(
      PfDistanceLimit,
      pf_new && fetch_valid_i && cfg_i.pf_dist > 7'd1 && ftq_idx_t'(pf_i.ftq_idx - fetch_i.ftq_idx) == ftq_idx_t'(pf_farthest),
      clk_i, rst_ni)
  `MBP_COVER(PfPointerWrap,
             pf_new && pf_seen_q && pf_i.ftq_idx == '0 && pf_q.ftq_idx == ftq_idx_t'(FtqDepth - 1),
             clk_i, rst_ni)
  `MBP_COVER(PfFillStarted, pf_fill_i, clk_i, rst_ni)
  `MBP_COVER(PfLineUsed, pf_used_i, clk_i, rst_ni)

  // Merge points
  `MBP_COVER(EightRetired, all_retired, clk_i, rst_ni)
  `MBP_COVER(MispredictDuringStream, |mispredict && stream_open_q, clk_i, rst_ni)
  `MBP_COVER(MergeAtWindow, mp_insert_i.valid && mp_insert_i.distance == dist_t'(MergeWindow),
             clk_i, rst_ni)
  `MBP_COVER(HintSent, events_i.hint_sent, clk_i, rst_ni)
  `MBP_COVER(EpisodeAbandoned, events_i.episode_abandoned, clk_i, rst_ni)

endmodule

bind mbp_top mbp_tb_cover u_tb_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fetch_valid_i  (fetch_valid_o),
    .fetch_ready_i  (fetch_ready_i),
    .fetch_i        (fetch_o),
    .pf_valid_i     (pf_valid_o),
    .pf_ready_i     (pf_ready_i),
    .pf_i           (pf_o),
    .predecode_i    (predecode_i),
    .resolve_i      (resolve_i),
    .retire_i       (retire_i),
    .mp_stream_i    (mp_stream_i),
    .be_redirect_i  (be_redirect_i),
    .events_i       (events_o),
    .lookup_i       (lookup),
    .ftq_enq_ready_i(ftq_enq_ready),
    .train_idle_i   (train_idle),
    .context_flush_i(context_flush),
    .vpc_active_i   (vpc_active),
    .mp_insert_i    (mp_insert),
    .train_drop_i   (train_drop),
    .cfg_i          (cfg),
    .ftq_squash_i   (ftq_squash),
    .pf_fill_i      (tb_top.u_icache.pf_fill_pulse),
    .pf_used_i      (tb_top.u_icache.pf_used_pulse)
);
