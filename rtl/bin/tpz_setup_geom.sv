// =============================================================================
// tpz_setup_geom.sv : clip, bounding box, edges and culling pipeline
// =============================================================================
`include "tpz_assert.svh"

module tpz_setup_geom
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    // Configuration
    input  pass_desc_t  [NUM_CTX-1:0] ctx_desc_i,
    input  partition_t  [NUM_CTX-1:0] ctx_part_i,
    // Beat in, taken when in_valid_i and en_o are both high
    output logic                      en_o,
    input  logic                      in_valid_i,
    input  tri_beat_t                 in_beat_i,
    input  logic        [  CTX_W-1:0] in_ctx_i,
    // To the walker
    output logic                      prim_valid_o,
    input  logic                      prim_ready_i,
    output setup_prim_t               prim_o,
    output logic                      empty_o
);

  localparam int unsigned PIX_W = COORD_W - COORD_FRAC;
  localparam int unsigned CLIP_W = FRAME_W + 1;
  localparam int unsigned BOX_W = CLIP_W + 1;
  localparam int unsigned EDGE_DEPTH = 8;
  localparam int unsigned EDGE_CNT_W = $clog2(EDGE_DEPTH + 2);
  localparam int unsigned M_W = STEP_W + 1;

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic signed [BOX_W-1:0] box_t;
  typedef logic [1:0] shift_t;

  typedef struct packed {
    logic             eop;
    logic [CTX_W-1:0] ctx;
    logic [SEQ_W-1:0] seq;
    logic [REC_W-1:0] rec;
    cull_mode_e       cull;
    shift_t           shift_x;
    shift_t           shift_y;
  } info_t;

  typedef struct packed {
    info_t                   info;
    logic                    empty;
    logic [TILE_COORD_W-1:0] tile_x0;
    logic [TILE_COORD_W-1:0] tile_x1;
    logic [TILE_COORD_W-1:0] tile_y0;
    logic [TILE_COORD_W-1:0] tile_y1;
  } edge_user_t;

  // Tile size as a shift of the 8-pixel minimum
  function automatic shift_t shift_x(tile_shape_e shape);
    unique case (shape)
      TILE_32X32, TILE_32X16: shift_x = 2'd2;
      TILE_16X16, TILE_16X8:  shift_x = 2'd1;
      default:                shift_x = 2'd0;
    endcase
  endfunction

  function automatic shift_t shift_y(tile_shape_e shape);
    unique case (shape)
      TILE_32X32:             shift_y = 2'd2;
      TILE_32X16, TILE_16X16: shift_y = 2'd1;
      default:                shift_y = 2'd0;
    endcase
  endfunction

  logic en;

  assign en   = !prim_valid_o || prim_ready_i;
  assign en_o = en;

  // ===========================================================================
  // Stage 1: beat and pass state
  // ===========================================================================
  logic                     s1_valid_q;
  info_t                    s1_info_q;
  coord_t     [        2:0] s1_x_q;
  coord_t     [        2:0] s1_y_q;
  logic                     s1_scissor_q;
  logic       [FRAME_W-1:0] s1_width_q;
  logic       [FRAME_W-1:0] s1_height_q;
  logic       [FRAME_W-1:0] s1_sx0_q;
  logic       [FRAME_W-1:0] s1_sx1_q;
  logic       [FRAME_W-1:0] s1_sy0_q;
  logic       [FRAME_W-1:0] s1_sy1_q;

  pass_desc_t               in_desc;
  partition_t               in_part;

  assign in_desc = ctx_desc_i[in_ctx_i];
  assign in_part = ctx_part_i[in_ctx_i];

  logic unused_config;
  assign unused_config = ^{in_desc, in_part};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
    end else if (en) begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s1_info_q.eop     <= in_beat_i.eop;
      s1_info_q.ctx     <= in_ctx_i;
      s1_info_q.seq     <= in_beat_i.seq;
      s1_info_q.rec     <= in_beat_i.attr[ADDR_W-1:ADDR_W-REC_W];
      s1_info_q.cull    <= in_desc.cull;
      s1_info_q.shift_x <= shift_x(in_part.shape);
      s1_info_q.shift_y <= shift_y(in_part.shape);
      for (int i = 0; i < 3; i++) begin
        s1_x_q[i] <= in_beat_i.eop ? '0 : in_beat_i.v[i].x;
        s1_y_q[i] <= in_beat_i.eop ? '0 : in_beat_i.v[i].y;
      end
      s1_scissor_q <= in_desc.scissor_en;
      s1_width_q   <= in_desc.width;
      s1_height_q  <= in_desc.height;
      s1_sx0_q     <= in_desc.scissor_x0;
      s1_sx1_q     <= in_desc.scissor_x1;
      s1_sy0_q     <= in_desc.scissor_y0;
      s1_sy1_q     <= in_desc.scissor_y1;
    end
  end

  // ===========================================================================
  // Stage 2: vertex order and clip rectangle
  // ===========================================================================
  logic                s2_valid_q;
  info_t               s2_info_q;
  coord_t [       2:0] s2_x_q;
  coord_t [       2:0] s2_y_q;
  logic   [       2:0] s2_x_less_q;
  logic   [       2:0] s2_y_less_q;
  logic   [CLIP_W-1:0] s2_cx0_q;
  logic   [CLIP_W-1:0] s2_cx1_q;
  logic   [CLIP_W-1:0] s2_cy0_q;
  logic   [CLIP_W-1:0] s2_cy1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s2_valid_q <= 1'b0;
    end else if (en) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // Less-than flags: bit 0 for v0 < v1, bit 1 for v0 < v2, bit 2 for v1 < v2
  always_ff @(posedge clk_i) begin
    if (en) begin
      s2_info_q <= s1_info_q;
      s2_x_q <= s1_x_q;
      s2_y_q <= s1_y_q;
      s2_x_less_q[0] <= s1_x_q[0] < s1_x_q[1];
      s2_x_less_q[1] <= s1_x_q[0] < s1_x_q[2];
      s2_x_less_q[2] <= s1_x_q[1] < s1_x_q[2];
      s2_y_less_q[0] <= s1_y_q[0] < s1_y_q[1];
      s2_y_less_q[1] <= s1_y_q[0] < s1_y_q[2];
      s2_y_less_q[2] <= s1_y_q[1] < s1_y_q[2];

      s2_cx0_q <= s1_scissor_q ? CLIP_W'(s1_sx0_q) : '0;
      s2_cy0_q <= s1_scissor_q ? CLIP_W'(s1_sy0_q) : '0;
      s2_cx1_q <= (s1_scissor_q && s1_sx1_q < s1_width_q) ? CLIP_W'(s1_sx1_q) : CLIP_W'(s1_width_q);
      s2_cy1_q <= (s1_scissor_q && s1_sy1_q < s1_height_q) ? CLIP_W'(s1_sy1_q)
                                                             : CLIP_W'(s1_height_q);
    end
  end

  // ===========================================================================
  // Stage 3: extent in whole pixels
  // ===========================================================================
  function automatic coord_t pick_min(coord_t [2:0] v, logic [2:0] less);
    if (less[0] && less[1]) begin
      pick_min = v[0];
    end else if (!less[0] && less[2]) begin
      pick_min = v[1];
    end else begin
      pick_min = v[2];
    end
  endfunction

  function automatic coord_t pick_max(coord_t [2:0] v, logic [2:0] less);
    if (!less[0] && !less[1]) begin
      pick_max = v[0];
    end else if (less[0] && !less[2]) begin
      pick_max = v[1];
    end else begin
      pick_max = v[2];
    end
  endfunction

  logic         s3_valid_q;
  info_t        s3_info_q;
  coord_t [2:0] s3_x_q;
  coord_t [2:0] s3_y_q;
  box_t         s3_px_lo_q;
  box_t         s3_px_hi_q;
  box_t         s3_py_lo_q;
  box_t         s3_py_hi_q;
  box_t         s3_cx0_q;
  box_t         s3_cx1_q;
  box_t         s3_cy0_q;
  box_t         s3_cy1_q;

  coord_t s2_min_x, s2_max_x, s2_min_y, s2_max_y;

  assign s2_min_x = pick_min(s2_x_q, s2_x_less_q);
  assign s2_max_x = pick_max(s2_x_q, s2_x_less_q);
  assign s2_min_y = pick_min(s2_y_q, s2_y_less_q);
  assign s2_max_y = pick_max(s2_y_q, s2_y_less_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (flush_i) begin
      s3_valid_q <= 1'b0;
    end else if (en) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  // The clip maximum is exclusive, so one is taken off here
  always_ff @(posedge clk_i) begin
    if (en) begin
      s3_info_q  <= s2_info_q;
      s3_x_q     <= s2_x_q;
      s3_y_q     <= s2_y_q;
      s3_px_lo_q <= BOX_W'(s2_min_x >>> COORD_FRAC);
      s3_px_hi_q <= BOX_W'(s2_max_x >>> COORD_FRAC);
      s3_py_lo_q <= BOX_W'(s2_min_y >>> COORD_FRAC);
      s3_py_hi_q <= BOX_W'(s2_max_y >>> COORD_FRAC);
      s3_cx0_q   <= $signed({1'b0, s2_cx0_q});
      s3_cy0_q   <= $signed({1'b0, s2_cy0_q});
      s3_cx1_q   <= $signed({1'b0, s2_cx1_q}) - BOX_W'(1);
      s3_cy1_q   <= $signed({1'b0, s2_cy1_q}) - BOX_W'(1);
    end
  end

  // ===========================================================================
  // Stage 4: clipped pixel box
  // ===========================================================================
  logic         s4_valid_q;
  info_t        s4_info_q;
  coord_t [2:0] s4_x_q;
  coord_t [2:0] s4_y_q;
  box_t         s4_px0_q;
  box_t         s4_px1_q;
  box_t         s4_py0_q;
  box_t         s4_py1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (flush_i) begin
      s4_valid_q <= 1'b0;
    end else if (en) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s4_info_q <= s3_info_q;
      s4_x_q    <= s3_x_q;
      s4_y_q    <= s3_y_q;
      s4_px0_q  <= (s3_px_lo_q > s3_cx0_q) ? s3_px_lo_q : s3_cx0_q;
      s4_px1_q  <= (s3_px_hi_q < s3_cx1_q) ? s3_px_hi_q : s3_cx1_q;
      s4_py0_q  <= (s3_py_lo_q > s3_cy0_q) ? s3_py_lo_q : s3_cy0_q;
      s4_py1_q  <= (s3_py_hi_q < s3_cy1_q) ? s3_py_hi_q : s3_cy1_q;
    end
  end

  // ===========================================================================
  // Edge equations at the top-left corner of the first tile
  // ===========================================================================
  // The corner is (px0, py0) rounded down to the tile and scaled to
  // 1/256 pixel. An empty box can hold coordinates beyond the frame, and the
  // resulting edges are not used.
  edge_user_t                 edge_in_user;
  edge_user_t                 edge_out_user;
  logic                       edge_out_valid;
  edge_eq_t    [         2:0] edge_out;
  logic signed [EDGE_C_W-1:0] edge_area;
  coord_t                     origin_x;
  coord_t                     origin_y;
  logic        [   PIX_W-1:0] corner_px;
  logic        [   PIX_W-1:0] corner_py;

  function automatic logic [PIX_W-1:0] tile_floor(logic [PIX_W-1:0] pixel, shift_t shift);
    logic [PIX_W-1:0] mask;
    mask = ~((PIX_W'(8) << shift) - PIX_W'(1));
    tile_floor = pixel & mask;
  endfunction

  function automatic logic [TILE_COORD_W-1:0] tile_index(logic [PIX_W-1:0] pixel, shift_t shift);
    tile_index = TILE_COORD_W'(pixel >> (3 + shift));
  endfunction

  always_comb begin
    corner_px = tile_floor(PIX_W'(s4_px0_q), s4_info_q.shift_x);
    corner_py = tile_floor(PIX_W'(s4_py0_q), s4_info_q.shift_y);
    origin_x  = coord_t'({corner_px, COORD_FRAC'(0)});
    origin_y  = coord_t'({corner_py, COORD_FRAC'(0)});

    edge_in_user.info    = s4_info_q;
    edge_in_user.empty   = (s4_px0_q > s4_px1_q) || (s4_py0_q > s4_py1_q);
    edge_in_user.tile_x0 = tile_index(PIX_W'(s4_px0_q), s4_info_q.shift_x);
    edge_in_user.tile_x1 = tile_index(PIX_W'(s4_px1_q), s4_info_q.shift_x);
    edge_in_user.tile_y0 = tile_index(PIX_W'(s4_py0_q), s4_info_q.shift_y);
    edge_in_user.tile_y1 = tile_index(PIX_W'(s4_py1_q), s4_info_q.shift_y);
  end

  tpz_edge #(
      .USER_W($bits(edge_user_t))
  ) u_edge (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en),
      .valid_i   (s4_valid_q && !flush_i),
      .x_i       (s4_x_q),
      .y_i       (s4_y_q),
      .origin_x_i(origin_x),
      .origin_y_i(origin_y),
      .user_i    (edge_in_user),
      .valid_o   (edge_out_valid),
      .edges_o   (edge_out),
      .area_o    (edge_area),
      .user_o    (edge_out_user)
  );

  // Beats inside the edge unit at a flush cannot be cleared there. They are
  // counted and dropped as they come out, which keeps the edge unit shared
  // with the rasterizer unchanged.
  logic [EDGE_CNT_W-1:0] edge_count_d, edge_count_q;
  logic [EDGE_CNT_W-1:0] discard_d, discard_q;
  logic edge_enter;
  logic edge_leave;
  logic edge_keep;

  assign edge_enter = en && s4_valid_q && !flush_i;
  assign edge_leave = en && edge_out_valid;
  assign edge_keep  = edge_leave && (discard_q == '0) && !flush_i;

  always_comb begin
    edge_count_d = edge_count_q + EDGE_CNT_W'(edge_enter) - EDGE_CNT_W'(edge_leave);
    discard_d    = discard_q;
    if (edge_leave && discard_q != '0) begin
      discard_d = discard_q - 1'b1;
    end
    if (flush_i) begin
      discard_d = edge_count_q - EDGE_CNT_W'(edge_leave);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_count_q <= '0;
      discard_q    <= '0;
    end else begin
      edge_count_q <= edge_count_d;
      discard_q    <= discard_d;
    end
  end

  // ===========================================================================
  // Post 1: culling and tile steps
  // ===========================================================================
  typedef struct packed {
    logic                    eop;
    logic                    culled;
    logic [CTX_W-1:0]        ctx;
    logic [SEQ_W-1:0]        seq;
    logic [REC_W-1:0]        rec;
    logic [TILE_COORD_W-1:0] tile_x0;
    logic [TILE_COORD_W-1:0] tile_x1;
    logic [TILE_COORD_W-1:0] tile_y0;
    logic [TILE_COORD_W-1:0] tile_y1;
  } carry_t;

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [STEP3_W-1:0] step3_t;
  typedef logic signed [WALK_W-1:0] walk_t;
  typedef logic signed [WALK_HI_W-1:0] walk_hi_t;

  logic         p1_valid_q;
  carry_t       p1_carry_q;
  step_t  [2:0] p1_a_q;
  step_t  [2:0] p1_b_q;
  walk_t  [2:0] p1_c_q;

  carry_t       post_carry;
  logic         area_zero;
  logic         area_negative;
  logic         face_culled;

  always_comb begin
    area_zero     = (edge_area == '0);
    area_negative = edge_area[EDGE_C_W-1];
    unique case (edge_out_user.info.cull)
      CULL_CW:  face_culled = !area_negative;
      CULL_CCW: face_culled = area_negative;
      default:  face_culled = 1'b0;
    endcase

    post_carry.eop = edge_out_user.info.eop;
    post_carry.culled  = !edge_out_user.info.eop
                         && (edge_out_user.empty || area_zero || face_culled);
    post_carry.ctx = edge_out_user.info.ctx;
    post_carry.seq = edge_out_user.info.seq;
    post_carry.rec = edge_out_user.info.rec;
    post_carry.tile_x0 = edge_out_user.tile_x0;
    post_carry.tile_x1 = edge_out_user.tile_x1;
    post_carry.tile_y0 = edge_out_user.tile_y0;
    post_carry.tile_y1 = edge_out_user.tile_y1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else if (flush_i) begin
      p1_valid_q <= 1'b0;
    end else if (en) begin
      p1_valid_q <= edge_keep;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      p1_carry_q <= post_carry;
      for (int k = 0; k < 3; k++) begin
        p1_a_q[k] <= step_t'(edge_out[k].a) <<< edge_out_user.info.shift_x;
        p1_b_q[k] <= step_t'(edge_out[k].b) <<< edge_out_user.info.shift_y;
        p1_c_q[k] <= WALK_W'(edge_out[k].c >>> STEP_SHIFT);
      end
    end
  end

  // ===========================================================================
  // Post 2: positive parts, triple step and block minimum terms
  // ===========================================================================
  typedef logic signed [M_W-1:0] m_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;

  logic          p2_valid_q;
  carry_t        p2_carry_q;
  step_t   [2:0] p2_a_q;
  step_t   [2:0] p2_b_q;
  walk_t   [2:0] p2_c_q;
  m_t      [2:0] p2_m_q;
  step3_t  [2:0] p2_a3_q;
  offset_t [2:0] p2_min_x_q;
  offset_t [2:0] p2_min_y_q;

  function automatic m_t positive(step_t value);
    positive = value[STEP_W-1] ? '0 : m_t'(value);
  endfunction

  // Offset from a block's first tile to its smallest corner, per axis
  function automatic offset_t min_term(step_t value);
    if (value > 0) begin
      min_term = -offset_t'(value);
    end else begin
      min_term = offset_t'(value) <<< 2;
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else if (flush_i) begin
      p2_valid_q <= 1'b0;
    end else if (en) begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      p2_carry_q <= p1_carry_q;
      p2_a_q     <= p1_a_q;
      p2_b_q     <= p1_b_q;
      p2_c_q     <= p1_c_q;
      for (int k = 0; k < 3; k++) begin
        p2_m_q[k]     <= positive(p1_a_q[k]) + positive(p1_b_q[k]);
        p2_a3_q[k]    <= STEP3_W'(p1_a_q[k]) + (STEP3_W'(p1_a_q[k]) <<< 1);
        p2_min_x_q[k] <= min_term(p1_a_q[k]);
        p2_min_y_q[k] <= min_term(p1_b_q[k]);
      end
    end
  end

  // ===========================================================================
  // Post 3: start value in two halves, block offsets
  // ===========================================================================
  logic                        p3_valid_q;
  carry_t                      p3_carry_q;
  step_t    [2:0]              p3_a_q;
  step_t    [2:0]              p3_b_q;
  step3_t   [2:0]              p3_a3_q;
  logic     [2:0][WALK_LO_W:0] p3_start_lo_q;
  walk_hi_t [2:0]              p3_start_hi_q;
  offset_t  [2:0]              p3_block_max_q;
  offset_t  [2:0]              p3_block_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else if (flush_i) begin
      p3_valid_q <= 1'b0;
    end else if (en) begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      p3_carry_q <= p2_carry_q;
      p3_a_q     <= p2_a_q;
      p3_b_q     <= p2_b_q;
      p3_a3_q    <= p2_a3_q;
      for (int k = 0; k < 3; k++) begin
        p3_start_lo_q[k]  <= {1'b0, p2_c_q[k][WALK_LO_W-1:0]} + {1'b0, p2_m_q[k][WALK_LO_W-1:0]};
        p3_start_hi_q[k]  <= p2_c_q[k][WALK_W-1:WALK_LO_W] + WALK_HI_W'(p2_m_q[k] >>> WALK_LO_W);
        p3_block_max_q[k] <= OFFSET_W'(p2_m_q[k]) + (OFFSET_W'(p2_m_q[k]) <<< 1);
        p3_block_min_q[k] <= p2_min_x_q[k] + p2_min_y_q[k];
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  setup_prim_t out_d;
  logic        out_valid_q;
  setup_prim_t out_q;

  always_comb begin
    out_d         = '0;
    out_d.eop     = p3_carry_q.eop;
    out_d.culled  = p3_carry_q.culled;
    out_d.ctx     = p3_carry_q.ctx;
    out_d.seq     = p3_carry_q.seq;
    out_d.rec     = p3_carry_q.rec;
    out_d.tile_x0 = p3_carry_q.tile_x0;
    out_d.tile_x1 = p3_carry_q.tile_x1;
    out_d.tile_y0 = p3_carry_q.tile_y0;
    out_d.tile_y1 = p3_carry_q.tile_y1;
    for (int k = 0; k < 3; k++) begin
      out_d.edges[k].start = {
        p3_start_hi_q[k] + WALK_HI_W'(p3_start_lo_q[k][WALK_LO_W]), p3_start_lo_q[k][WALK_LO_W-1:0]
      };
      out_d.edges[k].step_x = p3_a_q[k];
      out_d.edges[k].step_y = p3_b_q[k];
      out_d.edges[k].step_x3 = p3_a3_q[k];
      out_d.edges[k].block_max = p3_block_max_q[k];
      out_d.edges[k].block_min = p3_block_min_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (en) begin
      out_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      out_q <= out_d;
    end
  end

  assign prim_valid_o = out_valid_q;
  assign prim_o = out_q;

  assign empty_o = !(s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || p1_valid_q
                     || p2_valid_q || p3_valid_q || out_valid_q) && (edge_count_q == '0);

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT(a_geom_prim_stable,
              prim_valid_o && !prim_ready_i && !flush_i |=> prim_valid_o && $stable(prim_o))
  `TPZ_ASSERT_KNOWN(a_geom_prim_known, prim_o, prim_valid_o)
  `TPZ_ASSERT(a_geom_edge_count, edge_count_q <= EDGE_CNT_W'(EDGE_DEPTH))
  `TPZ_ASSERT(a_geom_discard_bound, discard_q <= edge_count_q)
  `TPZ_ASSERT(a_geom_edge_valid, edge_out_valid |-> edge_count_q != '0)
  `TPZ_ASSERT(
      a_geom_range_order,
      prim_valid_o && !prim_o.eop && !prim_o.culled |-> prim_o.tile_x0 <= prim_o.tile_x1 && prim_o.tile_y0 <= prim_o.tile_y1)

endmodule
