// =============================================================================
// tpz_regs_partition.sv : tile shape and slice partition of a pass
// =============================================================================
`include "tpz_assert.svh"

module tpz_regs_partition
  import tpz_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  // The same descriptor one clock ahead, from which the shape is chosen
  input  pass_desc_t shape_desc_i,
  input  pass_desc_t desc_i,
  output partition_t part_o
);

  localparam int unsigned NUM_SHAPES = 5;
  localparam int unsigned ROW_W      = 12;

  // Tile width and height as powers of two, largest shape first
  localparam int unsigned SHAPE_W_LOG [NUM_SHAPES] = '{5, 5, 4, 4, 3};
  localparam int unsigned SHAPE_H_LOG [NUM_SHAPES] = '{5, 4, 4, 3, 3};

  logic [NUM_ATT-1:0][1:0]                      att_words;
  logic [NUM_ATT-1:0][1:0]                      shape_words;
  logic [NUM_SHAPES-1:0][NUM_ATT-1:0][SLICE_CNT_W:0] att_slices;
  logic [NUM_SHAPES-1:0][NUM_ATT:0][SLICE_CNT_W+3:0] att_prefix;
  logic [NUM_SHAPES-1:0]                        shape_fits;
  logic [$clog2(NUM_SHAPES)-1:0]                shape_sel;
  logic [$clog2(NUM_SHAPES)-1:0]                shape_q;

  // Words per sample of each attachment
  function automatic logic [NUM_ATT-1:0][1:0] words_of(pass_desc_t desc);
    logic [NUM_ATT-1:0][1:0] words;
    for (int a = 0; a < MAX_TARGETS; a++) begin
      if (a >= int'(desc.num_targets) || desc.rt[a].fmt == FMT_NONE) begin
        words[a] = 2'd0;
      end else if (desc.rt[a].fmt == FMT_RGBA16F) begin
        words[a] = 2'd2;
      end else begin
        words[a] = 2'd1;
      end
    end
    words[MAX_TARGETS] = (desc.ds.fmt == DS_NONE) ? 2'd0 : 2'd1;
    words_of = words;
  endfunction

  assign shape_words = words_of(shape_desc_i);
  assign att_words   = words_of(desc_i);

  // Slices of one attachment in one shape. Rows are quad groups times samples
  // times words, all powers of two, so the slice count is a shift with a
  // round-up to one slice.
  function automatic logic [SLICE_CNT_W:0] slices_of(int unsigned area_log, logic [1:0] samples_log2,
                                                     logic [1:0] words);
    logic [ROW_W+4:0] rows;
    logic [SLICE_CNT_W:0] slices;
    rows = (ROW_W + 5)'((1 << area_log) >> $clog2(LANES));
    rows = rows << samples_log2;
    rows = rows << (words == 2'd2);
    if (words == 2'd0) begin
      slices = '0;
    end else if (rows <= (ROW_W + 5)'(SLICE_ROWS)) begin
      slices = (SLICE_CNT_W + 1)'(1);
    end else begin
      slices = (SLICE_CNT_W + 1)'(rows >> $clog2(SLICE_ROWS));
    end
    slices_of = slices;
  endfunction

  // First clock: the slices of every shape and the largest shape that fits
  always_comb begin
    for (int s = 0; s < NUM_SHAPES; s++) begin
      att_prefix[s][0] = '0;
      for (int a = 0; a < NUM_ATT; a++) begin
        att_slices[s][a] = slices_of(SHAPE_W_LOG[s] + SHAPE_H_LOG[s], shape_desc_i.samples_log2,
                                     shape_words[a]);
        att_prefix[s][a+1] = att_prefix[s][a] + (SLICE_CNT_W + 4)'(att_slices[s][a]);
      end
      shape_fits[s] = (att_prefix[s][NUM_ATT] <= (SLICE_CNT_W + 4)'(SLICES_PER_BANK));
    end
  end

  // Largest shape that fits one bank; 8x8 always fits a legal pass
  always_comb begin
    shape_sel = $clog2(NUM_SHAPES)'(NUM_SHAPES - 1);
    for (int s = NUM_SHAPES - 1; s >= 0; s--) begin
      if (shape_fits[s]) begin
        shape_sel = $clog2(NUM_SHAPES)'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shape_q <= '0;
    end else begin
      shape_q <= shape_sel;
    end
  end

`ifndef SYNTHESIS
  // Descriptor the registered shape was chosen from, for the checks
  pass_desc_t shape_desc_q;

  always_ff @(posedge clk_i) begin
    shape_desc_q <= shape_desc_i;
  end
