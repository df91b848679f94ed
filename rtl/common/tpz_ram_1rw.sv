// =============================================================================
// tpz_ram_1rw.sv : single-port RAM, read or write per clock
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
  localparam int unsigned NUM_SHAPES = 9;

  // Shapes in order: fakeram7 256x256, 64x256, 256x32, 256x34, 2048x39,
  // 128x64, 64x21, 64x25 and 64x28
  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0, 2, 3: shape_depth = 256;
      4:       shape_depth = 2048;
      5:       shape_depth = 128;
      default: shape_depth = 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0, 1:    shape_width = 256;
      2:       shape_width = 32;
      3:       shape_width = 34;
      4:       shape_width = 39;
      5:       shape_width = 64;
      6:       shape_width = 21;
      7:       shape_width = 25;
      default: shape_width = 28;
    endcase
  endfunction

  // Liberty cell area in thousandths of a square micron
  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0:       shape_area = 2751883;
      1:       shape_area = 1517411;
      2:       shape_area = 343985;
      3:       shape_area = 365484;
      4:       shape_area = 3353857;
      5:       shape_area = 343985;
      6:       shape_area = 56435;
      7:       shape_area = 67185;
      default: shape_area = 75247;
    endcase
  endfunction

  // Smallest total macro area over a grid of one shape
  function automatic int unsigned pick_shape(int unsigned width, int unsigned depth);
    longint unsigned best_area = '1;
    int unsigned     best = 0;
    for (int unsigned shape = 0; shape < NUM_SHAPES; shape++) begin
      int unsigned     rows = (depth + shape_depth(shape) - 1) / shape_depth(shape);
      int unsigned     cols = (width + shape_width(shape) - 1) / shape_width(shape);
      longint unsigned area = 64'(rows * cols) * shape_area(shape);
      if (area < best_area) begin
        best_area = area;
        best      = shape;
      end
    end
    pick_shape = best;
  endfunction

  if (MACROS && WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_macro

    // -------------------------------------------------------------------------
    // Macro grid
    // -------------------------------------------------------------------------
    localparam int unsigned SHAPE = pick_shape(WIDTH, DEPTH);
    localparam int unsigned TILE_DEPTH = shape_depth(SHAPE);
    localparam int unsigned TILE_WIDTH = shape_width(SHAPE);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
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

    // The row select follows the read data register, which has no reset
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_row_q <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en_i && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_ADDR_W-1:0] addr;
        logic [ TILE_WIDTH-1:0] wr_data;
        logic [ TILE_WIDTH-1:0] rd_data;

        assign addr = addr_full[TILE_ADDR_W-1:0];
        assign wr_data = wr_data_full[col*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_row[row][col*TILE_WIDTH+:TILE_WIDTH] = rd_data;

        case (SHAPE)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
          4: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wr_data),
                .rd_out (rd_data)
            );
          end
        endcase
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

    // A read returns data one clock after en_i with we_i low.
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wr_data_i;
      end
      if (en_i && !we_i) begin
        rd_data_q <= mem_q[addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end

  `TPZ_ASSERT(a_ram_addr_range, en_i |-> int'(addr_i) < DEPTH)

endmodule
