// =============================================================================
// tpz_pkg.sv : shared types, formats and register map
// =============================================================================
package tpz_pkg;

  import tpz_cfg_pkg::*;
  export tpz_cfg_pkg::WIDE;
  export tpz_cfg_pkg::QUADS_PER_CLK;
  export tpz_cfg_pkg::LANES;
  export tpz_cfg_pkg::TILE_TESTS;
  export tpz_cfg_pkg::MAX_TARGETS;
  export tpz_cfg_pkg::MAX_SAMPLES_LOG;
  export tpz_cfg_pkg::BANK_BYTES;
  export tpz_cfg_pkg::RT_DATA_W;
  export tpz_cfg_pkg::RT_READS_MAX;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W        = 40;
  localparam int unsigned HP_DATA_W     = 128;
  localparam int unsigned AXI_ID_W      = 6;
  localparam int unsigned AXI_CLASS_W   = 3;
  localparam int unsigned AXI_SUB_W     = AXI_ID_W - AXI_CLASS_W;
  localparam int unsigned APB_ADDR_W    = 12;

  localparam int unsigned SEQ_W         = 24;
  localparam int unsigned PASS_ID_W     = 8;
  localparam int unsigned NUM_CTX       = 2;
  localparam int unsigned CTX_W         = 1;
  localparam int unsigned COORD_W       = 24;   // 16.8 signed fixed point
  localparam int unsigned COORD_FRAC    = 8;
  localparam int unsigned FRAME_W       = 15;   // 1 to 16384 pixels
  localparam int unsigned TILE_COORD_W  = 11;
  localparam int unsigned TILE_IDX_W    = 22;
  localparam int unsigned REC_W         = ADDR_W - 5;  // 32-byte record index
  localparam int unsigned PAGE_W        = 20;   // heap-relative page number
  localparam int unsigned CHUNK_W       = PAGE_W + 6;
  localparam int unsigned EPOCH_W       = 32;

  localparam int unsigned MAX_SAMPLES   = 1 << MAX_SAMPLES_LOG;
  localparam int unsigned TARGET_W      = 3;
  localparam int unsigned NUM_ATT       = MAX_TARGETS + 1;   // colour targets plus depth/stencil
  localparam int unsigned TAG_W         = 8;
  localparam int unsigned NUM_TAGS      = 256;
  localparam int unsigned NUM_SLOTS     = 4;
  localparam int unsigned SLOT_W        = 2;
  localparam int unsigned QUAD_POS_W    = 8;    // quad index inside a 32x32 tile

  localparam int unsigned PAGE_BYTES    = 4096;
  localparam int unsigned CHUNK_BYTES   = 64;
  localparam int unsigned CHUNK_PAYLOAD = 60;   // bytes 60 to 63 hold the link
  localparam int unsigned TABLE_ENTRY_BYTES = 32;

  // Tile buffer
  localparam int unsigned SLICE_W         = LANES * 32;
  localparam int unsigned SLICE_ROWS      = 128;
  localparam int unsigned SLICE_ADDR_W    = 7;
  localparam int unsigned SLICE_BYTES     = SLICE_ROWS * SLICE_W / 8;
  localparam int unsigned SLICES_PER_BANK = BANK_BYTES / SLICE_BYTES;
  localparam int unsigned NUM_SLICES      = 2 * SLICES_PER_BANK;
  localparam int unsigned SLICE_IDX_W     = $clog2(NUM_SLICES);
  localparam int unsigned SLICE_CNT_W     = $clog2(SLICES_PER_BANK + 1);
  localparam int unsigned TB_RD_LAT       = 2;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CLS_LIST_WRITE = 3'd0,
    CLS_HEAP       = 3'd1,
    CLS_LIST_READ  = 3'd2,
    CLS_VERTEX     = 3'd3,
    CLS_BITMAP     = 3'd4,
    CLS_RT_LOAD    = 3'd5,
    CLS_RT_STORE   = 3'd6
  } axi_class_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [2:0] {
    ERR_NONE           = 3'd0,
    ERR_BUS            = 3'd1,
    ERR_HEAP_TOO_SMALL = 3'd2,
    ERR_HEAP_FAULT     = 3'd3,
    ERR_SUBMIT_FULL    = 3'd4,
    ERR_DESC_INVALID   = 3'd5
  } err_code_e;

  typedef enum logic [2:0] {
    TILE_32X32 = 3'd0,
    TILE_32X16 = 3'd1,
    TILE_16X16 = 3'd2,
    TILE_16X8  = 3'd3,
    TILE_8X8   = 3'd4
  } tile_shape_e;

  typedef enum logic [2:0] {
    FMT_NONE    = 3'd0,
    FMT_RGBA8   = 3'd1,
    FMT_RGB10A2 = 3'd2,
    FMT_RGBA16F = 3'd3,
    FMT_R32F    = 3'd4
  } color_fmt_e;

  typedef enum logic [2:0] {
    DS_NONE  = 3'd0,
    DS_D16   = 3'd1,
    DS_D24S8 = 3'd2,
    DS_D32F  = 3'd3,
    DS_S8    = 3'd4
  } ds_fmt_e;

  typedef enum logic [1:0] {
    LOAD_CLEAR    = 2'd0,
    LOAD_LOAD     = 2'd1,
    LOAD_DONTCARE = 2'd2
  } load_act_e;

  typedef enum logic [1:0] {
    STORE_STORE    = 2'd0,
    STORE_RESOLVE  = 2'd1,
    STORE_DONTCARE = 2'd2
  } store_act_e;

  typedef enum logic [2:0] {
    CMP_NEVER    = 3'd0,
    CMP_LESS     = 3'd1,
    CMP_EQUAL    = 3'd2,
    CMP_LEQUAL   = 3'd3,
    CMP_GREATER  = 3'd4,
    CMP_NOTEQUAL = 3'd5,
    CMP_GEQUAL   = 3'd6,
    CMP_ALWAYS   = 3'd7
  } cmp_func_e;

  typedef enum logic [2:0] {
    SOP_KEEP      = 3'd0,
    SOP_ZERO      = 3'd1,
    SOP_REPLACE   = 3'd2,
    SOP_INCR_SAT  = 3'd3,
    SOP_DECR_SAT  = 3'd4,
    SOP_INVERT    = 3'd5,
    SOP_INCR_WRAP = 3'd6,
    SOP_DECR_WRAP = 3'd7
  } stencil_op_e;

  typedef enum logic [3:0] {
    BF_ZERO                = 4'd0,
    BF_ONE                 = 4'd1,
    BF_SRC_COLOR           = 4'd2,
    BF_ONE_MINUS_SRC_COLOR = 4'd3,
    BF_DST_COLOR           = 4'd4,
    BF_ONE_MINUS_DST_COLOR = 4'd5,
    BF_SRC_ALPHA           = 4'd6,
    BF_ONE_MINUS_SRC_ALPHA = 4'd7,
    BF_DST_ALPHA           = 4'd8,
    BF_ONE_MINUS_DST_ALPHA = 4'd9,
    BF_CONST_COLOR         = 4'd10,
    BF_ONE_MINUS_CONST_COLOR = 4'd11,
    BF_CONST_ALPHA         = 4'd12,
    BF_ONE_MINUS_CONST_ALPHA = 4'd13,
    BF_SRC_ALPHA_SATURATE  = 4'd14
  } blend_factor_e;

  typedef enum logic [2:0] {
    BOP_ADD     = 3'd0,
    BOP_SUB     = 3'd1,
    BOP_REV_SUB = 3'd2,
    BOP_MIN     = 3'd3,
    BOP_MAX     = 3'd4
  } blend_op_e;

  typedef enum logic [1:0] {
    CULL_NONE = 2'd0,
    CULL_CW   = 2'd1,
    CULL_CCW  = 2'd2
  } cull_mode_e;

  typedef enum logic {
    DEPTH_EARLY = 1'b0,
    DEPTH_LATE  = 1'b1
  } depth_mode_e;

  typedef enum logic [1:0] {
    PAGE_OK      = 2'd0,
    PAGE_ABORTED = 2'd1,
    PAGE_RETRY   = 2'd2
  } page_status_e;

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cmp_func_e   func;
    stencil_op_e fail_op;
    stencil_op_e zfail_op;
    stencil_op_e zpass_op;
    logic [7:0]  ref_value;
    logic [7:0]  read_mask;
    logic [7:0]  write_mask;
  } stencil_face_t;

  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [23:0]       pitch;
    ds_fmt_e           fmt;
    load_act_e         depth_load;
    load_act_e         stencil_load;
    store_act_e        depth_store;
    store_act_e        stencil_store;
    logic [31:0]       clear_depth;
    logic [7:0]        clear_stencil;
    logic              depth_test;
    cmp_func_e         depth_func;
    logic              depth_write;
    depth_mode_e       mode;
    logic              stencil_test;
    stencil_face_t     front;
    stencil_face_t     back;
  } ds_desc_t;

  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [23:0]       pitch;
    color_fmt_e        fmt;
    load_act_e         load;
    store_act_e        store;
    logic [3:0]        write_mask;
    logic              blend;
    blend_factor_e     src_rgb;
    blend_factor_e     dst_rgb;
    blend_factor_e     src_alpha;
    blend_factor_e     dst_alpha;
    blend_op_e         op_rgb;
    blend_op_e         op_alpha;
    logic [63:0]       clear;
    logic [ADDR_W-1:0] resolve_base;
    logic [23:0]       resolve_pitch;
  } rt_desc_t;

  typedef struct packed {
    logic [3:0] y;
    logic [3:0] x;
  } sample_pos_t;

  typedef struct packed {
    logic [FRAME_W-1:0]                width;
    logic [FRAME_W-1:0]                height;
    logic [1:0]                        samples_log2;
    logic [3:0]                        num_targets;
    cull_mode_e                        cull;
    logic                              front_ccw;
    logic                              scissor_en;
    logic [FRAME_W-1:0]                scissor_x0;
    logic [FRAME_W-1:0]                scissor_x1;
    logic [FRAME_W-1:0]                scissor_y0;
    logic [FRAME_W-1:0]                scissor_y1;
    sample_pos_t [7:0]                 sample_pos;
    logic [3:0][31:0]                  blend_const;
    ds_desc_t                          ds;
    rt_desc_t [MAX_TARGETS-1:0]        rt;
  } pass_desc_t;

  // Tile shape and slice partition, fixed when a pass is bound
  typedef struct packed {
    tile_shape_e                          shape;
    logic [5:0]                           tile_w;
    logic [5:0]                           tile_h;
    logic [TILE_COORD_W:0]                tiles_x;
    logic [TILE_COORD_W:0]                tiles_y;
    logic [2:0]                           num_slots;
    logic [SLICE_CNT_W-1:0]               slot_slices;
    logic [NUM_ATT-1:0][SLICE_CNT_W-1:0]  att_base;
    logic [NUM_ATT-1:0][SLICE_CNT_W-1:0]  att_slices;
  } partition_t;

  typedef struct packed {
    logic [ADDR_W-1:0] heap_base;
    logic [PAGE_W:0]   heap_pages;
    logic [ADDR_W-1:0] stack_base;
    logic [PAGE_W:0]   low_mark;
    logic [PAGE_W:0]   resume_mark;
    logic [7:0]        vertex_cap;
  } heap_cfg_t;

  typedef struct packed {
    logic [ADDR_W-1:0] table_base;
    logic [ADDR_W-1:0] bitmap_base;
    logic [ADDR_W-1:0] list_log_base;
    logic [ADDR_W-1:0] vertex_log_base;
  } ctx_cfg_t;

  // ---------------------------------------------------------------------------
  // Triangle input and page port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [COORD_W-1:0] x;
    logic signed [COORD_W-1:0] y;
    logic [31:0]               z;
  } vertex_t;

  typedef struct packed {
    logic              eop;
    logic [SEQ_W-1:0]  seq;
    logic [ADDR_W-1:0] attr;
    vertex_t [2:0]     v;
  } tri_beat_t;

  typedef struct packed {
    logic [PASS_ID_W-1:0] pass;
  } page_req_t;

  typedef struct packed {
    page_status_e      status;
    logic [ADDR_W-1:0] addr;
  } page_rsp_t;

  // 32-byte vertex position record, little-endian in memory
  typedef struct packed {
    logic [15:0]               reserved;
    logic [2:0][31:0]          z;
    logic signed [2:0][1:0][COORD_W-1:0] xy;
  } vertex_rec_t;

  // ---------------------------------------------------------------------------
  // Memory formats
  // ---------------------------------------------------------------------------
  // 32-byte tile-table entry
  typedef struct packed {
    logic [55:0]        reserved_hi;
    logic [39:0]        last_rec;
    logic [7:0]         reserved_lo;
    logic [SEQ_W-1:0]   last_seq;
    logic [7:0]         tail_offset;
    logic [SEQ_W-1:0]   first_seq;
    logic [31:0]        tail_chunk;
    logic [31:0]        head_chunk;
    logic [EPOCH_W-1:0] epoch;
  } table_entry_t;

  localparam logic [7:0] ENTRY_PAD        = 8'h00;
  localparam int unsigned SHORT_SEQ_MAX   = 127;
  localparam int unsigned SHORT_REC_MAX   = 127;
  localparam int unsigned SHORT_BYTES     = 2;
  localparam int unsigned LONG_BYTES      = 8;

  // ---------------------------------------------------------------------------
  // Binning path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    eop;
    logic                    last;
    logic                    no_tile;
    logic [CTX_W-1:0]        ctx;
    logic [TILE_IDX_W-1:0]   tile;
    logic [SEQ_W-1:0]        seq;
    logic [REC_W-1:0]        rec;
  } bin_entry_t;

  typedef enum logic [1:0] {
    FREE_LIST_ALL   = 2'd0,
    FREE_VERTEX_ALL = 2'd1,
    FREE_VERTEX_TO  = 2'd2,
    FREE_CONTEXT    = 2'd3
  } free_kind_e;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    free_kind_e        kind;
    logic [PAGE_W-1:0] keep_page;
  } free_req_t;

  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic                    partial;
    logic [SEQ_W-1:0]        fence_seq;
    logic [EPOCH_W-1:0]      epoch;
    logic                    first_valid;
    logic [TILE_IDX_W-1:0]   first_tile;
    logic [TILE_COORD_W-1:0] first_x;
    logic [TILE_COORD_W-1:0] first_y;
    logic                    skip_valid;
    logic [TILE_IDX_W-1:0]   skip_tile;
  } scan_cmd_t;

  typedef struct packed {
    logic [TILE_IDX_W-1:0]   tile;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic                    has_list;
    logic                    last;
  } tile_found_t;

  typedef struct packed {
    logic [TILE_IDX_W-1:0]   tile;
    logic [SEQ_W-1:0]        first_seq;
  } resident_tile_t;

  // ---------------------------------------------------------------------------
  // Render path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    tile_end;
    logic [SLOT_W-1:0]       slot;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [SEQ_W-1:0]        seq;
    logic [ADDR_W-1:0]       attr;
    vertex_t [2:0]           v;
  } raster_prim_t;

  typedef struct packed {
    logic [31:0]               z0;
    logic [31:0]               dzdx;
    logic [31:0]               dzdy;
    logic signed [COORD_W-1:0] x0;
    logic signed [COORD_W-1:0] y0;
  } depth_plane_t;

  // One quad of 2x2 pixels with per-sample coverage; pixel order (0,0) (1,0) (0,1) (1,1)
  typedef struct packed {
    logic                               tile_end;
    logic [SLOT_W-1:0]                  slot;
    logic [FRAME_W-1:0]                 x;
    logic [FRAME_W-1:0]                 y;
    logic [QUAD_POS_W-1:0]              pos;
    logic                               back_face;
    logic [3:0][MAX_SAMPLES-1:0]        cov;
    logic [SEQ_W-1:0]                   seq;
    logic [ADDR_W-1:0]                  attr;
    depth_plane_t                       plane;
  } quad_t;

  typedef struct packed {
    logic [QUADS_PER_CLK-1:0] valid;
    quad_t [QUADS_PER_CLK-1:0] quad;
  } quad_beat_t;

  // Shader quad issue and result return
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [PASS_ID_W-1:0] pass;
    logic [SEQ_W-1:0]     seq;
    logic [ADDR_W-1:0]    attr;
    logic [FRAME_W-1:0]   x;
    logic [FRAME_W-1:0]   y;
    logic [3:0]           pix_mask;
  } shader_quad_t;

  typedef struct packed {
    logic [QUADS_PER_CLK-1:0]        valid;
    shader_quad_t [QUADS_PER_CLK-1:0] quad;
  } shader_issue_t;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [TARGET_W-1:0]    target;
    logic                   last;
    logic [3:0]             discard;
    logic [3:0][3:0][31:0]  color;
  } shader_result_t;

  typedef struct packed {
    logic [QUADS_PER_CLK-1:0]          valid;
    shader_result_t [QUADS_PER_CLK-1:0] res;
  } shader_return_t;

  // Retired quad, one colour target per beat, handed to late depth and blend
  typedef struct packed {
    logic                         tile_end;
    logic [SLOT_W-1:0]            slot;
    logic [QUAD_POS_W-1:0]        pos;
    logic [TAG_W-1:0]             tag;
    logic [TARGET_W-1:0]          target;
    logic                         last;
    logic [3:0][MAX_SAMPLES-1:0]  cov;
    logic [3:0]                   discard;
    logic                         back_face;
    depth_plane_t                 plane;
    logic [FRAME_W-1:0]           x;
    logic [FRAME_W-1:0]           y;
    logic [3:0][3:0][31:0]        color;
  } retire_t;

  typedef struct packed {
    logic [QUADS_PER_CLK-1:0] valid;
    retire_t [QUADS_PER_CLK-1:0] quad;
  } retire_beat_t;

  // Tile jobs between the sequencer, load/store and the ordering buffer
  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    logic [CTX_W-1:0]        ctx;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic                    reload;
    logic                    partial;
  } tile_job_t;

  // Tile-buffer access, one slice per request
  typedef struct packed {
    logic [SLICE_IDX_W-1:0]  slice;
    logic [SLICE_ADDR_W-1:0] addr;
  } tb_rd_t;

  typedef struct packed {
    logic [SLICE_IDX_W-1:0]  slice;
    logic [SLICE_ADDR_W-1:0] addr;
    logic [SLICE_W-1:0]      data;
    logic [SLICE_W-1:0]      mask;
  } tb_wr_t;

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } axi_b_t;

  typedef struct packed {
    logic [HP_DATA_W-1:0]   data;
    logic [HP_DATA_W/8-1:0] strb;
    logic                   last;
  } axi_hp_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [HP_DATA_W-1:0] data;
    axi_resp_e            resp;
    logic                 last;
  } axi_hp_r_t;

  typedef struct packed {
    logic      aw_valid;
    axi_ax_t   aw;
    logic      w_valid;
    axi_hp_w_t w;
    logic      b_ready;
    logic      ar_valid;
    axi_ax_t   ar;
    logic      r_ready;
  } axi_hp_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    logic      b_valid;
    axi_b_t    b;
    logic      ar_ready;
    logic      r_valid;
    axi_hp_r_t r;
  } axi_hp_rsp_t;

  typedef struct packed {
    logic [RT_DATA_W-1:0]   data;
    logic [RT_DATA_W/8-1:0] strb;
    logic                   last;
  } axi_rt_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [RT_DATA_W-1:0] data;
    axi_resp_e            resp;
    logic                 last;
  } axi_rt_r_t;

  typedef struct packed {
    logic      aw_valid;
    axi_ax_t   aw;
    logic      w_valid;
    axi_rt_w_t w;
    logic      b_ready;
    logic      ar_valid;
    axi_ax_t   ar;
    logic      r_ready;
  } axi_rt_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    logic      b_valid;
    axi_b_t    b;
    logic      ar_ready;
    logic      r_valid;
    axi_rt_r_t r;
  } axi_rt_rsp_t;

  // ---------------------------------------------------------------------------
  // Errors and counters
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    err_code_e         code;
    axi_class_e        cls;
    axi_resp_e         resp;
    logic [CTX_W-1:0]  ctx;
    logic [ADDR_W-1:0] addr;
  } err_report_t;

  typedef struct packed {
    logic                   triangle;
    logic                   tile;
    logic [1:0]             quads;
    logic [1:0]             depth_rejects;
    logic [6:0]             rt_read_bytes;
    logic [6:0]             rt_write_bytes;
    logic                   flush;
    logic                   fence;
    logic [PASS_ID_W-1:0]   fence_pass;
    logic [SEQ_W-1:0]       fence_seq;
  } perf_event_t;

  typedef struct packed {
    logic                 valid;
    logic [PASS_ID_W-1:0] pass;
    logic                 aborted;
  } pass_done_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD         = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL          = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS    = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE    = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_SUBMIT        = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_SUBMIT_STATUS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO      = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO   = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI   = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_DONE_PASS     = 12'h02C;

  localparam logic [APB_ADDR_W-1:0] REG_HEAP_BASE_LO  = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_HEAP_BASE_HI  = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_HEAP_PAGES    = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_STACK_BASE_LO = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_STACK_BASE_HI = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_LOW_MARK      = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_RESUME_MARK   = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_VERTEX_CAP    = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_HEAP_FREE     = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CTX0_PAGES    = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_CTX1_PAGES    = 12'h068;

  // Per context, at REG_CTX_BASE + ctx * REG_CTX_STRIDE
  localparam logic [APB_ADDR_W-1:0] REG_CTX_BASE       = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_STRIDE     = 12'h040;
  localparam logic [APB_ADDR_W-1:0] CTX_TABLE_LO       = 12'h000;
  localparam logic [APB_ADDR_W-1:0] CTX_TABLE_HI       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] CTX_BITMAP_LO      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] CTX_BITMAP_HI      = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] CTX_LIST_LOG_LO    = 12'h010;
  localparam logic [APB_ADDR_W-1:0] CTX_LIST_LOG_HI    = 12'h014;
  localparam logic [APB_ADDR_W-1:0] CTX_VERTEX_LOG_LO  = 12'h018;
  localparam logic [APB_ADDR_W-1:0] CTX_VERTEX_LOG_HI  = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] CTX_EPOCH          = 12'h020;
  localparam logic [APB_ADDR_W-1:0] CTX_STATE          = 12'h024;

  localparam logic [APB_ADDR_W-1:0] REG_CYCLES_LO      = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLES_HI      = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_TRIANGLES      = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_TILES          = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_QUADS          = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_RT_RD_LO       = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_RT_RD_HI       = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_RT_WR_LO       = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] REG_RT_WR_HI       = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSHES        = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_FENCE_LOG      = 12'h128;
  localparam logic [APB_ADDR_W-1:0] REG_FENCE_COUNT    = 12'h12C;
  localparam logic [APB_ADDR_W-1:0] REG_DEPTH_REJECTS  = 12'h130;

  // Descriptor staging
  localparam logic [APB_ADDR_W-1:0] DESC_FRAME         = 12'h400;
  localparam logic [APB_ADDR_W-1:0] DESC_MODE          = 12'h404;
  localparam logic [APB_ADDR_W-1:0] DESC_SCISSOR_X     = 12'h408;
  localparam logic [APB_ADDR_W-1:0] DESC_SCISSOR_Y     = 12'h40C;
  localparam logic [APB_ADDR_W-1:0] DESC_SAMPLE_POS_LO = 12'h410;
  localparam logic [APB_ADDR_W-1:0] DESC_SAMPLE_POS_HI = 12'h414;
  localparam logic [APB_ADDR_W-1:0] DESC_BLEND_CONST   = 12'h418;
  localparam logic [APB_ADDR_W-1:0] DESC_DS_BASE_LO    = 12'h440;
  localparam logic [APB_ADDR_W-1:0] DESC_DS_BASE_HI    = 12'h444;
  localparam logic [APB_ADDR_W-1:0] DESC_DS_PITCH      = 12'h448;
  localparam logic [APB_ADDR_W-1:0] DESC_DS_FORMAT     = 12'h44C;
  localparam logic [APB_ADDR_W-1:0] DESC_DS_CLEAR      = 12'h450;
  localparam logic [APB_ADDR_W-1:0] DESC_DS_CONTROL    = 12'h454;
  localparam logic [APB_ADDR_W-1:0] DESC_STENCIL_FRONT = 12'h458;
  localparam logic [APB_ADDR_W-1:0] DESC_STENCIL_FRONT_MASK = 12'h45C;
  localparam logic [APB_ADDR_W-1:0] DESC_STENCIL_BACK  = 12'h460;
  localparam logic [APB_ADDR_W-1:0] DESC_STENCIL_BACK_MASK  = 12'h464;
  localparam logic [APB_ADDR_W-1:0] DESC_RT_BASE       = 12'h480;
  localparam logic [APB_ADDR_W-1:0] DESC_RT_STRIDE     = 12'h040;
  localparam logic [APB_ADDR_W-1:0] RT_BASE_LO         = 12'h000;
  localparam logic [APB_ADDR_W-1:0] RT_BASE_HI         = 12'h004;
  localparam logic [APB_ADDR_W-1:0] RT_PITCH           = 12'h008;
  localparam logic [APB_ADDR_W-1:0] RT_FORMAT          = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] RT_BLEND           = 12'h010;
  localparam logic [APB_ADDR_W-1:0] RT_CLEAR_LO        = 12'h014;
  localparam logic [APB_ADDR_W-1:0] RT_CLEAR_HI        = 12'h018;
  localparam logic [APB_ADDR_W-1:0] RT_RESOLVE_LO      = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] RT_RESOLVE_HI      = 12'h020;
  localparam logic [APB_ADDR_W-1:0] RT_RESOLVE_PITCH   = 12'h024;

  localparam logic [31:0] TPZ_ID_VALUE = 32'h5450_5A01;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  localparam logic [1:0] AXI_BURST_INCR       = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA        = 3'b000;

  // Render-target traffic is marked urgent
  function automatic logic [3:0] axi_qos(axi_class_e cls);
    return (cls == CLS_RT_LOAD || cls == CLS_RT_STORE) ? 4'd8 : 4'd0;
  endfunction

  function automatic logic [AXI_ID_W-1:0] axi_id(axi_class_e cls, logic [AXI_SUB_W-1:0] sub);
    return {cls, sub};
  endfunction

endpackage
