// Fetch target queue

`include "mbp_assert.svh"

module mbp_ftq
  import mbp_pkg::*;
#(
    parameter int unsigned Depth = FtqDepth,
    localparam int unsigned IdxWidth = $clog2(Depth),
    localparam int unsigned PtrWidth = IdxWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic init_busy_i,

    // Enqueue from s3
    input  ftq_enq_t enq_i,
    input  logic     enq_offer_i,
    output logic     enq_ready_o,
    output ftq_idx_t enq_idx_o,
    input  logic     enq_wait_i,

    // Finalise write of the entry that waits for its walk
    input ftq_fin_t fin_i,

    // Fetch targets to the I-cache, with their merge-point hints
    output logic                         fetch_valid_o,
    input  logic                         fetch_ready_i,
    output fetch_target_t                fetch_o,
    output mp_hint_t      [NumSlots-1:0] hint_o,

    // Decoder and back end
    input predecode_t                      predecode_i,
    input resolve_t     [ResolveWidth-1:0] resolve_i,
    input retire_t      [ RetireWidth-1:0] retire_i,
    input be_redirect_t                    be_redirect_i,

    // Prediction restart
    output restart_t restart_o,

    // Committed blocks to training
    output logic        commit_valid_o,
    output ftq_commit_t commit_o,
    input  logic        commit_ready_i,
    output logic        commit_pending_o,

    // Entries removed by a repair or redirect
    output ftq_squash_t squash_o,

    // Accepted blocks and queue pointers for the prefetch unit
    output ftq_pf_enq_t pf_enq_o,
    output ftq_ptr_t    enq_ptr_o,
    output ftq_ptr_t    fetch_ptr_o,

    output logic    flush_req_o,
    output events_t events_o,
    output logic    evt_ftq_refuse_o,
    output logic    evt_ftq_refuse_train_o,
    output logic    evt_ftq_full_train_o
);

  localparam int unsigned RetireCountWidth = $clog2(RetireWidth + 1);
  localparam bit RamMacro = Depth == 32 || Depth == 64 || Depth == 128;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  typedef logic [RetireCountWidth-1:0] retire_count_t;

  typedef struct packed {
    pc_t      merge_pc;
    dist_t    distance;
    reg_vec_t reg_vec;
  } hint_payload_t;

  typedef hint_payload_t [NumSlots-1:0] hint_word_t;

  function automatic offset_t exit_offset_of(
      input exit_rec_e exit_rec, input ftq_rec_t [NumRecords-1:0] rec, input offset_t end_offset);
    case (exit_rec)
      RecSlot0: return rec[0].offset;
      RecSlot1: return rec[1].offset;
      RecCorr:  return rec[2].offset;
      default:  return end_offset;
    endcase
  endfunction

  // Pointers
  ptr_t                                                 enq_ptr_q;
  ptr_t                                                 enq_ptr_d;
  ptr_t                                                 fetch_ptr_q;
  ptr_t                                                 fetch_ptr_d;
  ptr_t                                                 commit_ptr_q;
  ptr_t                                                 commit_ptr_d;
  ptr_t                                                 train_ptr;
  ptr_t                                                 tail_ptr;
  ptr_t                                                 used;
  logic                                                 full;
  logic                                                 full_q;
  logic                                                 full_d;
  ptr_t                                                 train_ptr_d;
  logic                                                 held_d;
  logic                                                 last_valid_d;
  logic                                                 last_done_d;
  logic                                                 active_q;

  // Entries
  ftq_block_t        [       Depth-1:0]                 block_q;
  ftq_resolve_info_t [       Depth-1:0][NumRecords-1:0] info_q;
  latency_t          [       Depth-1:0]                 stamp_q;
  logic              [       Depth-1:0]                 aged_q;
  latency_t                                             cycle_q;
  latency_t          [ResolveWidth-1:0]                 resolve_latency;

  // Last retired instruction
  logic                                                 last_valid_q;
  logic                                                 last_done_q;
  offset_t                                              last_offset_q;
  logic                                                 held;

  // Retire
  retire_count_t                                        retire_commits;
  logic                                                 retire_any;
  logic                                                 retire_last_done;
  offset_t                                              retire_last_offset;
  retire_count_t     [ RetireWidth-1:0]                 retire_before;

  // Handshakes
  logic                                                 enq_fire;
  logic                                                 enq_write;
  logic                                                 fetch_fire;
  ftq_block_t                                           fetch_block;

  // Repair
  logic                                                 repair_busy;
  logic                                                 upd_valid;
  idx_t                                                 upd_idx;
  offset_t                                              upd_end_offset;
  logic                                                 upd_straddle;
  exit_kind_e                                           upd_exit_kind;
  exit_rec_e                                            upd_exit_rec;
  logic                                                 upd_target_we;
  pc_t                                                  upd_target;
  ftq_rec_t          [  NumRecords-1:0]                 upd_rec;
  logic              [  NumRecords-1:0]                 upd_info_we;
  ftq_resolve_info_t [  NumRecords-1:0]                 upd_info;
  logic              [ResolveWidth-1:0]                 info_we;
  idx_t              [ResolveWidth-1:0]                 info_idx;
  exit_rec_e         [ResolveWidth-1:0]                 info_rec;
  ftq_resolve_info_t [ResolveWidth-1:0]                 info_new;
  logic                                                 late_we;
  idx_t                                                 late_idx;
  pc_t                                                  late_target;
  logic                                                 squash;
  ptr_t                                                 squash_ptr;
  logic                                                 cut;
  logic                                                 repair_ckpt_re;
  idx_t                                                 repair_ckpt_raddr;
  logic                                                 repair_mispredict;
  logic                                                 repair_correction;
  logic                                                 repair_redirect;

  // RAM ports
  logic                                                 reader_re;
  idx_t                                                 reader_raddr;
  ftq_meta_t                                            meta_rdata;
  ftq_resolve_info_t [  NumRecords-1:0]                 reader_info;
  ckpt_t                                                ckpt_rdata;
  logic                                                 ckpt_re;
  idx_t                                                 ckpt_raddr;

  // Entry that waits for its walk
  logic                                                 wait_valid_q;
  ptr_t                                                 wait_ptr_q;
  idx_t                                                 wait_idx;
  logic                                                 fin_write;
  logic                                                 fin_remove;
  ptr_t                                                 fin_ptr;
  logic              [       Depth-1:0]                 fin_done_q;
  logic                                                 fin_read_q;
  vpc_meta_t                                            fin_rdata;
  ftq_meta_t                                            reader_meta;

  // Hints
  logic              [       Depth-1:0][  NumSlots-1:0] hint_valid_q;
  hint_word_t                                           hint_wdata;
  hint_word_t                                           hint_rdata;
  hint_word_t                                           hint_bypass_q;
  logic                                                 hint_bypass_valid_q;
  hint_word_t                                           hint_word;
  idx_t                                                 hint_raddr;
  logic              [    NumSlots-1:0]                 hint_send;

  events_t                                              events_d;
  events_t                                              events_q;

  // Prefetch copy
  ftq_pf_enq_t                                          pf_enq_d;
  ftq_pf_enq_t                                          pf_enq_q;
  ptr_t                                                 pf_enq_ptr_q;
  ptr_t                                                 pf_fetch_ptr_q;

  // Only the merge-point enable is read here, and retire payloads other than
  // the PC offset and block end belong to other units.
  logic                                                 unused_inputs;
  assign unused_inputs = ^{cfg_i, retire_i};

  // Leave reset one cycle before any port accepts a transfer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // Count block ends in retire order
  always_comb begin
    retire_commits = '0;
    retire_any = 1'b0;
    retire_last_done = 1'b0;
    retire_last_offset = '0;
    for (int lane = 0; lane < RetireWidth; lane++) begin
      retire_before[lane] = retire_commits;
      if (retire_i[lane].valid) begin
        retire_any = 1'b1;
        retire_last_done = retire_i[lane].last;
        retire_last_offset = offset_of(retire_i[lane].pc);
        if (retire_i[lane].last) retire_commits = retire_commits + retire_count_t'(1);
      end
    end
  end

  // Track the last retired instruction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q  <= 1'b0;
      last_done_q   <= 1'b0;
      last_offset_q <= '0;
    end else if (cut) begin
      last_done_q <= 1'b1;
    end else if (retire_any) begin
      last_valid_q  <= 1'b1;
      last_done_q   <= retire_last_done;
      last_offset_q <= retire_last_offset;
    end
  end

  // Keep the entry of the last retired instruction until a younger one retires
  assign held = last_valid_q && last_done_q && train_ptr == commit_ptr_q;
  assign tail_ptr = held ? commit_ptr_q - ptr_t'(1) : train_ptr;
  assign used = enq_ptr_q - tail_ptr;
  assign full = full_q;

  // Accept a block from s3
  assign enq_ready_o = active_q && !init_busy_i && !full && !repair_busy;
  assign enq_fire = enq_i.valid && enq_ready_o;

  // Write the entry at the enqueue pointer whenever it is free, accepted or not. The entry is
  // written again when the block is accepted, and this keeps the initialization walk and the
  // repair off the enable of every entry's flops.
  assign enq_write = enq_i.valid && active_q && !full;
  assign enq_idx_o = ftq_idx_t'(enq_ptr_q[IdxWidth-1:0]);

  // Send fetch targets in queue order, stopping at an entry that waits for its walk
  assign fetch_block = block_q[fetch_ptr_q[IdxWidth-1:0]];
  assign fetch_valid_o = active_q && !repair_busy && fetch_ptr_q != enq_ptr_q
      && !(wait_valid_q && fetch_ptr_q == wait_ptr_q);
  assign fetch_fire = fetch_valid_o && fetch_ready_i;

  always_comb begin
    fetch_o.ftq_idx = ftq_idx_t'(fetch_ptr_q[IdxWidth-1:0]);
    fetch_o.start_pc = fetch_block.start_pc;
    fetch_o.end_offset = fetch_block.end_offset;
    fetch_o.straddle = fetch_block.straddle;
    fetch_o.exit_kind = fetch_block.exit_kind;
    fetch_o.exit_slot = fetch_block.exit_rec;
    fetch_o.exit_offset =
        exit_offset_of(fetch_block.exit_rec, fetch_block.rec, fetch_block.end_offset);
    fetch_o.target = fetch_block.target;
    fetch_o.asid = fetch_block.asid;
    fetch_o.priv = fetch_block.priv;
  end

  // Take a finalise write only while an entry waits and no repair squashes it. An override
  // keeps the entry and removes those behind it, and a drop removes the entry too.
  assign wait_idx = wait_ptr_q[IdxWidth-1:0];
  assign fin_write = fin_i.valid && wait_valid_q && !squash;
  assign fin_remove = wait_valid_q && !squash && ((fin_i.valid && fin_i.redirect) || fin_i.drop);
  assign fin_ptr = fin_i.drop ? wait_ptr_q : wait_ptr_q + ptr_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      wait_ptr_q   <= '0;
    end else if (squash || fin_write || fin_remove) begin
      wait_valid_q <= 1'b0;
    end else if (enq_fire && enq_wait_i) begin
      wait_valid_q <= 1'b1;
      wait_ptr_q   <= enq_ptr_q;
    end
  end

  // Move the pointers
  assign enq_ptr_d = squash ? squash_ptr : fin_remove ? fin_ptr : enq_ptr_q + ptr_t'(enq_fire);
  assign fetch_ptr_d = squash ? squash_ptr : fetch_ptr_q + ptr_t'(fetch_fire);
  assign commit_ptr_d = commit_ptr_q + ptr_t'(retire_commits) + ptr_t'(cut);

  // Find whether the queue is full in the next cycle. The enqueue ready is registered because it
  // reaches s3, s1 and the history restore in the same cycle.
  assign train_ptr_d = train_ptr + ptr_t'(commit_valid_o && commit_ready_i);
  assign last_valid_d = last_valid_q || (retire_any && !cut);
  assign last_done_d = cut || (retire_any ? retire_last_done : last_done_q);
  assign held_d = last_valid_d && last_done_d && train_ptr_d == commit_ptr_d;
  assign full_d = held_d ? enq_ptr_d + ptr_t'(1) == commit_ptr_d + ptr_t'(Depth)
                         : enq_ptr_d == train_ptr_d + ptr_t'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) full_q <= 1'b0;
    else full_q <= full_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_ptr_q <= '0;
      fetch_ptr_q <= '0;
      commit_ptr_q <= '0;
      cycle_q <= '0;
    end else begin
      enq_ptr_q <= enq_ptr_d;
      fetch_ptr_q <= fetch_ptr_d;
      commit_ptr_q <= commit_ptr_d;
      cycle_q <= cycle_q + latency_t'(1);
    end
  end

  // Write entries, a new block last. A repair overrides the late target of the repair before it.
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Depth; entry++) begin
      for (int lane = 0; lane < ResolveWidth; lane++) begin
        // Keep the mispredict flag of an earlier repair at this record
        for (int r = 0; r < NumRecords; r++) begin
          if (info_we[lane] && info_idx[lane] == idx_t'(entry) && info_rec[lane] == r[1:0]) begin
            info_q[entry][r] <= '{
                resolved: info_new[lane].resolved,
                mispredict: info_new[lane].mispredict | info_q[entry][r].mispredict,
                latency: info_new[lane].latency
            };
          end
        end
      end
      if (late_we && late_idx == idx_t'(entry)) begin
        block_q[entry].target <= late_target;
      end
      if (fin_write && wait_idx == idx_t'(entry)) begin
        block_q[entry].target <= fin_i.target;
      end
      if (upd_valid && upd_idx == idx_t'(entry)) begin
        block_q[entry].end_offset <= upd_end_offset;
        block_q[entry].straddle <= upd_straddle;
        block_q[entry].exit_kind <= upd_exit_kind;
        block_q[entry].exit_rec <= upd_exit_rec;
        block_q[entry].rec <= upd_rec;
        if (upd_target_we) block_q[entry].target <= upd_target;
        for (int r = 0; r < NumRecords; r++) begin
          if (upd_info_we[r]) info_q[entry][r] <= upd_info[r];
        end
      end
      if (enq_write && enq_ptr_q[IdxWidth-1:0] == idx_t'(entry)) begin
        block_q[entry] <= enq_i.block;
        info_q[entry]  <= '0;
        stamp_q[entry] <= cycle_q;
      end
    end
  end

  // Mark the entries whose walk metadata comes from the finalise RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_done_q <= '0;
      fin_read_q <= 1'b0;
    end else begin
      for (int entry = 0; entry < Depth; entry++) begin
        if (enq_write && enq_ptr_q[IdxWidth-1:0] == idx_t'(entry)) fin_done_q[entry] <= 1'b0;
        else if (fin_write && wait_idx == idx_t'(entry)) fin_done_q[entry] <= 1'b1;
      end
      if (reader_re) fin_read_q <= fin_done_q[reader_raddr];
    end
  end

  // Saturate the age of an entry once 255 cycles have passed since its enqueue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_q <= '0;
    end else begin
      for (int entry = 0; entry < Depth; entry++) begin
        if (enq_write && enq_ptr_q[IdxWidth-1:0] == idx_t'(entry)) aged_q[entry] <= 1'b0;
        else if (stamp_q[entry] == cycle_q + latency_t'(1)) aged_q[entry] <= 1'b1;
      end
    end
  end

  // Measure resolve latency in the cycle of the resolve
  for (genvar lane = 0; lane < ResolveWidth; lane++) begin : g_latency
    idx_t idx;
    assign idx = idx_t'(resolve_i[lane].ftq_idx);
    assign resolve_latency[lane] = aged_q[idx] ? '1 : cycle_q - stamp_q[idx];
  end

  // Repair and redirect
  mbp_ftq_repair #(
      .Depth(Depth)
  ) u_repair (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_busy_i     (init_busy_i),
      .blocks_i        (block_q),
      .commit_ptr_i    (commit_ptr_q),
      .fetch_ptr_i     (fetch_ptr_q),
      .last_valid_i    (last_valid_q),
      .last_done_i     (last_done_q),
      .last_offset_i   (last_offset_q),
      .predecode_i     (predecode_i),
      .resolve_i       (resolve_i),
      .latency_i       (resolve_latency),
      .be_redirect_i   (be_redirect_i),
      .upd_valid_o     (upd_valid),
      .upd_idx_o       (upd_idx),
      .upd_end_offset_o(upd_end_offset),
      .upd_straddle_o  (upd_straddle),
      .upd_exit_kind_o (upd_exit_kind),
      .upd_exit_rec_o  (upd_exit_rec),
      .upd_target_we_o (upd_target_we),
      .upd_target_o    (upd_target),
      .upd_rec_o       (upd_rec),
      .upd_info_we_o   (upd_info_we),
      .upd_info_o      (upd_info),
      .info_we_o       (info_we),
      .info_idx_o      (info_idx),
      .info_rec_o      (info_rec),
      .info_o          (info_new),
      .late_we_o       (late_we),
      .late_idx_o      (late_idx),
      .late_target_o   (late_target),
      .squash_o        (squash),
      .squash_ptr_o    (squash_ptr),
      .cut_o           (cut),
      .ckpt_re_o       (repair_ckpt_re),
      .ckpt_raddr_o    (repair_ckpt_raddr),
      .ckpt_rdata_i    (ckpt_rdata),
      .busy_o          (repair_busy),
      .restart_o       (restart_o),
      .flush_req_o     (flush_req_o),
      .mispredict_o    (repair_mispredict),
      .correction_o    (repair_correction),
      .redirect_o      (repair_redirect)
  );

  // Commit reader
  mbp_ftq_reader #(
      .Depth(Depth)
  ) u_reader (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .blocks_i      (block_q),
      .info_i        (reader_info),
      .commit_ptr_i  (commit_ptr_q),
      .stall_i       (repair_busy),
      .train_ptr_o   (train_ptr),
      .re_o          (reader_re),
      .raddr_o       (reader_raddr),
      .meta_i        (reader_meta),
      .ckpt_i        (ckpt_rdata),
      .ckpt_taken_i  (repair_ckpt_re),
      .commit_valid_o(commit_valid_o),
      .commit_o      (commit_o),
      .commit_ready_i(commit_ready_i)
  );

  // Read the resolve records with the lane writes of this cycle, which follow a resolve by two
  // cycles and can meet the read of a block that has just committed
  always_comb begin
    reader_info = info_q[reader_raddr];
    for (int lane = 0; lane < ResolveWidth; lane++) begin
      for (int r = 0; r < NumRecords; r++) begin
        if (info_we[lane] && info_idx[lane] == reader_raddr && info_rec[lane] == r[1:0]) begin
          reader_info[r] = '{
              resolved: info_new[lane].resolved,
              mispredict: info_new[lane].mispredict | info_q[reader_raddr][r].mispredict,
              latency: info_new[lane].latency
          };
        end
      end
    end
  end

  assign commit_pending_o = train_ptr != commit_ptr_q;

  // Take the walk metadata of a finalised entry from its own RAM, which only the finalise write
  // writes, so that it never competes with an enqueue
  mbp_ram_1r1w #(
      .Macro(RamMacro),
      .Depth(Depth),
      .Width($bits(vpc_meta_t))
  ) u_fin_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (reader_re),
      .raddr_i(reader_raddr),
      .rdata_o(fin_rdata),
      .we_i   (fin_write),
      .waddr_i(wait_idx),
      .wdata_i(fin_i.vpc)
  );

  always_comb begin
    reader_meta = meta_rdata;
    if (fin_read_q) reader_meta.vpc = fin_rdata;
  end

  // Metadata and checkpoint arrays, repair first on the checkpoint read port
  assign ckpt_re = repair_ckpt_re || reader_re;
  assign ckpt_raddr = repair_ckpt_re ? repair_ckpt_raddr : reader_raddr;

  mbp_ram_1r1w #(
      .Macro(RamMacro),
      .Depth(Depth),
      .Width($bits(ftq_meta_t))
  ) u_meta_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (reader_re),
      .raddr_i(reader_raddr),
      .rdata_o(meta_rdata),
      .we_i   (enq_fire),
      .waddr_i(enq_ptr_q[IdxWidth-1:0]),
      .wdata_i(enq_i.meta)
  );

  mbp_ram_1r1w #(
      .Macro(RamMacro),
      .Depth(Depth),
      .Width($bits(ckpt_t))
  ) u_ckpt_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ckpt_re),
      .raddr_i(ckpt_raddr),
      .rdata_o(ckpt_rdata),
      .we_i   (enq_fire),
      .waddr_i(enq_ptr_q[IdxWidth-1:0]),
      .wdata_i(enq_i.ckpt)
  );

  // ---------------------------------------------------------------------------
  // Merge-point hints
  // ---------------------------------------------------------------------------

  // Keep the valid bits in flops and the payloads in a RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_valid_q <= '0;
    end else if (enq_fire) begin
      for (int s = 0; s < NumSlots; s++) begin
        hint_valid_q[enq_ptr_q[IdxWidth-1:0]][s] <= enq_i.hint[s].valid;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      hint_wdata[s].merge_pc = enq_i.hint[s].merge_pc;
      hint_wdata[s].distance = enq_i.hint[s].distance;
      hint_wdata[s].reg_vec  = enq_i.hint[s].reg_vec;
    end
  end

  // Read one cycle ahead at the next fetch pointer. The RAM returns the old word when the entry
  // is written in the cycle of its read, so that write is caught in a bypass register.
  assign hint_raddr = fetch_ptr_d[IdxWidth-1:0];

  mbp_ram_1r1w #(
      .Macro(RamMacro),
      .Depth(Depth),
      .Width($bits(hint_word_t))
  ) u_hint_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (1'b1),
      .raddr_i(hint_raddr),
      .rdata_o(hint_rdata),
      .we_i   (enq_fire),
      .waddr_i(enq_ptr_q[IdxWidth-1:0]),
      .wdata_i(hint_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hint_bypass_valid_q <= 1'b0;
    else hint_bypass_valid_q <= enq_fire && (enq_ptr_q[IdxWidth-1:0] == hint_raddr);
  end

  always_ff @(posedge clk_i) begin
    if (enq_fire && (enq_ptr_q[IdxWidth-1:0] == hint_raddr)) hint_bypass_q <= hint_wdata;
  end

  assign hint_word = hint_bypass_valid_q ? hint_bypass_q : hint_rdata;

  // Send a hint with its block while the slot's record still stands
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      hint_send[s] = fetch_fire && cfg_i.mpp_en && hint_valid_q[fetch_ptr_q[IdxWidth-1:0]][s]
          && fetch_block.rec[s].valid && !fetch_block.rec[s].false_hit;
      hint_o[s] = '0;
      if (hint_send[s]) begin
        hint_o[s].valid    = 1'b1;
        hint_o[s].ftq_idx  = ftq_idx_t'(fetch_ptr_q[IdxWidth-1:0]);
        hint_o[s].offset   = fetch_block.rec[s].offset;
        hint_o[s].merge_pc = hint_word[s].merge_pc;
        hint_o[s].distance = hint_word[s].distance;
        hint_o[s].reg_vec  = hint_word[s].reg_vec;
      end
    end
  end

  // Name the squashed range. It is empty when the repaired entry was the youngest, and valid
  // is not narrowed to a non-empty range because a pointer compare would lengthen this path.
  always_comb begin
    squash_o       = '0;
    squash_o.valid = squash;
    squash_o.first = ftq_ptr_t'(squash_ptr);
    squash_o.last  = ftq_ptr_t'(enq_ptr_q);
  end

  // Present each accepted block to the prefetch unit one cycle later. The payload is loaded in
  // every cycle to keep the late enqueue fields free of an enable.
  always_comb begin
    pf_enq_d          = '0;
    pf_enq_d.valid    = enq_fire;
    pf_enq_d.ptr      = ftq_ptr_t'(enq_ptr_q);
    pf_enq_d.start_pc = enq_i.block.start_pc;
    pf_enq_d.straddle = enq_i.block.straddle;
    pf_enq_d.asid     = enq_i.block.asid;
    pf_enq_d.priv     = enq_i.block.priv;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pf_enq_q <= '0;
    else pf_enq_q <= pf_enq_d;
  end

  // Copy the pointers for the prefetch unit. The enqueue pointer's own register drives the write
  // decode of every entry, and a port taken from it missed its budget in synthesis.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_enq_ptr_q   <= '0;
      pf_fetch_ptr_q <= '0;
    end else begin
      pf_enq_ptr_q   <= enq_ptr_d;
      pf_fetch_ptr_q <= fetch_ptr_d;
    end
  end

  assign pf_enq_o    = pf_enq_q;
  assign enq_ptr_o   = ftq_ptr_t'(pf_enq_ptr_q);
  assign fetch_ptr_o = ftq_ptr_t'(pf_fetch_ptr_q);

  // Register the events
  always_comb begin
    events_d = '0;
    events_d.fetch_sent = fetch_fire;
    events_d.hint_sent = |hint_send;
    events_d.mispredict = repair_mispredict;
    events_d.correction = repair_correction;
    events_d.be_redirect = repair_redirect;
    events_d.block_commit = commit_valid_o && commit_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) events_q <= '0;
    else events_q <= events_d;
  end

  assign events_o = events_q;

  // Count the cycles in which s3 offers a block that cannot be written. The full-queue event leaves
  // out refusals of a repair with free entries, because its restart removes the refused block.
  logic refuse_q;
  logic refuse_train_q;
  logic full_train_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refuse_q       <= 1'b0;
      refuse_train_q <= 1'b0;
      full_train_q   <= 1'b0;
    end else begin
      refuse_q       <= enq_offer_i && !enq_ready_o;
      refuse_train_q <= enq_offer_i && !enq_ready_o && commit_pending_o;
      full_train_q   <= enq_offer_i && !enq_ready_o && full && commit_pending_o;
    end
  end

  assign evt_ftq_refuse_o       = refuse_q;
  assign evt_ftq_refuse_train_o = refuse_train_q;
  assign evt_ftq_full_train_o   = full_train_q;

  // Checks
  ptr_t commit_span;
  ptr_t fetch_span;
  ptr_t enq_span;
  ptr_t live_span;
  assign commit_span = commit_ptr_q - train_ptr;
  assign fetch_span = fetch_ptr_q - train_ptr;
  assign enq_span = enq_ptr_q - train_ptr;
  assign live_span = fetch_ptr_q - commit_ptr_q;

  `MBP_ASSERT(PointerOrder_A,
              commit_span <= fetch_span && fetch_span <= enq_span && enq_span <= ptr_t'(Depth),
              clk_i, rst_ni)
  `MBP_ASSERT(Occupancy_A, used <= ptr_t'(Depth), clk_i, rst_ni)
  `MBP_ASSERT(FullAtDepth, full == (used == ptr_t'(Depth)), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(EnqueueFull_A, enq_fire && full, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(FetchDead_A, fetch_fire && fetch_ptr_q == enq_ptr_q, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(RetireAfterRedirect_A, cut && retire_any, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(EnqueueInSquash_A, enq_fire && squash, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(EnqueueInRemoval_A, enq_fire && fin_remove, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(TwoWaiting_A, enq_fire && enq_wait_i && wait_valid_q, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(FetchWaiting_A, fetch_fire && wait_valid_q && fetch_ptr_q == wait_ptr_q, clk_i,
                    rst_ni)
  `MBP_ASSERT(WaitUnsent_A, wait_valid_q |-> wait_ptr_q - fetch_ptr_q < enq_ptr_q - fetch_ptr_q,
              clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      RepairOnWaiting_A,
      wait_valid_q && ((upd_valid && upd_idx == wait_idx) || (late_we && late_idx == wait_idx)),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(FetchDuringWrite_A, fetch_valid_o && upd_valid, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(CommitReadDuringWrite_A, reader_re && upd_valid, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(EnqueueOnWrite_A, enq_write && upd_valid && upd_idx == enq_ptr_q[IdxWidth-1:0],
                    clk_i, rst_ni)
  `MBP_ASSERT(HintOnlyWithTransfer_A, (|hint_send) |-> fetch_fire, clk_i, rst_ni)
  `MBP_ASSERT(HintPayloadKnown_A, (|hint_send) |-> !$isunknown(hint_o), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(EnqReadyKnown_A, enq_ready_o, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(EnqOfferKnown_A, enq_offer_i, clk_i, rst_ni)
  `MBP_ASSERT(EnqOnlyOffered_A, enq_i.valid |-> enq_offer_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(FetchValidKnown_A, fetch_valid_o, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(FetchKnown_A, fetch_valid_o ? fetch_o : '0, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(CommitPendingKnown_A, commit_pending_o, clk_i, rst_ni)

  // Prefetch outputs
  ptr_t pf_ptr;
  ptr_t enq_ptr_out;
  ptr_t fetch_ptr_out;
  idx_t pf_idx;
  logic pf_enq_matches;
  assign pf_ptr = ptr_t'(pf_enq_o.ptr);
  assign enq_ptr_out = ptr_t'(enq_ptr_o);
  assign fetch_ptr_out = ptr_t'(fetch_ptr_o);
  assign pf_idx = pf_ptr[IdxWidth-1:0];
  assign pf_enq_matches = pf_enq_o.start_pc == block_q[pf_idx].start_pc
      && pf_enq_o.straddle == block_q[pf_idx].straddle && pf_enq_o.asid == block_q[pf_idx].asid
      && pf_enq_o.priv == block_q[pf_idx].priv;

  `MBP_ASSERT(PfEnqIsYoungest_A, pf_enq_o.valid |-> enq_ptr_out == pf_ptr + ptr_t'(1), clk_i,
              rst_ni)
  `MBP_ASSERT(PfEnqMatchesEntry_A, pf_enq_o.valid |-> pf_enq_matches, clk_i, rst_ni)
  `MBP_ASSERT(PfEnqUnsent_A,
              pf_enq_o.valid |-> pf_ptr - fetch_ptr_out < enq_ptr_out - fetch_ptr_out, clk_i,
              rst_ni)
  `MBP_ASSERT_KNOWN(PfEnqValidKnown_A, pf_enq_o.valid, clk_i, rst_ni)
  `MBP_ASSERT(PfEnqKnown_A, pf_enq_o.valid |-> !$isunknown(pf_enq_o), clk_i, rst_ni)
  `MBP_ASSERT(FetchNotPastEnqueue_A, enq_ptr_out - fetch_ptr_out <= ptr_t'(Depth), clk_i, rst_ni)

  // The prefetch unit sees a squash in its cycle and a walk removal as the enqueue pointer moving
  // back in the next cycle. A squash removes every unsent entry, and a walk removes no sent one.
  `MBP_ASSERT(SquashFromSent_A, squash |-> squash_ptr - commit_ptr_q <= fetch_ptr_q - commit_ptr_q,
              clk_i, rst_ni)
  `MBP_ASSERT(WalkRemovalUnsent_A, fin_remove |-> fin_ptr - fetch_ptr_q <= enq_ptr_q - fetch_ptr_q,
              clk_i, rst_ni)
  `MBP_ASSERT(WalkRemovalMovesBack_A, fin_remove |=> enq_ptr_out == $past(fin_ptr), clk_i, rst_ni)

  // Every retire lane names a fetched, uncommitted entry, in queue order
  for (genvar lane = 0; lane < RetireWidth; lane++) begin : g_retire_check
    idx_t expected;
    idx_t distance;
    assign expected = commit_ptr_q[IdxWidth-1:0] + idx_t'(retire_before[lane]);
    assign distance = idx_t'(retire_i[lane].ftq_idx) - commit_ptr_q[IdxWidth-1:0];

    `MBP_ASSERT(RetireLive_A, retire_i[lane].valid |-> ptr_t'(distance) < live_span, clk_i, rst_ni)
    `MBP_ASSERT(RetireOrder_A, retire_i[lane].valid |-> idx_t'(retire_i[lane].ftq_idx) == expected,
                clk_i, rst_ni)
  end

endmodule
