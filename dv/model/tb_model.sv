// Reference model self-test

module tb_model;
  import mbp_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned LoopTrips = 12;

  // Byte addresses of the branches
  localparam logic [47:0] ResetAddr = 48'h1000;
  localparam logic [47:0] LoopHead = 48'h1060;
  localparam logic [47:0] ExitCond = 48'h1064;
  localparam logic [47:0] JumpOut = 48'h1074;
  localparam logic [47:0] JumpMid = 48'h10a0;
  localparam logic [47:0] JumpBack = 48'h10a8;
  localparam logic [47:0] AfterLoop = 48'h1200;
  localparam logic [47:0] TrapAddr = 48'h2000;

  logic clk_i;
  logic rst_ni;

  `include "mbp_tb_dut.svh"

  assign reset_pc = pc_t'(ResetAddr >> 1);

  // Clock and watchdog
  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  longint unsigned cycle;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Program: every instruction is 32 bits, branches listed here
  typedef struct {
    br_type_e btype;
    pc_t      target;
  } branch_t;

  branch_t branches[pc_t];
  int unsigned trips;

  function automatic pc_t pc_of(logic [47:0] addr);
    return pc_t'(addr >> 1);
  endfunction

  function automatic void actual(pc_t pc, output logic taken, output pc_t target);
    taken  = 1'b0;
    target = pc + pc_t'(2);
    if (!branches.exists(pc)) return;
    if (branches[pc].btype == BrCond) taken = (trips == LoopTrips);
    else taken = 1'b1;
    if (taken) target = branches[pc].target;
  endfunction

  // Refuse prefetches in three cycles of every seven, so that requests wait and are withdrawn
  always @(posedge clk_i) pf_ready <= (cycle % 7) >= 3;

  // Fetch capture
  fetch_target_t blocks[$];
  int unsigned drop_until;

  always @(posedge clk_i) begin
    if (rst_ni && fetch_valid && fetch_ready && cycle >= drop_until) blocks.push_back(fetch);
  end

  // Drive tasks
  task automatic idle_ports();
    predecode   = '0;
    resolve     = '0;
    retire      = '0;
    be_redirect = '0;
  endtask

  task automatic next_block(output fetch_target_t blk);
    while (blocks.size() == 0) @(posedge clk_i) #1;
    blk = blocks.pop_front();
  endtask

  // Squash what the unit sent before the repair
  task automatic squash();
    blocks.delete();
    drop_until = cycle + 3;
  endtask

  task automatic retire_upto(fetch_target_t blk, pc_t last_pc, bit last);
    retire_t [RetireWidth-1:0] lanes;
    int                        lane;
    lanes = '0;
    lane  = 0;
    for (pc_t pc = blk.start_pc; pc <= last_pc; pc += 2) begin
      lanes[lane].valid   = 1'b1;
      lanes[lane].pc      = pc;
      lanes[lane].ftq_idx = blk.ftq_idx;
      lanes[lane].last    = last && (pc == last_pc);
      lane++;
    end
    retire = lanes;
    @(posedge clk_i) #1;
    retire = '0;
  endtask

  // Execute one block on the true path; returns the next PC
  int unsigned repairs;
  int unsigned loop_repairs;
  bit          redirect_pending;
  pc_t         redirect_at;
  pc_t         redirect_to;

  task automatic execute(fetch_target_t blk, inout pc_t true_pc);
    pc_t region_base;
    region_base = {blk.start_pc[PcWidth-1:OffsetWidth], 4'd0};
    if (blk.start_pc != true_pc) begin
      $display("FAIL: block %0d starts at %h, true path at %h", blk.ftq_idx, blk.start_pc << 1,
               true_pc << 1);
      $fatal(1, "off path");
    end
    for (pc_t pc = blk.start_pc; pc <= region_base + blk.end_offset; pc += 2) begin
      offset_t o;
      bit      predicted;
      logic    taken;
      pc_t     target;
      o         = pc[OffsetWidth-1:0];
      predicted = blk.exit_kind == ExitTaken && blk.exit_slot != RecNone && blk.exit_offset == o;
      actual(pc, taken, target);

      // Back-end redirect in mid-block after the loop
      if (redirect_pending && pc == redirect_at) begin
        $display("tb: redirect to %h after retiring %h", redirect_to << 1, (pc - 2) << 1);
        be_redirect.valid = 1'b1;
        be_redirect.pc    = redirect_to;
        be_redirect.asid  = '0;
        be_redirect.priv  = 2'd3;
        be_redirect.flush = FlushNone;
        retire_upto(blk, pc, 1'b0);
        be_redirect = '0;
        squash();
        redirect_pending = 1'b0;
        true_pc = redirect_to;
        return;
      end

      // Predecode: a predicted branch that is not there, or a missed jump
      if (predicted && !branches.exists(pc)) begin
        predecode = '{
            valid: 1'b1,
            ftq_idx: blk.ftq_idx,
            offset: o,
            kind: CorrFalseHit,
            br_type: BrJump,
            rvc: 1'b0,
            target: pc + 2
        };
        @(posedge clk_i) #1;
        predecode = '0;
        squash();
        repairs++;
        retire_upto(blk, pc, 1'b1);
        true_pc = pc + 2;
        return;
      end
      if (!branches.exists(pc)) continue;
      if (branches[pc].btype == BrJump && !predicted) begin
        $display("tb: missed jump at %h", pc << 1);
        predecode = '{
            valid: 1'b1,
            ftq_idx: blk.ftq_idx,
            offset: o,
            kind: CorrMissedJump,
            br_type: BrJump,
            rvc: 1'b0,
            target: target
        };
        @(posedge clk_i) #1;
        predecode = '0;
        squash();
        repairs++;
        loop_repairs++;
        retire_upto(blk, pc, 1'b1);
        true_pc = target;
        return;
      end

      // Resolve every branch, repairing a wrong shape
      begin
        bit wrong;
        wrong = (taken != predicted) || (taken && target != blk.target);
        resolve[0] = '{
            valid: 1'b1,
            ftq_idx: blk.ftq_idx,
            offset: o,
            br_type: branches[pc].btype,
            rvc: 1'b0,
            taken: taken,
            target: target,
            mispredict: wrong
        };
        @(posedge clk_i) #1;
        resolve = '0;
        if (wrong) begin
          $display("tb: mispredict at %h, taken %0b", pc << 1, taken);
          squash();
          repairs++;
          loop_repairs++;
          retire_upto(blk, pc, 1'b1);
          true_pc = target;
          return;
        end
        if (taken) break;
      end
    end
    retire_upto(blk, region_base + blk.end_offset - 1, 1'b1);
    true_pc = blk.target;
  endtask

  // Directed sequence
  int unsigned errors;
  initial begin
    fetch_target_t blk;
    pc_t           true_pc;
    int unsigned   late_repairs;
    bit            bimodal_step;
    int unsigned   bim_under_tagged;
    bit            step_failed;
    cycle                     = 0;
    drop_until                = 0;
    repairs                   = 0;
    loop_repairs              = 0;
    trips                     = 0;
    redirect_pending          = 1'b0;
    redirect_at               = pc_of(AfterLoop) + 2;
    redirect_to               = pc_of(TrapAddr);
    bimodal_step              = $test$plusargs("bimodal_step");
    bim_under_tagged          = 0;
    step_failed               = 1'b0;
    branches[pc_of(ExitCond)] = '{btype: BrCond, target: pc_of(AfterLoop)};
    branches[pc_of(JumpOut)]  = '{btype: BrJump, target: pc_of(JumpMid)};
    branches[pc_of(JumpBack)] = '{btype: BrJump, target: pc_of(LoopHead)};
    rst_ni                    = 1'b0;
    fetch_ready               = 1'b1;
    mp_stream                 = '0;
    apb_req                   = '0;
    idle_ports();

    $display("tb: reset");
    repeat (4) @(posedge clk_i) #1;
    rst_ni  = 1'b1;
    true_pc = pc_of(ResetAddr);

    // Hold fetch after the initialization walk, so the FTQ fills and the prefetch unit scans it
    $display("tb: fetch held while the FTQ fills");
    fetch_ready = 1'b0;
    repeat (300) @(posedge clk_i) #1;
    fetch_ready = 1'b1;

    // Sequential blocks up to the loop
    $display("tb: sequential blocks");
    while (true_pc != pc_of(
        LoopHead
    )) begin
      next_block(blk);
      execute(blk, true_pc);
    end

    // Loop of two taken jumps, left by the conditional on the last trip
    $display("tb: loop of %0d trips", LoopTrips);
    late_repairs = 0;
    while (true_pc != pc_of(
        AfterLoop
    )) begin
      if (true_pc == pc_of(LoopHead)) begin
        trips++;
        if (trips == LoopTrips - 4) loop_repairs = 0;
      end
      next_block(blk);
      execute(blk, true_pc);
    end
    late_repairs = loop_repairs;
    $display("tb: loop done, %0d repairs in the last trips", late_repairs);

    // Mid-block redirect, then a few blocks at the trap address
    redirect_pending = 1'b1;
    while (redirect_pending) begin
      next_block(blk);
      execute(blk, true_pc);
    end
    $display("tb: trap handler");
    for (int i = 0; i < 4; i++) begin
      next_block(blk);
      execute(blk, true_pc);
    end

    // Run the loop again, so the exit allocated at the first exit provides from a tagged table
    if (bimodal_step) begin
      $display("tb: second loop, bimodal steps under a tagged provider");
      redirect_at      = pc_of(TrapAddr + 48'h80) + 2;
      redirect_to      = pc_of(LoopHead);
      redirect_pending = 1'b1;
      while (redirect_pending) begin
        next_block(blk);
        execute(blk, true_pc);
      end
      trips = 0;
      while (true_pc != pc_of(
          AfterLoop
      )) begin
        if (true_pc == pc_of(LoopHead)) trips++;
        next_block(blk);
        execute(blk, true_pc);
      end
      for (int i = 0; i < 4; i++) begin
        next_block(blk);
        execute(blk, true_pc);
      end
    end

    // Let training drain, then close the model
    repeat (200) @(posedge clk_i);
    errors = dut.u_model_check.finish();
    bim_under_tagged = dut.u_model_check.model.stat_bim_under_tagged;
    $display("tb: %0d repairs, %0d model errors, %0d bimodal steps under a tagged provider",
             repairs, errors, bim_under_tagged);
    if (bimodal_step && bim_under_tagged == 0) step_failed = 1'b1;
    if (errors != 0) $display("FAIL: %0d model mismatches", errors);
    else if (late_repairs != 1)
      $display("FAIL: %0d repairs in the last trips, expected only the loop exit", late_repairs);
    else if (step_failed)
      $display("FAIL: no conditional trained its bimodal counter under a tagged provider");
    else $display("PASS");
    if (errors != 0 || late_repairs != 1 || step_failed) $fatal(1, "tb_model failed");
    $finish;
  end

endmodule
