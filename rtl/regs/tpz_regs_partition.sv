// =============================================================================
// tpz_regs_partition.sv : tile shape and slice partition of a pass
// =============================================================================
module tpz_regs_partition
  import tpz_pkg::*;
(
  input  pass_desc_t desc_i,
  output partition_t part_o
);

  localparam int unsigned NUM_SHAPES = 5;
  localparam int unsigned ROW_W      = 12;

  // Tile width and height as powers of two, largest shape first
  localparam int unsigned SHAPE_W_LOG [NUM_SHAPES] = '{5, 5, 4, 4, 3};
  localparam int unsigned SHAPE_H_LOG [NUM_SHAPES] = '{5, 4, 4, 3, 3};

  logic [NUM_ATT-1:0][1:0]                      att_words;
  logic [NUM_SHAPES-1:0][NUM_ATT-1:0][ROW_W+4:0] att_rows;
  logic [NUM_SHAPES-1:0][NUM_ATT-1:0][SLICE_CNT_W:0] att_slices;
  logic [NUM_SHAPES-1:0][NUM_ATT:0][SLICE_CNT_W+3:0] att_prefix;
  logic [NUM_SHAPES-1:0]                        shape_fits;
  logic [$clog2(NUM_SHAPES)-1:0]                shape_sel;

  // Words per sample of each attachment
  always_comb begin
    for (int a = 0; a < MAX_TARGETS; a++) begin
      if (a >= int'(desc_i.num_targets) || desc_i.rt[a].fmt == FMT_NONE) begin
        att_words[a] = 2'd0;
      end else if (desc_i.rt[a].fmt == FMT_RGBA16F) begin
        att_words[a] = 2'd2;
      end else begin
        att_words[a] = 2'd1;
      end
    end
    att_words[MAX_TARGETS] = (desc_i.ds.fmt == DS_NONE) ? 2'd0 : 2'd1;
  end

  // Slices per attachment for every shape. Rows are quad groups times samples
  // times words, all powers of two, so the slice count is a shift with a
  // round-up to one slice.
  always_comb begin
    for (int s = 0; s < NUM_SHAPES; s++) begin
      att_prefix[s][0] = '0;
      for (int a = 0; a < NUM_ATT; a++) begin
        att_rows[s][a] = (ROW_W + 5)'((1 << (SHAPE_W_LOG[s] + SHAPE_H_LOG[s])) / LANES);
        att_rows[s][a] = att_rows[s][a] << desc_i.samples_log2;
        att_rows[s][a] = att_rows[s][a] << (att_words[a] == 2'd2);
        if (att_words[a] == 2'd0) begin
          att_slices[s][a] = '0;
        end else if (att_rows[s][a] <= (ROW_W + 5)'(SLICE_ROWS)) begin
          att_slices[s][a] = (SLICE_CNT_W + 1)'(1);
        end else begin
          att_slices[s][a] = (SLICE_CNT_W + 1)'(att_rows[s][a] >> $clog2(SLICE_ROWS));
        end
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

  // Partition
  logic [2:0]       width_log;
  logic [2:0]       height_log;
  logic [FRAME_W:0] frame_w_up;
  logic [FRAME_W:0] frame_h_up;

  always_comb begin
    unique case (shape_sel)
      3'd0:    {width_log, height_log} = {3'd5, 3'd5};
      3'd1:    {width_log, height_log} = {3'd5, 3'd4};
      3'd2:    {width_log, height_log} = {3'd4, 3'd4};
      3'd3:    {width_log, height_log} = {3'd4, 3'd3};
      default: {width_log, height_log} = {3'd3, 3'd3};
    endcase
    frame_w_up = (FRAME_W + 1)'(desc_i.width) + ((FRAME_W + 1)'(1) << width_log) - 1'b1;
    frame_h_up = (FRAME_W + 1)'(desc_i.height) + ((FRAME_W + 1)'(1) << height_log) - 1'b1;
  end

  // Slices of the chosen shape, selected by comparison so that no index
  // reaches past the last shape
  logic [NUM_ATT-1:0][SLICE_CNT_W:0]   sel_slices;
  logic [NUM_ATT:0][SLICE_CNT_W+3:0]   sel_prefix;

  always_comb begin
    sel_slices = '0;
    sel_prefix = '0;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      if (shape_sel == $clog2(NUM_SHAPES)'(s)) begin
        sel_slices = att_slices[s];
        sel_prefix = att_prefix[s];
      end
    end
  end

  always_comb begin
    part_o             = '0;
    part_o.shape       = tile_shape_e'(shape_sel);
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
  end

endmodule
