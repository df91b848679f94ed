// =============================================================================
// tpz_walker_fine.sv : per-tile edge tests passed one block
// =============================================================================
`include "tpz_assert.svh"

module tpz_walker_fine
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
  import tpz_walker_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    // From the block queue
    input  logic                          block_valid_i,
    output logic                          block_ready_o,
    input  block_item_t                   block_i,
    // To the mask queue, which has room for every group issued
    input  logic        [QUEUE_CNT_W-1:0] queue_count_i,
    output logic                          mask_valid_o,
    output mask_item_t                    mask_o
);

  typedef logic signed [FINE_W-1:0] fine_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [STEP3_W-1:0] step3_t;
  typedef logic [BLOCK_AREA-1:0] area_mask_t;

  // Tiles of a block that lie passed the primitive's tile range
  function automatic area_mask_t range_mask(logic [1:0] cols_m1, logic [1:0] rows_m1);
    area_mask_t mask;
    for (int r = 0; r < BLOCK_TILES; r++) begin
      for (int c = 0; c < BLOCK_TILES; c++) begin
        mask[r*BLOCK_TILES+c] = (r <= int'(rows_m1)) && (c <= int'(cols_m1));
      end
    end
    range_mask = mask;
  endfunction

  // ===========================================================================
  // Row groups
  // ===========================================================================
  logic        f1_valid_q;
  logic        room;
  logic        issue;
  logic        group_last;
  logic  [1:0] row_q;
  fine_t [2:0] row_value_q;
  fine_t [2:0] first_row;
  logic  [1:0] next_row;

  assign room  = (QUEUE_CNT_W + 1)'(queue_count_i) + (QUEUE_CNT_W + 1)'(f1_valid_q)
                 < (QUEUE_CNT_W + 1)'(QUEUE_DEPTH);
  assign issue = block_valid_i && room && !flush_i;

  // A partial block takes one clock per GROUP_ROWS rows, the others one clock
  always_comb begin
    next_row = row_q + 2'(GROUP_ROWS);
    group_last = (block_i.kind != BLOCK_PART) || (3'(row_q) + 3'(GROUP_ROWS) > 3'(block_i.rows_m1));
    for (int k = 0; k < 3; k++) begin
      first_row[k] = (row_q == '0) ? block_i.edges[k].start : row_value_q[k];
    end
  end

  assign block_ready_o = issue && group_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (flush_i || block_ready_o) begin
      row_q <= '0;
    end else if (issue) begin
      row_q <= next_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      for (int k = 0; k < 3; k++) begin
        row_value_q[k] <= first_row[k] + (fine_t'(block_i.edges[k].step_y) <<< $clog2(GROUP_ROWS));
      end
    end
  end

  // ===========================================================================
  // Group register
  // ===========================================================================
  logic                              f1_last_q;
  block_kind_e                       f1_kind_q;
  prim_info_t                        f1_info_q;
  tile_coord_t                       f1_x_q;
  tile_coord_t                       f1_y_q;
  logic        [1:0]                 f1_row_q;
  area_mask_t                        f1_range_q;
  fine_t       [2:0][GROUP_ROWS-1:0] f1_value_q;
  step_t       [2:0]                 f1_step_x_q;
  step3_t      [2:0]                 f1_step_x3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      f1_last_q  <= block_i.last && group_last;
      f1_kind_q  <= block_i.kind;
      f1_info_q  <= block_i.info;
      f1_x_q     <= block_i.x;
      f1_y_q     <= block_i.y;
      f1_row_q   <= row_q;
      f1_range_q <= range_mask(block_i.cols_m1, block_i.rows_m1);
      for (int k = 0; k < 3; k++) begin
        for (int r = 0; r < GROUP_ROWS; r++) begin
          f1_value_q[k][r] <= (r == 0) ? first_row[k]
                                       : first_row[k] + fine_t'(block_i.edges[k].step_y);
        end
        f1_step_x_q[k]  <= block_i.edges[k].step_x;
        f1_step_x3_q[k] <= block_i.edges[k].step_x3;
      end
    end
  end

  // ===========================================================================
  // Tile tests
  // ===========================================================================
  fine_t      [2:0][GROUP_COLS-1:0] column_offset;
  area_mask_t                       tested;
  area_mask_t                       mask;
  logic                             passed;
  fine_t                            value;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      column_offset[k][0] = '0;
      column_offset[k][1] = fine_t'(f1_step_x_q[k]);
      column_offset[k][2] = fine_t'(f1_step_x_q[k]) <<< 1;
      column_offset[k][3] = fine_t'(f1_step_x3_q[k]);
    end

    tested = '0;
    for (int r = 0; r < GROUP_ROWS; r++) begin
      for (int c = 0; c < GROUP_COLS; c++) begin
        passed = 1'b1;
        for (int k = 0; k < 3; k++) begin
          value  = f1_value_q[k][r] + column_offset[k][c];
          passed = passed && !value[FINE_W-1];
        end
        tested[(int'(f1_row_q)+r)*BLOCK_TILES+c] = passed;
      end
    end

    unique case (f1_kind_q)
      BLOCK_PART: mask = tested & f1_range_q;
      BLOCK_FULL: mask = f1_range_q;
      default:    mask = '0;
    endcase
  end

  assign mask_o.info = f1_info_q;
  assign mask_o.last = f1_last_q;
  assign mask_o.x    = f1_x_q;
  assign mask_o.y    = f1_y_q;
  assign mask_o.mask = mask;

  // Groups that found nothing are dropped unless they end the primitive
  assign mask_valid_o = f1_valid_q && !flush_i && (mask != '0 || f1_last_q);

  // ===========================================================================
  // Checks
  // ===========================================================================
  if (GROUP_ROWS > 2) begin : g_group_rows_check
    $error("tpz_walker_fine: at most two rows per group");
  end

  `TPZ_ASSERT(a_fine_room, mask_valid_o |-> queue_count_i < QUEUE_CNT_W'(QUEUE_DEPTH))
  `TPZ_ASSERT(a_fine_row_start, row_q != '0 |-> block_valid_i && block_i.kind == BLOCK_PART)
  `TPZ_ASSERT(a_fine_none_empty, f1_valid_q && f1_kind_q == BLOCK_NONE |-> f1_last_q)
  `TPZ_ASSERT_KNOWN(a_fine_mask_known, mask_o, mask_valid_o)

endmodule
