// Register-file cut for proofs

module mbp_ram_1r1w #(
    parameter bit Macro,
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  // Leave the read data undriven, so the proof script makes it free in every
  // cycle
  logic unused_inputs;

  assign unused_inputs = ^{Macro, clk_i, rst_ni, re_i, raddr_i, we_i, waddr_i, wdata_i};

endmodule
