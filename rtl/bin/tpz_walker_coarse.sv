// =============================================================================
// tpz_walker_coarse.sv : 4x4-tile block walk and block tests
// =============================================================================
`include "tpz_assert.svh"

module tpz_walker_coarse
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
  import tpz_walker_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    // From setup
    input  logic                          prim_valid_i,
    output logic                          prim_ready_o,
    input  setup_prim_t                   prim_i,
    // To the block queue, which has room for every block issued
    input  logic        [QUEUE_CNT_W-1:0] queue_count_i,
    output logic                          block_valid_o,
    output block_item_t                   block_o
);

  typedef logic signed [WALK_W-1:0] walk_t;

  typedef struct packed {
    logic signed [STEP_W-1:0]   step_x;
    logic signed [STEP_W-1:0]   step_y;
    logic signed [STEP3_W-1:0]  step_x3;
    logic signed [OFFSET_W-1:0] block_max;
    logic signed [OFFSET_W-1:0] block_min;
  } edge_const_t;

  // ===========================================================================
  // Block walk
  // ===========================================================================
  logic              live_q;
  logic              busy_q;
  logic              none_q;
  prim_info_t        info_q;
  tile_coord_t       x0_q;
  tile_coord_t       x1_q;
  tile_coord_t       y1_q;
  tile_coord_t       bx_q;
  tile_coord_t       by_q;
  split_t      [2:0] value_q;
  split_t      [2:0] row_q;
  edge_const_t [2:0] const_q;

  logic              t1_valid_q;
  logic              room;
  logic              issue;
  logic              last_col;
  logic              last_row;
  logic              final_block;
  logic              take;
  tile_coord_t       cols_left;
  tile_coord_t       rows_left;

  // The tiles left in the row and in the box are kept as counts, so the
  // input ready does not wait on a subtract
  tile_coord_t       span_q;
  tile_coord_t       cols_left_q;
  tile_coord_t       rows_left_q;

  assign room      = (QUEUE_CNT_W + 1)'(queue_count_i) + (QUEUE_CNT_W + 1)'(t1_valid_q)
                     < (QUEUE_CNT_W + 1)'(QUEUE_DEPTH);
  assign issue = busy_q && room;
  assign cols_left = cols_left_q;
  assign rows_left = rows_left_q;
  assign last_col = none_q || (cols_left < tile_coord_t'(BLOCK_TILES));
  assign last_row = none_q || (rows_left < tile_coord_t'(BLOCK_TILES));
  assign final_block = last_col && last_row;

  assign prim_ready_o = live_q && !flush_i && (!busy_q || (issue && final_block));
  assign take = prim_valid_i && prim_ready_o;

  function automatic walk_t block_step(logic signed [STEP_W-1:0] step);
    block_step = walk_t'(step) <<< 2;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (flush_i) begin
        busy_q <= 1'b0;
      end else if (take) begin
        busy_q <= 1'b1;
      end else if (issue && final_block) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      none_q      <= prim_i.eop || prim_i.culled;
      info_q.eop  <= prim_i.eop;
      info_q.ctx  <= prim_i.ctx;
      info_q.seq  <= prim_i.seq;
      info_q.rec  <= prim_i.rec;
      x0_q        <= prim_i.tile_x0;
      x1_q        <= prim_i.tile_x1;
      y1_q        <= prim_i.tile_y1;
      bx_q        <= prim_i.tile_x0;
      by_q        <= prim_i.tile_y0;
      span_q      <= prim_i.tile_x1 - prim_i.tile_x0;
      cols_left_q <= prim_i.tile_x1 - prim_i.tile_x0;
      rows_left_q <= prim_i.tile_y1 - prim_i.tile_y0;
      for (int k = 0; k < 3; k++) begin
        value_q[k]           <= split_load(prim_i.edges[k].start);
        row_q[k]             <= split_load(prim_i.edges[k].start);
        const_q[k].step_x    <= prim_i.edges[k].step_x;
        const_q[k].step_y    <= prim_i.edges[k].step_y;
        const_q[k].step_x3   <= prim_i.edges[k].step_x3;
        const_q[k].block_max <= prim_i.edges[k].block_max;
        const_q[k].block_min <= prim_i.edges[k].block_min;
      end
    end else if (issue && !last_col) begin
      bx_q <= bx_q + tile_coord_t'(BLOCK_TILES);
      cols_left_q <= cols_left_q - tile_coord_t'(BLOCK_TILES);
      for (int k = 0; k < 3; k++) begin
        value_q[k] <= split_add(value_q[k], block_step(const_q[k].step_x));
      end
    end else if (issue && !last_row) begin
      bx_q <= x0_q;
      by_q <= by_q + tile_coord_t'(BLOCK_TILES);
      cols_left_q <= span_q;
      rows_left_q <= rows_left_q - tile_coord_t'(BLOCK_TILES);
      for (int k = 0; k < 3; k++) begin
        value_q[k] <= split_add(row_q[k], block_step(const_q[k].step_y));
        row_q[k]   <= split_add(row_q[k], block_step(const_q[k].step_y));
      end
    end
  end

  // ===========================================================================
  // Block test, first half
  // ===========================================================================
  // Each corner sum is formed as a low half with its carry and an upper half
  // without it. The second half only compares, so no add is wider than
  // WALK_HI_W + 1 bits.
  typedef struct packed {
    logic [WALK_LO_W:0]          max_lo;
    logic signed [WALK_HI_W-1:0] max_hi;
    logic [WALK_LO_W:0]          min_lo;
    logic signed [WALK_HI_W-1:0] min_hi;
    logic signed [WALK_HI_W-1:0] first_hi;
    logic [WALK_LO_W-1:0]        first_lo;
  } corner_t;

  logic              t1_last_q;
  logic              t1_none_q;
  prim_info_t        t1_info_q;
  tile_coord_t       t1_x_q;
  tile_coord_t       t1_y_q;
  logic        [1:0] t1_cols_m1_q;
  logic        [1:0] t1_rows_m1_q;
  corner_t     [2:0] t1_corner_q;
  edge_const_t [2:0] t1_const_q;

  function automatic corner_t corner_terms(split_t value, logic signed [OFFSET_W-1:0] block_max,
                                           logic signed [OFFSET_W-1:0] block_min);
    corner_t result;
    walk_t   max_off;
    walk_t   min_off;
    max_off         = walk_t'(block_max);
    min_off         = walk_t'(block_min);
    result.max_lo   = {1'b0, value.lo} + {1'b0, max_off[WALK_LO_W-1:0]};
    result.max_hi   = value.hi + max_off[WALK_W-1:WALK_LO_W] + WALK_HI_W'(value.cy);
    result.min_lo   = {1'b0, value.lo} + {1'b0, min_off[WALK_LO_W-1:0]};
    result.min_hi   = value.hi + min_off[WALK_W-1:WALK_LO_W] + WALK_HI_W'(value.cy);
    result.first_hi = value.hi + WALK_HI_W'(value.cy);
    result.first_lo = value.lo;
    corner_terms    = result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= issue && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      t1_last_q    <= final_block;
      t1_none_q    <= none_q;
      t1_info_q    <= info_q;
      t1_x_q       <= bx_q;
      t1_y_q       <= by_q;
      t1_cols_m1_q <= last_col ? cols_left[1:0] : 2'd3;
      t1_rows_m1_q <= last_row ? rows_left[1:0] : 2'd3;
      t1_const_q   <= const_q;
      for (int k = 0; k < 3; k++) begin
        t1_corner_q[k] <= corner_terms(value_q[k], const_q[k].block_max, const_q[k].block_min);
      end
    end
  end

  // ===========================================================================
  // Block test, second half
  // ===========================================================================
  function automatic logic non_negative(logic signed [WALK_HI_W-1:0] hi, logic carry);
    non_negative = !hi[WALK_HI_W-1] || (carry && hi == '1);
  endfunction

  localparam int unsigned HI_LIMIT = FINE_LIMIT - WALK_LO_W;

  function automatic logic signed [FINE_W-1:0] fine_start(logic signed [WALK_HI_W-1:0] hi,
                                                          logic [WALK_LO_W-1:0] lo);
    if (hi >= $signed(WALK_HI_W'(1) << HI_LIMIT)) begin
      fine_start = FINE_W'(1) << FINE_LIMIT;
    end else if (hi < -$signed(WALK_HI_W'(1) << HI_LIMIT)) begin
      fine_start = -(FINE_W'(1) << FINE_LIMIT);
    end else begin
      fine_start = {hi[FINE_W-WALK_LO_W-1:0], lo};
    end
  endfunction

  logic [2:0] edge_pass;
  logic [2:0] edge_inside;
  block_kind_e kind;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      edge_pass[k]   = non_negative(t1_corner_q[k].max_hi, t1_corner_q[k].max_lo[WALK_LO_W]);
      edge_inside[k] = non_negative(t1_corner_q[k].min_hi, t1_corner_q[k].min_lo[WALK_LO_W]);
    end
    if (t1_none_q || !(&edge_pass)) begin
      kind = BLOCK_NONE;
    end else if (&edge_inside) begin
      kind = BLOCK_FULL;
    end else begin
      kind = BLOCK_PART;
    end

    block_o.info    = t1_info_q;
    block_o.last    = t1_last_q;
    block_o.kind    = kind;
    block_o.x       = t1_x_q;
    block_o.y       = t1_y_q;
    block_o.cols_m1 = t1_cols_m1_q;
    block_o.rows_m1 = t1_rows_m1_q;
    for (int k = 0; k < 3; k++) begin
      block_o.edges[k].start   = fine_start(t1_corner_q[k].first_hi, t1_corner_q[k].first_lo);
      block_o.edges[k].step_x  = t1_const_q[k].step_x;
      block_o.edges[k].step_y  = t1_const_q[k].step_y;
      block_o.edges[k].step_x3 = t1_const_q[k].step_x3;
    end
  end

  // A rejected block is dropped unless it ends the primitive
  assign block_valid_o = t1_valid_q && !flush_i && (kind != BLOCK_NONE || t1_last_q);

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT(a_coarse_room, block_valid_o |-> queue_count_i < QUEUE_CNT_W'(QUEUE_DEPTH))
  `TPZ_ASSERT(a_coarse_range, busy_q && !none_q |-> bx_q <= x1_q && by_q <= y1_q)
  `TPZ_ASSERT(a_coarse_left_counts,
              busy_q |-> cols_left_q == x1_q - bx_q && rows_left_q == y1_q - by_q)
  `TPZ_ASSERT(a_coarse_no_take_busy, take |-> !busy_q || final_block)
  `TPZ_ASSERT_KNOWN(a_coarse_block_known, block_o, block_valid_o)
  `TPZ_ASSERT_KNOWN(a_coarse_ready_known, prim_ready_o)

endmodule
