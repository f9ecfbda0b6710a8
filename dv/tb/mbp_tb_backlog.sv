// FTQ refusals behind the training backlog

module mbp_tb_backlog (
    input logic clk_i,
    input logic rst_ni,
    input logic running_i
);

  longint unsigned cycles;
  longint unsigned refused;
  longint unsigned refused_behind_training;
  longint unsigned full_cycles;
  longint unsigned full_behind_training;
  longint unsigned reader_held;
  longint unsigned held_walk;
  longint unsigned held_alloc;
  longint unsigned walks;
  longint unsigned walks_probed;
  longint unsigned held_probe;
  longint unsigned held_slots;
  longint unsigned held_tail;
  longint unsigned win_sum;

  logic s3_final;
  logic enq_ready;
  logic pending;

  // Probe the fetch generator's s3 block and the FTQ's commit reader
  assign s3_final  = tb_top.dut.u_fetch_gen.s3_act && !tb_top.dut.u_fetch_gen.s3_walk_abort;
  assign enq_ready = tb_top.dut.ftq_enq_ready;
  assign pending   = tb_top.dut.commit_pending;

  initial begin
    cycles = 0;
    refused = 0;
    refused_behind_training = 0;
    full_cycles = 0;
    full_behind_training = 0;
    reader_held = 0;
    held_walk = 0;
    held_alloc = 0;
    walks = 0;
    walks_probed = 0;
    held_probe = 0;
    held_slots = 0;
    held_tail = 0;
    win_sum = 0;
  end

  // Count every cycle after reset while the program runs
  always @(posedge clk_i) begin
    if (rst_ni && running_i) begin
      cycles++;
      if (s3_final && !enq_ready) refused++;
      if (s3_final && !enq_ready && pending) refused_behind_training++;
      if (!enq_ready) full_cycles++;
      if (!enq_ready && pending) full_behind_training++;
      if (tb_top.dut.commit_valid && !tb_top.dut.commit_ready) begin
        reader_held++;
        if (tb_top.dut.u_train.u_vpc.busy_o) held_walk++;
        if (tb_top.dut.u_train.u_gen.alloc_wait_q) held_alloc++;
        if (tb_top.dut.u_train.u_vpc.state_q == 2'd1) held_probe++;
        if (tb_top.dut.u_train.u_vpc.slot_phase) held_slots++;
        if (tb_top.dut.u_train.u_vpc.state_q == 2'd2 && tb_top.dut.u_train.u_vpc.tage_done_q)
          held_tail++;
      end
      if (tb_top.dut.u_train.u_vpc.start) begin
        walks++;
        if (tb_top.dut.u_train.u_vpc.exit_mispredict) walks_probed++;
        else win_sum += tb_top.dut.u_train.u_vpc.predicted_slot;
      end
    end
  end

  function automatic real share(input longint unsigned count);
    return cycles == 0 ? 0.0 : 100.0 * real'(count) / real'(cycles);
  endfunction

  // Print the figures of the run
  function automatic void report(input string name);
    $display(
        "backlog: %s: %0d cycles, FTQ refused an s3 block in %0d (%.3f%%), %0d of them with a committed block waiting for training (%.3f%%)",
        name, cycles, refused, share(refused), refused_behind_training, share(
        refused_behind_training));
    $display(
        "backlog: %s: FTQ full in %0d cycles (%.3f%%), %0d of them with a committed block waiting for training (%.3f%%), commit reader held in %0d (%.3f%%)",
        name, full_cycles, share(full_cycles), full_behind_training, share(full_behind_training),
        reader_held, share(reader_held));
    $display(
        "backlog: %s: commit reader held by a VPC walk in %0d cycles (%.3f%%) and by an allocation in %0d (%.3f%%), %0d walks, %0d of them probing",
        name, held_walk, share(held_walk), held_alloc, share(held_alloc), walks, walks_probed);
    $display("backlog: %s: held in probe %0d, slots %0d, tail %0d, winner sum of correct walks %0d",
             name, held_probe, held_slots, held_tail, win_sum);
  endfunction

endmodule
