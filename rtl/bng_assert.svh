// ============================================================================
// bng_assert.svh : assertion macros for every module
// ============================================================================

`ifndef BNG_ASSERT_SVH
`define BNG_ASSERT_SVH

// Assertions are compiled for simulation and formal and left out of synthesis.
// Define BNG_NO_ASSERT to drop them elsewhere.
`ifndef SYNTHESIS
`ifndef BNG_NO_ASSERT
`define BNG_ASSERT_ON
`endif
`endif

`ifdef BNG_ASSERT_ON

// Concurrent property on clk_i, disabled in reset
`define BNG_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");

// Concurrent property with its own clock and reset
`define BNG_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s failed", `"name`");

// Property that holds while in reset, from the second clock edge on. A
// simulation that starts in reset may see no reset edge, so flops only take
// their reset values at the first clock edge.
`define BNG_ASSERT_IN_RESET(name, prop) \
  bit name``_armed_q = 1'b0; \
  always @(posedge clk_i) name``_armed_q <= 1'b1; \
  name : assert property (@(posedge clk_i) (name``_armed_q && !rst_ni) |-> (prop)) \
    else $error("%m: %s failed", `"name`");

// Signal is never X or Z out of reset
`define BNG_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s failed", `"name`");

// Valid/ready source holds valid and payload until accepted
`define BNG_ASSERT_STABLE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s failed", `"name`");

// At most one bit set
`define BNG_ASSERT_ONEHOT0(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sig)) \
    else $error("%m: %s failed", `"name`");

// Immediate check in combinational or clocked procedural code
`define BNG_ASSERT_I(name, expr) \
  name : assert (expr) else $error("%m: %s failed", `"name`");

// Coverage point on clk_i
`define BNG_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define BNG_ASSERT(name, prop)
`define BNG_ASSERT_CLK(name, prop, clk, rst_n)
`define BNG_ASSERT_IN_RESET(name, prop)
`define BNG_ASSERT_KNOWN(name, sig)
`define BNG_ASSERT_STABLE(name, valid, ready, payload)
`define BNG_ASSERT_ONEHOT0(name, sig)
`define BNG_ASSERT_I(name, expr)
`define BNG_COVER(name, prop)

`endif

`endif
