// RAM wrapper testbench

module tb_ram;

  localparam int unsigned NarrowDepth = 128;
  localparam int unsigned NarrowWidth = 30;
  localparam int unsigned WideDepth = 256;
  localparam int unsigned WideWidth = 300;
  localparam int unsigned FileDepth = 128;
  localparam int unsigned FileWidth = 100;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned WatchdogCycles = 30000;

  typedef logic [NarrowWidth-1:0] narrow_t;
  typedef logic [WideWidth-1:0] wide_t;
  typedef logic [FileWidth-1:0] file_t;

  logic                                  clk;
  logic                                  rst_n;

  // Single-port stimulus, narrow and wide
  logic                                  narrow_req;
  logic                                  narrow_we;
  logic        [$clog2(NarrowDepth)-1:0] narrow_addr;
  narrow_t                               narrow_wdata;
  narrow_t                               narrow_macro_rdata;
  narrow_t                               narrow_flops_rdata;

  logic                                  wide_req;
  logic                                  wide_we;
  logic        [  $clog2(WideDepth)-1:0] wide_addr;
  wide_t                                 wide_wdata;
  wide_t                                 wide_rdata;

  // Register-file stimulus
  logic                                  file_re;
  logic        [  $clog2(FileDepth)-1:0] file_raddr;
  logic                                  file_we;
  logic        [  $clog2(FileDepth)-1:0] file_waddr;
  file_t                                 file_wdata;
  file_t                                 file_macro_rdata;
  file_t                                 file_flops_rdata;

  int unsigned                           cycle;
  int unsigned                           errors;
  int unsigned                           checks;
  int unsigned                           held_checks;

  mbp_ram_1rw #(
      .Macro(1'b1),
      .Depth(NarrowDepth),
      .Width(NarrowWidth)
  ) u_narrow_macro (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (narrow_req),
      .we_i   (narrow_we),
      .addr_i (narrow_addr),
      .wdata_i(narrow_wdata),
      .rdata_o(narrow_macro_rdata)
  );

  mbp_ram_1rw #(
      .Macro(1'b0),
      .Depth(NarrowDepth),
      .Width(NarrowWidth)
  ) u_narrow_flops (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (narrow_req),
      .we_i   (narrow_we),
      .addr_i (narrow_addr),
      .wdata_i(narrow_wdata),
      .rdata_o(narrow_flops_rdata)
  );

  mbp_ram_1rw #(
      .Macro(1'b1),
      .Depth(WideDepth),
      .Width(WideWidth)
  ) u_wide_macro (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (wide_req),
      .we_i   (wide_we),
      .addr_i (wide_addr),
      .wdata_i(wide_wdata),
      .rdata_o(wide_rdata)
  );

  mbp_ram_1r1w #(
      .Macro(1'b1),
      .Depth(FileDepth),
      .Width(FileWidth)
  ) u_file_macro (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .re_i   (file_re),
      .raddr_i(file_raddr),
      .rdata_o(file_macro_rdata),
      .we_i   (file_we),
      .waddr_i(file_waddr),
      .wdata_i(file_wdata)
  );

  mbp_ram_1r1w #(
      .Macro(1'b0),
      .Depth(FileDepth),
      .Width(FileWidth)
  ) u_file_flops (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .re_i   (file_re),
      .raddr_i(file_raddr),
      .rdata_o(file_flops_rdata),
      .we_i   (file_we),
      .waddr_i(file_waddr),
      .wdata_i(file_wdata)
  );

  // Clock and watchdog
  `include "mbp_tb_clock.svh"

  // Reference arrays and the word each output must show
  narrow_t narrow_model[NarrowDepth];
  wide_t   wide_model  [  WideDepth];
  file_t   file_model  [  FileDepth];
  narrow_t narrow_expect;
  wide_t   wide_expect;
  file_t   file_expect;
  logic    narrow_known;
  logic    wide_known;
  logic    file_known;

  function automatic wide_t random_wide();
    wide_t value = '0;
    for (int word = 0; word < (WideWidth + 31) / 32; word++) begin
      value = (value << 32) | wide_t'($urandom);
    end
    return value;
  endfunction

  function automatic file_t random_file();
    file_t value = '0;
    for (int word = 0; word < (FileWidth + 31) / 32; word++) begin
      value = (value << 32) | file_t'($urandom);
    end
    return value;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("FAIL: cycle %0d: %s", cycle, what);
  endtask

  task automatic idle();
    narrow_req   = 1'b0;
    narrow_we    = 1'b0;
    narrow_addr  = '0;
    narrow_wdata = '0;
    wide_req     = 1'b0;
    wide_we      = 1'b0;
    wide_addr    = '0;
    wide_wdata   = '0;
    file_re      = 1'b0;
    file_raddr   = '0;
    file_we      = 1'b0;
    file_waddr   = '0;
    file_wdata   = '0;
  endtask

  // Apply the driven requests to the reference at the clock edge
  task automatic clock_model();
    logic narrow_read;
    logic wide_read;
    logic file_read;

    narrow_read = narrow_req && !narrow_we;
    wide_read   = wide_req && !wide_we;
    file_read   = file_re;

    if (narrow_read) narrow_expect = narrow_model[narrow_addr];
    if (wide_read) wide_expect = wide_model[wide_addr];
    // A register-file read sees the word before a write in the same cycle
    if (file_read) file_expect = file_model[file_raddr];

    if (narrow_req && narrow_we) narrow_model[narrow_addr] = narrow_wdata;
    if (wide_req && wide_we) wide_model[wide_addr] = wide_wdata;
    if (file_we) file_model[file_waddr] = file_wdata;

    narrow_known |= narrow_read;
    wide_known |= wide_read;
    file_known |= file_read;

    if (!narrow_read && narrow_known) held_checks++;
  endtask

  // Compare every output with the last word read through it
  task automatic check_outputs();
    if (narrow_known) begin
      checks++;
      if (narrow_macro_rdata !== narrow_expect) begin
        fail($sformatf("narrow macro read %h, expected %h", narrow_macro_rdata, narrow_expect));
      end
      if (narrow_flops_rdata !== narrow_expect) begin
        fail($sformatf("narrow flops read %h, expected %h", narrow_flops_rdata, narrow_expect));
      end
    end
    if (wide_known && (wide_rdata !== wide_expect)) begin
      fail($sformatf("wide macro read %h, expected %h", wide_rdata, wide_expect));
    end
    if (file_known) begin
      if (file_macro_rdata !== file_expect) begin
        fail($sformatf("register file macro read %h, expected %h", file_macro_rdata, file_expect));
      end
      if (file_flops_rdata !== file_expect) begin
        fail($sformatf("register file flops read %h, expected %h", file_flops_rdata, file_expect));
      end
    end
  endtask

  // Drive one cycle, then check what it returned
  task automatic step();
    @(posedge clk);
    clock_model();
    @(negedge clk);
    check_outputs();
    idle();
  endtask

  // Write every row so that no read returns an unwritten word
  task automatic fill();
    for (int row = 0; row < WideDepth; row++) begin
      if (row < NarrowDepth) begin
        narrow_req   = 1'b1;
        narrow_we    = 1'b1;
        narrow_addr  = row[$clog2(NarrowDepth)-1:0];
        narrow_wdata = narrow_t'($urandom);
        file_we      = 1'b1;
        file_waddr   = row[$clog2(FileDepth)-1:0];
        file_wdata   = random_file();
      end
      wide_req   = 1'b1;
      wide_we    = 1'b1;
      wide_addr  = row[$clog2(WideDepth)-1:0];
      wide_wdata = random_wide();
      step();
    end
  endtask

  // Read a row, then write it and others while the output must hold
  task automatic hold_directed(input int unsigned row);
    narrow_req  = 1'b1;
    narrow_addr = row[$clog2(NarrowDepth)-1:0];
    wide_req    = 1'b1;
    wide_addr   = row[$clog2(WideDepth)-1:0];
    file_re     = 1'b1;
    file_raddr  = row[$clog2(FileDepth)-1:0];
    file_we     = 1'b1;
    file_waddr  = row[$clog2(FileDepth)-1:0];
    file_wdata  = random_file();
    step();

    for (int gap = 0; gap < 4; gap++) begin
      narrow_req   = 1'b1;
      narrow_we    = 1'b1;
      narrow_addr  = (gap == 0) ? row[$clog2(NarrowDepth)-1:0] : $urandom;
      narrow_wdata = narrow_t'($urandom);
      wide_req     = 1'b1;
      wide_we      = 1'b1;
      wide_addr    = (gap == 0) ? row[$clog2(WideDepth)-1:0] : $urandom;
      wide_wdata   = random_wide();
      file_we      = 1'b1;
      file_waddr   = (gap == 0) ? row[$clog2(FileDepth)-1:0] : $urandom;
      file_wdata   = random_file();
      step();
      step();
    end
  endtask

  // Random mix over a few rows, so reads meet recent writes
  task automatic random_traffic(input int unsigned cycles);
    for (int n = 0; n < cycles; n++) begin
      narrow_req   = $urandom_range(9, 0) < 7;
      narrow_we    = $urandom_range(9, 0) < 4;
      narrow_addr  = $urandom_range(7, 0);
      narrow_wdata = narrow_t'($urandom);
      wide_req     = $urandom_range(9, 0) < 6;
      wide_we      = $urandom_range(9, 0) < 4;
      wide_addr    = ($urandom_range(1, 0) == 1) ? $urandom_range(7, 0) : $urandom;
      wide_wdata   = random_wide();
      file_re      = $urandom_range(9, 0) < 5;
      file_raddr   = $urandom_range(7, 0);
      file_we      = $urandom_range(9, 0) < 5;
      file_waddr   = $urandom_range(7, 0);
      file_wdata   = random_file();
      step();
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    held_checks = 0;
    cycle = 0;
    narrow_known = 1'b0;
    wide_known = 1'b0;
    file_known = 1'b0;
    idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("cycle %0d: filling every row", cycle);
    fill();

    $display("cycle %0d: read, then writes and idle cycles with the output held", cycle);
    for (int row = 0; row < 16; row++) hold_directed($urandom);

    $display("cycle %0d: random traffic, %0d cycles", cycle, RandomCycles);
    random_traffic(RandomCycles);

    $display("checked %0d cycles of read data, %0d of them after no read", checks, held_checks);
    if (held_checks == 0) fail("no cycle checked a held word");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d mismatches", errors);
    $finish;
  end

endmodule
