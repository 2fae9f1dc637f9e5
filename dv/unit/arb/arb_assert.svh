// =============================================================================
// arb_assert.svh : assertion macros that also count failures
// =============================================================================

// Read ahead of the design so that the RTL takes these definitions. They
// match the shared macros and add a count, which the testbench folds into
// its verdict.

`ifndef VD_ASSERT_SVH
`define VD_ASSERT_SVH

`define VD_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else begin $error("%m: %s", `"name`"); arb_fail_pkg::failures++; end

`define VD_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else begin $error("%m: %s unknown", `"name`"); arb_fail_pkg::failures++; end

`define VD_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> (valid)) \
    else begin $error("%m: %s valid dropped", `"name`"); arb_fail_pkg::failures++; end \
  name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> $stable(payload)) \
    else begin $error("%m: %s payload moved", `"name`"); arb_fail_pkg::failures++; end

`define VD_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else begin $error("%m: %s not one-hot", `"name`"); arb_fail_pkg::failures++; end

`define VD_CHECK(name, expr) \
  name : assert (expr) else begin $error("%m: %s", `"name`"); arb_fail_pkg::failures++; end

`define VD_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`endif
