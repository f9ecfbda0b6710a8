// Reset from unknown state

`timescale 1ns / 1ps

module tb_gate_reset;
  import mbp_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned WatchCycles = 400;
  localparam logic [ApbAddrWidth-1:0] StatusAddr = 'h010;

  logic clk_i;
  logic rst_ni;

  `include "mbp_tb_dut.svh"

  assign reset_pc = 47'h0000_4000_0000;

  int unsigned errors;
  int unsigned fetches;
  int unsigned reads;

  always #1.25 clk_i = ~clk_i;

  // Check the control outputs
  task automatic check_known(input string phase);
    logic [NumSlots-1:0] hint_valid;
    for (int slot = 0; slot < NumSlots; slot++) hint_valid[slot] = hint[slot].valid;
    if ($isunknown(
            fetch_valid
        ) || $isunknown(
            pf_valid
        ) || $isunknown(
            hint_valid
        ) || $isunknown(
            apb_rsp.pready
        ) || $isunknown(
            apb_rsp.pslverr
        ) || $isunknown(
            events
        )) begin
      errors++;
      if (errors <= 10)
        $display(
            "gate_reset: %s: unknown control output at %0t: fetch_valid %b pf_valid %b hint valid %b pready %b pslverr %b events %b",
            phase,
            $time,
            fetch_valid,
            pf_valid,
            hint_valid,
            apb_rsp.pready,
            apb_rsp.pslverr,
            events
        );
    end
    if (fetch_valid === 1'b1 && $isunknown(fetch)) begin
      errors++;
      if (errors <= 10) $display("gate_reset: %s: unknown fetch target at %0t", phase, $time);
    end
    if (pf_valid === 1'b1 && $isunknown(pf)) begin
      errors++;
      if (errors <= 10) $display("gate_reset: %s: unknown prefetch request at %0t", phase, $time);
    end
    if (apb_rsp.pready === 1'b1 && $isunknown(apb_rsp.prdata)) begin
      errors++;
      if (errors <= 10) $display("gate_reset: %s: unknown read data at %0t", phase, $time);
    end
  endtask

  initial begin
    clk_i       = 1'b0;
    rst_ni      = 1'b0;
    fetch_ready = 1'b1;
    pf_ready    = 1'b1;
    predecode   = '0;
    resolve     = '0;
    retire      = '0;
    mp_stream   = '0;
    be_redirect = '0;
    apb_req     = '0;
    errors      = 0;
    fetches     = 0;
    reads       = 0;

    // Hold the reset from time zero
    $display("gate_reset: holding reset for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk_i);
    #0.5 check_known("in reset");
    rst_ni = 1'b1;

    // Watch the outputs through the initialization walk
    $display("gate_reset: reset released, watching %0d cycles", WatchCycles);
    for (int cycle = 0; cycle < WatchCycles; cycle++) begin
      @(negedge clk_i);
      check_known("after reset");
      if (fetch_valid === 1'b1) fetches++;

      // Read the status register every 16 cycles
      case (cycle % 16)
        0: apb_req = '{psel: 1'b1, penable: 1'b0, pwrite: 1'b0, paddr: StatusAddr, default: '0};
        1: apb_req.penable = 1'b1;
        default: begin
          if (apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1) begin
            reads++;
            apb_req = '0;
          end
        end
      endcase
    end

    if (fetches == 0) begin
      errors++;
      $display("gate_reset: no fetch target was sent after the initialization walk");
    end
    if (reads == 0) begin
      errors++;
      $display("gate_reset: no register read completed");
    end
    $display("gate_reset: %0d fetch targets, %0d register reads, %0d errors", fetches, reads,
             errors);
    if (errors == 0) $display("PASS gate_reset");
    else $display("FAIL gate_reset");
    $finish;
  end

endmodule
