// I-cache model

module mbp_tb_icache
  import mbp_pkg::*;
  import mbp_tb_pkg::*;
(
    input  logic          fetch_valid_i,
    input  fetch_target_t fetch_i,
    output logic          fetch_ready_o
);

  // Settings
  logic        verbose = 1'b0;
  int unsigned stall_percent = 0;
  int unsigned latency = 2;
  int unsigned depth = 6;

  // Blocks in flight and blocks ready for the decoder
  tb_block_t   pending           [$];
  longint      pending_ready     [$];
  tb_block_t   ready             [$];
  longint      next_seq = 1;

  // What the next fetch target must be
  logic        expect_valid;
  logic        expect_idx_valid;
  ftq_idx_t    expect_idx;
  logic        expect_pc_valid;
  pc_t         expect_pc;
  asid_t       expect_asid;
  priv_t       expect_priv;

  // A missed-return correction leaves the restart PC to the return stack
  logic        want_restart_pc;
  logic        restart_pc_valid;
  addr_t       restart_pc;

  // Counters
  longint      accepted = 0;
  longint      dropped = 0;
  longint      straddles = 0;

  logic        ready_q = 1'b0;
  assign fetch_ready_o = ready_q;

  function automatic void reset_state(input pc_t start_pc);
    pending.delete();
    pending_ready.delete();
    ready.delete();
    expect_valid = 1'b1;
    expect_idx_valid = 1'b0;
    expect_pc_valid = 1'b1;
    expect_pc = start_pc;
    expect_asid = '0;
    expect_priv = 2'd3;
    want_restart_pc = 1'b0;
    restart_pc_valid = 1'b0;
  endfunction

  // Set what must follow a repair or redirect
  function automatic void expect_next(input logic idx_valid, input ftq_idx_t idx,
                                      input logic pc_valid, input addr_t pc);
    expect_valid = 1'b1;
    expect_idx_valid = idx_valid;
    expect_idx = idx;
    expect_pc_valid = pc_valid;
    expect_pc = pc_of(pc);
    want_restart_pc = !pc_valid;
    restart_pc_valid = 1'b0;
  endfunction

  function automatic void expect_context(input asid_t asid, input priv_t priv);
    expect_asid = asid;
    expect_priv = priv;
  endfunction

  // Drop every block younger than the squash point
  function automatic void squash(input tb_squash_t sq);
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (sq.all || pending[i].seq > sq.block_seq) begin
        pending.delete(i);
        pending_ready.delete(i);
      end
    end
    for (int i = ready.size() - 1; i >= 0; i--) begin
      if (sq.all || ready[i].seq > sq.block_seq) ready.delete(i);
    end
  endfunction

  // Check the shape of a fetch target on its own
  function automatic void check_shape(input fetch_target_t ft);
    offset_t start;
    addr_t   fall;
    start = ft.start_pc[OffsetWidth-1:0];
    if (ft.end_offset < start)
      tb_error($sformatf(
               "fetch %0d: end offset %0d before start offset %0d", ft.ftq_idx, ft.end_offset, start
               ));
    if (!(ft.exit_kind inside {ExitTaken, ExitFall}))
      tb_error($sformatf("fetch %0d: exit kind %0d", ft.ftq_idx, ft.exit_kind));
    if (ft.exit_kind == ExitTaken) begin
      if (ft.exit_offset < start || ft.exit_offset > ft.end_offset)
        tb_error($sformatf(
                 "fetch %0d: taken exit at %0d outside %0d..%0d",
                 ft.ftq_idx,
                 ft.exit_offset,
                 start,
                 ft.end_offset
                 ));
      if (ft.exit_slot == RecNone)
        tb_error($sformatf("fetch %0d: taken exit without a slot", ft.ftq_idx));
      if (ft.straddle && !(ft.exit_offset == 15 && ft.end_offset == 15))
        tb_error($sformatf("fetch %0d: straddle set with exit at %0d", ft.ftq_idx, ft.exit_offset));
    end else begin
      fall = region_address(ft.start_pc) + 2 * (addr_t'(ft.end_offset) + 1);
      if (byte_address(ft.target) != fall)
        tb_error($sformatf(
                 "fetch %0d: fall-through target %h, block ends at %h",
                 ft.ftq_idx,
                 byte_address(
                     ft.target
                 ),
                 fall
                 ));
      if (ft.straddle) tb_error($sformatf("fetch %0d: straddle on a fall-through", ft.ftq_idx));
    end
  endfunction

  // Take a transfer seen at this edge, or drop it when a repair in its cycle squashed it
  task automatic sample (output logic took, output tb_block_t block);
    addr_t base;
    took  = 1'b0;
    block = '0;
    if (!(fetch_valid_i && ready_q)) return;
    if (repair_cycle == cycle - 1) begin
      dropped++;
      return;
    end

    // Check order and continuity
    if (expect_valid && expect_idx_valid && fetch_i.ftq_idx != expect_idx)
      tb_error($sformatf("fetch index %0d, expected %0d", fetch_i.ftq_idx, expect_idx));
    if (expect_valid && expect_pc_valid && fetch_i.start_pc != expect_pc)
      tb_error($sformatf(
               "fetch %0d starts at %h, expected %h",
               fetch_i.ftq_idx,
               byte_address(
                   fetch_i.start_pc
               ),
               byte_address(
                   expect_pc
               )
               ));
    if (fetch_i.asid != expect_asid || fetch_i.priv != expect_priv)
      tb_error($sformatf(
               "fetch %0d: ASID %0h privilege %0d, expected %0h and %0d",
               fetch_i.ftq_idx,
               fetch_i.asid,
               fetch_i.priv,
               expect_asid,
               expect_priv
               ));
    check_shape(fetch_i);
    if (want_restart_pc) begin
      restart_pc_valid = 1'b1;
      restart_pc = byte_address(fetch_i.start_pc);
      want_restart_pc = 1'b0;
    end
    expect_valid = 1'b1;
    expect_idx_valid = 1'b1;
    expect_idx = fetch_i.ftq_idx + 1'b1;
    expect_pc_valid = 1'b1;
    expect_pc = fetch_i.target;

    if (verbose)
      $display(
          "fetch: cycle %0d idx %0d start %h end %0d exit %0d at %0d slot %0d target %h%s",
          cycle - 1,
          fetch_i.ftq_idx,
          byte_address(
              fetch_i.start_pc
          ),
          fetch_i.end_offset,
          fetch_i.exit_kind,
          fetch_i.exit_offset,
          fetch_i.exit_slot,
          byte_address(
              fetch_i.target
          ),
          fetch_i.straddle ? " straddle" : ""
      );

    // Read the region and, for a straddling exit, the next region's first halfword
    block.seq = next_seq++;
    block.ft = fetch_i;
    base = region_address(fetch_i.start_pc);
    for (int h = 0; h < RegionHalfwords; h++) block.hw[h] = image_hw(base + 2 * addr_t'(h));
    block.hw[RegionHalfwords] = fetch_i.straddle ? image_hw(base + 32) : 16'h0;
    pending.push_back(block);
    pending_ready.push_back(cycle + longint'(latency));
    accepted++;
    if (fetch_i.straddle) straddles++;
    took = 1'b1;
  endtask

  // Move blocks whose latency has passed and choose the next ready
  task automatic step();
    while (pending.size() != 0 && pending_ready[0] <= cycle) begin
      ready.push_back(pending.pop_front());
      void'(pending_ready.pop_front());
    end
    ready_q <= (pending.size() + ready.size() < depth) && !(stall_percent != 0 && $urandom_range(
        99
    ) < stall_percent);
  endtask

  task automatic hold_reset();
    ready_q <= 1'b0;
  endtask

endmodule
