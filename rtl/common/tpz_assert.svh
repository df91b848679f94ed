// =============================================================================
// tpz_assert.svh : assertion macros
// =============================================================================
`ifndef TPZ_ASSERT_SVH
`define TPZ_ASSERT_SVH

`ifndef SYNTHESIS

  // Concurrent property, checked out of reset
  `define TPZ_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
    name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
      else $error("%m: %s", `"name`");

  // Valid held and payload stable until accepted
  `define TPZ_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni) \
    name : assert property (@(posedge clk) disable iff (!(rst_n)) \
      ((valid) && !(ready) |=> (valid) && $stable(data))) \
      else $error("%m: %s", `"name`");

  // No unknown value while the qualifier is high
  `define TPZ_ASSERT_KNOWN(name, sig, qual = 1'b1, clk = clk_i, rst_n = rst_ni) \
    name : assert property (@(posedge clk) disable iff (!(rst_n)) \
      ((qual) |-> !$isunknown(sig))) \
      else $error("%m: %s", `"name`");

  // Immediate check inside procedural code
  `define TPZ_CHECK(name, expr) \
    name : assert (expr) else $error("%m: %s", `"name`");

  `define TPZ_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
    name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

  `define TPZ_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
  `define TPZ_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni)
  `define TPZ_ASSERT_KNOWN(name, sig, qual = 1'b1, clk = clk_i, rst_n = rst_ni)
  `define TPZ_CHECK(name, expr)
  `define TPZ_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
