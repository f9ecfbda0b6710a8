// FTQ repair and redirect

`include "mbp_assert.svh"

module mbp_ftq_repair
  import mbp_pkg::*;
#(
    parameter int unsigned Depth = FtqDepth,
    localparam int unsigned IdxWidth = $clog2(Depth),
    localparam int unsigned PtrWidth = IdxWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_busy_i,

    // Queue state
    input ftq_block_t [   Depth-1:0] blocks_i,
    input logic       [PtrWidth-1:0] commit_ptr_i,
    input logic       [PtrWidth-1:0] fetch_ptr_i,
    input logic                      last_valid_i,
    input logic                      last_done_i,
    input offset_t                   last_offset_i,

    // Requests
    input predecode_t                      predecode_i,
    input resolve_t     [ResolveWidth-1:0] resolve_i,
    input latency_t     [ResolveWidth-1:0] latency_i,
    input be_redirect_t                    be_redirect_i,

    // New shape of the repaired entry
    output logic                               upd_valid_o,
    output logic              [  IdxWidth-1:0] upd_idx_o,
    output offset_t                            upd_end_offset_o,
    output logic                               upd_straddle_o,
    output exit_kind_e                         upd_exit_kind_o,
    output exit_rec_e                          upd_exit_rec_o,
    output logic                               upd_target_we_o,
    output pc_t                                upd_target_o,
    output ftq_rec_t          [NumRecords-1:0] upd_rec_o,
    output logic              [NumRecords-1:0] upd_info_we_o,
    output ftq_resolve_info_t [NumRecords-1:0] upd_info_o,

    // Resolve info written by the lanes
    output logic              [ResolveWidth-1:0]               info_we_o,
    output logic              [ResolveWidth-1:0][IdxWidth-1:0] info_idx_o,
    output exit_rec_e         [ResolveWidth-1:0]               info_rec_o,
    output ftq_resolve_info_t [ResolveWidth-1:0]               info_o,

    // Target of a missed return, known a cycle later
    output logic                late_we_o,
    output logic [IdxWidth-1:0] late_idx_o,
    output pc_t                 late_target_o,

    // Pointer changes
    output logic                squash_o,
    output logic [PtrWidth-1:0] squash_ptr_o,
    output logic                cut_o,

    // Checkpoint read
    output logic                 ckpt_re_o,
    output logic  [IdxWidth-1:0] ckpt_raddr_o,
    input  ckpt_t                ckpt_rdata_i,

    // Restart and status
    output logic     busy_o,
    output restart_t restart_o,
    output logic     flush_req_o,
    output logic     mispredict_o,
    output logic     correction_o,
    output logic     redirect_o
);

  // Candidates are the resolve lanes, then the correction
  localparam int unsigned NumCands = ResolveWidth + 1;
  localparam int unsigned CorrCand = ResolveWidth;
  localparam int unsigned KeyWidth = IdxWidth + OffsetWidth;
  localparam offset_t LastOffset = offset_t'(RegionHalfwords - 1);

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  typedef struct packed {
    offset_t                   end_offset;
    logic                      straddle;
    exit_kind_e                exit_kind;
    exit_rec_e                 exit_rec;
    logic                      target_we;
    pc_t                       target;
    ftq_rec_t [NumRecords-1:0] rec;
  } shape_write_t;

  function automatic ftq_block_t apply_shape(input ftq_block_t block, input logic hit,
                                             input shape_write_t shape);
    ftq_block_t result;
    result = block;
    if (hit) begin
      result.end_offset = shape.end_offset;
      result.straddle = shape.straddle;
      result.exit_kind = shape.exit_kind;
      result.exit_rec = shape.exit_rec;
      result.rec = shape.rec;
      if (shape.target_we) result.target = shape.target;
    end
    return result;
  endfunction

  // Request registers
  resolve_t          [ResolveWidth-1:0]                 lane_q;
  latency_t          [ResolveWidth-1:0]                 lane_latency_q;
  predecode_t                                           corr_q;
  be_redirect_t                                         redirect_q;
  be_redirect_t                                         redirect_d;
  logic                                                 redirect_go;
  ptr_t                                                 live_span;
  logic              [             1:0]                 flush_union;
  logic              [    NumCands-1:0]                 open_d;
  logic              [    NumCands-1:0]                 open_q;

  // Candidate view
  logic              [    NumCands-1:0]                 cand_valid;
  idx_t              [    NumCands-1:0]                 cand_idx;
  offset_t           [    NumCands-1:0]                 cand_offset;
  br_type_e          [    NumCands-1:0]                 cand_type;
  logic              [    NumCands-1:0]                 cand_rvc;
  logic              [    NumCands-1:0]                 cand_taken;
  pc_t               [    NumCands-1:0]                 cand_target;
  logic              [    NumCands-1:0]                 cand_false_hit;
  logic              [    NumCands-1:0]                 cand_missed_ret;
  idx_t              [    NumCands-1:0]                 cand_age;
  ptr_t              [    NumCands-1:0]                 cand_next;
  logic              [    NumCands-1:0]                 cand_live;
  logic              [    NumCands-1:0]                 cand_inside;
  logic              [    NumCands-1:0]                 cand_ok;
  logic              [    NumCands-1:0]                 cand_win;
  key_t              [    NumCands-1:0]                 cand_key;

  // New shape per candidate
  offset_t           [    NumCands-1:0]                 shape_end;
  logic              [    NumCands-1:0]                 shape_straddle;
  exit_kind_e        [    NumCands-1:0]                 shape_kind;
  exit_rec_e         [    NumCands-1:0]                 shape_exit_rec;
  ftq_rec_t          [    NumCands-1:0][NumRecords-1:0] shape_rec;
  logic              [    NumCands-1:0][NumRecords-1:0] shape_info_we;
  ftq_resolve_info_t [    NumCands-1:0][NumRecords-1:0] shape_info;

  // Resolve info matches of the lanes
  logic              [ResolveWidth-1:0]                 lane_match;
  exit_rec_e         [ResolveWidth-1:0]                 lane_rec;

  // Entry writes, decided here and applied in the next cycle
  logic                                                 upd_valid;
  idx_t                                                 upd_idx;
  shape_write_t                                         upd_shape;
  logic              [  NumRecords-1:0]                 upd_info_we;
  ftq_resolve_info_t [  NumRecords-1:0]                 upd_info;
  logic                                                 upd_valid_q;
  idx_t                                                 upd_idx_q;
  shape_write_t                                         upd_shape_q;
  logic              [  NumRecords-1:0]                 upd_info_we_q;
  ftq_resolve_info_t [  NumRecords-1:0]                 upd_info_q;
  logic              [ResolveWidth-1:0]                 info_we_q;
  idx_t              [ResolveWidth-1:0]                 info_idx_q;
  exit_rec_e         [ResolveWidth-1:0]                 info_rec_q;
  ftq_resolve_info_t [ResolveWidth-1:0]                 info_q;

  // Entries as the pending write leaves them
  ftq_block_t        [    NumCands-1:0]                 cand_block;
  ftq_block_t                                           held_block;
  logic                                                 unused_held;
  pc_t               [    NumCands-1:0]                 cand_link_pc;
  pc_t               [    NumCands-1:0]                 cand_link_target;
  logic                                                 unused_cand;

  // Winner
  logic                                                 any_win;
  idx_t                                                 win_idx;
  ptr_t                                                 win_next;
  br_type_e                                             win_type;
  logic                                                 win_taken;
  logic                                                 win_false_hit;
  logic                                                 win_missed_ret;
  logic                                                 win_from_lane;
  pc_t                                                  win_target;
  offset_t                                              win_end;
  logic                                                 win_straddle;
  exit_kind_e                                           win_kind;
  exit_rec_e                                            win_exit_rec;
  ftq_rec_t          [  NumRecords-1:0]                 win_rec;
  logic              [  NumRecords-1:0]                 win_info_we;
  ftq_resolve_info_t [  NumRecords-1:0]                 win_info;

  // Redirect
  logic                                                 cut;
  idx_t                                                 held_idx;
  idx_t                                                 repair_idx;
  pc_t                                                  repair_target;
  asid_t                                                repair_asid;
  priv_t                                                repair_priv;
  exit_kind_e                                           repair_exit_kind;
  exit_rec_e                                            repair_exit_rec;
  ftq_rec_t          [  NumRecords-1:0]                 repair_rec;
  pc_t                                                  win_link_pc;
  pc_t                                                  win_link_target;
  asid_t                                                win_asid;
  priv_t                                                win_priv;
  offset_t                                              held_offset;
  br_type_e                                             held_type;
  logic                                                 held_rvc;
  logic                                                 held_taken;
  pc_t                                                  link_pc;
  pc_t                                                  link_target;

  // Restart registers
  logic                                                 restart_valid_d;
  logic                                                 restart_valid_q;
  pc_t                                                  restart_pc_d;
  pc_t                                                  restart_pc_q;
  asid_t                                                restart_asid_d;
  asid_t                                                restart_asid_q;
  priv_t                                                restart_priv_d;
  priv_t                                                restart_priv_q;
  logic                                                 restart_no_ckpt_d;
  logic                                                 restart_no_ckpt_q;
  logic                                                 restart_missed_ret_d;
  logic                                                 restart_missed_ret_q;
  hist_exit_t                                           restart_exit_d;
  hist_exit_t                                           restart_exit_q;
  ras_action_t                                          restart_act_d;
  ras_action_t                                          restart_act_q;
  idx_t                                                 restart_idx_q;
  logic                                                 restart_flush_d;
  logic                                                 restart_flush_q;
  logic                                                 restart_lane_q;
  logic                                                 restart_corr_q;
  logic                                                 restart_redirect_q;

  // Hold a redirect through the initialization walk, latest first
  assign redirect_go = redirect_q.valid && !init_busy_i;
  assign live_span   = fetch_ptr_i - commit_ptr_i;
  assign flush_union = redirect_q.flush | be_redirect_i.flush;

  always_comb begin
    redirect_d = redirect_q;
    if (redirect_go) redirect_d.valid = 1'b0;
    if (be_redirect_i.valid) begin
      redirect_d = be_redirect_i;
      if (redirect_q.valid && !redirect_go) begin
        redirect_d.flush = flush_kind_e'(flush_union);
      end
    end
  end

  // Screen each request against its entry as it arrives. A request that names a dead entry or
  // an offset past the end holds nothing in the next cycle, so it cannot delay the restart of
  // an older repair.
  for (genvar c = 0; c < NumCands; c++) begin : g_open
    logic    valid;
    idx_t    idx;
    offset_t offset;
    idx_t    age;
    offset_t end_offset;

    if (c < CorrCand) begin : g_lane_in
      assign valid  = resolve_i[c].valid && resolve_i[c].mispredict;
      assign idx    = idx_t'(resolve_i[c].ftq_idx);
      assign offset = resolve_i[c].offset;
    end else begin : g_corr_in
      assign valid  = predecode_i.valid;
      assign idx    = idx_t'(predecode_i.ftq_idx);
      assign offset = predecode_i.offset;
    end

    // Take the end offset that this cycle's repair writes, because a repair can move the end
    // past the old one and the winner check in the next cycle sees the new entry.
    always_comb begin
      end_offset = blocks_i[idx].end_offset;
      if (upd_valid_q && upd_idx_q == idx) end_offset = upd_shape_q.end_offset;
      if (upd_valid && upd_idx == idx) end_offset = upd_shape.end_offset;
    end
    assign age = idx - commit_ptr_i[IdxWidth-1:0];
    assign open_d[c] = valid && (ptr_t'(age) < live_span) && (offset <= end_offset);
  end

  // Register the requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      lane_latency_q <= '0;
      corr_q <= '0;
      redirect_q <= '0;
      open_q <= '0;
    end else begin
      lane_q <= resolve_i;
      lane_latency_q <= latency_i;
      corr_q <= predecode_i;
      redirect_q <= redirect_d;
      open_q <= open_d;
    end
  end

  // Map requests to candidates
  for (genvar lane = 0; lane < ResolveWidth; lane++) begin : g_lane
    assign cand_valid[lane] = lane_q[lane].valid && lane_q[lane].mispredict;
    assign cand_idx[lane] = idx_t'(lane_q[lane].ftq_idx);
    assign cand_offset[lane] = lane_q[lane].offset;
    assign cand_type[lane] = lane_q[lane].br_type;
    assign cand_rvc[lane] = lane_q[lane].rvc;
    assign cand_taken[lane] = lane_q[lane].taken;
    assign cand_target[lane] = lane_q[lane].target;
    assign cand_false_hit[lane] = 1'b0;
    assign cand_missed_ret[lane] = 1'b0;
  end

  assign cand_valid[CorrCand] = corr_q.valid;
  assign cand_idx[CorrCand] = idx_t'(corr_q.ftq_idx);
  assign cand_offset[CorrCand] = corr_q.offset;
  assign cand_type[CorrCand] = corr_q.br_type;
  assign cand_rvc[CorrCand] = corr_q.rvc;
  assign cand_taken[CorrCand] = corr_q.kind != CorrFalseHit;
  assign cand_target[CorrCand] = corr_q.target;
  assign cand_false_hit[CorrCand] = corr_q.kind == CorrFalseHit;
  assign cand_missed_ret[CorrCand] = corr_q.kind == CorrMissedRet;

  // Check each candidate against its entry and form its new shape
  for (genvar c = 0; c < NumCands; c++) begin : g_cand
    offset_t                     end_offset;
    logic                        straddle;
    logic                        new_target;
    exit_kind_e                  exit_kind;
    exit_rec_e                   old_exit_rec;
    ftq_rec_t   [NumRecords-1:0] rec;
    logic       [NumRecords-1:0] match;
    exit_rec_e                   exit_rec;
    logic                        kind_ok;
    offset_t                     restart_offset;
    logic                        next_region;

    assign cand_block[c] = apply_shape(
        blocks_i[cand_idx[c]], upd_valid_q && upd_idx_q == cand_idx[c], upd_shape_q
    );
    assign end_offset = cand_block[c].end_offset;
    assign straddle = cand_block[c].straddle;
    assign exit_kind = cand_block[c].exit_kind;
    assign old_exit_rec = cand_block[c].exit_rec;
    assign rec = cand_block[c].rec;
    assign cand_age[c] = cand_idx[c] - commit_ptr_i[IdxWidth-1:0];
    assign cand_next[c] = commit_ptr_i + ptr_t'(cand_age[c]) + ptr_t'(1);
    assign cand_live[c] = ptr_t'(cand_age[c]) < live_span;
    assign cand_inside[c] = cand_offset[c] <= end_offset;
    assign cand_key[c] = {cand_age[c], cand_offset[c]};

    for (genvar r = 0; r < NumRecords; r++) begin : g_match
      assign match[r] = rec[r].valid && !rec[r].false_hit && rec[r].offset == cand_offset[c];
    end

    // The matching slot holds the exit, or else the corrected-exit record
    always_comb begin
      if (match[0]) exit_rec = RecSlot0;
      else if (match[1]) exit_rec = RecSlot1;
      else exit_rec = RecCorr;
    end

    if (c == CorrCand) begin : g_new_target
      assign new_target = corr_q.kind == CorrWrongTarget;
    end else begin : g_no_new_target
      assign new_target = 1'b0;
    end

    // A false hit needs a slot at the offset, a new target needs the taken exit there
    always_comb begin
      kind_ok = 1'b1;
      if (c == CorrCand) begin
        if (corr_q.kind == CorrFalseHit) begin
          kind_ok = match[0] || match[1];
        end else if (corr_q.kind == CorrWrongTarget) begin
          kind_ok = exit_kind == ExitTaken && old_exit_rec != RecNone
                    && old_exit_rec == exit_rec && (|match);
        end
      end
    end

    assign cand_ok[c] = cand_valid[c] && open_q[c] && cand_live[c] && cand_inside[c] && kind_ok;

    // Form the fall-through of each candidate before the winner is known
    assign cand_link_pc[c] = {region_of(cand_block[c].start_pc), cand_offset[c]};
    assign cand_link_target[c] = link_addr(cand_link_pc[c], cand_rvc[c]);

    // Find the end of a false-hit block from the restart PC
    assign restart_offset = offset_of(cand_target[c]);
    assign next_region = restart_offset <= cand_offset[c];

    // Truncate at the offset and rewrite the exit record
    always_comb begin
      shape_rec[c] = rec;
      shape_info_we[c] = '0;
      shape_info[c] = '0;
      for (int r = 0; r < NumRecords; r++) begin
        if (rec[r].offset > cand_offset[c]) begin
          shape_rec[c][r] = '0;
          shape_info_we[c][r] = 1'b1;
        end
      end

      if (cand_false_hit[c]) begin
        // Keep the false slot, so training can invalidate its BTB entry
        shape_rec[c][exit_rec].false_hit = 1'b1;
        shape_info_we[c][exit_rec] = 1'b1;
        shape_info[c][exit_rec].mispredict = 1'b1;
        shape_end[c] = next_region ? LastOffset : restart_offset - offset_t'(1);
        shape_straddle[c] = next_region && restart_offset != '0;
        shape_kind[c] = ExitFall;
        shape_exit_rec[c] = RecNone;
      end else begin
        shape_rec[c][exit_rec].valid = 1'b1;
        shape_rec[c][exit_rec].false_hit = 1'b0;
        shape_rec[c][exit_rec].offset = cand_offset[c];
        shape_rec[c][exit_rec].btype = cand_type[c];
        shape_rec[c][exit_rec].rvc = cand_rvc[c];
        if (exit_rec == RecCorr) begin
          shape_rec[c][exit_rec].pred_taken = 1'b0;
          shape_rec[c][exit_rec].btb_hit = 1'b0;
          shape_rec[c][exit_rec].btb_way = '0;
        end
        if (c < CorrCand) begin
          shape_info_we[c][exit_rec] = 1'b1;
          shape_info[c][exit_rec] = '{
              resolved: 1'b1,
              mispredict: 1'b1,
              latency: lane_latency_q[c]
          };
        end else begin
          // A correction marks its record and clears any resolve seen before it
          shape_info_we[c][exit_rec] = 1'b1;
          shape_info[c][exit_rec].mispredict = 1'b1;
        end
        shape_end[c] = (cand_rvc[c] || cand_offset[c] == LastOffset) ? cand_offset[c]
                                                                      : cand_offset[c] + offset_t'(1);
        shape_straddle[c] = !cand_rvc[c] && cand_offset[c] == LastOffset;

        // Keep the end of a retargeted exit even when the decoded length differs
        if (new_target) begin
          shape_end[c] = end_offset;
          shape_straddle[c] = straddle;
        end
        shape_kind[c] = cand_taken[c] ? ExitTaken : ExitFall;
        shape_exit_rec[c] = exit_rec;
      end
    end

    // Record resolve info for a lane that names a live record
    if (c < CorrCand) begin : g_info
      assign lane_match[c] = lane_q[c].valid && cand_live[c] && cand_inside[c] && (|match)
                             && !redirect_go;
      assign lane_rec[c] = match[0] ? RecSlot0 : match[1] ? RecSlot1 : RecCorr;
    end
  end

  // Pick the oldest entry, then the lowest offset, then the lowest candidate
  always_comb begin
    for (int c = 0; c < NumCands; c++) begin
      cand_win[c] = cand_ok[c];
      for (int d = 0; d < NumCands; d++) begin
        if (d != c && cand_ok[d]) begin
          if (cand_key[d] < cand_key[c] || (cand_key[d] == cand_key[c] && d < c)) begin
            cand_win[c] = 1'b0;
          end
        end
      end
    end
  end

  // A redirect overrides every candidate. It is applied after the pick, because the
  // initialization walk that holds a redirect ends late in the cycle.
  assign any_win = (|cand_win) && !redirect_go;

  // Select the winner
  always_comb begin
    win_idx = '0;
    win_next = '0;
    win_link_pc = '0;
    win_link_target = '0;
    win_asid = '0;
    win_priv = priv_t'(0);
    win_type = BrCond;
    win_taken = 1'b0;
    win_false_hit = 1'b0;
    win_missed_ret = 1'b0;
    win_from_lane = 1'b0;
    win_target = '0;
    win_end = '0;
    win_straddle = 1'b0;
    win_kind = ExitFall;
    win_exit_rec = RecNone;
    win_rec = '0;
    win_info_we = '0;
    win_info = '0;
    for (int c = 0; c < NumCands; c++) begin
      if (cand_win[c]) begin
        win_idx = cand_idx[c];
        win_next = cand_next[c];
        win_link_pc = cand_link_pc[c];
        win_link_target = cand_link_target[c];
        win_asid = cand_block[c].asid;
        win_priv = cand_block[c].priv;
        win_type = cand_type[c];
        win_taken = cand_taken[c];
        win_false_hit = cand_false_hit[c];
        win_missed_ret = cand_missed_ret[c];
        win_from_lane = c < CorrCand;
        win_target = cand_target[c];
        win_end = shape_end[c];
        win_straddle = shape_straddle[c];
        win_kind = shape_kind[c];
        win_exit_rec = shape_exit_rec[c];
        win_rec = shape_rec[c];
        win_info_we = shape_info_we[c];
        win_info = shape_info[c];
      end
    end
  end

  // Find the entry of the last retired instruction
  assign cut = redirect_go && last_valid_i && !last_done_i;
  assign held_idx = last_done_i ? commit_ptr_i[IdxWidth-1:0] - idx_t'(1)
                                : commit_ptr_i[IdxWidth-1:0];
  assign repair_idx = redirect_go ? held_idx : win_idx;
  assign held_block = apply_shape(
      blocks_i[held_idx], upd_valid_q && upd_idx_q == held_idx, upd_shape_q
  );
  assign unused_held = ^{held_block.end_offset, held_block.straddle, held_block.asid,
                         held_block.priv};
  assign unused_cand = ^{cand_block[0].target, cand_block[1].target, cand_block[2].target};
  // Forward the return target that the previous repair writes in this cycle
  assign repair_target = (late_we_o && late_idx_o == held_idx) ? late_target_o : held_block.target;
  assign repair_asid = win_asid;
  assign repair_priv = win_priv;
  assign repair_exit_kind = held_block.exit_kind;
  assign repair_exit_rec = held_block.exit_rec;
  assign repair_rec = held_block.rec;

  // Read the exit record of the held entry
  always_comb begin
    held_offset = '0;
    held_type = BrCond;
    held_rvc = 1'b0;
    for (int r = 0; r < NumRecords; r++) begin
      if (repair_exit_rec == exit_rec_e'(r)) begin
        held_offset = repair_rec[r].offset;
        held_type = repair_rec[r].btype;
        held_rvc = repair_rec[r].rvc;
      end
    end
  end

  assign held_taken = last_valid_i && last_done_i && repair_exit_kind == ExitTaken
                      && repair_exit_rec != RecNone;

  // Form the branch PC and its fall-through
  always_comb begin
    if (redirect_go) begin
      link_pc = {region_of(held_block.start_pc), held_offset};
      link_target = link_addr(link_pc, held_rvc);
    end else begin
      link_pc = win_link_pc;
      link_target = win_link_target;
    end
  end

  // Update the repaired or cut entry
  always_comb begin
    upd_valid = cut || any_win;
    upd_idx = repair_idx;
    upd_shape.end_offset = win_end;
    upd_shape.straddle = win_straddle;
    upd_shape.exit_kind = win_kind;
    upd_shape.exit_rec = win_exit_rec;
    upd_shape.target_we = !win_missed_ret;
    upd_shape.target = (win_taken || win_false_hit) ? win_target : link_target;
    upd_shape.rec = win_rec;
    upd_info_we = win_info_we;
    upd_info = win_info;
    if (redirect_go) begin
      upd_shape.end_offset = last_offset_i;
      upd_shape.straddle = 1'b0;
      upd_shape.exit_kind = ExitIntr;
      upd_shape.exit_rec = RecNone;
      upd_shape.target_we = 1'b1;
      upd_shape.target = redirect_q.pc;
      upd_shape.rec = repair_rec;
      upd_info_we = '0;
      upd_info = '0;
      for (int r = 0; r < NumRecords; r++) begin
        if (repair_rec[r].offset > last_offset_i) begin
          upd_shape.rec[r] = '0;
          upd_info_we[r]   = 1'b1;
        end
      end
    end
  end

  // Register the entry writes. The decision reaches every entry's flops from a register, so
  // the writes land at the end of the checkpoint read, and every read of the entry in that
  // cycle takes the pending shape. The commit reader and fetch are held in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      info_we_q   <= '0;
    end else begin
      upd_valid_q <= upd_valid;
      info_we_q   <= lane_match;
    end
  end

  always_ff @(posedge clk_i) begin
    upd_idx_q     <= upd_idx;
    upd_shape_q   <= upd_shape;
    upd_info_we_q <= upd_info_we;
    upd_info_q    <= upd_info;
    for (int lane = 0; lane < ResolveWidth; lane++) begin
      info_idx_q[lane] <= idx_t'(lane_q[lane].ftq_idx);
      info_rec_q[lane] <= lane_rec[lane];
      info_q[lane] <= '{
          resolved: 1'b1,
          mispredict: lane_q[lane].mispredict,
          latency: lane_latency_q[lane]
      };
    end
  end

  assign upd_valid_o = upd_valid_q;
  assign upd_idx_o = upd_idx_q;
  assign upd_end_offset_o = upd_shape_q.end_offset;
  assign upd_straddle_o = upd_shape_q.straddle;
  assign upd_exit_kind_o = upd_shape_q.exit_kind;
  assign upd_exit_rec_o = upd_shape_q.exit_rec;
  assign upd_target_we_o = upd_shape_q.target_we;
  assign upd_target_o = upd_shape_q.target;
  assign upd_rec_o = upd_shape_q.rec;
  assign upd_info_we_o = upd_info_we_q;
  assign upd_info_o = upd_info_q;

  // Lane info for an entry that the repair squashes is harmless, because the
  // next enqueue of that entry clears it.
  assign info_we_o = info_we_q;
  assign info_idx_o = info_idx_q;
  assign info_rec_o = info_rec_q;
  assign info_o = info_q;

  // Squash everything younger than the repaired or cut entry. The pointer after each candidate is
  // added before the winner is known, so the pick is the last step.
  assign squash_o = redirect_go || any_win;
  assign squash_ptr_o = redirect_go ? commit_ptr_i + ptr_t'(cut) : win_next;
  assign cut_o = cut;

  // Read the checkpoint of that entry
  assign ckpt_re_o = any_win || (redirect_go && last_valid_i);
  assign ckpt_raddr_o = repair_idx;

  // Prepare the restart
  always_comb begin
    restart_valid_d = redirect_go || any_win;
    restart_no_ckpt_d = redirect_go && !last_valid_i;
    restart_missed_ret_d = !redirect_go && win_missed_ret;
    restart_flush_d = redirect_go && redirect_q.flush != FlushNone;
    if (redirect_go) begin
      restart_pc_d   = redirect_q.pc;
      restart_asid_d = redirect_q.asid;
      restart_priv_d = redirect_q.priv;
      restart_exit_d = '{taken: held_taken, br_pc: link_pc, target: repair_target};
      restart_act_d  = '{op: held_taken ? ras_op_of(held_type) : RasNone, push_addr: link_target};

      // Clear the exit of a redirect before any retirement, because no block holds it and the
      // entry it would be read from may never have been written since reset
      if (!last_valid_i) begin
        restart_exit_d = '0;
        restart_act_d  = '0;
      end
    end else begin
      restart_pc_d   = (win_taken || win_false_hit) ? win_target : link_target;
      restart_asid_d = repair_asid;
      restart_priv_d = repair_priv;
      restart_exit_d = '{taken: win_taken, br_pc: link_pc, target: win_target};
      restart_act_d  = '{op: win_taken ? ras_op_of(win_type) : RasNone, push_addr: link_target};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_valid_q <= 1'b0;
      restart_no_ckpt_q <= 1'b0;
      restart_missed_ret_q <= 1'b0;
      restart_flush_q <= 1'b0;
      restart_lane_q <= 1'b0;
      restart_corr_q <= 1'b0;
      restart_redirect_q <= 1'b0;
    end else begin
      restart_valid_q <= restart_valid_d;
      restart_no_ckpt_q <= restart_no_ckpt_d;
      restart_missed_ret_q <= restart_missed_ret_d;
      restart_flush_q <= restart_flush_d;
      restart_lane_q <= any_win && win_from_lane;
      restart_corr_q <= any_win && !win_from_lane;
      restart_redirect_q <= redirect_go;
    end
  end

  always_ff @(posedge clk_i) begin
    restart_pc_q   <= restart_pc_d;
    restart_asid_q <= restart_asid_d;
    restart_priv_q <= restart_priv_d;
    restart_exit_q <= restart_exit_d;
    restart_act_q  <= restart_act_d;
    restart_idx_q  <= repair_idx;
  end

  // Complete the restart with the checkpoint word. A missed return takes
  // its target from the checkpointed return-stack top.
  always_comb begin
    restart_o.valid = restart_valid_q;
    restart_o.pc = restart_missed_ret_q ? ckpt_rdata_i.ras.top : restart_pc_q;
    restart_o.asid = restart_asid_q;
    restart_o.priv = restart_priv_q;
    restart_o.hist = restart_no_ckpt_q ? '0 : ckpt_rdata_i.hist;
    restart_o.hist_exit = restart_exit_q;
    if (restart_missed_ret_q) restart_o.hist_exit.target = ckpt_rdata_i.ras.top;
    restart_o.ras = restart_no_ckpt_q ? '0 : ckpt_rdata_i.ras;
    restart_o.ras_act = restart_act_q;
  end

  assign late_we_o = restart_valid_q && restart_missed_ret_q;
  assign late_idx_o = restart_idx_q;
  assign late_target_o = ckpt_rdata_i.ras.top;

  assign flush_req_o = restart_valid_q && restart_flush_q;
  assign mispredict_o = restart_valid_q && restart_lane_q;
  assign correction_o = restart_valid_q && restart_corr_q;
  assign redirect_o = restart_valid_q && restart_redirect_q;

  // Hold off fetch, enqueue and the commit reader while a request is open
  assign busy_o = (|open_q) || redirect_q.valid || restart_valid_q;

  // Checks
  `MBP_ASSERT(OneWinner_A, $onehot0(cand_win), clk_i, rst_ni)
  `MBP_ASSERT(OneRepair_A, $onehot0({redirect_go, any_win}), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(RestartValidKnown_A, restart_o.valid, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(
      RestartKnown_A,
      restart_o.valid ? {restart_o.pc, restart_o.asid, restart_o.priv, restart_o.hist_exit.taken, restart_o.ras_act.op} : '0,
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(HeldEntryLive_A, cut && commit_ptr_i == fetch_ptr_i, clk_i, rst_ni)
  `MBP_ASSERT(WinnerWasOpen_A, any_win |-> busy_o, clk_i, rst_ni)

endmodule
