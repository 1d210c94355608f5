// ============================================================================
// hw_assert.svh  Assertion macros
// ============================================================================

`ifndef HW_ASSERT_SVH
`define HW_ASSERT_SVH

`ifndef HW_NO_ASSERT

// Clocked, disabled in reset
`define HW_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

// Explicit clock and reset
`define HW_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

// Known outside reset
`define HW_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("assertion %s failed in %m", `"name`");

// Valid-ready handshake stability
`define HW_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
      ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $error("assertion %s failed in %m", `"name`");

`define HW_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define HW_ASSERT(name, prop)
`define HW_ASSERT_CLK(name, prop, clk, rst_n)
`define HW_ASSERT_KNOWN(name, sig)
`define HW_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define HW_COVER(name, prop)

`endif

`endif
