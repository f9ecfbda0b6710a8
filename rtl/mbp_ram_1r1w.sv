// Register-file wrapper, one read and one write port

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

  `include "mbp_assert.svh"

  localparam int unsigned MacroWidth = (Depth == 128) ? 64 : 0;
  localparam int unsigned Tiles = (MacroWidth == 0) ? 1 : (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Tiles * MacroWidth;

  if (!Macro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    // Read before write on the same address
    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] rdata_pad;
    logic                read_q;
    logic [   Width-1:0] hold_q;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[Width-1:0] = wdata_i;
    end

    // The macro output is undefined after a cycle without a read, so the
    // wrapper keeps the last read word itself.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) read_q <= 1'b0;
      else read_q <= re_i;
    end

    always_ff @(posedge clk_i) begin
      if (read_q) hold_q <= rdata_pad[Width-1:0];
    end

    assign rdata_o = read_q ? rdata_pad[Width-1:0] : hold_q;

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_pad[tile*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_pad[tile*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
  end

  // Check the geometry and the ports
  `MBP_ASSERT_INIT(MacroExists, !Macro || MacroWidth != 0)
  `MBP_ASSERT_KNOWN(ReadKnown, {re_i, re_i ? raddr_i : '0}, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(WriteKnown, {we_i, we_i ? waddr_i : '0}, clk_i, rst_ni)
  `MBP_ASSERT(ReadDataHeld, !$past(re_i) |-> (rdata_o === $past(rdata_o)), clk_i, rst_ni)

endmodule
