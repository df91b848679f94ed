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
    logic [SLICE_IDX_W-1:0]         slice;
    logic [SLICE_ADDR_W-1:0]        addr;
    logic [LANES-1:0]               active;
    logic [DS_HALVES-1:0]           back_face;
  } ds_row_ctrl_t;

  typedef struct packed {
    ds_row_ctrl_t             ctrl;
    ds_half_t [DS_HALVES-1:0] half;
  } ds_row_t;

  // Per-sample coverage of one beat after the test
  typedef logic [DS_HALVES-1:0][3:0][MAX_SAMPLES-1:0] ds_cov_t;

  // ---------------------------------------------------------------------------
  // Format helpers
  // ---------------------------------------------------------------------------
  function automatic logic ds_has_depth(ds_fmt_e fmt);
    return fmt inside {DS_D16, DS_D24S8, DS_D32F};
  endfunction

  function automatic logic ds_has_stencil(ds_fmt_e fmt);
    return fmt inside {DS_D24S8, DS_S8};
  endfunction

endpackage
