// Assertion macros used by every module
`ifndef MBT_ASSERT_SVH
`define MBT_ASSERT_SVH

`ifndef SYNTHESIS
`define MBT_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define MBT_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed: %s is unknown", `"name`", `"sig`");

`define MBT_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define MBT_ASSERT(name, prop, clk, rst_n)
`define MBT_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MBT_COVER(name, prop, clk, rst_n)
`endif

`endif
