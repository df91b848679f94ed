// =============================================================================
// tpz_fp_mul.sv : binary32 multiply pipeline
// =============================================================================
`include "tpz_assert.svh"

module tpz_fp_mul
  import tpz_fp_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        en_i,
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
  } mul_flags_t;

  // ---------------------------------------------------------------------------
  // Stage 1: classify, partial products, exponent sum
  // ---------------------------------------------------------------------------
  logic s1_valid_q;
  mul_flags_t s1_flags_d, s1_flags_q;
  logic signed [9:0] s1_exp_d, s1_exp_q;
  logic [23:0] s1_ll_d, s1_ll_q;
  logic [23:0] s1_lh_d, s1_lh_q;
  logic [23:0] s1_hl_d, s1_hl_q;
  logic [23:0] s1_hh_d, s1_hh_q;

  logic [23:0] a_mant;
  logic [23:0] b_mant;
  logic a_nan, a_inf, a_zero;
  logic b_nan, b_inf, b_zero;

  always_comb begin
    a_nan = fp_is_nan(a_i[30:0]);
    a_inf = fp_is_inf(a_i[30:0]);
    a_zero = fp_is_zero(a_i[30:23]);
    b_nan = fp_is_nan(b_i[30:0]);
    b_inf = fp_is_inf(b_i[30:0]);
    b_zero = fp_is_zero(b_i[30:23]);
    a_mant = {1'b1, a_i[22:0]};
    b_mant = {1'b1, b_i[22:0]};

    s1_flags_d.sign = a_i[31] ^ b_i[31];
    s1_flags_d.nan = a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
    s1_flags_d.infinite = a_inf || b_inf;
    s1_flags_d.zero = a_zero || b_zero;

    s1_exp_d = $signed({2'b00, a_i[30:23]}) + $signed({2'b00, b_i[30:23]}) - 10'sd127;
    s1_ll_d = a_mant[11:0] * b_mant[11:0];
    s1_lh_d = a_mant[11:0] * b_mant[23:12];
    s1_hl_d = a_mant[23:12] * b_mant[11:0];
    s1_hh_d = a_mant[23:12] * b_mant[23:12];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: middle partial products
  // ---------------------------------------------------------------------------
  logic               s2_valid_q;
  mul_flags_t         s2_flags_q;
  logic signed [ 9:0] s2_exp_q;
  logic        [23:0] s2_ll_q;
  logic        [23:0] s2_hh_q;
  logic [24:0] s2_mid_d, s2_mid_q;

  assign s2_mid_d = {1'b0, s1_lh_q} + {1'b0, s1_hl_q};

  // ---------------------------------------------------------------------------
  // Stage 3: low half of the product
  // ---------------------------------------------------------------------------
  logic               s3_valid_q;
  mul_flags_t         s3_flags_q;
  logic signed [ 9:0] s3_exp_q;
  logic        [23:0] s3_hh_q;
  logic        [12:0] s3_mid_hi_q;
  logic [24:0] s3_low_d, s3_low_q;

  assign s3_low_d = {1'b0, s2_ll_q} + {1'b0, s2_mid_q[11:0], 12'h000};

  // ---------------------------------------------------------------------------
  // Stage 4: high half of the product
  // ---------------------------------------------------------------------------
  logic              s4_valid_q;
  mul_flags_t        s4_flags_q;
  logic signed [9:0] s4_exp_q;
  logic [23:0] s4_high_d, s4_high_q;
  logic [1:0] s4_low_top_q;
  logic s4_sticky_d, s4_sticky_q;

  assign s4_high_d   = s3_hh_q + 24'(s3_mid_hi_q) + 24'(s3_low_q[24]);
  assign s4_sticky_d = |s3_low_q[21:0];

  // ---------------------------------------------------------------------------
  // Stage 5: normalize and round
  // ---------------------------------------------------------------------------
  logic       s5_valid_q;
  mul_flags_t s5_flags_q;
  logic signed [9:0] s5_exp_d, s5_exp_q;
  logic [24:0] s5_rounded_d, s5_rounded_q;

  logic [23:0] norm_mant;
  logic        norm_guard;
  logic        norm_sticky;

  always_comb begin
    if (s4_high_q[23]) begin
      norm_mant   = s4_high_q;
      norm_guard  = s4_low_top_q[1];
      norm_sticky = s4_low_top_q[0] || s4_sticky_q;
      s5_exp_d    = s4_exp_q + 10'sd1;
    end else begin
      norm_mant   = {s4_high_q[22:0], s4_low_top_q[1]};
      norm_guard  = s4_low_top_q[0];
      norm_sticky = s4_sticky_q;
      s5_exp_d    = s4_exp_q;
    end
    s5_rounded_d = {1'b0, norm_mant} + 25'(norm_guard && (norm_sticky || norm_mant[0]));
  end

  // ---------------------------------------------------------------------------
  // Stage 6: exponent range and specials
  // ---------------------------------------------------------------------------
  logic s6_valid_q;
  logic [31:0] s6_result_d, s6_result_q;

  logic signed [ 9:0] final_exp;
  logic        [22:0] final_frac;

  always_comb begin
    if (s5_rounded_q[24]) begin
      final_exp  = s5_exp_q + 10'sd1;
      final_frac = s5_rounded_q[23:1];
    end else begin
      final_exp  = s5_exp_q;
      final_frac = s5_rounded_q[22:0];
    end

    if (s5_flags_q.nan) begin
      s6_result_d = FP_QNAN;
    end else if (s5_flags_q.infinite || final_exp >= 10'sd255) begin
      s6_result_d = {s5_flags_q.sign, FP_EXP_MAX, 23'h0};
    end else if (s5_flags_q.zero || final_exp <= 10'sd0) begin
      s6_result_d = {s5_flags_q.sign, 31'h0};
    end else begin
      s6_result_d = {s5_flags_q.sign, final_exp[7:0], final_frac};
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else if (en_i) begin
      s1_valid_q <= valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_flags_q   <= s1_flags_d;
      s1_exp_q     <= s1_exp_d;
      s1_ll_q      <= s1_ll_d;
      s1_lh_q      <= s1_lh_d;
      s1_hl_q      <= s1_hl_d;
      s1_hh_q      <= s1_hh_d;

      s2_flags_q   <= s1_flags_q;
      s2_exp_q     <= s1_exp_q;
      s2_ll_q      <= s1_ll_q;
      s2_hh_q      <= s1_hh_q;
      s2_mid_q     <= s2_mid_d;

      s3_flags_q   <= s2_flags_q;
      s3_exp_q     <= s2_exp_q;
      s3_hh_q      <= s2_hh_q;
      s3_mid_hi_q  <= s2_mid_q[24:12];
      s3_low_q     <= s3_low_d;

      s4_flags_q   <= s3_flags_q;
      s4_exp_q     <= s3_exp_q;
      s4_high_q    <= s4_high_d;
      s4_low_top_q <= s3_low_q[23:22];
      s4_sticky_q  <= s4_sticky_d;

      s5_flags_q   <= s4_flags_q;
      s5_exp_q     <= s5_exp_d;
      s5_rounded_q <= s5_rounded_d;

      s6_result_q  <= s6_result_d;
    end
  end

  assign valid_o  = s6_valid_q;
  assign result_o = s6_result_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT_KNOWN(a_fp_mul_valid_known, valid_o)
  `TPZ_ASSERT_KNOWN(a_fp_mul_result_known, result_o, valid_o)

endmodule
