// =============================================================================
// tpz_fp_from_int.sv : signed integer to binary32, scaled by 2^SCALE
// =============================================================================
`include "tpz_assert.svh"

module tpz_fp_from_int
  import tpz_fp_pkg::*;
#(
    parameter int unsigned INT_W = 32,
    parameter int          SCALE = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    en_i,
    input  logic                    valid_i,
    input  logic signed [INT_W-1:0] value_i,
    output logic                    valid_o,
    output logic        [     31:0] result_o
);

  localparam int unsigned HALF_W = 32;

  logic signed [63:0] value_wide;

  assign value_wide = 64'(value_i);

  // ---------------------------------------------------------------------------
  // Stages 1 and 2: magnitude, negating the low half first
  // ---------------------------------------------------------------------------
  logic              s1_sign_q;
  logic [  HALF_W:0] s1_low_q;
  logic [HALF_W-1:0] s1_high_q;

  logic              s2_sign_q;
  logic [      63:0] s2_mag_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_sign_q <= value_wide[63];
      if (value_wide[63]) begin
        s1_low_q  <= {1'b0, ~value_wide[HALF_W-1:0]} + (HALF_W + 1)'(1);
        s1_high_q <= ~value_wide[63:HALF_W];
      end else begin
        s1_low_q  <= {1'b0, value_wide[HALF_W-1:0]};
        s1_high_q <= value_wide[63:HALF_W];
      end

      s2_sign_q <= s1_sign_q;
      s2_mag_q  <= {s1_high_q + HALF_W'(s1_low_q[HALF_W]), s1_low_q[HALF_W-1:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: normalize
  // ---------------------------------------------------------------------------
  logic               s3_sign_q;
  logic               s3_zero_q;
  logic        [63:0] s3_norm_q;
  logic signed [ 9:0] s3_exp_q;

  logic        [ 6:0] lead_zeros;

  always_comb begin
    lead_zeros = 7'd64;
    for (int i = 0; i < 64; i++) begin
      if (s2_mag_q[i]) begin
        lead_zeros = 7'(63 - i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_sign_q <= s2_sign_q;
      s3_zero_q <= (s2_mag_q == '0);
      s3_norm_q <= s2_mag_q << lead_zeros[5:0];
      s3_exp_q  <= 10'(63 + FP_BIAS + SCALE) - $signed({3'b000, lead_zeros});
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: round to nearest even and pack
  // ---------------------------------------------------------------------------
  logic        [31:0] s4_result_q;

  logic        [24:0] rounded;
  logic               round_up;
  logic signed [ 9:0] final_exp;
  logic        [22:0] final_frac;
  logic        [31:0] result;

  always_comb begin
    round_up = s3_norm_q[39] && ((|s3_norm_q[38:0]) || s3_norm_q[40]);
    rounded  = {1'b0, s3_norm_q[63:40]} + 25'(round_up);
    if (rounded[24]) begin
      final_exp  = s3_exp_q + 10'sd1;
      final_frac = rounded[23:1];
    end else begin
      final_exp  = s3_exp_q;
      final_frac = rounded[22:0];
    end

    if (s3_zero_q || final_exp <= 10'sd0) begin
      result = {s3_sign_q && !s3_zero_q, 31'h0};
    end else if (final_exp >= 10'sd255) begin
      result = {s3_sign_q, FP_EXP_MAX, 23'h0};
    end else begin
      result = {s3_sign_q, final_exp[7:0], final_frac};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s4_result_q <= result;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [FP_CONV_LAT-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[FP_CONV_LAT-2:0], valid_i};
    end
  end

  assign valid_o  = valid_q[FP_CONV_LAT-1];
  assign result_o = s4_result_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (INT_W > 64 || INT_W < 2) begin : g_width_check
    $error("tpz_fp_from_int: INT_W out of range");
  end

  `TPZ_ASSERT_KNOWN(a_fp_conv_valid_known, valid_o)
  `TPZ_ASSERT_KNOWN(a_fp_conv_result_known, result_o, valid_o)

endmodule
