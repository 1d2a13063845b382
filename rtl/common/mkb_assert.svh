`ifndef MKB_ASSERT_SVH
`define MKB_ASSERT_SVH

// Assertions are left out of synthesis and of the formal build, which reads
// its own immediate-form properties.
`ifndef SYNTHESIS
`ifndef MKB_FORMAL
`define MKB_ASSERTIONS_ON
`endif
`endif

`ifdef MKB_ASSERTIONS_ON

`define MKB_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

`define MKB_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

`define MKB_ASSERT_NEVER(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
    else $error("%m: %s happened", `"name`");

`define MKB_ASSERT_INIT(name, cond) \
  initial begin : name \
    assert (cond) \
    else $fatal(1, "%m: %s failed", `"name`"); \
  end

`define MKB_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define MKB_ASSERT(name, prop, clk, rst_n)
`define MKB_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MKB_ASSERT_NEVER(name, prop, clk, rst_n)
`define MKB_ASSERT_INIT(name, cond)
`define MKB_COVER(name, prop, clk, rst_n)

`endif

`endif
