// =============================================================================
// tpz_lw_pkg.sv : types private to the list writer
// =============================================================================
package tpz_lw_pkg;

  import tpz_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LW_STORE_LINES = 8192;
  localparam int unsigned LW_BANKS = 32;
  localparam int unsigned LW_BANK_W = $clog2(LW_BANKS);
  localparam int unsigned LW_WB_DEPTH = 4;
  localparam int unsigned LW_CACHE_LINES = 128;
  localparam int unsigned LW_CACHE_W = $clog2(LW_CACHE_LINES);
  localparam int unsigned LW_LINES = LW_STORE_LINES + LW_CACHE_LINES;
  localparam int unsigned LW_LINE_W = $clog2(LW_LINES);
  localparam int unsigned LW_GROUP = 64;
  localparam int unsigned LW_VICTIMS = 64;
  localparam int unsigned LW_VICTIM_W = $clog2(LW_VICTIMS);
  localparam int unsigned LW_QUEUE_DEPTH = 256;
  localparam int unsigned LW_REFILLS = 64;
  localparam int unsigned LW_FILTER_BITS = 4096;
  localparam int unsigned LW_FILTER_W = $clog2(LW_FILTER_BITS);
  localparam int unsigned LW_PENDING_W = $clog2(LW_QUEUE_DEPTH + 8);
  localparam int unsigned LW_OFFSET_W = 6;
  localparam int unsigned LW_PAYLOAD = 60;
  localparam int unsigned LW_BEAT_BYTES = 16;

  // ---------------------------------------------------------------------------
  // List state of one tile
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   empty;
    logic [CHUNK_W-1:0]     head;
    logic [CHUNK_W-1:0]     tail;
    logic [LW_OFFSET_W-1:0] offset;
    logic [SEQ_W-1:0]       first_seq;
    logic [SEQ_W-1:0]       last_seq;
    logic [REC_W-1:0]       last_rec;
  } lw_list_t;

  // Line of the store or the cache: list state and the unwritten bytes of the
  // tail beat
  typedef struct packed {
    lw_list_t                   list;
    logic [LW_BEAT_BYTES*8-1:0] beat;
    logic [LW_BEAT_BYTES-1:0]   mask;
  } lw_line_t;

  // Store line as kept in its bank. The head is kept in the head array, and
  // the mask follows from the offset.
  typedef struct packed {
    logic                       empty;
    logic [CHUNK_W-1:0]         tail;
    logic [LW_OFFSET_W-1:0]     offset;
    logic [SEQ_W-1:0]           first_seq;
    logic [SEQ_W-1:0]           last_seq;
    logic [REC_W-1:0]           last_rec;
    logic [LW_BEAT_BYTES*8-1:0] beat;
  } lw_store_word_t;

  // Unwritten bytes of a store line's tail beat, all below the offset
  function automatic logic [LW_BEAT_BYTES-1:0] store_mask(logic [3:0] beat_offset);
    store_mask = LW_BEAT_BYTES'((32'd1 << beat_offset) - 32'd1);
  endfunction

  typedef enum logic [1:0] {
    FILL_NONE   = 2'd0,
    FILL_EMPTY  = 2'd1,
    FILL_MEM    = 2'd2,
    FILL_VICTIM = 2'd3
  } lw_fill_e;

  // Look-ahead queue item
  typedef struct packed {
    logic                   eop;
    logic                   last;
    logic                   no_tile;
    logic [CTX_W-1:0]       ctx;
    logic [SEQ_W-1:0]       seq;
    logic [REC_W-1:0]       rec;
    logic [LW_LINE_W-1:0]   line;
    lw_fill_e               fill;
    logic [LW_VICTIM_W-1:0] victim;
  } lw_item_t;

  // State leaving the cache, written back to the tile table. A store line of
  // a fence flush is tracked for the flush progress, and every line of the walk
  // after the chosen one moves it.
  typedef struct packed {
    logic                   tracked;
    logic                   advance;
    logic                   has_slot;
    logic [LW_VICTIM_W-1:0] slot;
    logic [CTX_W-1:0]       ctx;
    logic [TILE_IDX_W-1:0]  tile;
    lw_line_t               line;
  } lw_evict_t;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [TILE_IDX_W-1:0] tile;
  } lw_read_t;

  // One chunk beat with byte strobes
  typedef struct packed {
    logic [CTX_W-1:0]           ctx;
    logic [CHUNK_W-1:0]         chunk;
    logic [1:0]                 beat;
    logic [LW_BEAT_BYTES*8-1:0] data;
    logic [LW_BEAT_BYTES-1:0]   strb;
  } lw_beat_t;

endpackage
