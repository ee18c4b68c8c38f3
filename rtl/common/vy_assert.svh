// Assertion macros of Veery-NBLDPC. Synthesis sees none of them.
`ifndef VY_ASSERT_SVH
`define VY_ASSERT_SVH

`ifdef FORMAL
// The solver takes one clocked expression per check, so proved properties become
// immediate assertions and the multi-cycle ones are left to simulation
`define VY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_ASSERT_INIT(name, expr)
`define VY_PROVE(name, prop, clk = clk_i, rst_n = rst_ni) \
  always @(posedge clk) if (rst_n) name : assert (prop);
`elsif SYNTHESIS
`define VY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_ASSERT_INIT(name, expr)
`define VY_PROVE(name, prop, clk = clk_i, rst_n = rst_ni)
`else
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
// A property that the formal proofs also check, in the one-expression form
`define VY_PROVE(name, prop, clk = clk_i, rst_n = rst_ni) \
  `VY_ASSERT(name, prop, clk, rst_n)
`endif

// Valid/ready: payload held and valid kept until the handshake
`define VY_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `VY_ASSERT(name``_hold, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`endif
