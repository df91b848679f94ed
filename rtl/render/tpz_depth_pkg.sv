// =============================================================================
// tpz_depth_pkg.sv : depth and stencil types and latencies
// =============================================================================
package tpz_depth_pkg;

  import tpz_pkg::*;
  import tpz_fp_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and latencies
  // ---------------------------------------------------------------------------
  localparam int unsigned DS_HALVES = QUADS_PER_CLK;
  localparam int unsigned DS_GROUP_W = 8;
  localparam int unsigned DS_SAMPLE_W = (MAX_SAMPLES_LOG > 0) ? MAX_SAMPLES_LOG : 1;
  localparam int unsigned DS_ROW_W = DS_GROUP_W + DS_SAMPLE_W;
  localparam int unsigned DS_RINT_LAT = 2;
  localparam int unsigned DS_DIGITS = 8;
  // Sample position, conversion, two multiplies and two adds, scale, rint
  localparam int unsigned DS_EVAL_LAT = 1 + FP_CONV_LAT + FP_MUL_LAT + 2 * FP_ADD_LAT
                                      + FP_MUL_LAT + DS_RINT_LAT;

  localparam logic [31:0] FP_D16_SCALE = 32'h477f_ff00;  // 65535.0
  localparam logic [31:0] FP_D24_SCALE = 32'h4b7f_ffff;  // 16777215.0

  // ---------------------------------------------------------------------------
  // One tile-buffer row of a test: sample s of every lane of a quad group
  // ---------------------------------------------------------------------------
  typedef struct packed {
    depth_plane_t       plane;
    logic               back_face;
    logic [FRAME_W-1:0] x;
    logic [FRAME_W-1:0] y;
  } ds_half_t;

  typedef struct packed {
    logic                           last;
    logic [DS_SAMPLE_W-1:0] sample;
    logic [SLOT_W-1:0]              slot;
    logic [DS_GROUP_W-1:0]          group;
    logic [SLICE_IDX_W-1:0]         slice;
    logic [SLICE_ADDR_W-1:0]        addr;
    logic [LANES-1:0]               active;
    logic [LANES-1:0]               in_frame;
    logic [DS_HALVES-1:0]           back_face;
  } ds_row_ctrl_t;

  typedef struct packed {
    ds_row_ctrl_t             ctrl;
    ds_half_t [DS_HALVES-1:0] half;
  } ds_row_t;

  // Per-sample coverage of one beat after the test
  typedef logic [DS_HALVES-1:0][3:0][MAX_SAMPLES-1:0] ds_cov_t;

  // Quad groups of a tile and the per-tile depth bounds
  localparam int unsigned DS_GROUPS = 1 << DS_GROUP_W;
  localparam int unsigned DS_GROUP_CNT_W = DS_GROUP_W + 1;

  // Pass settings of the depth bounds
  typedef struct packed {
    logic depth_on;
    logic depth_writes;
    logic func_decides;
    logic widen_low;
    logic widen_high;
    logic track_on;
    logic track_high;
  } ds_bounds_mode_t;

  // Bounds of one tile in flight
  typedef struct packed {
    logic                      known;
    logic [31:0]               low;
    logic [31:0]               high;
    logic                      cand_valid;
    logic [31:0]               cand;
    logic [DS_GROUP_CNT_W-1:0] count;
    logic [DS_GROUP_CNT_W-1:0] target;
  } ds_tile_bounds_t;

  // Result of one depth comparison
  typedef struct packed {
    logic unordered;
    logic less;
    logic equal;
  } ds_order_t;

  // ---------------------------------------------------------------------------
  // Format helpers
  // ---------------------------------------------------------------------------
  function automatic logic ds_has_depth(ds_fmt_e fmt);
    logic result;
    result = fmt inside {DS_D16, DS_D24S8, DS_D32F};
    ds_has_depth = result;
  endfunction

  function automatic logic ds_has_stencil(ds_fmt_e fmt);
    logic result;
    result = fmt inside {DS_D24S8, DS_S8};
    ds_has_stencil = result;
  endfunction

  // ---------------------------------------------------------------------------
  // Depth comparison in the stored format
  // ---------------------------------------------------------------------------
  // Callers take one field of a comparison, and D16 and D24 values use only
  // their low bits, so some bits of these functions' variables go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  // Unsigned order of two 32-bit keys, by 4-bit digits and a merge tree
  function automatic ds_order_t ds_key_order(logic [31:0] a, logic [31:0] b);
    ds_order_t                 result;
    logic      [DS_DIGITS-1:0] less;
    logic      [DS_DIGITS-1:0] equal;
    for (int digit = 0; digit < DS_DIGITS; digit++) begin
      less[digit]  = a[4*digit+:4] < b[4*digit+:4];
      equal[digit] = a[4*digit+:4] == b[4*digit+:4];
    end
    for (int span = 1; span < DS_DIGITS; span *= 2) begin
      for (int digit = 0; digit + span < DS_DIGITS; digit += 2 * span) begin
        less[digit]  = less[digit+span] || (equal[digit+span] && less[digit]);
        equal[digit] = equal[digit+span] && equal[digit];
      end
    end
    result.unordered = 1'b0;
    result.less      = less[0];
    result.equal     = equal[0];
    ds_key_order     = result;
  endfunction

  // Key whose unsigned order is the depth order of the format. A binary32
  // value takes subnormals as zero and -0 as +0, and negative values count
  // down from the sign bit.
  function automatic logic [31:0] ds_order_key(ds_fmt_e fmt, logic [31:0] value);
    logic [31:0] key;
    logic        negative;
    unique case (fmt)
      DS_D16:   key = {16'h0, value[15:0]};
      DS_D24S8: key = {8'h0, value[23:0]};
      default: begin
        if (value[30:23] == '0) begin
          key = 32'h8000_0000;
        end else begin
          negative = value[31];
          key      = negative ? {1'b0, ~value[30:0]} : {1'b1, value[30:0]};
        end
      end
    endcase
    ds_order_key = key;
  endfunction

  function automatic logic ds_is_float(ds_fmt_e fmt);
    logic result;
    result = !(fmt inside {DS_D16, DS_D24S8});
    ds_is_float = result;
  endfunction

  // A value that no ordered comparison holds for
  function automatic logic ds_is_unordered(ds_fmt_e fmt, logic [31:0] value);
    logic result;
    result = ds_is_float(fmt) && fp_is_nan(value[30:0]);
    ds_is_unordered = result;
  endfunction

  // Order of two depth values, a on the left as in the test
  function automatic ds_order_t ds_depth_order(ds_fmt_e fmt, logic [31:0] a, logic [31:0] b);
    ds_order_t result;
    result           = ds_key_order(ds_order_key(fmt, a), ds_order_key(fmt, b));
    result.unordered = ds_is_unordered(fmt, a) || ds_is_unordered(fmt, b);
    ds_depth_order   = result;
  endfunction

  function automatic logic ds_compare(cmp_func_e func, ds_order_t order);
    logic result;
    unique case (func)
      CMP_NEVER:    result = 1'b0;
      CMP_LESS:     result = order.less;
      CMP_EQUAL:    result = order.equal;
      CMP_LEQUAL:   result = order.less || order.equal;
      CMP_GREATER:  result = !order.less && !order.equal;
      CMP_NOTEQUAL: result = !order.equal;
      CMP_GEQUAL:   result = !order.less;
      default:      result = 1'b1;
    endcase
    if (order.unordered) begin
      result = func inside {CMP_NOTEQUAL, CMP_ALWAYS};
    end
    ds_compare = result;
  endfunction

  // Lowest and highest of a set of depth values
  typedef struct packed {
    logic        any;
    logic [31:0] low;
    logic [31:0] high;
  } ds_range_t;

  function automatic ds_range_t ds_range_merge(ds_fmt_e fmt, ds_range_t a, ds_range_t b);
    ds_range_t result;
    ds_order_t low_order;
    ds_order_t high_order;
    low_order = ds_depth_order(fmt, b.low, a.low);
    high_order = ds_depth_order(fmt, a.high, b.high);
    result.any = a.any || b.any;
    result.low = (!a.any || (b.any && low_order.less)) ? b.low : a.low;
    result.high = (!a.any || (b.any && high_order.less)) ? b.high : a.high;
    ds_range_merge = result;
  endfunction

  // The same on order keys
  function automatic ds_range_t ds_key_range_merge(ds_range_t a, ds_range_t b);
    ds_range_t result;
    ds_order_t low_order;
    ds_order_t high_order;
    low_order          = ds_key_order(b.low, a.low);
    high_order         = ds_key_order(a.high, b.high);
    result.any         = a.any || b.any;
    result.low         = (!a.any || (b.any && low_order.less)) ? b.low : a.low;
    result.high        = (!a.any || (b.any && high_order.less)) ? b.high : a.high;
    ds_key_range_merge = result;
  endfunction

  function automatic logic ds_is_nan(ds_fmt_e fmt, logic [31:0] value);
    logic result;
    result = (fmt == DS_D32F) && fp_is_nan(value[30:0]);
    ds_is_nan = result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
