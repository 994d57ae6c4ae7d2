// Assertion macros shared by every module

`ifndef OL_ASSERT_SVH
`define OL_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef OL_NO_ASSERT

// Property checked on every clock edge outside reset
`define OL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Property that must hold at least once during a test
`define OL_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Signal never unknown outside reset
`define OL_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

`else
`define OL_ASSERT(name, prop, clk, rst_n)
`define OL_COVER(name, prop, clk, rst_n)
`define OL_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif
`else
`define OL_ASSERT(name, prop, clk, rst_n)
`define OL_COVER(name, prop, clk, rst_n)
`define OL_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif

`endif
