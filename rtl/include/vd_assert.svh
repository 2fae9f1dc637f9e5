// =============================================================================
// vd_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef VD_ASSERT_SVH
`define VD_ASSERT_SVH

// Synthesis and equivalence runs define VD_NO_ASSERT, so every macro below
// expands to nothing there.
`ifndef VD_NO_ASSERT

// Property holds on every clock edge out of reset
`define VD_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// Signal has no X or Z out of reset
`define VD_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s unknown", `"name`");

// Valid stays up and payload stays stable until ready
`define VD_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> (valid)) else $error("%m: %s valid dropped", `"name`"); \
  name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> $stable(payload)) else $error("%m: %s payload moved", `"name`");

// At most one bit set
`define VD_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("%m: %s not one-hot", `"name`");

// Immediate check in a combinational or final block
`define VD_CHECK(name, expr) \
  name : assert (expr) else $error("%m: %s", `"name`");

// Cover point for the test plan
`define VD_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define VD_ASSERT(name, prop, clk, rst_n)
`define VD_ASSERT_KNOWN(name, sig, clk, rst_n)
`define VD_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define VD_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define VD_CHECK(name, expr)
`define VD_COVER(name, prop, clk, rst_n)

`endif

`endif
