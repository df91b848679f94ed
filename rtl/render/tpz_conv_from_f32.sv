// =============================================================================
// tpz_conv_from_f32.sv : binary32 channels to colour sample, three stages
// =============================================================================
`include "tpz_assert.svh"

module tpz_conv_from_f32
  import tpz_pkg::*;
  import tpz_fp_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    en_i,
    input  logic                    valid_i,
    input  color_fmt_e              fmt_i,
    input  logic       [ 3:0][31:0] rgba_i,
    output logic                    valid_o,
    output logic       [63:0]       word_o
);

  localparam int unsigned PROD_W = 34;

  typedef enum logic [1:0] {
    CODE_ZERO  = 2'd0,
    CODE_MAX   = 2'd1,
    CODE_ROUND = 2'd2
  } code_class_e;

  // Code width of each channel
  function automatic int unsigned code_bits(color_fmt_e fmt, int channel);
    if (fmt == FMT_RGB10A2) begin
      code_bits = (channel == 3) ? 2 : 10;
    end else begin
      code_bits = 8;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: classify, exact product with 2^n - 1, half rounding
  // ---------------------------------------------------------------------------
  // The unsigned normalized code is rint(fmul(c, 2^n - 1)). The product of a
  // 24-bit mantissa and 2^n - 1 is exact here and is rounded to 24 bits in
  // stage 2, which is the same as the fmul result.
  logic       s1_valid_q;
  color_fmt_e s1_fmt_q;
  code_class_e [3:0] s1_class_d, s1_class_q;
  logic [3:0][PROD_W-1:0] s1_prod_d, s1_prod_q;
  logic [3:0][7:0] s1_exp_d, s1_exp_q;
  logic [3:0][3:0] s1_bits_d, s1_bits_q;
  logic [3:0][15:0] s1_half_d, s1_half_q;
  logic [31:0] s1_raw_q;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      logic [31:0] x;
      logic [23:0] mant;
      int unsigned bits;
      x    = rgba_i[c];
      mant = {1'b1, x[22:0]};
      bits = code_bits(fmt_i, c);

      s1_bits_d[c] = 4'(bits);
      s1_exp_d[c]  = x[30:23];
      s1_prod_d[c] = (PROD_W'(mant) << bits) - PROD_W'(mant);
      if (fp_is_nan(x[30:0]) || x[31] || fp_is_zero(x[30:23])) begin
        s1_class_d[c] = CODE_ZERO;
      end else if (x[30:0] > FP_ONE[30:0]) begin
        s1_class_d[c] = CODE_MAX;
      end else begin
        s1_class_d[c] = CODE_ROUND;
      end

      // Binary16: round to 11 bits, then range
      begin
        logic [11:0] rounded;
        int          exponent;
        logic        round_up;
        round_up = x[12] && ((x[11:0] != '0) || x[13]);
        rounded  = {1'b0, mant[23:13]} + 12'(round_up);
        exponent = int'(x[30:23]) - FP_BIAS;
        if (rounded[11]) begin
          rounded  = rounded >> 1;
          exponent = exponent + 1;
        end
        if (fp_is_nan(x[30:0])) begin
          s1_half_d[c] = 16'h7e00;
        end else if (fp_is_inf(x[30:0])) begin
          s1_half_d[c] = {x[31], 15'h7c00};
        end else if (fp_is_zero(x[30:23]) || exponent < -14) begin
          s1_half_d[c] = {x[31], 15'h0};
        end else if (exponent >= 16) begin
          s1_half_d[c] = {x[31], 15'h7c00};
        end else begin
          s1_half_d[c] = {x[31], 5'(exponent + 15), rounded[9:0]};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: round the product to 24 significant bits
  // ---------------------------------------------------------------------------
  logic              s2_valid_q;
  color_fmt_e        s2_fmt_q;
  code_class_e [3:0] s2_class_q;
  logic [3:0][24:0] s2_mant_d, s2_mant_q;
  logic [3:0][7:0] s2_shift_d, s2_shift_q;
  logic [ 3:0][ 3:0] s2_bits_q;
  logic [ 3:0][15:0] s2_half_q;
  logic [31:0]       s2_raw_q;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      int unsigned        drop;
      logic        [24:0] kept;
      logic               guard;
      logic               sticky;
      logic               high_lead;
      // The product's leading one sits at bit 22+n or 23+n
      high_lead = 1'(s1_prod_q[c] >> (23 + int'(s1_bits_q[c])));
      drop = high_lead ? int'(s1_bits_q[c]) : int'(s1_bits_q[c]) - 1;
      kept = 25'(s1_prod_q[c] >> drop);
      guard = (drop > 0) ? 1'(s1_prod_q[c] >> (drop - 1)) : 1'b0;
      sticky = (drop > 1) ? ((s1_prod_q[c] & ((PROD_W'(1) << (drop - 1)) - 1'b1)) != '0) : 1'b0;
      s2_mant_d[c] = 25'(kept) + 25'(guard && (sticky || kept[0]));
      // Value is mant * 2^(exp - 127 + drop - 23), shifted right for rint
      s2_shift_d[c] = 8'(150 - int'(s1_exp_q[c]) - int'(drop));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: round to an integer, ties to even, and pack
  // ---------------------------------------------------------------------------
  logic s3_valid_q;
  logic [63:0] s3_word_d, s3_word_q;
  logic [3:0][9:0] code;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      logic        [24:0] whole;
      logic               half_bit;
      logic               rest;
      int unsigned        shift;
      shift   = int'(s2_shift_q[c]);
      code[c] = '0;
      unique case (s2_class_q[c])
        CODE_ZERO: code[c] = '0;
        CODE_MAX:  code[c] = 10'((1 << s2_bits_q[c]) - 1);
        default: begin
          if (shift >= 26) begin
            code[c] = '0;
          end else begin
            whole = s2_mant_q[c] >> shift;
            half_bit = (shift > 0) ? 1'(s2_mant_q[c] >> (shift - 1)) : 1'b0;
            rest = (shift > 1) ? ((s2_mant_q[c] & ((25'(1) << (shift - 1)) - 1'b1)) != '0) : 1'b0;
            code[c] = 10'(whole + 25'(half_bit && (rest || whole[0])));
          end
        end
      endcase
    end

    s3_word_d = '0;
    unique case (s2_fmt_q)
      FMT_RGBA8: begin
        s3_word_d[31:0] = {code[3][7:0], code[2][7:0], code[1][7:0], code[0][7:0]};
      end
      FMT_RGB10A2: begin
        s3_word_d[31:0] = {code[3][1:0], code[2], code[1], code[0]};
      end
      FMT_RGBA16F: begin
        s3_word_d = {s2_half_q[3], s2_half_q[2], s2_half_q[1], s2_half_q[0]};
      end
      FMT_R32F: begin
        s3_word_d[31:0] = s2_raw_q;
      end
      default: begin
        s3_word_d = '0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (en_i) begin
      s1_valid_q <= valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_fmt_q   <= fmt_i;
      s1_class_q <= s1_class_d;
      s1_prod_q  <= s1_prod_d;
      s1_exp_q   <= s1_exp_d;
      s1_bits_q  <= s1_bits_d;
      s1_half_q  <= s1_half_d;
      s1_raw_q   <= rgba_i[0];

      s2_fmt_q   <= s1_fmt_q;
      s2_class_q <= s1_class_q;
      s2_mant_q  <= s2_mant_d;
      s2_shift_q <= s2_shift_d;
      s2_bits_q  <= s1_bits_q;
      s2_half_q  <= s1_half_q;
      s2_raw_q   <= s1_raw_q;

      s3_word_q  <= s3_word_d;
    end
  end

  assign valid_o = s3_valid_q;
  assign word_o  = s3_word_q;

  `TPZ_ASSERT_KNOWN(a_conv_valid_known, valid_o)
  `TPZ_ASSERT_KNOWN(a_conv_word_known, word_o, valid_o)

endmodule
