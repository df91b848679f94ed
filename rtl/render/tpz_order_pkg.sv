// =============================================================================
// tpz_order_pkg.sv : types private to the ordering buffer
// =============================================================================
package tpz_order_pkg;

  import tpz_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned ORD_LANES = QUADS_PER_CLK;
  localparam int unsigned ORD_TARGET_W = (MAX_TARGETS > 1) ? $clog2(MAX_TARGETS) : 1;
  localparam int unsigned ORD_BEATS_W = $clog2(MAX_TARGETS + 1);
  localparam int unsigned ORD_ISSUE_DEPTH = 3;
  localparam int unsigned ORD_RETIRE_DEPTH = 3;

  // ---------------------------------------------------------------------------
  // Stored per tag
  // ---------------------------------------------------------------------------
  // Written at issue, read with every retire beat
  typedef struct packed {
    logic [SLOT_W-1:0]           slot;
    logic [QUAD_POS_W-1:0]       pos;
    logic [3:0][MAX_SAMPLES-1:0] cov;
    logic                        back_face;
    depth_plane_t                plane;
    logic [FRAME_W-1:0]          x;
    logic [FRAME_W-1:0]          y;
  } order_meta_t;

  // One shader result beat
  typedef struct packed {
    logic [3:0]            discard;
    logic [3:0][3:0][31:0] color;
  } order_result_t;

endpackage
