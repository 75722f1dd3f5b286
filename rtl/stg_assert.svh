// Assertion macros

`ifndef STG_ASSERT_SVH
`define STG_ASSERT_SVH

`ifdef SYNTHESIS
`define STG_NO_ASSERT
`endif

`ifdef STG_NO_ASSERT

`define STG_ASSERT(name, prop)
`define STG_ASSERT_CLK(name, clk, rst_n, prop)
`define STG_ASSERT_INIT(name, expr)

`else

// Check a property on clk_i, disabled during rst_n_i
`define STG_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_n_i) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Check a property on another clock and reset
`define STG_ASSERT_CLK(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Check an elaboration-time condition
`define STG_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "%m: %s", `"name`"); \
  end

`endif

`endif
