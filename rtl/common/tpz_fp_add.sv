// =============================================================================
// tpz_fp_add.sv : binary32 add pipeline
// =============================================================================
`include "tpz_assert.svh"

module tpz_fp_add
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

  localparam int unsigned EXT_W = 27;

  typedef struct packed {
    logic sign;
    logic subtract;
    logic nan;
    logic infinite;
    logic infinite_sign;
  } add_flags_t;

  // ---------------------------------------------------------------------------
  // Stage 1: classify and order by magnitude
  // ---------------------------------------------------------------------------
  logic s1_valid_q;
  add_flags_t s1_flags_d, s1_flags_q;
  logic [7:0] s1_exp_d, s1_exp_q;
  logic [7:0] s1_shift_d, s1_shift_q;
  logic [23:0] s1_big_d, s1_big_q;
  logic [23:0] s1_small_d, s1_small_q;

  logic [30:0] a_mag;
  logic [30:0] b_mag;
  logic        a_larger;
  logic a_nan, a_inf;
  logic b_nan, b_inf;

  always_comb begin
    a_nan                    = fp_is_nan(a_i[30:0]);
    a_inf                    = fp_is_inf(a_i[30:0]);
    b_nan                    = fp_is_nan(b_i[30:0]);
    b_inf                    = fp_is_inf(b_i[30:0]);
    a_mag                    = fp_is_zero(a_i[30:23]) ? 31'h0 : a_i[30:0];
    b_mag                    = fp_is_zero(b_i[30:23]) ? 31'h0 : b_i[30:0];
    a_larger                 = (a_mag >= b_mag);

    s1_flags_d.subtract      = a_i[31] ^ b_i[31];
    s1_flags_d.nan           = a_nan || b_nan || (a_inf && b_inf && (a_i[31] != b_i[31]));
    s1_flags_d.infinite      = a_inf || b_inf;
    s1_flags_d.infinite_sign = a_inf ? a_i[31] : b_i[31];

    if (a_larger) begin
      s1_flags_d.sign = a_i[31];
      s1_exp_d        = a_mag[30:23];
      s1_shift_d      = a_mag[30:23] - b_mag[30:23];
      s1_big_d        = {a_mag[30:23] != '0, a_mag[22:0]};
      s1_small_d      = {b_mag[30:23] != '0, b_mag[22:0]};
    end else begin
      s1_flags_d.sign = b_i[31];
      s1_exp_d        = b_mag[30:23];
      s1_shift_d      = b_mag[30:23] - a_mag[30:23];
      s1_big_d        = {b_mag[30:23] != '0, b_mag[22:0]};
      s1_small_d      = {a_mag[30:23] != '0, a_mag[22:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: align the smaller operand, sticky into bit 0
  // ---------------------------------------------------------------------------
  logic              s2_valid_q;
  add_flags_t        s2_flags_q;
  logic       [ 7:0] s2_exp_q;
  logic       [23:0] s2_big_q;
  logic [EXT_W-1:0] s2_aligned_d, s2_aligned_q;

  logic [EXT_W-1:0] small_ext;
  logic [EXT_W-1:0] shifted;
  logic [EXT_W-1:0] lost_mask;
  logic             lost;

  always_comb begin
    small_ext = {s1_small_q, 3'b000};
    lost_mask = ~({EXT_W{1'b1}} << s1_shift_q[4:0]);
    if (s1_shift_q >= 8'(EXT_W)) begin
      shifted = '0;
      lost    = |small_ext;
    end else begin
      shifted = small_ext >> s1_shift_q[4:0];
      lost    = |(small_ext & lost_mask);
    end
    s2_aligned_d = {shifted[EXT_W-1:1], shifted[0] | lost};
  end

  // ---------------------------------------------------------------------------
  // Stage 3: add or subtract magnitudes
  // ---------------------------------------------------------------------------
  logic             s3_valid_q;
  add_flags_t       s3_flags_q;
  logic       [7:0] s3_exp_q;
  logic [EXT_W:0] s3_sum_d, s3_sum_q;

  always_comb begin
    if (s2_flags_q.subtract) begin
      s3_sum_d = {1'b0, s2_big_q, 3'b000} - {1'b0, s2_aligned_q};
    end else begin
      s3_sum_d = {1'b0, s2_big_q, 3'b000} + {1'b0, s2_aligned_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: normalize
  // ---------------------------------------------------------------------------
  logic       s4_valid_q;
  add_flags_t s4_flags_q;
  logic signed [9:0] s4_exp_d, s4_exp_q;
  logic [EXT_W-1:0] s4_norm_d, s4_norm_q;
  logic s4_zero_d, s4_zero_q;

  logic [5:0] lead_zeros;

  always_comb begin
    lead_zeros = fp_lzc32({s3_sum_q[EXT_W-1:0], 5'b00000});
    s4_zero_d  = (s3_sum_q == '0);
    if (s3_sum_q[EXT_W]) begin
      s4_norm_d = {s3_sum_q[EXT_W:2], s3_sum_q[1] | s3_sum_q[0]};
      s4_exp_d  = $signed({2'b00, s3_exp_q}) + 10'sd1;
    end else begin
      s4_norm_d = s3_sum_q[EXT_W-1:0] << lead_zeros;
      s4_exp_d  = $signed({2'b00, s3_exp_q}) - $signed({4'b0000, lead_zeros});
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: round to nearest even
  // ---------------------------------------------------------------------------
  logic              s5_valid_q;
  add_flags_t        s5_flags_q;
  logic signed [9:0] s5_exp_q;
  logic              s5_zero_q;
  logic [24:0] s5_rounded_d, s5_rounded_q;

  logic [23:0] norm_mant;
  logic        norm_guard;
  logic        norm_sticky;

  always_comb begin
    norm_mant    = s4_norm_q[EXT_W-1:3];
    norm_guard   = s4_norm_q[2];
    norm_sticky  = s4_norm_q[1] || s4_norm_q[0];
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

    // An exact zero sum is +0 unless both operands were zeros of one sign
    if (s5_flags_q.nan) begin
      s6_result_d = FP_QNAN;
    end else if (s5_flags_q.infinite) begin
      s6_result_d = {s5_flags_q.infinite_sign, FP_EXP_MAX, 23'h0};
    end else if (s5_zero_q) begin
      s6_result_d = {s5_flags_q.sign && !s5_flags_q.subtract, 31'h0};
    end else if (final_exp >= 10'sd255) begin
      s6_result_d = {s5_flags_q.sign, FP_EXP_MAX, 23'h0};
    end else if (final_exp <= 10'sd0) begin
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
      s1_shift_q   <= s1_shift_d;
      s1_big_q     <= s1_big_d;
      s1_small_q   <= s1_small_d;

      s2_flags_q   <= s1_flags_q;
      s2_exp_q     <= s1_exp_q;
      s2_big_q     <= s1_big_q;
      s2_aligned_q <= s2_aligned_d;

      s3_flags_q   <= s2_flags_q;
      s3_exp_q     <= s2_exp_q;
      s3_sum_q     <= s3_sum_d;

      s4_flags_q   <= s3_flags_q;
      s4_exp_q     <= s4_exp_d;
      s4_norm_q    <= s4_norm_d;
      s4_zero_q    <= s4_zero_d;

      s5_flags_q   <= s4_flags_q;
      s5_exp_q     <= s4_exp_q;
      s5_zero_q    <= s4_zero_q;
      s5_rounded_q <= s5_rounded_d;

      s6_result_q  <= s6_result_d;
    end
  end

  assign valid_o  = s6_valid_q;
  assign result_o = s6_result_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT_KNOWN(a_fp_add_valid_known, valid_o)
  `TPZ_ASSERT_KNOWN(a_fp_add_result_known, result_o, valid_o)

endmodule
