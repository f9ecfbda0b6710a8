// Unit testbench clock and watchdog
// verilog_syntax: parse-as-module-body

initial clk = 1'b0;
always #5 clk = ~clk;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WatchdogCycles) begin
    $display("FAIL: watchdog expired after %0d cycles", cycle);
    $fatal(1);
  end
end
