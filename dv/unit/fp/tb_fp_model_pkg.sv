// =============================================================================
// tb_fp_model_pkg.sv : binary32 reference model for the testbenches
// =============================================================================
package tb_fp_model_pkg;

  // ---------------------------------------------------------------------------
  // Exact or doubly rounded in binary64, then rounded to a
  // 24-bit significand with unbounded exponent, flushed below 2^-126.
  // Binary64 keeps more than 2p+2 bits, so the double rounding is harmless.
  // ---------------------------------------------------------------------------
  localparam bit [31:0] QNAN = 32'h7fc0_0000;

  function automatic bit is_nan(bit [31:0] f);
    return f[30:23] == 8'hff && f[22:0] != 0;
  endfunction

  function automatic bit is_inf(bit [31:0] f);
    return f[30:23] == 8'hff && f[22:0] == 0;
  endfunction

  function automatic real to_real(bit [31:0] f);
    bit [63:0] d;
    if (f[30:23] == 8'h00) begin
      d = {f[31], 63'h0};
    end else if (f[30:23] == 8'hff) begin
      d = {f[31], 11'h7ff, 52'h0};
    end else begin
      d = {f[31], 11'(int'(f[30:23]) - 127 + 1023), f[22:0], 29'h0};
    end
    return $bitstoreal(d);
  endfunction

  function automatic bit [31:0] round_to_single(real r);
    bit [63:0] d;
    bit [52:0] significand;
    bit [24:0] kept;
    bit [28:0] rest;
    int        exponent;
    d = $realtobits(r);
    if (d[62:52] == 11'h000) begin
      return {d[63], 31'h0};
    end
    if (d[62:52] == 11'h7ff) begin
      return {d[63], 8'hff, 23'h0};
    end
    exponent    = int'(d[62:52]) - 1023;
    significand = {1'b1, d[51:0]};
    kept        = {1'b0, significand[52:29]};
    rest        = significand[28:0];
    if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && kept[0])) begin
      kept = kept + 1;
    end
    if (kept[24]) begin
      kept     = kept >> 1;
      exponent = exponent + 1;
    end
    if (exponent + 127 >= 255) begin
      return {d[63], 8'hff, 23'h0};
    end
    if (exponent + 127 <= 0) begin
      return {d[63], 31'h0};
    end
    return {d[63], 8'(exponent + 127), kept[22:0]};
  endfunction

  function automatic bit [31:0] model_add(bit [31:0] a, bit [31:0] b);
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (is_inf(a) && is_inf(b) && a[31] != b[31]) return QNAN;
    return round_to_single(to_real(a) + to_real(b));
  endfunction

  function automatic bit [31:0] model_mul(bit [31:0] a, bit [31:0] b);
    if (is_nan(a) || is_nan(b)) return QNAN;
    if ((is_inf(a) && b[30:23] == 0) || (is_inf(b) && a[30:23] == 0)) return QNAN;
    return round_to_single(to_real(a) * to_real(b));
  endfunction

  function automatic bit [31:0] model_conv(longint value, int scale);
    return round_to_single(real'(value) * (2.0 ** scale));
  endfunction

  function automatic bit [31:0] model_neg(bit [31:0] a);
    return {~a[31], a[30:0]};
  endfunction

  function automatic bit [31:0] model_i2f(longint value);
    return model_conv(value, 0);
  endfunction

  // rint: round a finite binary32 value to an integer, ties to even
  function automatic longint model_rint(bit [31:0] f);
    real    r;
    longint whole;
    real    fraction;
    r        = to_real(f);
    whole    = longint'($floor(r));
    fraction = r - real'(whole);
    if (fraction > 0.5 || (fraction == 0.5 && whole[0])) whole = whole + 1;
    return whole;
  endfunction

endpackage
