// =============================================================================
// tpz_conv_to_f32.sv : colour sample to binary32 channels
// =============================================================================
`include "tpz_assert.svh"

module tpz_conv_to_f32
  import tpz_pkg::*;
  import tpz_fp_pkg::*;
(
    input  color_fmt_e              fmt_i,
    input  logic       [63:0]       word_i,
    output logic       [ 3:0][31:0] rgba_o
);

  // ---------------------------------------------------------------------------
  // Unsigned normalized
  // ---------------------------------------------------------------------------
  // v / (2^n - 1) is the n-bit code repeated without end after the binary
  // point, so the mantissa is a window of the repeated code and the bit after
  // it rounds up. The tail after that bit is never zero, so no tie occurs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] unorm_to_f32(logic [9:0] code, int unsigned bits);
    logic [63:0] pattern;
    int unsigned lead;
    logic [24:0] window;
    logic [24:0] rounded;  // bit 23 is the implied leading one
    logic [7:0] exponent;

    if ((code & 10'((1 << bits) - 1)) == '0) begin
      unorm_to_f32 = 32'h0;
    end else begin
      for (int i = 0; i < 64; i++) begin
        pattern[63-i] = code[bits-1-(i%bits)];
      end
      lead = 0;
      for (int i = 0; i < bits; i++) begin
        if (code[i]) begin
          lead = bits - 1 - i;
        end
      end
      window   = 25'(pattern >> (39 - lead));
      rounded  = {1'b0, window[24:1]} + 25'(window[0]);
      exponent = 8'(126 - lead);
      if (rounded[24]) begin
        unorm_to_f32 = {1'b0, exponent + 8'd1, 23'h0};
      end else begin
        unorm_to_f32 = {1'b0, exponent, rounded[22:0]};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Binary16 and binary32
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] half_to_f32(logic [15:0] half);
    if (half[14:10] == 5'h00) begin
      half_to_f32 = {half[15], 31'h0};
    end else if (half[14:10] == 5'h1f) begin
      half_to_f32 = (half[9:0] == '0) ? {half[15], FP_EXP_MAX, 23'h0} : FP_QNAN;
    end else begin
      half_to_f32 = {half[15], 8'(half[14:10]) + 8'd112, half[9:0], 13'h0};
    end
  endfunction

  function automatic logic [31:0] f32_read(logic [31:0] value);
    if (fp_is_nan(value[30:0])) begin
      f32_read = FP_QNAN;
    end else if (fp_is_zero(value[30:23])) begin
      f32_read = {value[31], 31'h0};
    end else begin
      f32_read = value;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Format select
  // ---------------------------------------------------------------------------
  always_comb begin
    rgba_o = {FP_ONE, 32'h0, 32'h0, 32'h0};
    unique case (fmt_i)
      FMT_RGBA8: begin
        for (int c = 0; c < 4; c++) begin
          rgba_o[c] = unorm_to_f32({2'b00, word_i[c*8+:8]}, 8);
        end
      end
      FMT_RGB10A2: begin
        for (int c = 0; c < 3; c++) begin
          rgba_o[c] = unorm_to_f32(word_i[c*10+:10], 10);
        end
        rgba_o[3] = unorm_to_f32({8'h00, word_i[31:30]}, 2);
      end
      FMT_RGBA16F: begin
        for (int c = 0; c < 4; c++) begin
          rgba_o[c] = half_to_f32(word_i[c*16+:16]);
        end
      end
      FMT_R32F: begin
        rgba_o[0] = f32_read(word_i[31:0]);
      end
      default: begin
        rgba_o = {FP_ONE, 32'h0, 32'h0, 32'h0};
      end
    endcase

    // The converter has no clock, so its checks are immediate, at the end of
    // the block that forms the result.
`ifndef SYNTHESIS
    begin : checks
      logic       checks_on;
      logic       unorm;
      logic [3:0] unorm_max;
      logic [3:0] unorm_zero;
      logic       nan_in;

      checks_on = !$isunknown({fmt_i, word_i});
      unorm     = checks_on && (fmt_i == FMT_RGBA8 || fmt_i == FMT_RGB10A2);
      nan_in    = fp_is_nan(word_i[30:0]);
      for (int c = 0; c < 4; c++) begin
        unorm_max[c] = (fmt_i == FMT_RGBA8 && word_i[c*8+:8] == 8'hff)
                    || (fmt_i != FMT_RGBA8 && c < 3 && word_i[c*10+:10] == 10'h3ff)
                    || (fmt_i != FMT_RGBA8 && c == 3 && word_i[31:30] == 2'b11);
        unorm_zero[c] = (fmt_i == FMT_RGBA8 && word_i[c*8+:8] == 8'h00)
                     || (fmt_i != FMT_RGBA8 && c < 3 && word_i[c*10+:10] == 10'h000)
                     || (fmt_i != FMT_RGBA8 && c == 3 && word_i[31:30] == 2'b00);
      end
      `TPZ_CHECK(a_conv_known, !checks_on || !$isunknown(rgba_o))

      // Unsigned normalized channels lie in [0, 1], with both ends exact
      for (int c = 0; c < 4; c++) begin
        `TPZ_CHECK(a_conv_unorm_range, !unorm || rgba_o[c] <= FP_ONE)
        `TPZ_CHECK(a_conv_unorm_one, !unorm || !unorm_max[c] || rgba_o[c] == FP_ONE)
        `TPZ_CHECK(a_conv_unorm_zero, !unorm || !unorm_zero[c] || rgba_o[c] == 32'h0)
      end

      // Binary16 subnormals are flushed, so no channel is subnormal
      for (int c = 0; c < 4; c++) begin
        `TPZ_CHECK(a_conv_half_flush,
                   !checks_on || fmt_i != FMT_RGBA16F
                   || rgba_o[c][30:23] != 8'h00 || rgba_o[c][22:0] == '0)
      end

      // One channel with a single quiet NaN, and the others at 0, 0 and 1
      `TPZ_CHECK(a_conv_r32f_fill,
                 !checks_on || fmt_i != FMT_R32F || rgba_o[3:1] == {FP_ONE, 32'h0, 32'h0})
      `TPZ_CHECK(a_conv_r32f_nan,
                 !checks_on || fmt_i != FMT_R32F || !nan_in || rgba_o[0] == FP_QNAN)
    end
`endif
  end

endmodule
