// Assertion macros

`ifndef MBP_ASSERT_SVH
`define MBP_ASSERT_SVH

// Synthesis sees none of these, so every check stays out of the netlist.
`ifdef SYNTHESIS
`define MBP_ASSERT(name, prop, clk, rst_n)
`define MBP_ASSERT_NEVER(name, expr, clk, rst_n)
`define MBP_ASSERT_KNOWN(name, expr, clk, rst_n)
`define MBP_ASSERT_INIT(name, expr)
`define MBP_COVER(name, prop, clk, rst_n)
`else
`define MBP_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");
`define MBP_ASSERT_NEVER(name, expr, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(expr)) \
    else $error("assertion %s failed", `"name`");
`define MBP_ASSERT_KNOWN(name, expr, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(expr)) \
    else $error("assertion %s failed", `"name`");
`define MBP_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "parameter check %s failed", `"name`"); \
  end
`define MBP_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`endif

`endif
