// =============================================================================
// tb_assert.svh : testbench assertion macros
// =============================================================================
`ifndef TB_ASSERT_SVH
`define TB_ASSERT_SVH

// Property checked out of reset on the rising edge of clk_i
`define TB_ASSERT(label, prop) \
  label: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else tb_pkg::tb_error($sformatf("%m: %s", `"label`"));

// The same, with a description of the sampled values in the message
`define TB_ASSERT_INFO(label, prop, info) \
  label: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else tb_pkg::tb_error($sformatf("%m: %s (%s)", `"label`", info));

// Valid held until ready, payload stable meanwhile
`define TB_ASSERT_HOLD(label, valid, ready, payload) \
  `TB_ASSERT(label, (valid) && !(ready) |=> (valid) && $stable(payload))

`define TB_ASSERT_KNOWN(label, sig) \
  `TB_ASSERT(label, !$isunknown(sig))

// The core stays in reset until the second rising edge after rst_ni rises,
// so the edges that sample it in reset are those with rst_ni low and the
// first two after release. Declares core_reset.
`define TB_CORE_RESET \
  logic [1:0] release_edges; \
  logic       core_reset; \
  always @(posedge clk_i or negedge rst_ni) \
    if (!rst_ni) release_edges <= 2'd0; \
    else if (release_edges != 2'd3) release_edges <= release_edges + 2'd1; \
  assign core_reset = !rst_ni || release_edges < 2'd2;

// Signal low in every clock that samples the core in reset
`define TB_ASSERT_LOW_IN_RESET(label, sig) \
  label: assert property (@(posedge clk_i) core_reset |-> !(sig)) \
    else tb_pkg::tb_error($sformatf("%m: %s", `"label`"));

`endif
