// =============================================================================
// tpz_blend_pkg.sv : types and latencies private to blend
// =============================================================================
package tpz_blend_pkg;

  import tpz_pkg::*;
  import tpz_fp_pkg::*;

  // ---------------------------------------------------------------------------
  // Latencies in clocks
  // ---------------------------------------------------------------------------
  localparam int unsigned CONV_LAT = 3;  // tpz_conv_from_f32
  localparam int unsigned LANE_LAT = FP_ADD_LAT + 1 + FP_MUL_LAT + FP_ADD_LAT;
  localparam int unsigned BL_DST_STAGE = TB_RD_LAT + 1;  // converted destination
  localparam int unsigned BL_RES_STAGE = BL_DST_STAGE + LANE_LAT;
  localparam int unsigned BL_WR_STAGE = BL_RES_STAGE + CONV_LAT;
  // An RGBA16F high word is written one clock after its operation
  localparam int unsigned BL_SCORE = BL_WR_STAGE + 1;

  localparam int unsigned BL_ROW_W = 13;

  localparam logic [31:0] FP_NEG_ZERO = 32'h8000_0000;

  // ---------------------------------------------------------------------------
  // One tile-buffer row operation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                read;      // destination is read
    logic                                write;     // rows are written
    logic                                compute;   // lanes start on this operation
    logic                                high;      // RGBA16F high word of a sample
    color_fmt_e                          fmt;
    logic [TARGET_W-1:0]                 target;
    logic [3:0]                          channels;
    logic [SLICE_IDX_W-1:0]              slice;
    logic [SLICE_ADDR_W-1:0]             addr;
    logic [LANES-1:0]                    lanes;
    logic [QUADS_PER_CLK-1:0]            wb;
    logic [QUADS_PER_CLK-1:0][TAG_W-1:0] wb_tag;
  } blend_op_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Bits of one 64-bit sample that the enabled channels cover
  function automatic logic [63:0] channel_bits(color_fmt_e fmt, logic [3:0] channels);
    logic [63:0] bits;
    bits = '0;
    unique case (fmt)
      FMT_RGBA8: begin
        for (int c = 0; c < 4; c++) begin
          bits[c*8+:8] = {8{channels[c]}};
        end
      end
      FMT_RGB10A2: begin
        for (int c = 0; c < 3; c++) begin
          bits[c*10+:10] = {10{channels[c]}};
        end
        bits[31:30] = {2{channels[3]}};
      end
      FMT_RGBA16F: begin
        for (int c = 0; c < 4; c++) begin
          bits[c*16+:16] = {16{channels[c]}};
        end
      end
      FMT_R32F: begin
        bits[31:0] = {32{channels[0]}};
      end
      default: begin
        bits = '0;
      end
    endcase
    channel_bits = bits;
  endfunction

endpackage
