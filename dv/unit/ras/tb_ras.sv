// Return stack directed testbench

module tb_ras;
  import mbp_pkg::*;

  localparam int unsigned WatchdogCycles = 2000;

  logic         clk;
  logic         rst_n;
  logic         flush;
  ras_upd_t     upd;
  ras_restore_t restore;
  ras_ckpt_t    ckpt;

  int unsigned  cycle;
  int unsigned  checks;

  mbp_ras dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .flush_i  (flush),
      .upd_i    (upd),
      .restore_i(restore),
      .ckpt_o   (ckpt)
  );

  // Clock and watchdog
  `include "mbp_tb_clock.svh"

  // Distinct return addresses
  function automatic pc_t addr(input int unsigned n);
    return pc_t'(47'h1000_0000 + 47'(n) * 47'h10);
  endfunction

  task automatic idle();
    flush   = 1'b0;
    upd     = '0;
    restore = '0;
  endtask

  // Drive one cycle and wait for its result
  task automatic step();
    @(negedge clk);
    idle();
  endtask

  task automatic push(input pc_t a);
    upd.valid = 1'b1;
    upd.act.op = RasPush;
    upd.act.push_addr = a;
    step();
  endtask

  task automatic pop();
    upd.valid  = 1'b1;
    upd.act.op = RasPop;
    step();
  endtask

  task automatic coroutine(input pc_t a);
    upd.valid = 1'b1;
    upd.act.op = RasPopPush;
    upd.act.push_addr = a;
    step();
  endtask

  task automatic restore_to(input ras_ckpt_t c, input ras_op_e op, input pc_t a);
    restore.valid = 1'b1;
    restore.ckpt = c;
    restore.act.op = op;
    restore.act.push_addr = a;
    step();
  endtask

  task automatic expect_top(input string what, input int unsigned tos, input pc_t top);
    checks++;
    if (ckpt.tos !== RasPtrWidth'(tos) || ckpt.top !== top) begin
      $display("FAIL: %s: tos %0d top %h, expected tos %0d top %h", what, ckpt.tos, ckpt.top, tos,
               top);
      $fatal(1);
    end
  endtask

  ras_ckpt_t saved;

  initial begin
    cycle  = 0;
    checks = 0;
    idle();

    // Reset from the random start state
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    expect_top("after reset", 0, '0);
    $display("tb_ras: reset clears the stack");

    // Push, pop and coroutine
    push(addr(1));
    expect_top("push 1", 1, addr(1));
    push(addr(2));
    expect_top("push 2", 2, addr(2));
    pop();
    expect_top("pop", 1, addr(1));
    coroutine(addr(3));
    expect_top("coroutine", 1, addr(3));
    pop();
    expect_top("pop to empty", 0, '0);
    upd.valid  = 1'b1;
    upd.act.op = RasNone;
    step();
    expect_top("no action", 0, '0);
    upd.act.op = RasPush;
    upd.act.push_addr = addr(9);
    step();
    expect_top("invalid update", 0, '0);
    $display("tb_ras: push, pop and coroutine");

    // Restore repairs the top after a wrong-path pop and push
    push(addr(10));
    push(addr(11));
    saved = ckpt;
    pop();
    push(addr(12));
    expect_top("wrong path", 2, addr(12));
    restore_to(saved, RasNone, '0);
    expect_top("restore", 2, addr(11));
    pop();
    expect_top("pop after restore", 1, addr(10));

    // Restore with each action
    push(addr(11));
    saved = ckpt;
    push(addr(13));
    push(addr(14));
    restore_to(saved, RasPush, addr(15));
    expect_top("restore and push", 3, addr(15));
    pop();
    expect_top("below the restored push", 2, addr(11));
    restore_to(saved, RasPop, '0);
    expect_top("restore and pop", 1, addr(10));
    restore_to(saved, RasPopPush, addr(16));
    expect_top("restore and coroutine", 2, addr(16));

    // Restore beats an update in the same cycle
    restore.valid = 1'b1;
    restore.ckpt = saved;
    restore.act.op = RasNone;
    upd.valid = 1'b1;
    upd.act.op = RasPush;
    upd.act.push_addr = addr(17);
    step();
    expect_top("restore beats update", 2, addr(11));
    $display("tb_ras: restore with every action");

    // Pointer-and-top limit: the wrong path pops twice and pushes, so the
    // entry below the restored top keeps the wrong-path address.
    push(addr(20));
    expect_top("third entry", 3, addr(20));
    saved = ckpt;
    pop();
    pop();
    push(addr(21));
    expect_top("wrong-path push", 2, addr(21));
    restore_to(saved, RasNone, '0);
    expect_top("top restored", 3, addr(20));
    pop();
    expect_top("entry below the top is not repaired", 2, addr(21));
    pop();
    expect_top("older entry intact", 1, addr(10));
    $display("tb_ras: pointer-and-top limit shows as expected");

    // Overflow wraps and overwrites the oldest entry
    flush = 1'b1;
    step();
    for (int unsigned n = 1; n <= RasDepth + 1; n++) begin
      push(addr(100 + n));
      expect_top("wrap push", n % RasDepth, addr(100 + n));
    end
    for (int unsigned n = RasDepth + 1; n >= 3; n--) begin
      pop();
      expect_top("wrap pop", (n - 1) % RasDepth, addr(100 + n - 1));
    end
    pop();
    expect_top("oldest entry overwritten", 1, addr(100 + RasDepth + 1));
    pop();
    expect_top("second wrap", 0, addr(100 + RasDepth));
    pop();
    expect_top("pointer wraps below zero", RasDepth - 1, addr(100 + RasDepth - 1));
    $display("tb_ras: overflow wraps");

    // Flush clears every entry and beats a restore in the same cycle
    flush = 1'b1;
    restore.valid = 1'b1;
    restore.ckpt = saved;
    restore.act.op = RasPush;
    restore.act.push_addr = addr(30);
    step();
    expect_top("flush", 0, '0);
    for (int unsigned n = 1; n <= RasDepth; n++) begin
      pop();
      expect_top("flushed entry", (RasDepth - n) % RasDepth, '0);
    end
    $display("tb_ras: flush clears the stack");

    // Reset in mid-traffic, then a push in the first cycle after it
    push(addr(40));
    push(addr(41));
    upd.valid = 1'b1;
    upd.act.op = RasPush;
    upd.act.push_addr = addr(42);
    #2 rst_n = 1'b0;
    @(negedge clk);
    expect_top("in reset", 0, '0);
    idle();
    @(negedge clk);
    rst_n = 1'b1;
    push(addr(43));
    expect_top("first cycle after reset", 1, addr(43));
    pop();
    pop();
    expect_top("reset cleared the entries", 31, '0);
    $display("tb_ras: reset in mid-traffic");

    $display("tb_ras: %0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
