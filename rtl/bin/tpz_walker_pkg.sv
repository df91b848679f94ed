// =============================================================================
// tpz_walker_pkg.sv : types inside the tile walker
// =============================================================================
package tpz_walker_pkg;

  import tpz_pkg::*;
  import tpz_bin_pkg::*;

  localparam int unsigned GROUP_COLS = BLOCK_TILES;
  localparam int unsigned GROUP_ROWS = TILE_TESTS / GROUP_COLS;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BLOCK_IDX_W = $clog2(BLOCK_AREA);

  typedef logic [TILE_COORD_W-1:0] tile_coord_t;

  typedef struct packed {
    logic             eop;
    logic [CTX_W-1:0] ctx;
    logic [SEQ_W-1:0] seq;
    logic [REC_W-1:0] rec;
  } prim_info_t;

  typedef enum logic [1:0] {
    BLOCK_NONE = 2'd0,
    BLOCK_PART = 2'd1,
    BLOCK_FULL = 2'd2
  } block_kind_e;

  // Edge of one block for the fine pass. start is the value at the block's
  // first tile, held within +-2^FINE_LIMIT, which keeps the sign of every
  // tile of the block.
  typedef struct packed {
    logic signed [FINE_W-1:0]  start;
    logic signed [STEP_W-1:0]  step_x;
    logic signed [STEP_W-1:0]  step_y;
    logic signed [STEP3_W-1:0] step_x3;
  } fine_edge_t;

  typedef struct packed {
    prim_info_t       info;
    logic             last;
    block_kind_e      kind;
    tile_coord_t      x;
    tile_coord_t      y;
    logic [1:0]       cols_m1;
    logic [1:0]       rows_m1;
    fine_edge_t [2:0] edges;
  } block_item_t;

  // Tiles of one block that passed, bit 4*row + column
  typedef struct packed {
    prim_info_t            info;
    logic                  last;
    tile_coord_t           x;
    tile_coord_t           y;
    logic [BLOCK_AREA-1:0] mask;
  } mask_item_t;

  // Walker value in two halves with a carry still owed to the upper half,
  // (hi + cy) * 2^WALK_LO_W + lo, so no add is wider than WALK_HI_W + 1 bits
  typedef struct packed {
    logic signed [WALK_HI_W-1:0] hi;
    logic [WALK_LO_W-1:0]        lo;
    logic                        cy;
  } split_t;

  function automatic split_t split_load(logic signed [WALK_W-1:0] value);
    split_t result;
    result.hi  = value[WALK_W-1:WALK_LO_W];
    result.lo  = value[WALK_LO_W-1:0];
    result.cy  = 1'b0;
    split_load = result;
  endfunction

  function automatic split_t split_add(split_t value, logic signed [WALK_W-1:0] step);
    split_t               result;
    logic   [WALK_LO_W:0] low;
    low       = {1'b0, value.lo} + {1'b0, step[WALK_LO_W-1:0]};
    result.lo = low[WALK_LO_W-1:0];
    result.cy = low[WALK_LO_W];
    result.hi = value.hi + step[WALK_W-1:WALK_LO_W] + WALK_HI_W'(value.cy);
    split_add = result;
  endfunction

endpackage
