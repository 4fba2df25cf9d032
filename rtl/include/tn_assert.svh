// Assertion macros shared by every module of the block.
`ifndef TN_ASSERT_SVH
`define TN_ASSERT_SVH

// Synthesis and formal builds read none of these
`ifdef SYNTHESIS
  `define TN_ASSERT_OFF
`endif
`ifdef VERILATOR_LINT_ONLY
  `define TN_ASSERT_OFF
`endif

`ifndef TN_ASSERT_OFF

// CONCURRENT
`define TN_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define TN_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define TN_ASSERT_NEVER(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !(expr)) \
    else $error("%m: %s", `"name`");

`define TN_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define TN_ASSERT_ONEHOT0(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sig)) \
    else $error("%m: %s", `"name`");

`define TN_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// ELABORATION
`define TN_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`else

`define TN_ASSERT(name, prop)
`define TN_ASSERT_CLK(name, prop, clk, rst_n)
`define TN_ASSERT_NEVER(name, expr)
`define TN_ASSERT_KNOWN(name, sig)
`define TN_ASSERT_ONEHOT0(name, sig)
`define TN_COVER(name, prop)
`define TN_ASSERT_INIT(name, cond)

`endif

`endif
