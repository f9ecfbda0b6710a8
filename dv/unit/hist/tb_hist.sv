// History manager unit testbench

module tb_hist;
  import mbp_pkg::*;

  localparam int unsigned WindowBits = tage_hist_len(NumTagged - 1);

  // A checkpoint stays usable while every bit appended since it lies within
  // this many bits of it, because the ring must still hold its whole window.
  localparam int unsigned SpanLimit = GhistBits - WindowBits;

  localparam int unsigned TrafficCycles = 40000;
  localparam int unsigned ResetInterval = 9000;
  localparam int unsigned WatchdogCycles = 60000;

  logic          clk;
  logic          rst_n;
  hist_upd_t     upd;
  hist_restore_t restore;
  hist_ckpt_t    ckpt;

  mbp_hist dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .upd_i    (upd),
      .restore_i(restore),
      .ckpt_o   (ckpt)
  );

  // Reference model: h[0] is bits[0], the newest bit, and bits that were never
  // written read as zero. length counts the bits appended since reset.
  typedef struct {
    logic [GhistBits-1:0] bits;
    longint unsigned      length;
    logic [PathWidth-1:0] path;
  } model_t;

  model_t          model;
  model_t          live                  [$];
  longint unsigned cycle;
  int unsigned     errors;

  // Statistics that the run must reach
  int unsigned     updates_taken;
  int unsigned     updates_not_taken;
  int unsigned     restores;
  int unsigned     restores_with_update;
  int unsigned     back_to_back_restores;
  int unsigned     deep_restores;
  int unsigned     resets;
  int unsigned     wraps;
  logic            last_was_restore;

  // Clock and watchdog
  `include "mbp_tb_clock.svh"

  // Fold of the newest length bits onto width bits, from the definition
  function automatic logic [TageTagMaxWidth-1:0] direct_fold(
      input logic [GhistBits-1:0] bits, input int unsigned length, input int unsigned width);
    logic [TageTagMaxWidth-1:0] fold;
    fold = '0;
    for (int unsigned i = 0; i < length; i++) begin
      fold[i%width] ^= bits[i];
    end
    return fold;
  endfunction

  function automatic hist_ckpt_t model_ckpt(input model_t m);
    hist_ckpt_t c;
    c = '0;
    c.ptr = GhistPtrWidth'(m.length % GhistBits);
    c.path = m.path;
    for (int unsigned t = 0; t < NumTagged; t++) begin
      c.fold_idx[t] = TageSetWidth'(direct_fold(m.bits, tage_hist_len(t), TageSetWidth));
      c.fold_tag0[t] = direct_fold(m.bits, tage_hist_len(t), tage_tag_width(t));
      c.fold_tag1[t] = (TageTagMaxWidth - 1)
          '(direct_fold(m.bits, tage_hist_len(t), tage_tag_width(t) - 1));
    end
    return c;
  endfunction

  function automatic model_t model_apply(input model_t m, input hist_exit_t e);
    logic [1:0] fp;
    if (!e.taken) return m;
    fp = footprint(e.br_pc, e.target);
    m.bits = {m.bits[GhistBits-3:0], fp[1], fp[0]};
    m.length = m.length + 2;
    m.path = {m.path[PathWidth-2:0], path_bit(e.br_pc)};
    return m;
  endfunction

  function automatic model_t model_reset();
    model_t m;
    m.bits   = '0;
    m.length = 0;
    m.path   = '0;
    return m;
  endfunction

  function automatic hist_exit_t random_exit(input int unsigned taken_percent);
    hist_exit_t e;
    e.taken  = ($urandom_range(99) < taken_percent);
    e.br_pc  = {$urandom(), $urandom()};
    e.target = {$urandom(), $urandom()};
    return e;
  endfunction

  // Compare the design with the model
  task automatic check_state(input string where);
    hist_ckpt_t expected;
    expected = model_ckpt(model);
    if (ckpt !== expected) begin
      errors++;
      $display("cycle %0d %s: checkpoint mismatch", cycle, where);
      $display("  ptr  got %0d expected %0d", ckpt.ptr, expected.ptr);
      $display("  path got %h expected %h", ckpt.path, expected.path);
      for (int unsigned t = 0; t < NumTagged; t++) begin
        $display("  table %0d idx %h/%h tag0 %h/%h tag1 %h/%h", t, ckpt.fold_idx[t],
                 expected.fold_idx[t], ckpt.fold_tag0[t], expected.fold_tag0[t], ckpt.fold_tag1[t],
                 expected.fold_tag1[t]);
      end
    end
    if (dut.history_window !== model.bits[WindowBits-1:0]) begin
      errors++;
      $display("cycle %0d %s: history window mismatch", cycle, where);
    end
    if (errors != 0) begin
      $display("FAIL: design and model disagree at cycle %0d (%s)", cycle, where);
      $fatal(1);
    end
  endtask

  // Retire the oldest checkpoints that an append would leave out of reach
  task automatic commit_for_append();
    while (live.size() != 0 && model.length + 2 - live[0].length > SpanLimit) begin
      void'(live.pop_front());
    end
  endtask

  task automatic drive_idle();
    upd     = '0;
    restore = '0;
  endtask

  // Block update: remember the checkpoint before the block, then apply its exit
  task automatic drive_update(input hist_exit_t e);
    if (e.taken) commit_for_append();
    live.push_back(model);
    upd.valid = 1'b1;
    upd.exit  = e;
    model     = model_apply(model, e);
    if (e.taken) updates_taken++;
    else updates_not_taken++;
  endtask

  // Repair of block k: restore its checkpoint, apply the corrected exit and
  // squash every younger block
  task automatic drive_restore(input int unsigned k, input hist_exit_t e);
    restore.valid = 1'b1;
    restore.ckpt  = model_ckpt(live[k]);
    restore.exit  = e;
    model         = model_apply(live[k], e);
    while (live.size() > k + 1) void'(live.pop_back());
    restores++;
    if (last_was_restore) back_to_back_restores++;
  endtask

  function automatic int unsigned pick_restore_index();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 60) begin
      return live.size() - 1 - $urandom_range((live.size() < 8) ? live.size() - 1 : 7);
    end else if (roll < 90) begin
      return $urandom_range(live.size() - 1);
    end
    return 0;
  endfunction

  // Apply reset at an arbitrary point in the cycle
  task automatic apply_reset(input int unsigned cycles);
    #($urandom_range(8) + 1);
    rst_n = 1'b0;
    model = model_reset();
    live.delete();
    last_was_restore = 1'b0;
    resets++;
    repeat (cycles) begin
      @(negedge clk);
      // Inputs keep moving under reset and must be ignored
      upd = {1'b1, random_exit(50)};
      restore = {
        1'b1,
        hist_ckpt_t'({
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        }),
        random_exit(50)
      };
      restore.ckpt.ptr[0] = 1'b0;
    end
    @(negedge clk);
    drive_idle();
    rst_n = 1'b1;
  endtask

  // One cycle of random traffic
  task automatic random_cycle(input bit deep);
    int unsigned     roll;
    hist_exit_t      e;
    longint unsigned length_before;
    drive_idle();
    length_before = model.length;
    roll = $urandom_range(99);
    if (deep) begin
      drive_update(random_exit(100));
      last_was_restore = 1'b0;
    end else if (live.size() == 0 || roll < 70) begin
      drive_update(random_exit(80));
      last_was_restore = 1'b0;
    end else if (roll < 78) begin
      last_was_restore = 1'b0;
    end else if (roll < 93) begin
      drive_restore(pick_restore_index(), random_exit(70));
      last_was_restore = 1'b1;
    end else begin
      // Restore and update together, the restore wins
      e = random_exit(90);
      upd.valid = 1'b1;
      upd.exit = e;
      drive_restore(pick_restore_index(), random_exit(70));
      restores_with_update++;
      last_was_restore = 1'b1;
    end
    if (model.length / GhistBits != length_before / GhistBits) wraps++;
    // Random commits keep the live list near FTQ depth
    if (!deep && (live.size() > FtqDepth || (live.size() > 4 && $urandom_range(99) < 40))) begin
      void'(live.pop_front());
    end
  endtask

  // Out-of-order repair: several restores in a row, each to an older block
  task automatic repair_burst();
    int unsigned k;
    drive_idle();
    if (live.size() < 4) return;
    k = live.size() - 1;
    for (int unsigned n = 0; n < 4 && k > 0; n++) begin
      @(negedge clk);
      check_state("repair burst");
      drive_idle();
      k = $urandom_range(k - 1);
      drive_restore(k, random_exit(60));
      last_was_restore = 1'b1;
    end
  endtask

  // Speculate as deep as the ring allows, then repair the oldest block
  task automatic deep_speculation();
    drive_idle();
    while (live.size() == 0 || model.length + 2 - live[0].length <= SpanLimit) begin
      @(negedge clk);
      check_state("deep speculation");
      random_cycle(1'b1);
    end
    @(negedge clk);
    check_state("deep speculation");
    drive_idle();
    drive_restore(0, random_exit(100));
    deep_restores++;
    last_was_restore = 1'b1;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    updates_taken = 0;
    updates_not_taken = 0;
    restores = 0;
    restores_with_update = 0;
    back_to_back_restores = 0;
    deep_restores = 0;
    resets = 0;
    wraps = 0;
    last_was_restore = 1'b0;
    model = model_reset();

    // Reset from the random start state
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    resets++;
    $display("tb_hist: reset released, %0d cycles of traffic", TrafficCycles);

    for (int unsigned n = 1; n <= TrafficCycles; n++) begin
      @(negedge clk);
      check_state("traffic");
      if (n % ResetInterval == 0) begin
        $display("tb_hist: cycle %0d, reset in mid-traffic", cycle);
        apply_reset($urandom_range(3) + 1);
        // First cycle after reset carries an update
        drive_update(random_exit(100));
        continue;
      end
      if (n % 997 == 0) begin
        repair_burst();
      end else if (n % 3001 == 0) begin
        deep_speculation();
      end else begin
        random_cycle(1'b0);
      end
      if (n % 5000 == 0) begin
        $display("tb_hist: cycle %0d, %0d taken updates, %0d restores, %0d live blocks, length %0d",
                 cycle, updates_taken, restores, live.size(), model.length);
      end
    end

    @(negedge clk);
    check_state("end");
    drive_idle();
    @(negedge clk);
    check_state("idle");

    $display("tb_hist: %0d taken and %0d not-taken updates, %0d restores", updates_taken,
             updates_not_taken, restores);
    $display("tb_hist: %0d with an update, %0d back to back, %0d deep, %0d resets, %0d wraps",
             restores_with_update, back_to_back_restores, deep_restores, resets, wraps);
    if (updates_taken < 1000 || updates_not_taken < 100 || restores < 1000 ||
        restores_with_update < 100 || back_to_back_restores < 100 || deep_restores < 5 ||
        resets < 4 || wraps < 20) begin
      $display("FAIL: traffic did not reach every case");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
