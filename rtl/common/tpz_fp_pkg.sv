// =============================================================================
// tpz_fp_pkg.sv : binary32 constants and pipeline latencies
// =============================================================================
package tpz_fp_pkg;

  // ---------------------------------------------------------------------------
  // Latencies in clocks, input to registered output
  // ---------------------------------------------------------------------------
  localparam int unsigned FP_ADD_LAT = 6;
  localparam int unsigned FP_MUL_LAT = 6;
  localparam int unsigned FP_CONV_LAT = 4;

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  localparam logic [31:0] FP_QNAN = 32'h7fc0_0000;
  localparam logic [31:0] FP_ONE = 32'h3f80_0000;
  localparam logic [31:0] FP_TWO = 32'h4000_0000;
  localparam logic [7:0] FP_EXP_MAX = 8'hff;
  localparam int FP_BIAS = 127;

  typedef struct packed {
    logic        sign;
    logic [7:0]  exponent;
    logic [22:0] mantissa;
  } fp32_t;

  // ---------------------------------------------------------------------------
  // Operand classes after subnormal flush
  // ---------------------------------------------------------------------------
  function automatic logic fp_is_nan(logic [30:0] magnitude);
    fp_is_nan = (magnitude[30:23] == FP_EXP_MAX) && (magnitude[22:0] != '0);
  endfunction

  function automatic logic fp_is_inf(logic [30:0] magnitude);
    fp_is_inf = (magnitude[30:23] == FP_EXP_MAX) && (magnitude[22:0] == '0);
  endfunction

  // Subnormal inputs count as zero of the same sign
  function automatic logic fp_is_zero(logic [7:0] exponent);
    fp_is_zero = exponent == '0;
  endfunction

  // Leading zeros of a 32-bit word, 32 for zero
  function automatic logic [5:0] fp_lzc32(logic [31:0] value);
    logic [5:0] count;
    count = 6'd32;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        count = 6'(31 - i);
      end
    end
    fp_lzc32 = count;
  endfunction

endpackage
