// =============================================================================
// tb_ldst_ref.sv : reference arithmetic and layout for the ldst testbench
// =============================================================================
package tb_ldst_ref_pkg;

  import tpz_pkg::*;

  // ---------------------------------------------------------------------------
  // Binary32 through double precision
  // ---------------------------------------------------------------------------
  // Sums and products of two binary32 values are exact in double precision
  // for the operands used here, so one rounding to binary32 gives the
  // correctly rounded result.
  function automatic bit [31:0] f32_of_real(real value);
    bit [63:0] bits;
    bit        sign;
    int        exponent;
    bit [52:0] mant;
    bit [24:0] keep;
    bit        guard;
    bit        sticky;
    bits = $realtobits(value);
    sign = bits[63];
    if (bits[62:52] == 0) begin
      return {sign, 31'h0};
    end
    exponent = int'(bits[62:52]) - 1023;
    mant     = {1'b1, bits[51:0]};
    keep     = {1'b0, mant[52:29]};
    guard    = mant[28];
    sticky   = (mant[27:0] != 0);
    if (guard && (sticky || keep[0])) begin
      keep = keep + 1;
    end
    if (keep[24]) begin
      keep     = keep >> 1;
      exponent = exponent + 1;
    end
    if (exponent > 127) begin
      return {sign, 8'hff, 23'h0};
    end
    if (exponent < -126) begin
      return {sign, 31'h0};
    end
    return {sign, 8'(exponent + 127), keep[22:0]};
  endfunction

  function automatic real pow2(int n);
    return $bitstoreal({1'b0, 11'(n + 1023), 52'h0});
  endfunction

  function automatic real real_of_f32(bit [31:0] value);
    if (value[30:23] == 0) begin
      return $bitstoreal({value[31], 63'h0});
    end
    return $bitstoreal({value[31], 11'(int'(value[30:23]) - 127 + 1023), value[22:0], 29'h0});
  endfunction

  function automatic bit [31:0] ref_fadd(bit [31:0] a, bit [31:0] b);
    return f32_of_real(real_of_f32(a) + real_of_f32(b));
  endfunction

  function automatic bit [31:0] ref_fmul(bit [31:0] a, bit [31:0] b);
    return f32_of_real(real_of_f32(a) * real_of_f32(b));
  endfunction

  // Round to nearest integer, ties to even
  function automatic longint ref_rint(bit [31:0] value);
    real    r;
    real    low;
    longint whole;
    r     = real_of_f32(value);
    low   = $floor(r);
    whole = longint'(low);
    if (r - low > 0.5) begin
      return whole + 1;
    end
    if (r - low == 0.5) begin
      return (whole % 2 == 0) ? whole : whole + 1;
    end
    return whole;
  endfunction

  function automatic bit is_nan(bit [31:0] value);
    return value[30:23] == 8'hff && value[22:0] != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] unorm_in(int code, int bits);
    if (code == 0) begin
      return 32'h0;
    end
    return f32_of_real(real'(code) / real'((1 << bits) - 1));
  endfunction

  function automatic int unorm_out(bit [31:0] value, int bits);
    bit [31:0] c;
    if (is_nan(value) || value[31] || value[30:0] == 0) begin
      c = 32'h0;
    end else if (real_of_f32(value) > 1.0) begin
      c = 32'h3f80_0000;
    end else begin
      c = value;
    end
    return int'(ref_rint(ref_fmul(c, f32_of_real(real'((1 << bits) - 1)))));
  endfunction

  function automatic bit [31:0] half_in(bit [15:0] half);
    if (half[14:10] == 0) begin
      return {half[15], 31'h0};
    end
    if (half[14:10] == 5'h1f) begin
      return (half[9:0] == 0) ? {half[15], 8'hff, 23'h0} : 32'h7fc0_0000;
    end
    return f32_of_real(
        (half[15] ? -1.0 : 1.0) * (1.0 + real'(half[9:0]) / 1024.0) * pow2(int'(half[14:10]) - 15)
    );
  endfunction

  function automatic bit [15:0] half_out(bit [31:0] value);
    real    magnitude;
    int     exponent;
    real    scaled;
    longint mant;
    if (is_nan(value)) begin
      return 16'h7e00;
    end
    if (value[30:23] == 8'hff) begin
      return {value[31], 15'h7c00};
    end
    if (value[30:23] == 0) begin
      return {value[31], 15'h0};
    end
    magnitude = real_of_f32({1'b0, value[30:0]});
    exponent  = int'(value[30:23]) - 127;
    scaled    = magnitude * pow2(10 - exponent);
    mant      = longint'($floor(scaled));
    if (scaled - real'(mant) > 0.5 || (scaled - real'(mant) == 0.5 && mant % 2 == 1)) begin
      mant = mant + 1;
    end
    if (mant == 2048) begin
      mant     = 1024;
      exponent = exponent + 1;
    end
    if (exponent >= 16) begin
      return {value[31], 15'h7c00};
    end
    if (exponent < -14) begin
      return {value[31], 15'h0};
    end
    return {value[31], 5'(exponent + 15), 10'(mant - 1024)};
  endfunction

  // Channel c of a stored 32-bit word as binary32
  function automatic bit [31:0] chan_in(bit [31:0] word, color_fmt_e fmt, int c);
    case (fmt)
      FMT_RGBA8: return unorm_in(int'(word[8*c+:8]), 8);
      FMT_RGB10A2:
      return (c == 3) ? unorm_in(int'(word[31:30]), 2) : unorm_in(int'(word[10*c+:10]), 10);
      FMT_RGBA16F: return half_in(word[16*c+:16]);
      default: return word;
    endcase
  endfunction

  // Box resolve of one stored word position over the samples of a pixel
  function automatic bit [31:0] resolve_word(bit [31:0] samples[8], int count, color_fmt_e fmt);
    bit [31:0] v     [8];
    bit [31:0] sum;
    bit [31:0] result[4];
    int        chans;
    bit [31:0] word;
    chans = (fmt == FMT_R32F) ? 1 : (fmt == FMT_RGBA16F) ? 2 : 4;
    for (int c = 0; c < chans; c++) begin
      for (int s = 0; s < count; s++) begin
        v[s] = chan_in(samples[s], fmt, c);
      end
      case (count)
        1: sum = v[0];
        2: sum = ref_fadd(v[0], v[1]);
        4: sum = ref_fadd(ref_fadd(v[0], v[1]), ref_fadd(v[2], v[3]));
        default:
        sum = ref_fadd(
            ref_fadd(
                ref_fadd(v[0], v[1]), ref_fadd(v[2], v[3])
            ),
            ref_fadd(
                ref_fadd(v[4], v[5]), ref_fadd(v[6], v[7]))
        );
      endcase
      result[c] = ref_fmul(sum, f32_of_real(1.0 / real'(count)));
    end
    case (fmt)
      FMT_RGBA8: begin
        for (int c = 0; c < 4; c++) begin
          word[8*c+:8] = 8'(unorm_out(result[c], 8));
        end
      end
      FMT_RGB10A2: begin
        for (int c = 0; c < 3; c++) begin
          word[10*c+:10] = 10'(unorm_out(result[c], 10));
        end
        word[31:30] = 2'(unorm_out(result[3], 2));
      end
      FMT_RGBA16F: word = {half_out(result[1]), half_out(result[0])};
      default:     word = result[0];
    endcase
    return word;
  endfunction

  // Depth clear: rint(fmul(clamp(z), 2^n - 1))
  function automatic bit [31:0] depth_code(bit [31:0] z, int bits);
    return 32'(unorm_out(z, bits));
  endfunction

  // ---------------------------------------------------------------------------
  // Tile-buffer layout
  // ---------------------------------------------------------------------------
  // Pixel (px, py) of the tile is lane 'lane' of quad group 'group'
  function automatic void pixel_place(int px, int py, int tile_w, output int group,
                                      output int lane);
    if (LANES == 4) begin
      group = (py / 2) * (tile_w / 2) + px / 2;
      lane  = (py % 2) * 2 + (px % 2);
    end else begin
      group = (py / 2) * (tile_w / 4) + px / 4;
      lane  = ((px % 4) / 2) * 4 + (py % 2) * 2 + (px % 2);
    end
  endfunction

endpackage
