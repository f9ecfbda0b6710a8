// Single-port RAM wrapper

module mbp_ram_1rw #(
    parameter bit Macro,
    // Clear to pass the raw macro word, which is undefined after a cycle without a read
    parameter bit Hold = 1'b1,
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  `include "mbp_assert.svh"

  // Pick the macro of matching depth
  localparam int unsigned MacroWidth = (Depth == 128) ? 64 : (Depth == 256) ? 256 : 0;
  localparam int unsigned Tiles = (MacroWidth == 0) ? 1 : (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Tiles * MacroWidth;

  if (!Macro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    // Read data holds until the next read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] rdata_pad;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[Width-1:0] = wdata_i;
    end

    if (Hold) begin : g_hold
      // Copy the read flag for every slice of the word. A single flag reached the far slices of a
      // wide word late through its buffer tree, and kept copies stay apart in synthesis.
      localparam int unsigned SliceWidth = 32;
      localparam int unsigned Slices = (Width + SliceWidth - 1) / SliceWidth;

      logic [Slices-1:0] read_q;
      logic [ Width-1:0] hold_q;

      // The macro output is undefined after a write or an idle cycle, so the
      // wrapper keeps the last read word itself.
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) read_q <= '0;
        else read_q <= {Slices{req_i && !we_i}};
      end

      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        localparam int unsigned Low = slice * SliceWidth;
        localparam int unsigned Bits = (Width - Low < SliceWidth) ? Width - Low : SliceWidth;

        always_ff @(posedge clk_i) begin
          if (read_q[slice]) hold_q[Low+:Bits] <= rdata_pad[Low+:Bits];
        end

        assign rdata_o[Low+:Bits] = read_q[slice] ? rdata_pad[Low+:Bits] : hold_q[Low+:Bits];
      end
    end else begin : g_raw
      assign rdata_o = rdata_pad[Width-1:0];
    end

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      if (Depth == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i),
            .we_in  (we_i),
            .addr_in(addr_i),
            .wd_in  (wdata_pad[tile*MacroWidth+:MacroWidth]),
            .rd_out (rdata_pad[tile*MacroWidth+:MacroWidth])
        );
      end else begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i),
            .we_in  (we_i),
            .addr_in(addr_i),
            .wd_in  (wdata_pad[tile*MacroWidth+:MacroWidth]),
            .rd_out (rdata_pad[tile*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // Check the geometry and the port
  `MBP_ASSERT_INIT(MacroExists, !Macro || MacroWidth != 0)
  `MBP_ASSERT_KNOWN(RequestKnown, {req_i, req_i ? {we_i, addr_i} : '0}, clk_i, rst_ni)
  if (!Macro || Hold) begin : g_held
    `MBP_ASSERT(ReadDataHeld, !$past(req_i && !we_i) |-> (rdata_o === $past(rdata_o)), clk_i,
                rst_ni)
  end

endmodule
