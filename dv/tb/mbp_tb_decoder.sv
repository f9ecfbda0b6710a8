// Decoder model

module mbp_tb_decoder
  import mbp_pkg::*;
  import mbp_tb_pkg::*;
(
    output predecode_t predecode_o
);

  // Settings
  int unsigned backlog_limit = 32;

  // Decoded instructions for the back end
  tb_insn_t    out                [$];

  // Sequential continuation of the last block
  logic        skip_valid;
  addr_t       skip_pc;
  addr_t       fall_end;

  // Block held until the return stack's target shows on the fetch port
  logic        hold_valid;
  tb_insn_t    hold               [$];

  // Corrections sent
  longint      corrections        [4] = '{0, 0, 0, 0};
  longint      stale_sent = 0;
  int unsigned stale_percent = 0;

  // Results of the current step
  tb_squash_t  squash_now;
  tb_restart_t restart_now;

  predecode_t  predecode_q;
  assign predecode_o = predecode_q;

  function automatic void reset_state();
    out.delete();
    hold.delete();
    hold_valid = 1'b0;
    skip_valid = 1'b0;
    fall_end   = '1;
  endfunction

  function automatic void squash(input tb_squash_t sq);
    for (int i = out.size() - 1; i >= 0; i--) begin
      if (sq.all || out[i].block_seq > sq.block_seq ||
          (out[i].block_seq == sq.block_seq && out[i].offset > sq.offset))
        out.delete(i);
    end
    if (hold_valid && (sq.all || hold[0].block_seq > sq.block_seq)) begin
      hold.delete();
      hold_valid = 1'b0;
    end
    skip_valid = 1'b0;
    fall_end   = '1;
  endfunction

  function automatic logic [15:0] halfword(input tb_block_t block, input addr_t address);
    addr_t base;
    addr_t h;
    base = region_address(block.ft.start_pc);
    h = (address - base) >> 1;
    if (h < RegionHalfwords) return block.hw[h];
    if (h == RegionHalfwords && block.ft.straddle) return block.hw[RegionHalfwords];
    // A 32-bit instruction across the region edge of a fall-through block is
    // completed from the next sequential block, which the model reads directly.
    return image_hw(address);
  endfunction

  function automatic predecode_t correction(input tb_block_t block, input addr_t pc,
                                            input corr_kind_e kind, input decoded_t d,
                                            input int len, input addr_t target);
    predecode_t p;
    p = '0;
    p.valid = 1'b1;
    p.ftq_idx = block.ft.ftq_idx;
    p.offset = offset_t'((pc - region_address(block.ft.start_pc)) >> 1);
    p.kind = kind;
    p.br_type = d.btype;
    p.rvc = len == 2;
    p.target = pc_of(target);
    return p;
  endfunction

  // Decode one block, correct its prediction where the decoder can, and queue its instructions
  task automatic decode_block(input tb_block_t block, input logic dry, output predecode_t corr);
    addr_t base;
    addr_t pc;
    addr_t stop;
    addr_t exit_pc;
    logic taken;
    logic done;
    int len;
    logic [31:0] insn;
    logic [15:0] first;
    decoded_t d;
    tb_insn_t x;
    tb_insn_t list[$];

    corr = '0;
    base = region_address(block.ft.start_pc);
    pc = byte_address(block.ft.start_pc);
    stop = base + 2 * (addr_t'(block.ft.end_offset) + 1);
    exit_pc = base + 2 * addr_t'(block.ft.exit_offset);
    taken = block.ft.exit_kind == ExitTaken;
    if (block.ft.straddle && taken) stop = base + 34;

    // Skip the tail of an instruction that the previous block started
    if (skip_valid && pc == fall_end && skip_pc > pc) pc = skip_pc;
    if (!dry) skip_valid = 1'b0;

    done = 1'b0;
    while (!done && pc < stop) begin
      first = halfword(block, pc);
      len = insn_length(first);
      insn = (len == 4) ? {halfword(block, pc + 2), first} : {16'd0, first};
      d = decode(pc, insn);
      x = '0;
      x.block_seq = block.seq;
      x.ftq_idx = block.ft.ftq_idx;
      x.pc = pc;
      x.offset = offset_t'((pc - base) >> 1);
      x.insn = insn;
      x.len = 3'(len);
      x.dec = d;
      x.pred_known = 1'b1;
      x.pred_next = pc + addr_t'(len);
      x.corr_cycle = cycle;

      if (taken && pc <= exit_pc && exit_pc < pc + addr_t'(len)) begin
        // The instruction that covers the predicted exit
        done = 1'b1;
        if (pc != exit_pc || !d.branch) begin
          corr = correction(block, pc, CorrFalseHit, d, len, pc + addr_t'(len));
          x.corrected = 1'b1;
        end else if (d.direct && d.target != byte_address(block.ft.target)) begin
          corr = correction(block, pc, CorrWrongTarget, d, len, d.target);
          x.corrected = 1'b1;
          x.pred_taken = 1'b1;
          x.pred_next = d.target;
        end else begin
          x.pred_taken = 1'b1;
          x.pred_next  = byte_address(block.ft.target);
        end
        if (len == 4 && exit_pc == base + 30 && !block.ft.straddle && x.pred_next != pc + 4)
          tb_error($sformatf(
                   "fetch %0d: taken 32-bit exit at halfword 15 without straddle", block.ft.ftq_idx
                   ));
      end else if (d.branch && d.btype inside {BrJump, BrCall}) begin
        done = 1'b1;
        corr = correction(block, pc, CorrMissedJump, d, len, d.target);
        x.corrected = 1'b1;
        x.pred_taken = 1'b1;
        x.pred_next = d.target;
      end else if (d.branch && d.btype == BrRet) begin
        done = 1'b1;
        corr = correction(block, pc, CorrMissedRet, d, len, '0);
        x.corrected = 1'b1;
        x.pred_taken = 1'b1;
        x.pred_known = 1'b0;
      end
      list.push_back(x);
      pc += addr_t'(len);
    end

    if (dry) return;
    if (list.size() == 0) begin
      tb_error($sformatf(
               "fetch %0d at %h holds no instruction of its own",
               block.ft.ftq_idx,
               byte_address(
                   block.ft.start_pc
               )
               ));
      return;
    end
    list[$].last = 1'b1;

    // Remember a fall-through block's end for the next sequential block
    fall_end = '1;
    if (!corr.valid && !taken) begin
      fall_end = stop;
      if (pc > stop) begin
        skip_valid = 1'b1;
        skip_pc = pc;
      end
    end

    if (corr.valid) begin
      corrections[corr.kind]++;
      squash_now = '{valid: 1'b1, all: 1'b0, block_seq: block.seq, offset: corr.offset};
      restart_now = '0;
      restart_now.valid = 1'b1;
      restart_now.request = cycle;
      restart_now.idx_valid = 1'b1;
      restart_now.idx = block.ft.ftq_idx + 1'b1;
      restart_now.pc_valid = corr.kind != CorrMissedRet;
      restart_now.pc = byte_address(corr.target);
      repair_cycle = cycle;
    end
    if (corr.valid && corr.kind == CorrMissedRet) begin
      hold = list;
      hold_valid = 1'b1;
    end else begin
      foreach (list[i]) out.push_back(list[i]);
    end
  endtask

  // Decode the next block unless the back end is backed up
  task automatic step(ref tb_block_t ready[$], input int backlog, output predecode_t corr,
                      input logic restart_valid, input addr_t restart_pc);
    tb_block_t block;
    corr = '0;
    squash_now = '0;
    restart_now = '0;
    if (hold_valid) begin
      if (!restart_valid) begin
        predecode_q <= '0;
        return;
      end
      hold[$].pred_known = 1'b1;
      hold[$].pred_next  = restart_pc;
      foreach (hold[i]) out.push_back(hold[i]);
      hold.delete();
      hold_valid = 1'b0;
    end
    if (ready.size() != 0 && backlog + out.size() < backlog_limit) begin
      block = ready.pop_front();
      decode_block(block, 1'b0, corr);
    end
    predecode_q <= corr;
  endtask

  task automatic hold_reset();
    predecode_q <= '0;
  endtask

  // Send the correction of a block that the back end squashes in this same cycle, which the
  // unit must drop because the older repair wins
  task automatic stale_correction(input tb_block_t block, output logic sent);
    predecode_t corr;
    decode_block(block, 1'b1, corr);
    sent = corr.valid;
    if (sent) begin
      predecode_q <= corr;
      stale_sent++;
    end
  endtask

endmodule
