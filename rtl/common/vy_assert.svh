// Assertion macros of Veery-NBLDPC. Synthesis sees none of them.
`ifndef VY_ASSERT_SVH
`define VY_ASSERT_SVH

`ifndef SYNTHESIS
`define VY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define VY_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define VY_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define VY_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "%m: static check %s failed", `"name`"); \
  end
`else
`define VY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_ASSERT_INIT(name, expr)
`endif

// Valid/ready: payload held and valid kept until the handshake
`define VY_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `VY_ASSERT(name``_hold, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`endif