`endif

  // Second clock: the partition of the chosen shape

  // Partition
  logic [2:0]       width_log;
  logic [2:0]       height_log;
  logic [FRAME_W:0] frame_w_up;
  logic [FRAME_W:0] frame_h_up;

  always_comb begin
    unique case (shape_q)
      3'd0:    {width_log, height_log} = {3'd5, 3'd5};
      3'd1:    {width_log, height_log} = {3'd5, 3'd4};
      3'd2:    {width_log, height_log} = {3'd4, 3'd4};
      3'd3:    {width_log, height_log} = {3'd4, 3'd3};
      default: {width_log, height_log} = {3'd3, 3'd3};
    endcase
    frame_w_up = (FRAME_W + 1)'(desc_i.width) + ((FRAME_W + 1)'(1) << width_log) - 1'b1;
    frame_h_up = (FRAME_W + 1)'(desc_i.height) + ((FRAME_W + 1)'(1) << height_log) - 1'b1;
  end

  logic [NUM_ATT-1:0][SLICE_CNT_W:0]   sel_slices;
  logic [NUM_ATT:0][SLICE_CNT_W+3:0]   sel_prefix;

  always_comb begin
    sel_prefix = '0;
    for (int a = 0; a < NUM_ATT; a++) begin
      sel_slices[a]   = slices_of(int'(width_log) + int'(height_log), desc_i.samples_log2,
                                  att_words[a]);
      sel_prefix[a+1] = sel_prefix[a] + (SLICE_CNT_W + 4)'(sel_slices[a]);
    end
  end

  always_comb begin
    part_o             = '0;
    part_o.shape       = tile_shape_e'(shape_q);
    part_o.tile_w      = 6'(1) << width_log;
    part_o.tile_h      = 6'(1) << height_log;
    part_o.tiles_x     = (TILE_COORD_W + 1)'(frame_w_up >> width_log);
    part_o.tiles_y     = (TILE_COORD_W + 1)'(frame_h_up >> height_log);
    part_o.slot_slices = SLICE_CNT_W'(sel_prefix[NUM_ATT]);
    part_o.num_slots   = (sel_prefix[NUM_ATT] <= (SLICE_CNT_W + 4)'(SLICES_PER_BANK / 2))
                         ? 3'd4 : 3'd2;
    for (int a = 0; a < NUM_ATT; a++) begin
      part_o.att_base[a]   = SLICE_CNT_W'(sel_prefix[a]);
      part_o.att_slices[a] = SLICE_CNT_W'(sel_slices[a]);
    end

    // Immediate checks at the end of the block that forms the result, made
    // only while the registered shape is that of the descriptor at desc_i
`ifndef SYNTHESIS
    begin : checks
      logic checks_on;
      logic fits;

      checks_on = !$isunknown(desc_i) && desc_i == shape_desc_q;
      fits      = sel_prefix[NUM_ATT] <= (SLICE_CNT_W + 4)'(SLICES_PER_BANK);

      // The largest shape that fits is taken, and only 8x8 may not fit
      for (int s = 0; s < NUM_SHAPES; s++) begin
        `TPZ_CHECK(a_part_largest, !checks_on || s >= int'(shape_sel) || !shape_fits[s])
      end
      `TPZ_CHECK(a_part_fits, !checks_on || fits || shape_q == $clog2(NUM_SHAPES)'(NUM_SHAPES - 1))

      // Attachments lie back to back in the slot, and the slots in the banks
      for (int a = 0; a < NUM_ATT; a++) begin
        `TPZ_CHECK(a_part_packed, !checks_on
                   || sel_prefix[a+1] == sel_prefix[a] + (SLICE_CNT_W + 4)'(sel_slices[a]))
      end
      `TPZ_CHECK(a_part_slots, !checks_on || !fits
                 || int'(part_o.num_slots) * int'(sel_prefix[NUM_ATT]) <= 2 * int'(SLICES_PER_BANK))

      // The tiles cover the frame with less than one tile to spare
      `TPZ_CHECK(a_part_cover_x, !checks_on || desc_i.width == '0
                 || ((int'(part_o.tiles_x) << width_log) >= int'(desc_i.width)
                     && ((int'(part_o.tiles_x) - 1) << width_log) < int'(desc_i.width)))
      `TPZ_CHECK(a_part_cover_y, !checks_on || desc_i.height == '0
                 || ((int'(part_o.tiles_y) << height_log) >= int'(desc_i.height)
                     && ((int'(part_o.tiles_y) - 1) << height_log) < int'(desc_i.height)))
    end
`endif
  end

endmodule
