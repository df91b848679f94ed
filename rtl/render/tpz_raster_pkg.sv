// =============================================================================
// tpz_raster_pkg.sv : rasterizer types and widths
// =============================================================================
package tpz_raster_pkg;

  import tpz_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // Edge values are clamped where the remaining offsets inside a tile can no
  // longer change their sign, which keeps every per-sample add at 32 bits.
  localparam int unsigned RAST_AB_W = COORD_W + 1;
  localparam int unsigned RAST_TILE_W = 40;  // edge at the tile origin, within 2^38
  localparam int unsigned RAST_QUAD_W = 36;  // edge at the quad origin, within 2^34
  localparam int unsigned RAST_K_W = 30;  // A*sx + B*sy
  localparam int unsigned RAST_PIX_W = 5;  // pixel inside a tile
  localparam int unsigned RAST_BLK_W = 4;  // quad or block inside a tile
  localparam int unsigned QUAD_SHIFT = (QUADS_PER_CLK == 2) ? 2 : 1;

  localparam logic signed [RAST_TILE_W-1:0] TILE_CLAMP = RAST_TILE_W'(64'sd1 <<< 38);
  localparam logic signed [RAST_QUAD_W-1:0] QUAD_CLAMP = RAST_QUAD_W'(64'sd1 <<< 34);

  // ---------------------------------------------------------------------------
  // Primitive record from setup to the walker
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [RAST_AB_W-1:0]   a;
    logic signed [RAST_AB_W-1:0]   b;
    logic signed [RAST_TILE_W-1:0] c;
    logic                          inclusive;
  } rast_edge_t;

  typedef struct packed {
    logic                      tile_end;
    logic                      empty;
    logic [SLOT_W-1:0]         slot;
    logic [SEQ_W-1:0]          seq;
    logic [ADDR_W-1:0]         attr;
    logic                      back_face;
    logic [FRAME_W-1:0]        tile_px_x;
    logic [FRAME_W-1:0]        tile_px_y;
    logic [RAST_PIX_W-1:0]     px0;
    logic [RAST_PIX_W-1:0]     px1;
    logic [RAST_PIX_W-1:0]     py0;
    logic [RAST_PIX_W-1:0]     py1;
    rast_edge_t [2:0]          edges;
    logic [31:0]               z0;
    logic signed [COORD_W-1:0] x0;
    logic signed [COORD_W-1:0] y0;
  } rast_prim_t;

  typedef struct packed {
    rast_prim_t  prim;
    logic [31:0] dzdx;
    logic [31:0] dzdy;
  } rast_record_t;

endpackage
