// =============================================================================
// tpz_bin_pkg.sv : types private to the binning path
// =============================================================================
package tpz_bin_pkg;

  import tpz_pkg::*;

  // ---------------------------------------------------------------------------
  // Edge equations
  // ---------------------------------------------------------------------------
  localparam int unsigned EDGE_AB_W = COORD_W + 1;
  localparam int unsigned EDGE_C_W = 2 * COORD_W + 3;

  typedef struct packed {
    logic signed [EDGE_AB_W-1:0] a;
    logic signed [EDGE_AB_W-1:0] b;
    logic signed [EDGE_C_W-1:0]  c;
  } edge_eq_t;

  // ---------------------------------------------------------------------------
  // Walker values
  // ---------------------------------------------------------------------------
  // Every tile corner is a multiple of 2^STEP_SHIFT in 1/256-pixel units, so
  // the walker compares floor(E / 2^STEP_SHIFT), which has the sign of E there.
  localparam int unsigned STEP_SHIFT = 11;
  localparam int unsigned STEP_W = EDGE_AB_W + 2;
  localparam int unsigned STEP3_W = STEP_W + 2;
  localparam int unsigned OFFSET_W = STEP_W + 4;
  localparam int unsigned WALK_W = 40;
  localparam int unsigned WALK_LO_W = 20;
  localparam int unsigned WALK_HI_W = WALK_W - WALK_LO_W;
  localparam int unsigned FINE_W = 32;
  localparam int unsigned FINE_LIMIT = 30;
  localparam int unsigned BLOCK_TILES = 4;
  localparam int unsigned BLOCK_AREA = BLOCK_TILES * BLOCK_TILES;

  // One edge in tile units. start is the value at the test corner of the
  // first tile of the range, step_x and step_y the change per tile, and
  // block_max and block_min take a block's first-tile value to the block's
  // largest and smallest corner value.
  typedef struct packed {
    logic signed [WALK_W-1:0]   start;
    logic signed [STEP_W-1:0]   step_x;
    logic signed [STEP_W-1:0]   step_y;
    logic signed [STEP3_W-1:0]  step_x3;
    logic signed [OFFSET_W-1:0] block_max;
    logic signed [OFFSET_W-1:0] block_min;
  } walk_edge_t;

  // ---------------------------------------------------------------------------
  // Setup to walker
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    eop;
    logic                    culled;
    logic [CTX_W-1:0]        ctx;
    logic [SEQ_W-1:0]        seq;
    logic [REC_W-1:0]        rec;
    walk_edge_t [2:0]        edges;
    logic [TILE_COORD_W-1:0] tile_x0;
    logic [TILE_COORD_W-1:0] tile_x1;
    logic [TILE_COORD_W-1:0] tile_y0;
    logic [TILE_COORD_W-1:0] tile_y1;
  } setup_prim_t;

  // ---------------------------------------------------------------------------
  // Fence flush progress, list writer to list reader
  // ---------------------------------------------------------------------------
  localparam int unsigned FLUSH_GROUP_LINES = 64;
  localparam int unsigned FLUSH_STORE_MAX = 8192;
  localparam int unsigned FLUSH_GROUPS = FLUSH_STORE_MAX / FLUSH_GROUP_LINES;
  localparam int unsigned FLUSH_GROUP_W = $clog2(FLUSH_GROUPS);
  localparam int unsigned FLUSH_LINE_W = $clog2(FLUSH_STORE_MAX) + 1;

  // One group of store lines passed by the walk, with its filled lines
  typedef struct packed {
    logic                         valid;
    logic [CTX_W-1:0]             ctx;
    logic [FLUSH_GROUP_W-1:0]     group;
    logic [FLUSH_GROUP_LINES-1:0] filled;
  } lw_flush_group_t;

  // Every store line below lines is written and acknowledged
  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [FLUSH_LINE_W-1:0] lines;
  } lw_flush_prog_t;

endpackage
