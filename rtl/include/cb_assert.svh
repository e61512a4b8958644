// Assertion macros

`ifndef CB_ASSERT_SVH
`define CB_ASSERT_SVH

// Drop every check in synthesis and in Yosys
`ifdef SYNTHESIS
`define CB_ASSERT_OFF
`elsif YOSYS
`define CB_ASSERT_OFF
`endif

`ifndef CB_ASSERT_OFF

// Concurrent checks on clk_i, off while rst_ni is low
`define CB_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
  else $error("assertion %s failed", `"name`");

`define CB_ASSERT_AT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("assertion %s failed", `"name`");

`define CB_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
  else $error("signal %s is unknown", `"sig`");

`define CB_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Immediate check inside a procedural block
`define CB_ASSERT_I(name, expr) \
  name : assert (expr) \
  else $error("assertion %s failed", `"name`");

// Parameter check at time zero
`define CB_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) \
    else $fatal(1, "parameter check %s failed", `"name`"); \
  end

`else

`define CB_ASSERT(name, prop)
`define CB_ASSERT_AT(name, prop, clk, rst_n)
`define CB_ASSERT_KNOWN(name, sig)
`define CB_COVER(name, prop)
`define CB_ASSERT_I(name, expr)
`define CB_ASSERT_INIT(name, expr)

`endif

`endif
