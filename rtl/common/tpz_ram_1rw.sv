// =============================================================================
// tpz_ram_1rw.sv : one-port RAM, one read or one write per clock
// =============================================================================
`include "tpz_assert.svh"

module tpz_ram_1rw #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
`ifdef TPZ_MACROS
    parameter bit MACROS = 1'b1,
`else
    parameter bit MACROS = 1'b0,
`endif
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned NUM_SHAPES = 2;

  // Shapes in order: fakeram7 256x256 and 2048x39
  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0:       shape_depth = 256;
      default: shape_depth = 2048;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0:       shape_width = 256;
      default: shape_width = 39;
    endcase
  endfunction

  // Footprint with the 2 um placement halo on each side, in thousandths of a
  // square micron
  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0:       shape_area = 3278000;
      default: shape_area = 4150698;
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

    logic [FULL_ADDR_W-1:0] addr_full;
    logic [      ROW_W-1:0] row_sel;
    logic [      ROW_W-1:0] rd_row_q;
    logic [     FULL_W-1:0] wr_data_full;
    logic [     FULL_W-1:0] rd_data_row  [2**ROW_W];

    assign addr_full    = FULL_ADDR_W'(addr_i);
    assign row_sel      = (ROWS > 1) ? addr_full[FULL_ADDR_W-1-:ROW_W] : '0;
    assign wr_data_full = FULL_W'(wr_data_i);

    // The row select follows the read data, which has no reset
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_row_q <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en_i && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] rd_data;

        assign rd_data_row[row][col*TILE_WIDTH+:TILE_WIDTH] = rd_data;

        if (SHAPE == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wr_data_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_data)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wr_data_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_data)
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
    // Read data appears one clock after the read and is held until the next
    // read. The array is cut into column slices of at most FLOP_MAX_BITS.
    localparam int unsigned SLICE_W = (FLOP_MAX_BITS / DEPTH > 0) ? FLOP_MAX_BITS / DEPTH : 1;
    localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int unsigned LOW = slice * SLICE_W;
      localparam int unsigned BITS = (WIDTH - LOW < SLICE_W) ? WIDTH - LOW : SLICE_W;

      logic [BITS-1:0] mem_q     [DEPTH];
      logic [BITS-1:0] rd_data_q;

      always_ff @(posedge clk_i) begin
        if (en_i && we_i) begin
          mem_q[addr_i] <= wr_data_i[LOW+:BITS];
        end
        if (en_i && !we_i) begin
          rd_data_q <= mem_q[addr_i];
        end
      end

      assign rd_data_o[LOW+:BITS] = rd_data_q;
    end

  end

  // Reset is not used by the array, only by the checks
  logic unused_reset;
  assign unused_reset = rst_ni;

  `TPZ_ASSERT(a_ram_1rw_addr_range, en_i |-> int'(addr_i) < DEPTH)

endmodule
