// =============================================================================
// tpz_raster_delay.sv : enabled delay line
// =============================================================================
`include "tpz_assert.svh"

module tpz_raster_delay #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned STAGES = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             valid_i,
    input  logic [WIDTH-1:0] data_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o
);

  logic [STAGES-1:0] valid_q;
  logic [ WIDTH-1:0] data_q  [STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q[0] <= valid_i;
      for (int i = 1; i < STAGES; i++) begin
        valid_q[i] <= valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      data_q[0] <= data_i;
      for (int i = 1; i < STAGES; i++) begin
        data_q[i] <= data_q[i-1];
      end
    end
  end

  assign valid_o = valid_q[STAGES-1];
  assign data_o  = data_q[STAGES-1];

  if (STAGES == 0) begin : g_stage_check
    $error("tpz_raster_delay: STAGES must be at least one");
  end

  `TPZ_ASSERT_KNOWN(a_delay_valid_known, valid_o)

endmodule
