// =============================================================================
// tpz_ldst_pkg.sv : load/store types, lane maps and attachment decode
// =============================================================================
package tpz_ldst_pkg;

  import tpz_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned L_LOG2 = $clog2(LANES);
  localparam int unsigned GROUP_W = LANES / 2;  // pixels per group row
  localparam int unsigned GW_LOG2 = L_LOG2 - 1;
  localparam int unsigned BEAT_BYTES = RT_DATA_W / 8;
  localparam int unsigned BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int unsigned STRB_W = RT_DATA_W / 8;

  localparam int unsigned SB_DEPTH = 256;  // staging RAM beats
  localparam int unsigned SB_ADDR_W = 8;
  localparam int unsigned SB_PTR_W = 9;

  localparam int unsigned TB_ROW_W = 12;  // row index inside one attachment
  localparam int unsigned SE_W = 3;  // log2 of samples times words
  localparam int unsigned NL_W = 7;  // logical beats per row, up to 64
  localparam int unsigned SEG_W = 12;  // bytes of one row segment, up to 2048
  localparam int unsigned XBYTES_W = 21;
  localparam int unsigned PX_W = 6;  // pixels of a tile row, up to 32
  localparam int unsigned EDGE_W = FRAME_W - 3;  // tile columns of an 8-pixel tile

  localparam int unsigned WR_OUT_MAX = RT_READS_MAX;
  localparam int unsigned RES_UNITS = 4;  // resolve units taking groups in turn
  localparam int unsigned STORE_RECORDS = 8;
  localparam int unsigned MARK_W = 10;  // write bursts queued, modulo
  localparam int unsigned TGT_IDX_W = $clog2(MAX_TARGETS);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic [LANES-1:0][LANES-1:0][31:0] block_t;
  typedef logic [LANES-1:0][31:0] row_t;

  // Attachment format as seen by the burst engine
  typedef struct packed {
    logic                   present;
    logic                   is_ds;
    logic [1:0]             s_log2;
    logic                   e_log2;
    logic [1:0]             bw_log2;      // memory bytes per tile-buffer word: 1, 2 or 4
    logic [SLICE_IDX_W-1:0] first_slice;
    logic [ADDR_W-1:0]      base;
    logic [23:0]            pitch;
  } att_fmt_t;

  // Tile-buffer word regions: bit 1 is bits 31:24, bit 0 is bits 23:0
  typedef logic [1:0] region_t;

  typedef enum logic [1:0] {
    CMD_CLEAR = 2'd0,
    CMD_STRIP = 2'd1,
    CMD_DONE  = 2'd2
  } ld_cmd_e;

  // Load command from the address side to the tile-buffer writer
  typedef struct packed {
    ld_cmd_e                kind;
    logic [SLOT_W-1:0]      slot;
    logic [SLICE_IDX_W-1:0] first_slice;
    region_t                region;
    logic [SE_W-1:0]        se_log2;
    logic                   e_log2;
    logic [2:0]             w_log2;
    logic [2:0]             h_log2;
    logic [3:0]             strip;
    logic [SB_ADDR_W-1:0]   sb_base;
    logic [PX_W-1:0]        w_px;
    logic                   row1_valid;
  } ld_cmd_t;

  // Bursts of one row segment. Base and pitch are only 64-byte aligned, so
  // a segment of 64 bytes or more may cross a 4 KB page once; it is then
  // split at the page boundary into bursts A and B.
  typedef struct packed {
    logic [ADDR_W-1:0] addr;      // burst A, aligned to the beat
    logic              split;
    logic [NL_W-1:0]   nl_first;  // logical beats in burst A when split
    logic [SEG_W-1:0]  bytes_a;
    logic [7:0]        len_a;
    logic [7:0]        len_b;
  } row_burst_t;

  // Store strip handed to the write-out side
  typedef struct packed {
    logic [SB_ADDR_W-1:0] sb_base;
    logic [2:0]           row_beats_log2;
    row_burst_t [1:0]     row;
    logic                 row1_valid;
    logic [NL_W-1:0]      nl;
    logic [1:0]           first_slot;
    logic [1:0]           bw_log2;
    logic [9:0]           words;
    logic [3:0]           strobe;
    logic [CTX_W-1:0]     ctx;
  } wo_cmd_t;

  // Store strip handed to the transpose drain
  typedef struct packed {
    logic [SE_W-1:0]      se_log2;
    logic [2:0]           w_log2;
    logic [SB_ADDR_W-1:0] sb_base;
  } drain_info_t;

  // Tile placement of one job
  typedef struct packed {
    logic [2:0]         w_log2;
    logic [2:0]         h_log2;
    logic [FRAME_W-1:0] x0;
    logic [FRAME_W-1:0] y0;
    logic [PX_W-1:0]    w_px;    // in-frame pixels per row
    logic [PX_W-1:0]    h_px;    // in-frame rows
  } tile_geom_t;

  // Frame clip of the pass for its tile shape. The edge column and row are
  // the tiles cut by the right and bottom edges of the frame.
  typedef struct packed {
    logic [2:0]        w_log2;
    logic [2:0]        h_log2;
    logic [EDGE_W-1:0] edge_x;
    logic [EDGE_W-1:0] edge_y;
    logic [PX_W-1:0]   edge_w;  // in-frame pixels per row of the edge column
    logic [PX_W-1:0]   edge_h;  // in-frame rows of the edge row
  } tile_clip_t;

  // The decode functions take the whole descriptor and partition and read
  // the fields of one attachment, so most of their bits are unused here.
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Tile shape and frame clip
  // ---------------------------------------------------------------------------
  function automatic tile_geom_t tile_geom(pass_desc_t desc, partition_t part, tile_job_t job);
    tile_geom_t             geom;
    logic       [FRAME_W:0] right;
    logic       [FRAME_W:0] bottom;
    unique case (part.shape)
      TILE_32X32: begin
        geom.w_log2 = 3'd5;
        geom.h_log2 = 3'd5;
      end
      TILE_32X16: begin
        geom.w_log2 = 3'd5;
        geom.h_log2 = 3'd4;
      end
      TILE_16X16: begin
        geom.w_log2 = 3'd4;
        geom.h_log2 = 3'd4;
      end
      TILE_16X8: begin
        geom.w_log2 = 3'd4;
        geom.h_log2 = 3'd3;
      end
      default: begin
        geom.w_log2 = 3'd3;
        geom.h_log2 = 3'd3;
      end
    endcase
    geom.x0 = FRAME_W'(job.tile_x) << geom.w_log2;
    geom.y0 = FRAME_W'(job.tile_y) << geom.h_log2;
    right = (FRAME_W + 1)'(desc.width) - (FRAME_W + 1)'(geom.x0);
    bottom = (FRAME_W + 1)'(desc.height) - (FRAME_W + 1)'(geom.y0);
    geom.w_px = (right >= ((FRAME_W + 1)'(1) << geom.w_log2)) ? (PX_W'(1) << geom.w_log2)
                                                               : PX_W'(right);
    geom.h_px = (bottom >= ((FRAME_W + 1)'(1) << geom.h_log2)) ? (PX_W'(1) << geom.h_log2)
                                                                : PX_W'(bottom);
    tile_geom = geom;
  endfunction

  function automatic tile_clip_t tile_clip(pass_desc_t desc, partition_t part);
    tile_clip_t clip;
    tile_geom_t shape;
    shape       = tile_geom(desc, part, '0);
    clip.w_log2 = shape.w_log2;
    clip.h_log2 = shape.h_log2;
    clip.edge_x = EDGE_W'(desc.width >> shape.w_log2);
    clip.edge_y = EDGE_W'(desc.height >> shape.h_log2);
    clip.edge_w = PX_W'(desc.width & ((FRAME_W'(1) << shape.w_log2) - FRAME_W'(1)));
    clip.edge_h = PX_W'(desc.height & ((FRAME_W'(1) << shape.h_log2) - FRAME_W'(1)));
    tile_clip   = clip;
  endfunction

  // Same placement as tile_geom for every tile that starts inside the frame,
  // from a registered clip, so the job is the only input read in its clock
  function automatic tile_geom_t tile_place(tile_clip_t clip, tile_job_t job);
    tile_geom_t geom;
    geom.w_log2 = clip.w_log2;
    geom.h_log2 = clip.h_log2;
    geom.x0     = FRAME_W'(job.tile_x) << clip.w_log2;
    geom.y0     = FRAME_W'(job.tile_y) << clip.h_log2;
    geom.w_px   = (EDGE_W'(job.tile_x) == clip.edge_x) ? clip.edge_w : (PX_W'(1) << clip.w_log2);
    geom.h_px   = (EDGE_W'(job.tile_y) == clip.edge_y) ? clip.edge_h : (PX_W'(1) << clip.h_log2);
    tile_place  = geom;
  endfunction

  // ---------------------------------------------------------------------------
  // Attachment format and placement
  // ---------------------------------------------------------------------------
  function automatic att_fmt_t att_format(pass_desc_t desc, partition_t part,
                                          logic [SLOT_W-1:0] slot, logic [3:0] att);
    att_fmt_t fmt;
    fmt = '0;
    fmt.s_log2 = desc.samples_log2;
    fmt.first_slice = SLICE_IDX_W'(slot[0] ? SLICES_PER_BANK : 0)
                    + (slot[1] ? SLICE_IDX_W'(part.slot_slices) : '0);
    if (att == 4'(MAX_TARGETS)) begin
      fmt.is_ds   = 1'b1;
      fmt.present = (desc.ds.fmt != DS_NONE);
      fmt.base    = desc.ds.base;
      fmt.pitch   = desc.ds.pitch;
      unique case (desc.ds.fmt)
        DS_D16:  fmt.bw_log2 = 2'd1;
        DS_S8:   fmt.bw_log2 = 2'd0;
        default: fmt.bw_log2 = 2'd2;
      endcase
      fmt.first_slice = fmt.first_slice + SLICE_IDX_W'(part.att_base[MAX_TARGETS]);
    end else if (att < 4'(MAX_TARGETS)) begin
      fmt.present = (att < desc.num_targets) && (desc.rt[att[TGT_IDX_W-1:0]].fmt != FMT_NONE);
      fmt.base    = desc.rt[att[TGT_IDX_W-1:0]].base;
      fmt.pitch   = desc.rt[att[TGT_IDX_W-1:0]].pitch;
      fmt.e_log2  = (desc.rt[att[TGT_IDX_W-1:0]].fmt == FMT_RGBA16F);
      fmt.bw_log2 = 2'd2;
      fmt.first_slice = fmt.first_slice + SLICE_IDX_W'(part.att_base[att[TGT_IDX_W-1:0]]);
    end
    att_format = fmt;
  endfunction

  // ---------------------------------------------------------------------------
  // Actions
  // ---------------------------------------------------------------------------
  function automatic region_t depth_region(ds_fmt_e fmt);
    unique case (fmt)
      DS_D16, DS_D32F: depth_region = 2'b11;
      DS_D24S8:        depth_region = 2'b01;
      default:         depth_region = 2'b00;
    endcase
  endfunction

  function automatic region_t stencil_region(ds_fmt_e fmt);
    unique case (fmt)
      DS_S8:    stencil_region = 2'b11;
      DS_D24S8: stencil_region = 2'b10;
      default:  stencil_region = 2'b00;
    endcase
  endfunction

  // Regions cleared and loaded; a reload loads every region
  function automatic logic [3:0] load_regions(pass_desc_t desc, logic [3:0] att, logic reload);
    load_act_e act;
    load_act_e depth_act;
    load_act_e stencil_act;
    region_t   clear;
    region_t   load;
    clear = '0;
    load  = '0;
    if (att == 4'(MAX_TARGETS)) begin
      depth_act   = reload ? LOAD_LOAD : desc.ds.depth_load;
      stencil_act = reload ? LOAD_LOAD : desc.ds.stencil_load;
      if (depth_act == LOAD_CLEAR) clear |= depth_region(desc.ds.fmt);
      if (depth_act == LOAD_LOAD) load |= depth_region(desc.ds.fmt);
      if (stencil_act == LOAD_CLEAR) clear |= stencil_region(desc.ds.fmt);
      if (stencil_act == LOAD_LOAD) load |= stencil_region(desc.ds.fmt);
    end else if (att < 4'(MAX_TARGETS)) begin
      act = reload ? LOAD_LOAD : desc.rt[att[TGT_IDX_W-1:0]].load;
      if (act == LOAD_CLEAR) clear = 2'b11;
      if (act == LOAD_LOAD) load = 2'b11;
    end
    load_regions = {clear, load};
  endfunction

  // Byte strobes of one stored word, or zero for no store. Depth and
  // stencil have no resolve, so STORE_RESOLVE there stores nothing.
  function automatic logic [4:0] store_plan(pass_desc_t desc, logic [3:0] att, logic partial);
    logic    [3:0] strobe;
    logic          resolve;
    region_t       regions;
    strobe  = '0;
    resolve = 1'b0;
    if (att == 4'(MAX_TARGETS)) begin
      regions = '0;
      if (partial || desc.ds.depth_store == STORE_STORE) regions |= depth_region(desc.ds.fmt);
      if (partial || desc.ds.stencil_store == STORE_STORE) regions |= stencil_region(desc.ds.fmt);
      strobe = {regions[1], {3{regions[0]}}};
    end else if (att < 4'(MAX_TARGETS)) begin
      if (partial || desc.rt[att[TGT_IDX_W-1:0]].store != STORE_DONTCARE) strobe = 4'hf;
      resolve = !partial && (desc.rt[att[TGT_IDX_W-1:0]].store == STORE_RESOLVE);
    end
    store_plan = {resolve, strobe};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] region_mask(region_t region);
    region_mask = {{8{region[1]}}, {24{region[0]}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Lane placement inside a quad group
  // ---------------------------------------------------------------------------
  // Lane l holds pixel (col, row) of its group, quads left to right
  function automatic int unsigned lane_row(int unsigned lane);
    lane_row = (lane >> 1) & 1;
  endfunction

  function automatic int unsigned lane_col(int unsigned lane);
    lane_col = ((lane >> 2) << 1) | (lane & 1);
  endfunction

  function automatic int unsigned col_lane(int unsigned row, int unsigned col);
    col_lane = ((col >> 1) << 2) | (row << 1) | (col & 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Block transpose
  // ---------------------------------------------------------------------------
  // A block is T consecutive tile-buffer rows of one strip (two pixel rows)
  // and the T staging beats that hold the same words in memory order. Beat
  // slot j = row * GROUP_W + c is beat c of the block in pixel row 'row'.
  // Tile row i, lane l maps to beat slot and word by beat_slot / beat_word,
  // and beat slot j, word w back to tile row and lane by tb_row / tb_lane.
  function automatic int unsigned fwd_u(int unsigned i, int unsigned lane, int unsigned se);
    fwd_u = ((GROUP_W * (i >> se) + lane_col(lane)) << se) | (i & ((1 << se) - 1));
  endfunction

  function automatic int unsigned beat_slot(int unsigned i, int unsigned lane, int unsigned se);
    int unsigned col;
    col = (se < L_LOG2) ? (fwd_u(i, lane, se) >> L_LOG2) : lane_col(lane);
    beat_slot = lane_row(lane) * GROUP_W + col;
  endfunction

  function automatic int unsigned beat_word(int unsigned i, int unsigned lane, int unsigned se);
    beat_word = (se < L_LOG2) ? (fwd_u(i, lane, se) & (LANES - 1)) : i;
  endfunction

  function automatic int unsigned tb_row(int unsigned j, int unsigned word, int unsigned se);
    int unsigned u;
    u = (j % GROUP_W) * LANES + word;
    tb_row = (se < L_LOG2) ? (((u >> (GW_LOG2 + se)) << se) | (u & ((1 << se) - 1))) : word;
  endfunction

  function automatic int unsigned tb_lane(int unsigned j, int unsigned word, int unsigned se);
    int unsigned u;
    int unsigned col;
    u = (j % GROUP_W) * LANES + word;
    col = (se < L_LOG2) ? ((u >> se) & (GROUP_W - 1)) : (j % GROUP_W);
    tb_lane = col_lane(j / GROUP_W, col);
  endfunction

  // Beat of a block inside its pixel row, in logical beats
  function automatic logic [NL_W-1:0] block_beat(logic [NL_W-1:0] block, logic [SE_W-1:0] se,
                                                 logic [L_LOG2-1:0] col);
    logic [2:0] extra;
    if (se < SE_W'(L_LOG2)) begin
      block_beat = (block << GW_LOG2) + NL_W'(col);
    end else begin
      extra = 3'(se - SE_W'(L_LOG2));
      block_beat = ((((block >> extra) << GW_LOG2) + NL_W'(col)) << extra)
           | (block & ((NL_W'(1) << extra) - 1'b1));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Row bursts
  // ---------------------------------------------------------------------------
  function automatic row_burst_t row_bursts(logic [ADDR_W-1:0] addr, logic [SEG_W-1:0] seg,
                                            logic [1:0] bw_log2);
    row_burst_t burst;
    logic [12:0] room;
    logic [SEG_W-1:0] bytes_b;
    room = 13'h1000 - 13'(addr[11:0]);
    burst.addr = addr & ~ADDR_W'(BEAT_BYTES - 1);
    burst.split = (13'(seg) > room);
    burst.bytes_a = burst.split ? SEG_W'(room) : seg;
    bytes_b = seg - burst.bytes_a;
    burst.nl_first = NL_W'(burst.bytes_a >> (L_LOG2 + 32'(bw_log2)));
    burst.len_a   = 8'(((SEG_W + 1)'(addr[BEAT_LOG2-1:0]) + (SEG_W + 1)'(burst.bytes_a)
                       + (SEG_W + 1)'(BEAT_BYTES - 1)) >> BEAT_LOG2) - 8'd1;
    burst.len_b = 8'(((SEG_W + 1)'(bytes_b) + (SEG_W + 1)'(BEAT_BYTES - 1)) >> BEAT_LOG2) - 8'd1;
    row_bursts = burst;
  endfunction

  function automatic logic [ADDR_W-1:0] page_after(logic [ADDR_W-13:0] page);
    page_after = {page + 1'b1, 12'h0};
  endfunction

  // ---------------------------------------------------------------------------
  // Depth clear conversion
  // ---------------------------------------------------------------------------
  // Clamp before the scale multiply: NaN and values at or below zero give +0
  function automatic logic [31:0] depth_clamp(logic [31:0] z);
    if (z[31] || (z[30:23] == 8'hff && z[22:0] != '0)) begin
      depth_clamp = 32'h0;
    end else begin
      depth_clamp = (z > 32'h3f80_0000) ? 32'h3f80_0000 : z;
    end
  endfunction

  // Round a binary32 below 2^24 to an integer, ties to even; negative
  // values give zero
  function automatic logic [23:0] rint24(logic [31:0] value);
    logic [ 7:0] shift;
    logic [47:0] wide;
    logic [23:0] whole;
    logic        half;
    logic        sticky;
    if (value[31] || value[30:23] < 8'd102) begin
      rint24 = '0;
    end else if (value[30:23] >= 8'd150) begin
      rint24 = {1'b1, value[22:0]};
    end else begin
      shift  = 8'd150 - value[30:23];
      wide   = {1'b1, value[22:0], 24'h0} >> shift;
      whole  = wide[47:24];
      half   = wide[23];
      sticky = (wide[22:0] != '0);
      rint24 = whole + 24'(half && (sticky || whole[0]));
    end
  endfunction

endpackage
