// =============================================================================
// tpz_ram_1r1w.sv : one-read one-write RAM with bit write mask
// =============================================================================
`include "tpz_assert.svh"

module tpz_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
`ifdef TPZ_MACROS
    parameter bit MACROS = 1'b1,
`else
    parameter bit MACROS = 1'b0,
`endif
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic [ WIDTH-1:0] wr_mask_i
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned NUM_SHAPES = 2;

  // Shapes in order: fakeregfile 64x64 and 32x46. The 128x64 register file
  // is not used because its M4 supply stripes start 0.048 um from its pin
  // column, and the router could not reach those pins in layout.
  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0:       shape_depth = 64;
      default: shape_depth = 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0:       shape_width = 64;
      default: shape_width = 46;
    endcase
  endfunction

  // Footprint with the 2 um placement halo on each side, in thousandths of a
  // square micron. The halo is counted because a grid of many small macros
  // costs more floorplan than its cell area shows.
  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0:       shape_area = 395520;
      default: shape_area = 209664;
    endcase
  endfunction

  // Flop storage with its write enable and its share of the read select
  localparam longint unsigned FLOP_BIT_AREA = 600;

  function automatic longint unsigned grid_area(int unsigned shape, int unsigned width,
                                                int unsigned depth);
    int unsigned rows = (depth + shape_depth(shape) - 1) / shape_depth(shape);
    int unsigned cols = (width + shape_width(shape) - 1) / shape_width(shape);
    grid_area = 64'(rows * cols) * shape_area(shape);
  endfunction

  // Smallest total macro area over a grid of one shape
  function automatic int unsigned pick_shape(int unsigned width, int unsigned depth);
    longint unsigned best_area = '1;
    int unsigned     best = 0;
    for (int unsigned shape = 0; shape < NUM_SHAPES; shape++) begin
      if (grid_area(shape, width, depth) < best_area) begin
        best_area = grid_area(shape, width, depth);
        best      = shape;
      end
    end
    pick_shape = best;
  endfunction

  // Macro grid
  localparam int unsigned SHAPE = pick_shape(WIDTH, DEPTH);
  localparam int unsigned TILE_DEPTH = shape_depth(SHAPE);
  localparam int unsigned TILE_WIDTH = shape_width(SHAPE);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;

  // A shallow array of wide words, such as a queue of a few descriptors, is
  // smaller in flops than in a grid of macros that are mostly empty
  localparam longint unsigned MACRO_AREA = grid_area(SHAPE, WIDTH, DEPTH);
  localparam longint unsigned FLOP_AREA = 64'(WIDTH) * 64'(DEPTH) * FLOP_BIT_AREA;
  localparam bit USE_MACROS = MACROS && (WIDTH * DEPTH > FLOP_MAX_BITS) && (MACRO_AREA < FLOP_AREA);

  if (USE_MACROS) begin : g_macro

    // -------------------------------------------------------------------------
    // Macro instances
    // -------------------------------------------------------------------------
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned FULL_W = COLS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] rd_addr_full;
    logic [FULL_ADDR_W-1:0] wr_addr_full;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row_q;
    logic [     FULL_W-1:0] wr_data_full;
    logic [     FULL_W-1:0] wr_mask_full;
    logic [     FULL_W-1:0] rd_data_row  [2**ROW_W];

    assign rd_addr_full = FULL_ADDR_W'(rd_addr_i);
    assign wr_addr_full = FULL_ADDR_W'(wr_addr_i);
    assign rd_row       = (ROWS > 1) ? rd_addr_full[FULL_ADDR_W-1-:ROW_W] : '0;
    assign wr_row       = (ROWS > 1) ? wr_addr_full[FULL_ADDR_W-1-:ROW_W] : '0;
    assign wr_data_full = FULL_W'(wr_data_i);
    assign wr_mask_full = FULL_W'(wr_mask_i);

    // The row select follows the read data register, which has no reset
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en_i && (rd_row == ROW_W'(row));
      assign row_wr_en = wr_en_i && (wr_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_ADDR_W-1:0] rd_addr;
        logic [TILE_ADDR_W-1:0] wr_addr;
        logic [ TILE_WIDTH-1:0] wr_data;
        logic [ TILE_WIDTH-1:0] wr_mask;
        logic [ TILE_WIDTH-1:0] rd_data;

        assign rd_addr = rd_addr_full[TILE_ADDR_W-1:0];
        assign wr_addr = wr_addr_full[TILE_ADDR_W-1:0];
        assign wr_data = wr_data_full[col*TILE_WIDTH+:TILE_WIDTH];
        assign wr_mask = wr_mask_full[col*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_row[row][col*TILE_WIDTH+:TILE_WIDTH] = rd_data;

        if (SHAPE == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_addr),
              .waddr_in (wr_addr),
              .wdata_in (wr_data),
              .wmask_in (wr_mask),
              .rdata_out(rd_data)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_addr),
              .waddr_in (wr_addr),
              .wdata_in (wr_data),
              .wmask_in (wr_mask),
              .rdata_out(rd_data)
          );
        end
      end
    end

    // Rows past the last macro read as zero, so the select never leaves the array
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_spare_row
      assign rd_data_row[row] = '0;
    end

    assign rd_data_o = rd_data_row[rd_row_q][WIDTH-1:0];

  end else begin : g_flop

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    // Read data appears one clock after rd_en_i. A read of the address being
    // written in the same clock returns the old contents. The array is cut
    // into column slices of at most FLOP_MAX_BITS, the largest array that
    // synthesis builds from flops.
    localparam int unsigned SLICE_W = (FLOP_MAX_BITS / DEPTH > 0) ? FLOP_MAX_BITS / DEPTH : 1;
    localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int unsigned LOW = slice * SLICE_W;
      localparam int unsigned BITS = (WIDTH - LOW < SLICE_W) ? WIDTH - LOW : SLICE_W;

      logic [BITS-1:0] mem_q     [DEPTH];
      logic [BITS-1:0] rd_data_q;

      always_ff @(posedge clk_i) begin
        if (wr_en_i) begin
          mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i[LOW+:BITS])
                            | (wr_data_i[LOW+:BITS] & wr_mask_i[LOW+:BITS]);
        end
        if (rd_en_i) begin
          rd_data_q <= mem_q[rd_addr_i];
        end
      end

      assign rd_data_o[LOW+:BITS] = rd_data_q;
    end

  end

  `TPZ_ASSERT(a_ram_rd_addr_range, rd_en_i |-> int'(rd_addr_i) < DEPTH)
  `TPZ_ASSERT(a_ram_wr_addr_range, wr_en_i |-> int'(wr_addr_i) < DEPTH)

endmodule
