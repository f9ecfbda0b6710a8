// Return stack directed testbench

module tb_ras;
  import mbp_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Hold = RasHoldCycles;
  localparam int unsigned RandomCycles = 12000;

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

  task automatic rewind_to(input ras_ckpt_t c, input int unsigned age, input ras_op_e op,
                           input pc_t a);
    restore.valid = 1'b1;
    restore.age = RasAgeWidth'(age);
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

  // Fill every entry after a flush, which leaves the pointer at 0 and the 32nd push on top
  task automatic full_stack();
    flush = 1'b1;
    step();
    for (int unsigned n = 1; n <= RasDepth; n++) push(addr(200 + n));
    expect_top("full stack", 0, addr(200 + RasDepth));
  endtask

  // Small model of the stack with its state at the start of the last Hold cycles
  typedef struct {
    pc_t         entry[RasDepth];
    int unsigned tos;
    pc_t         top;
  } stack_t;

  function automatic void apply(ref stack_t m, input ras_op_e op, input pc_t a);
    case (op)
      RasPush: begin
        m.tos = (m.tos + 1) % RasDepth;
        m.entry[m.tos] = a;
        m.top = a;
      end
      RasPop: begin
        m.tos = (m.tos + RasDepth - 1) % RasDepth;
        m.top = m.entry[m.tos];
      end
      RasPopPush: begin
        m.entry[m.tos] = a;
        m.top = a;
      end
      default: ;
    endcase
  endfunction

  // Earlier rewinds, newest first, by cycle and checkpoint cycle
  int restore_cycle[$];
  int restore_ckpt [$];

  // Pick a reach that leaves every earlier rewind either wholly before the checkpoint or
  // inside the window, as the pipeline does: a restore squashes every younger block.
  function automatic logic rewind_fits(input int now_cycle, input int unsigned since,
                                       output int unsigned age);
    int unsigned limit;
    limit = (since - 1 < Hold) ? since - 1 : Hold;
    age   = $urandom_range(limit, 1);
    for (int i = 0; i < restore_cycle.size(); i++) begin
      if ((now_cycle - int'(age) <= restore_cycle[i])
          && (now_cycle - int'(age) > restore_ckpt[i])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Drive random updates, rewinds, restarts and flushes and compare every checkpoint
  task automatic random_mix();
    stack_t model;
    stack_t past[Hold];
    stack_t now;
    int unsigned since;  // cycles since the last restart or flush, which no rewind reaches past
    int unsigned pick;
    int unsigned age;
    int unsigned counts[4];
    ras_op_e op;
    pc_t a;

    flush = 1'b1;
    step();
    for (int i = 0; i < RasDepth; i++) model.entry[i] = '0;
    model.tos = 0;
    model.top = '0;
    since = 0;
    counts = '{default: 0};
    for (int unsigned n = 0; n < RandomCycles; n++) begin
      now  = model;
      pick = $urandom_range(99);
      op   = ras_op_e'($urandom_range(3));
      a    = addr(1000 + n);
      if (pick < 1) begin
        flush = 1'b1;
        for (int i = 0; i < RasDepth; i++) model.entry[i] = '0;
        model.tos = 0;
        model.top = '0;
        since = 0;
        restore_cycle.delete();
        restore_ckpt.delete();
        counts[3]++;
      end else if (pick < 4) begin
        restore.valid = 1'b1;
        restore.age = '0;
        restore.ckpt.tos = RasPtrWidth'($urandom_range(RasDepth - 1));
        restore.ckpt.top = addr(5000 + n);
        restore.act.op = op;
        restore.act.push_addr = a;
        model.tos = restore.ckpt.tos;
        model.top = restore.ckpt.top;
        model.entry[model.tos] = model.top;
        apply(model, op, a);
        since = 0;
        restore_cycle.delete();
        restore_ckpt.delete();
        counts[2]++;
      end else if (pick < 24 && since > 1 && rewind_fits(n, since, age)) begin
        model = past[age-1];
        restore.valid = 1'b1;
        restore.age = RasAgeWidth'(age);
        restore.ckpt.tos = RasPtrWidth'(model.tos);
        restore.ckpt.top = model.top;
        restore.act.op = op;
        restore.act.push_addr = a;
        apply(model, op, a);
        restore_cycle.push_front(n);
        restore_ckpt.push_front(n - age);
        counts[1]++;
      end else begin
        upd.valid = pick < 90;
        upd.act.op = op;
        upd.act.push_addr = a;
        if (upd.valid) apply(model, op, a);
        counts[0]++;
      end
      since++;
      for (int j = Hold - 1; j > 0; j--) past[j] = past[j-1];
      past[0] = now;
      step();
      expect_top($sformatf("random cycle %0d", n), model.tos, model.top);
    end
    $display(
        "tb_ras: random mix of %0d cycles: %0d updates, %0d rewinds, %0d restarts, %0d flushes",
        RandomCycles, counts[0], counts[1], counts[2], counts[3]);
  endtask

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

    // A push into the oldest of 32 live entries, taken back after 1, 2 and Hold cycles
    for (int unsigned reach = 1; reach <= Hold; reach++) begin
      if (reach > 2 && reach < Hold) continue;
      full_stack();
      saved = ckpt;
      push(addr(300 + reach));
      for (int unsigned n = 1; n < reach; n++) begin
        case (n % 3)
          1: push(addr(310 + n));
          2: pop();
          default: coroutine(addr(320 + n));
        endcase
      end
      rewind_to(saved, reach, RasNone, '0);
      expect_top("rewound top", 0, addr(200 + RasDepth));
      for (int unsigned n = 1; n <= RasDepth; n++) begin
        pop();
        expect_top($sformatf("pop %0d after a rewind of %0d cycles", n, reach), RasDepth - n, addr(
                   200 + ((RasDepth - n + RasDepth - 1) % RasDepth) + 1));
      end
      $display("tb_ras: 32 live entries survive a rewind of %0d cycles", reach);
    end

    // The rewind applies the block's own action after the checkpoint
    full_stack();
    saved = ckpt;
    push(addr(400));
    pop();
    rewind_to(saved, 2, RasPop, '0);
    expect_top("rewind and pop", RasDepth - 1, addr(200 + RasDepth - 1));
    full_stack();
    saved = ckpt;
    pop();
    pop();
    push(addr(401));
    rewind_to(saved, 3, RasNone, '0);
    expect_top("entry below the top repaired", 0, addr(200 + RasDepth));
    pop();
    expect_top("below the top after a rewind", RasDepth - 1, addr(200 + RasDepth - 1));
    pop();
    expect_top("two below the top after a rewind", RasDepth - 2, addr(200 + RasDepth - 2));
    $display("tb_ras: rewinds repair the entries below the top");

    random_mix();

    $display("tb_ras: %0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
