// Micro-BTB write register and walk bit cases of the top-level testbench

// Worst decision cycle per winning slot of walks whose micro-BTB entry gave the conditional
// exit with the walk bit set, against ceil(k/2)+2 from the lookup
task automatic test_vpc_cond_exit();
  mbp_model_vpc_pkg::mbp_model_vpc m;
  logic heavy;

  // Prepare the program and the training load
  heavy = $test$plusargs("heavy_training");
  lookup_latency = 1'b1;
  fast_models();
  build_cond_exit(8, heavy, 60000);
  start_program(1'b0);
  void'(vpc_checked());
  m = dut.u_model_check.vpc_model;
  if (heavy) begin
    apb_write(RegTrain, 32'h0000_0001);
    $display("vpc_cond_exit: heavy training, a conditional in every target, TRAIN.STARVE 1");
  end
  $display(
      "vpc_cond_exit: an indirect jump behind a conditional taken on every other visit, eight targets in a fixed cycle");
  run_until(50000, 300000);
  drain();

  // Check every slot on walks that started from a set walk bit
  $display("vpc_cond_exit: %0d lookups that may walk, %0d on a set walk bit with another exit",
           m.stat_may_walk_lookups, m.stat_walk_bit_lookups);
  $display("vpc_cond_exit: slot  bound  walks on a walk bit  worst from lookup");
  for (int k = 0; k < VpcSlots; k++) begin
    int bound;
    bound = (k + 2) / 2 + 2;
    $display("vpc_cond_exit: %4d  %5d  %17d  %17d", k + 1, bound, m.bit_walks[k], m.bit_worst[k]);
    if (m.bit_walks[k] == 0)
      tb_error($sformatf("vpc_cond_exit: no walk from a set walk bit won at slot %0d", k + 1));
    else if (m.bit_worst[k] > bound)
      tb_error($sformatf(
               "vpc_cond_exit: slot %0d decided in cycle %0d from a set walk bit, bound %0d",
               k + 1,
               m.bit_worst[k],
               bound
               ));
  end
  report_lookup_latency();
  vpc_figures();
endtask

// A one-block loop that overrides itself and is looked up again in the apply cycle of its
// write, lookups of a start PC one and two cycles after its write request, and context
// flushes whose clear cycle is the apply cycle of a held write
task automatic test_vpc_ubtb_write();
  mbp_model_vpc_pkg::mbp_model_vpc m;
  int least;

  // Run the loops
  least = 20;
  fast_models();
  build_self_loop(6, 400000);
  start_program(1'b0);
  void'(vpc_checked());
  m = dut.u_model_check.vpc_model;
  $display("ubtb_write: a one-block loop of six passes behind the first of eight handlers");
  run_until(30000, 200000);
  $display(
      "ubtb_write: %0d lookups of a start PC in the cycle after its micro-BTB write request, %0d two cycles after it, %0d of a block that loops to itself",
      m.stat_ubtb_pending_hits[0], m.stat_ubtb_pending_hits[1], m.stat_ubtb_self_lookups);

  // Sweep context flushes over the walks until some clear meets a held write
  for (int pass = 0; pass < 12 && m.stat_ubtb_discarded < 3; pass++) begin
    for (int delay = 0; delay < 9; delay++) walk_event(0, delay);
    $display("ubtb_write: flush pass %0d done in cycle %0d, %0d held writes discarded", pass,
             cycle, m.stat_ubtb_discarded);
  end
  drain();
  vpc_figures();

  // Require every case
  if (m.stat_ubtb_pending_hits[0] < least)
    tb_error($sformatf(
             "ubtb_write: only %0d lookups in the cycle after a write request for their PC",
             m.stat_ubtb_pending_hits[0]
             ));
  if (m.stat_ubtb_pending_hits[1] < least)
    tb_error($sformatf(
             "ubtb_write: only %0d lookups two cycles after a write request for their PC",
             m.stat_ubtb_pending_hits[1]
             ));
  if (m.stat_ubtb_self_lookups < least)
    tb_error($sformatf(
             "ubtb_write: only %0d lookups of a block that loops to itself in the apply cycle of its write",
             m.stat_ubtb_self_lookups
             ));
  if (m.stat_ubtb_discarded == 0)
    tb_error("ubtb_write: no context flush cleared while a micro-BTB write was held");
endtask

// A walk bit made stale by a BTB that learned the indirect jump after the micro-BTB entry was
// written. The block is repeated once from s1, reads slot 1 beside the repeated lookup and
// meets the bound from it.
task automatic test_vpc_stale_bit();
  mbp_model_vpc_pkg::mbp_model_vpc m;
  int rounds;

  // Run rounds, each ended by a context flush that clears both tables
  rounds = 16;
  lookup_latency = 1'b1;
  fast_models();
  build_stale_walk_bit(60000);
  start_program(1'b0);
  void'(vpc_checked());
  m = dut.u_model_check.vpc_model;
  $display("vpc_stale_bit: the BTB learns the indirect jump once per forty passes, %0d rounds",
           rounds);
  for (int round = 0; round < rounds; round++) begin
    run_until(u_backend.retire_next + 700, 100000);

    // Flush with training idle and after the redirect's restart, so no restart meets the hold
    wait_training_idle();
    repeat (10) @(posedge clk_i);
    apb_write(RegCtrl, ctrl_with_pf(32'h0000_011f));
    repeat (20) @(posedge clk_i);
    u_backend.retire_enable = 1'b1;
    u_backend.last_retire_cycle = cycle;
    $display("vpc_stale_bit: round %0d done in cycle %0d, %0d repeats, %0d walks from them", round,
             cycle, m.stat_repeat_lookups, m.stat_repeat_walks);
  end
  run_until(u_backend.retire_next + 700, 100000);
  drain();
  vpc_figures();

  // Require repeats and walks that decided from them
  $display(
      "vpc_stale_bit: %0d repeats of an unannounced walk, %0d walks decided from them, %0d past the bound from the repeated lookup and %0d from the first lookup, %0d blocks written without the repeat",
      m.stat_repeat_lookups, m.stat_repeat_walks, m.stat_repeat_late, m.stat_repeat_late_first,
      m.stat_unannounced_writes);
  if (m.stat_repeat_lookups < rounds / 4)
    tb_error($sformatf(
             "vpc_stale_bit: only %0d repeats in %0d rounds", m.stat_repeat_lookups, rounds));
  if (m.stat_repeat_walks < rounds / 8)
    tb_error($sformatf("vpc_stale_bit: only %0d walks decided from a repeat", m.stat_repeat_walks));
  if (m.stat_repeat_late != 0)
    tb_error($sformatf("vpc_stale_bit: %0d walks from a repeat past the bound", m.stat_repeat_late
             ));
  report_lookup_latency();
endtask
