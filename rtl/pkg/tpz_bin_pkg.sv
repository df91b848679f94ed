// =============================================================================
// tpz_bin_pkg.sv : types private to the binning path
// =============================================================================
package tpz_bin_pkg;

  import tpz_pkg::*;

  localparam int unsigned EDGE_AB_W = COORD_W + 1;
  localparam int unsigned EDGE_C_W  = 2 * COORD_W + 3;

  typedef struct packed {
    logic signed [EDGE_AB_W-1:0] a;
    logic signed [EDGE_AB_W-1:0] b;
    logic signed [EDGE_C_W-1:0]  c;
  } edge_eq_t;

  typedef struct packed {
    logic                    eop;
    logic                    culled;
    logic [CTX_W-1:0]        ctx;
    logic [SEQ_W-1:0]        seq;
    logic [REC_W-1:0]        rec;
    edge_eq_t [2:0]          edges;
    logic [TILE_COORD_W-1:0] tile_x0;
    logic [TILE_COORD_W-1:0] tile_x1;
    logic [TILE_COORD_W-1:0] tile_y0;
    logic [TILE_COORD_W-1:0] tile_y1;
  } setup_prim_t;

endpackage
