// =============================================================================
// tpz_ldst_addr.sv : first-row address of a tile attachment
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst_addr
  import tpz_pkg::*;
  import tpz_ldst_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic [  ADDR_W-1:0] base_i,
    input  logic [        23:0] pitch_i,
    input  logic [ FRAME_W-1:0] y_i,
    input  logic [XBYTES_W-1:0] xbytes_i,
    output logic                valid_o,
    output logic [  ADDR_W-1:0] addr_o
);

  localparam int unsigned PROD_W = FRAME_W + 12;

  // The inputs are registered before the multiply because the attachment
  // select in front of this unit takes a third of the clock. The 15x24
  // multiply is split into two 15x12 halves, and the last stage adds the
  // corner and both halves at once, so the latency stays three clocks.
  logic [         2:0] valid_q;
  logic [ FRAME_W-1:0] y_q;
  logic [        23:0] pitch_q;
  logic [  ADDR_W-1:0] base_q;
  logic [XBYTES_W-1:0] xbytes_q;
  logic [  PROD_W-1:0] prod_lo_q;
  logic [  PROD_W-1:0] prod_hi_q;
  logic [  ADDR_W-1:0] corner_q;
  logic [  ADDR_W-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    // Stage 1: inputs
    y_q       <= y_i;
    pitch_q   <= pitch_i;
    base_q    <= base_i;
    xbytes_q  <= xbytes_i;

    // Stage 2: partial products and column corner
    prod_lo_q <= PROD_W'(y_q) * PROD_W'(pitch_q[11:0]);
    prod_hi_q <= PROD_W'(y_q) * PROD_W'(pitch_q[23:12]);
    corner_q  <= base_q + ADDR_W'(xbytes_q);

    // Stage 3: sum
    addr_q    <= corner_q + ADDR_W'(prod_lo_q) + (ADDR_W'(prod_hi_q) << 12);
  end

  assign valid_o = valid_q[2];
  assign addr_o  = addr_q;

  `TPZ_ASSERT_KNOWN(a_addr_known, addr_o, valid_o)

endmodule
