// =============================================================================
// tpz_reset_sync.sv : asynchronous assert, synchronous release
// =============================================================================
`include "tpz_assert.svh"

module tpz_reset_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (STAGES < 2) begin : g_stages_check
    $error("tpz_reset_sync needs at least two stages");
  end

  // The first check runs through reset, because reset must reach the output
  // without a clock.
  `TPZ_ASSERT(a_reset_sync_assert, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `TPZ_ASSERT(a_reset_sync_fill, (sync_q & (sync_q + 1'b1)) == '0)
  `TPZ_ASSERT(a_reset_sync_release, !rst_no |=> !rst_no || $past(sync_q[STAGES-2]))
  `TPZ_ASSERT(a_reset_sync_hold, rst_no |=> rst_no)
  `TPZ_ASSERT_KNOWN(a_reset_sync_known, rst_no)

endmodule
