// Assertion macros

`ifndef JH_ASSERT_SVH
`define JH_ASSERT_SVH

// Concurrent assertions are left out of synthesis and of the Yosys proof flow
`ifndef SYNTHESIS
`define JH_ASSERT(name, clk, rst_n, prop) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define JH_ASSERT_NEVER(name, clk, rst_n, expr) \
  `JH_ASSERT(name, clk, rst_n, !(expr))

`define JH_ASSERT_KNOWN(name, clk, rst_n, expr) \
  `JH_ASSERT(name, clk, rst_n, !$isunknown(expr))

`define JH_COVER(name, clk, rst_n, prop) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define JH_ASSERT(name, clk, rst_n, prop)
`define JH_ASSERT_NEVER(name, clk, rst_n, expr)
`define JH_ASSERT_KNOWN(name, clk, rst_n, expr)
`define JH_COVER(name, clk, rst_n, prop)
`endif

`endif
