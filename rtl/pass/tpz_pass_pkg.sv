// =============================================================================
// tpz_pass_pkg.sv : types private to the pass sequencer
// =============================================================================
package tpz_pass_pkg;

  import tpz_pkg::*;

  localparam int unsigned TILE_CNT_W = TILE_IDX_W + 1;
  localparam int unsigned CLEAR_BURSTS = 8;  // clear bursts in flight
  localparam logic [AXI_SUB_W-1:0] SUB_CLEAR = AXI_SUB_W'(0);
  localparam logic [AXI_SUB_W-1:0] SUB_BITMAP = AXI_SUB_W'(1);

  // Stored bitmap, one 128-bit word per 128 tiles
  localparam int unsigned BM_WORD_BITS = HP_DATA_W;
  localparam int unsigned BM_BIT_W = $clog2(BM_WORD_BITS);
  localparam int unsigned BM_WORD_W = TILE_CNT_W - BM_BIT_W + 1;
  localparam int unsigned BM_BURST = 16;  // words per burst
  localparam int unsigned BM_RD_DEPTH = 32;  // words read ahead
  localparam int unsigned BM_WR_DEPTH = 16;  // merged words awaiting a burst
  localparam int unsigned BM_WR_BURSTS = 8;  // write bursts awaiting response
  localparam int unsigned BM_RD_BURSTS = BM_RD_DEPTH / BM_BURST;

  // Context state, also visible to software through ctx_state_o
  typedef enum logic [3:0] {
    CS_IDLE        = 4'd0,
    CS_CLEAR       = 4'd1,
    CS_BOUND       = 4'd2,
    CS_BIN         = 4'd3,
    CS_ENDING      = 4'd4,
    CS_QUEUED      = 4'd5,
    CS_FINAL       = 4'd6,
    CS_RELEASE     = 4'd7,
    CS_WAIT_OLDER  = 4'd8,
    CS_FENCE       = 4'd9,
    CS_PARTIAL     = 4'd10,
    CS_FREEING     = 4'd11,
    CS_ABORT_DROP  = 4'd12,
    CS_ABORT_DRAIN = 4'd13,
    CS_REBUILD     = 4'd14,
    CS_DONE        = 4'd15
  } ctx_state_e;

  // Slot life cycle
  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_LOADING = 3'd1,
    SLOT_LOADED  = 3'd2,
    SLOT_RENDER  = 3'd3,
    SLOT_DRAINED = 3'd4,
    SLOT_STORING = 3'd5
  } slot_state_e;

  // Rebuild handshake with the heap manager
  typedef enum logic [1:0] {
    RB_IDLE,
    RB_WAIT_LOW,
    RB_WAIT_HIGH,
    RB_DONE
  } rebuild_e;

endpackage
