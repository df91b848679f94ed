// =============================================================================
// tpz_raster_walk.sv : quad walk over the box and sample coverage
// =============================================================================
`include "tpz_assert.svh"

module tpz_raster_walk
  import tpz_pkg::*;
  import tpz_raster_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic         [1:0] samples_log2_i,
    input  sample_pos_t  [7:0] sample_pos_i,
    input  logic         [5:0] tile_w_i,
    input  logic               rec_valid_i,
    output logic               rec_ready_o,
    input  rast_record_t       rec_i,
    output logic               quad_valid_o,
    input  logic               quad_ready_i,
    output quad_beat_t         quad_o
);

  localparam int unsigned HALVES = QUADS_PER_CLK;
  localparam int unsigned SAMPLES = MAX_SAMPLES;
  localparam int unsigned PROD_W = RAST_AB_W + 5;
  localparam int unsigned STEP_W = RAST_AB_W + 6;
  localparam int unsigned PIX_W = RAST_QUAD_W - 8;
  localparam int unsigned UPPER_W = RAST_QUAD_W - 4;
  localparam int unsigned COLS = 16 / HALVES;
  localparam int unsigned COL_W = $clog2(COLS);
  localparam int unsigned BLOCK_W_LOG2 = QUAD_SHIFT;
  localparam int unsigned ROW_W = RAST_TILE_W - 6;

  typedef logic signed [RAST_AB_W-1:0] coef_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [RAST_K_W-1:0] offset_t;
  // Edge bound of a block, in units of 256 (one pixel step is A or B)
  typedef logic signed [ROW_W-1:0] bound_t;
  typedef bound_t [2:0][COLS-1:0] col_bounds_t;

  // Fields that ride with every block to the output
  typedef struct packed {
    logic                              tile_end;
    logic [SLOT_W-1:0]                 slot;
    logic [SEQ_W-1:0]                  seq;
    logic [ADDR_W-1:0]                 attr;
    logic                              back_face;
    depth_plane_t                      plane;
    logic [HALVES-1:0][FRAME_W-1:0]    x;
    logic [FRAME_W-1:0]                y;
    logic [HALVES-1:0][QUAD_POS_W-1:0] pos;
    logic [HALVES-1:0][3:0]            in_box;
  } block_info_t;

  // Per-sample offsets within a pixel, A*sx + B*sy
  typedef offset_t [2:0][SAMPLES-1:0] sample_offsets_t;

  logic en;
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Primitive records
  // ===========================================================================
  logic r1_valid_q, r2_valid_q, cur_valid_q;
  rast_record_t r1_rec_q, r2_rec_q, cur_rec_q;
  prod_t [2:0][SAMPLES-1:0] r1_a_part_q, r1_b_part_q;
  sample_offsets_t r2_offsets_q, cur_offsets_q;
  logic [RAST_BLK_W-1:0] by_q;

  // Block bounds: the edge at the block corner that maximizes it, so a block
  // whose bound is negative on any edge holds no covered sample
  bound_t [2:0] r1_base_q, r1_first_q, r1_step_q;
  bound_t [2:0] r1_a_corner_q;
  col_bounds_t r1_col_q;
  bound_t [2:0] r2_row_q, r2_next_q;
  col_bounds_t r2_col_q;
  bound_t [2:0] cur_next_q;
  col_bounds_t cur_col_q;
  logic [COLS-1:0] mask_q;

  logic cur_last;
  logic cur_take;
  logic r2_take;
  logic r1_take;

  assign cur_take    = !cur_valid_q || (en && cur_last);
  assign r2_take     = !r2_valid_q || cur_take;
  assign r1_take     = !r1_valid_q || r2_take;
  assign rec_ready_o = active_q && r1_take;

  // Steps of the bound per block row (2 pixels) and per block column
  function automatic bound_t row_step(logic signed [RAST_AB_W-1:0] b);
    row_step = bound_t'(b) <<< 1;
  endfunction

  function automatic bound_t col_step(logic signed [RAST_AB_W-1:0] a);
    col_step = bound_t'(a) <<< BLOCK_W_LOG2;
  endfunction

  // Dropping the low 8 bits keeps the sign of the origin value plus any
  // whole multiple of 256
  function automatic bound_t origin_bound(logic signed [RAST_TILE_W-1:0] c);
    origin_bound = bound_t'(c >>> 8);
  endfunction

  function automatic bound_t positive(bound_t value);
    positive = (value > 0) ? value : '0;
  endfunction

  logic   [RAST_BLK_W-1:0] rec_first_row;
  bound_t [           2:0] rec_origin;
  bound_t [           2:0] rec_row_step;
  bound_t [           2:0] rec_col_step;

  always_comb begin
    rec_first_row = RAST_BLK_W'(rec_i.prim.py0 >> 1);
    for (int k = 0; k < 3; k++) begin
      rec_origin[k]   = origin_bound(rec_i.prim.edges[k].c);
      rec_row_step[k] = row_step(rec_i.prim.edges[k].b);
      rec_col_step[k] = col_step(rec_i.prim.edges[k].a);
    end
  end

  // Stage R1: sample offset products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
    end else begin
      if (r1_take) begin
        r1_valid_q <= rec_valid_i && rec_ready_o;
      end
      if (r2_take) begin
        r2_valid_q <= r1_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_take) begin
      r1_rec_q <= rec_i;
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < SAMPLES; s++) begin
          r1_a_part_q[k][s] <= $signed(rec_i.prim.edges[k].a) * $signed({1'b0, sample_pos_i[s].x});
          r1_b_part_q[k][s] <= $signed(rec_i.prim.edges[k].b) * $signed({1'b0, sample_pos_i[s].y});
        end
        r1_base_q[k] <= rec_origin[k] + positive(rec_row_step[k]);
        r1_first_q[k] <= rec_row_step[k] * $signed({1'b0, rec_first_row});
        r1_step_q[k] <= rec_row_step[k];
        r1_a_corner_q[k] <= positive(rec_col_step[k]);
        for (int j = 0; j < COLS; j++) begin
          r1_col_q[k][j] <= rec_col_step[k] * $signed(7'(j));
        end
      end
    end
    // Stage R2: offset sums
    if (r2_take) begin
      r2_rec_q <= r1_rec_q;
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < SAMPLES; s++) begin
          r2_offsets_q[k][s] <= RAST_K_W'($signed(r1_a_part_q[k][s])) +
              RAST_K_W'($signed(r1_b_part_q[k][s]));
        end
        r2_row_q[k]  <= r1_base_q[k] + r1_first_q[k];
        // The second row's product is the first plus one step, which spares
        // a multiplier on the first-row operand
        r2_next_q[k] <= r1_base_q[k] + r1_first_q[k] + r1_step_q[k];
        for (int j = 0; j < COLS; j++) begin
          r2_col_q[k][j] <= r1_col_q[k][j] + r1_a_corner_q[k];
        end
      end
    end
  end

  // ===========================================================================
  // Block walk in raster order over the box
  // ===========================================================================
  // Each row keeps a mask of the blocks inside the box whose bounds are not
  // negative, and the walk issues them lowest first. A row without any costs
  // one clock, so a primitive never takes longer than its box.
  logic [RAST_BLK_W-1:0] cur_by1;
  logic [RAST_BLK_W-1:0] next_by0;
  logic [RAST_BLK_W-1:0] bx_cur;
  logic [COLS-1:0] mask_low, mask_rest;
  logic [COLS-1:0] cur_cols, next_cols;
  logic [COLS-1:0] row_candidates;
  bound_t [2:0] bound_row;
  col_bounds_t bound_col;
  logic row_done;
  logic cur_issue;

  function automatic logic [COLS-1:0] box_columns(logic [RAST_PIX_W-1:0] px0,
                                                  logic [RAST_PIX_W-1:0] px1);
    logic [COLS-1:0] columns;
    for (int j = 0; j < COLS; j++) begin
      columns[j] = (j >= int'(px0) >> QUAD_SHIFT) && (j <= int'(px1) >> QUAD_SHIFT);
    end
    box_columns = columns;
  endfunction

  always_comb begin
    cur_by1   = RAST_BLK_W'(cur_rec_q.prim.py1 >> 1);
    next_by0  = RAST_BLK_W'(r2_rec_q.prim.py0 >> 1);
    cur_cols  = box_columns(cur_rec_q.prim.px0, cur_rec_q.prim.px1);
    next_cols = box_columns(r2_rec_q.prim.px0, r2_rec_q.prim.px1);
    mask_low  = mask_q & (~mask_q + 1'b1);
    mask_rest = mask_q & ~mask_low;
    row_done  = (mask_rest == '0);
    bx_cur    = '0;
    for (int j = COLS - 1; j >= 0; j--) begin
      if (mask_q[j]) begin
        bx_cur = RAST_BLK_W'(j);
      end
    end
  end

  // One bound unit serves the first row of the next primitive and each later
  // row. It selects on the last block rather than on the take, to keep the
  // downstream ready out of the adders.
  logic bound_next_prim;

  assign bound_next_prim = !cur_valid_q || cur_last;

  always_comb begin
    bound_row      = bound_next_prim ? r2_row_q : cur_next_q;
    bound_col      = bound_next_prim ? r2_col_q : cur_col_q;
    row_candidates = bound_next_prim ? next_cols : cur_cols;
    for (int j = 0; j < COLS; j++) begin
      for (int k = 0; k < 3; k++) begin
        if (bound_row[k] + bound_col[k][j] < 0) begin
          row_candidates[j] = 1'b0;
        end
      end
    end
  end

  assign cur_issue = cur_valid_q && (cur_rec_q.prim.tile_end || (!cur_rec_q.prim.empty && mask_q != '0));
  assign cur_last  = cur_rec_q.prim.tile_end || cur_rec_q.prim.empty || (row_done && by_q == cur_by1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (cur_take) begin
      cur_valid_q <= r2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_take) begin
      cur_rec_q     <= r2_rec_q;
      cur_offsets_q <= r2_offsets_q;
      cur_col_q     <= r2_col_q;
      cur_next_q    <= r2_next_q;
      by_q          <= next_by0;
      mask_q        <= row_candidates;
    end else if (en && cur_valid_q) begin
      if (row_done) begin
        by_q   <= by_q + 1'b1;
        mask_q <= row_candidates;
        for (int k = 0; k < 3; k++) begin
          cur_next_q[k] <= cur_next_q[k] + row_step(cur_rec_q.prim.edges[k].b);
        end
      end else begin
        mask_q <= mask_rest;
      end
    end
  end

  // ===========================================================================
  // Stage E1: block position, pixel box mask, coefficient products
  // ===========================================================================
  logic        [HALVES-1:0][RAST_BLK_W-1:0] quad_x;
  block_info_t                              issue_info;
  logic        [       1:0]                 pos_shift;

  always_comb begin
    unique case (tile_w_i)
      6'd8:    pos_shift = 2'd2;
      6'd16:   pos_shift = 2'd3;
      default: pos_shift = 2'd0;
    endcase
  end

  always_comb begin
    issue_info.tile_end   = cur_rec_q.prim.tile_end;
    issue_info.slot       = cur_rec_q.prim.slot;
    issue_info.seq        = cur_rec_q.prim.seq;
    issue_info.attr       = cur_rec_q.prim.attr;
    issue_info.back_face  = cur_rec_q.prim.back_face;
    issue_info.plane.z0   = cur_rec_q.prim.z0;
    issue_info.plane.dzdx = cur_rec_q.dzdx;
    issue_info.plane.dzdy = cur_rec_q.dzdy;
    issue_info.plane.x0   = cur_rec_q.prim.x0;
    issue_info.plane.y0   = cur_rec_q.prim.y0;
    issue_info.y          = cur_rec_q.prim.tile_px_y + FRAME_W'({by_q, 1'b0});
    for (int h = 0; h < HALVES; h++) begin
      quad_x[h] = (HALVES == 2) ? RAST_BLK_W'({bx_cur, 1'b0} | h) : bx_cur;
      issue_info.x[h] = cur_rec_q.prim.tile_px_x + FRAME_W'({quad_x[h], 1'b0});
      // Quads per tile row is a power of two, so the index is a concatenation
      unique case (pos_shift)
        2'd2:    issue_info.pos[h] = QUAD_POS_W'({by_q, 2'b00} | QUAD_POS_W'(quad_x[h]));
        2'd3:    issue_info.pos[h] = QUAD_POS_W'({by_q, 3'b000} | QUAD_POS_W'(quad_x[h]));
        default: issue_info.pos[h] = QUAD_POS_W'({by_q, 4'b0000} | QUAD_POS_W'(quad_x[h]));
      endcase
      for (int p = 0; p < 4; p++) begin
        issue_info.in_box[h][p] =
            ({quad_x[h], p[0]} >= cur_rec_q.prim.px0) && ({quad_x[h], p[0]} <= cur_rec_q.prim.px1)
         && ({by_q, p[1]} >= cur_rec_q.prim.py0) && ({by_q, p[1]} <= cur_rec_q.prim.py1);
      end
    end
    if (cur_rec_q.prim.tile_end) begin
      issue_info.in_box = '0;
    end
  end

  logic                                         e1_valid_q;
  block_info_t                                  e1_info_q;
  logic            [HALVES-1:0][RAST_BLK_W-1:0] e1_quad_x_q;
  prod_t           [       2:0]                 e1_b_step_q;
  rast_edge_t      [       2:0]                 e1_edges_q;
  sample_offsets_t                              e1_offsets_q;

  always_ff @(posedge clk_i) begin
    if (en) begin
      e1_info_q    <= issue_info;
      e1_edges_q   <= cur_rec_q.prim.edges;
      e1_offsets_q <= cur_offsets_q;
      e1_quad_x_q  <= quad_x;
      for (int k = 0; k < 3; k++) begin
        e1_b_step_q[k] <= $signed(cur_rec_q.prim.edges[k].b) * $signed({1'b0, by_q});
      end
    end
  end

  // ===========================================================================
  // Stage E2: step sum A*qx + B*qy
  // ===========================================================================
  // The column product is formed here from the registered column, because
  // in E1 it would follow the lowest-block encoder of the walk mask. Its
  // partial products fold into the adder of the sum.
  logic                                          e2_valid_q;
  block_info_t                                   e2_info_q;
  logic signed     [2:0][HALVES-1:0][STEP_W-1:0] e2_step_q;
  rast_edge_t      [2:0]                         e2_edges_q;
  sample_offsets_t                               e2_offsets_q;

  always_ff @(posedge clk_i) begin
    if (en) begin
      e2_info_q    <= e1_info_q;
      e2_edges_q   <= e1_edges_q;
      e2_offsets_q <= e1_offsets_q;
      for (int k = 0; k < 3; k++) begin
        for (int h = 0; h < HALVES; h++) begin
          e2_step_q[k][h] <= STEP_W'($signed(e1_edges_q[k].a) * $signed({1'b0, e1_quad_x_q[h]})) +
              STEP_W'($signed(e1_b_step_q[k]));
        end
      end
    end
  end

  // ===========================================================================
  // Stage E3: edge at the quad origin, tile value + 512 * step, clamped
  // ===========================================================================
  logic                                               e3_valid_q;
  block_info_t                                        e3_info_q;
  logic signed     [2:0][HALVES-1:0][RAST_QUAD_W-1:0] e3_quad_q;
  rast_edge_t      [2:0]                              e3_edges_q;
  sample_offsets_t                                    e3_offsets_q;

  // Saturate beyond 2^34 by looking at the top bits only, to keep the stage
  // at one add
  function automatic logic signed [RAST_QUAD_W-1:0] quad_value(
      logic signed [RAST_TILE_W-1:0] tile_value, logic signed [STEP_W-1:0] step);
    logic signed [RAST_TILE_W-9:0] upper;
    logic        [  RAST_TILE_W:0] value;
    logic                          sign;
    upper = (RAST_TILE_W - 8)'(tile_value >>> 9) + (RAST_TILE_W - 8)'(step);
    value = {upper, tile_value[8:0]};
    sign  = value[RAST_TILE_W];
    if (!sign && (|value[RAST_TILE_W-1:34])) begin
      quad_value = QUAD_CLAMP;
    end else if (sign && !(&value[RAST_TILE_W-1:34])) begin
      quad_value = -QUAD_CLAMP;
    end else begin
      quad_value = RAST_QUAD_W'(value);
    end
  endfunction

  always_ff @(posedge clk_i) begin
    if (en) begin
      e3_info_q    <= e2_info_q;
      e3_edges_q   <= e2_edges_q;
      e3_offsets_q <= e2_offsets_q;
      for (int k = 0; k < 3; k++) begin
        for (int h = 0; h < HALVES; h++) begin
          e3_quad_q[k][h] <= quad_value($signed(e2_edges_q[k].c), $signed(e2_step_q[k][h]));
        end
      end
    end
  end

  // ===========================================================================
  // Stage E4: edge at each pixel corner, quad value + 256 * (A*px + B*py)
  // ===========================================================================
  logic                                                e4_valid_q;
  block_info_t                                         e4_info_q;
  logic signed     [2:0][HALVES-1:0][3:0][UPPER_W-1:0] e4_pixel_q;
  logic            [2:0][HALVES-1:0][3:0]              e4_low_zero_q;
  logic            [2:0]                               e4_inclusive_q;
  sample_offsets_t                                     e4_offsets_q;

  function automatic logic signed [UPPER_W-1:0] pixel_upper(logic signed [RAST_QUAD_W-1:0] value,
                                                            coef_t a, coef_t b, int unsigned p);
    logic signed [PIX_W-1:0] upper;
    logic signed [PIX_W-1:0] offset;
    unique case (p)
      0:       offset = '0;
      1:       offset = PIX_W'(a);
      2:       offset = PIX_W'(b);
      default: offset = PIX_W'(a) + PIX_W'(b);
    endcase
    upper = PIX_W'(value >>> 8) + offset;
    pixel_upper = UPPER_W'({upper, value[7:4]});
  endfunction

  always_ff @(posedge clk_i) begin
    if (en) begin
      e4_info_q    <= e3_info_q;
      e4_offsets_q <= e3_offsets_q;
      for (int k = 0; k < 3; k++) begin
        e4_inclusive_q[k] <= e3_edges_q[k].inclusive;
        for (int h = 0; h < HALVES; h++) begin
          for (int p = 0; p < 4; p++) begin
            e4_pixel_q[k][h][p] <= pixel_upper(
                $signed(e3_quad_q[k][h]), $signed(e3_edges_q[k].a), $signed(e3_edges_q[k].b), p
            );
            e4_low_zero_q[k][h][p] <= (e3_quad_q[k][h][3:0] == 4'h0);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage E5: edge at each sample, pixel value + 16 * (A*sx + B*sy)
  // ===========================================================================
  logic                                            e5_valid_q;
  block_info_t                                     e5_info_q;
  logic        [2:0][HALVES-1:0][3:0][SAMPLES-1:0] e5_pass_q;

  function automatic logic edge_pass(logic signed [UPPER_W-1:0] pixel, offset_t offset,
                                     logic low_zero, logic inclusive);
    logic signed [UPPER_W-1:0] upper;
    upper = pixel + UPPER_W'(offset);
    // Value > 0, or value == 0 on an inclusive edge
    edge_pass = !upper[UPPER_W-1] && ((upper != '0) || !low_zero || inclusive);
  endfunction

  always_ff @(posedge clk_i) begin
    if (en) begin
      e5_info_q <= e4_info_q;
      for (int k = 0; k < 3; k++) begin
        for (int h = 0; h < HALVES; h++) begin
          for (int p = 0; p < 4; p++) begin
            for (int s = 0; s < SAMPLES; s++) begin
              e5_pass_q[k][h][p][s] <= edge_pass(
                  $signed(
                      e4_pixel_q[k][h][p]
                  ),
                  $signed(
                      e4_offsets_q[k][s]
                  ),
                  e4_low_zero_q[k][h][p],
                  e4_inclusive_q[k]
              );
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage E6: coverage and output
  // ===========================================================================
  logic [SAMPLES-1:0]                   sample_enable;
  logic [ HALVES-1:0][3:0][SAMPLES-1:0] coverage;
  logic [ HALVES-1:0]                   covered;
  quad_beat_t beat_d, beat_q;
  logic out_valid_d, out_valid_q;

  always_comb begin
    for (int s = 0; s < SAMPLES; s++) begin
      sample_enable[s] = (s < (1 << samples_log2_i));
    end
    beat_d = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int p = 0; p < 4; p++) begin
        coverage[h][p] = e5_pass_q[0][h][p] & e5_pass_q[1][h][p] & e5_pass_q[2][h][p]
                       & sample_enable & {SAMPLES{e5_info_q.in_box[h][p]}};
      end
      covered[h]               = |coverage[h];
      beat_d.valid[h]          = covered[h];
      beat_d.quad[h].slot      = e5_info_q.slot;
      beat_d.quad[h].x         = e5_info_q.x[h];
      beat_d.quad[h].y         = e5_info_q.y;
      beat_d.quad[h].pos       = e5_info_q.pos[h];
      beat_d.quad[h].back_face = e5_info_q.back_face;
      beat_d.quad[h].cov       = coverage[h];
      beat_d.quad[h].seq       = e5_info_q.seq;
      beat_d.quad[h].attr      = e5_info_q.attr;
      beat_d.quad[h].plane     = e5_info_q.plane;
    end
    if (e5_info_q.tile_end) begin
      beat_d                  = '0;
      beat_d.valid[0]         = 1'b1;
      beat_d.quad[0].tile_end = 1'b1;
      beat_d.quad[0].slot     = e5_info_q.slot;
    end
    out_valid_d = e5_valid_q && (e5_info_q.tile_end || (|covered));
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      beat_q <= beat_d;
    end
  end

  // ===========================================================================
  // Valid pipeline and stall
  // ===========================================================================
  assign en = !out_valid_q || quad_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q  <= 1'b0;
      e2_valid_q  <= 1'b0;
      e3_valid_q  <= 1'b0;
      e4_valid_q  <= 1'b0;
      e5_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (en) begin
      e1_valid_q  <= cur_issue;
      e2_valid_q  <= e1_valid_q;
      e3_valid_q  <= e2_valid_q;
      e4_valid_q  <= e3_valid_q;
      e5_valid_q  <= e4_valid_q;
      out_valid_q <= out_valid_d;
    end
  end

  assign quad_valid_o = out_valid_q;
  assign quad_o       = beat_q;

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT_HANDSHAKE(a_walk_quad_hold, quad_valid_o, quad_ready_i, quad_o)
  `TPZ_ASSERT_KNOWN(a_walk_quad_known, quad_o, quad_valid_o)
  `TPZ_ASSERT(a_walk_ready_in_reset, !active_q |-> !rec_ready_o)
  `TPZ_ASSERT(a_walk_block_in_box,
              cur_issue && !cur_rec_q.prim.tile_end |-> cur_cols[COL_W'(bx_cur)])
  `TPZ_ASSERT(
      a_walk_mask_in_box,
      cur_valid_q && !cur_rec_q.prim.tile_end && !cur_rec_q.prim.empty |-> (mask_q & ~cur_cols) == '0)
  `TPZ_ASSERT(a_walk_tile_shape, cur_valid_q |-> tile_w_i inside {6'd8, 6'd16, 6'd32})
  `TPZ_ASSERT(
      a_walk_box_in_tile,
      cur_issue && !cur_rec_q.prim.tile_end |-> {1'b0, cur_rec_q.prim.px1} < tile_w_i && by_q <= cur_by1)

endmodule
