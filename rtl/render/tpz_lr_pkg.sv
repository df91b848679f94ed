// =============================================================================
// tpz_lr_pkg.sv : types private to the list reader
// =============================================================================
package tpz_lr_pkg;

  import tpz_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LR_TABLE_READS = 32;  // table reads in flight
  localparam int unsigned LR_FOUND_DEPTH = 32;
  localparam int unsigned LR_LISTS = 8;  // lists fetched in parallel
  localparam int unsigned LR_LIST_W = $clog2(LR_LISTS);
  localparam int unsigned LR_POOL = 128;  // chunk buffers shared by the lists
  localparam int unsigned LR_POOL_W = $clog2(LR_POOL);
  localparam int unsigned LR_RING = 128;  // vertex reads in flight
  localparam int unsigned LR_RING_W = $clog2(LR_RING);
  localparam int unsigned LR_ISSUE = 16;  // vertex reads waiting for the port
  localparam int unsigned CHUNK_BITS = CHUNK_BYTES * 8;
  localparam int unsigned CHUNK_BEATS = CHUNK_BITS / HP_DATA_W;
  localparam int unsigned CHUNK_BEAT_W = $clog2(CHUNK_BEATS);
  localparam int unsigned OFFSET_W = 6;

  localparam logic [AXI_SUB_W-1:0] SUB_TABLE = AXI_SUB_W'(0);
  localparam logic [AXI_SUB_W-1:0] SUB_CHUNK = AXI_SUB_W'(1);
  localparam logic [AXI_SUB_W-1:0] SUB_VERTEX = AXI_SUB_W'(0);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // One visited tile and where its list lives
  typedef struct packed {
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic                    has_list;
    logic [31:0]             head;
    logic [31:0]             tail;
    logic [7:0]              tail_offset;
  } lr_list_t;

  // One chunk on its way to the decoder, or a tile without a list
  typedef struct packed {
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic                    has_list;
    logic                    head;
    logic                    tail;
    logic                    err;
    logic                    last;
    logic                    drop;
    logic [7:0]              tail_offset;
  } lr_chunk_t;

  // Decoded entry, or the end of a tile
  typedef struct packed {
    logic                    tile_end;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [SEQ_W-1:0]        seq;
    logic [REC_W-1:0]        rec;
  } lr_entry_t;

endpackage
