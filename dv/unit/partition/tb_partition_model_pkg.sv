// =============================================================================
// tb_partition_model_pkg.sv : reference model of tile shape and slices
// =============================================================================
package tb_partition_model_pkg;

  import tpz_pkg::*;

  localparam int unsigned NUM_SHAPES = 5;

  typedef struct {
    bit          fits;
    tile_shape_e shape;
    int unsigned tile_w;
    int unsigned tile_h;
    int unsigned tiles_x;
    int unsigned tiles_y;
    int unsigned num_slots;
    int unsigned slot_slices;
    bit          att_used  [NUM_ATT];
    int unsigned att_base  [NUM_ATT];
    int unsigned att_slices[NUM_ATT];
  } part_model_t;

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0, 1:    return 32;
      2, 3:    return 16;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned shape_height(int unsigned shape);
    case (shape)
      0:       return 32;
      1, 2:    return 16;
      3:       return 8;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // 32-bit words per sample of each attachment, zero when it is absent
  function automatic int unsigned att_words(pass_desc_t desc, int unsigned a);
    if (a < MAX_TARGETS) begin
      if (a >= desc.num_targets) return 0;
      case (desc.rt[a].fmt)
        FMT_RGBA16F:                       return 2;
        FMT_RGBA8, FMT_RGB10A2, FMT_R32F:  return 1;
        default:                           return 0;
      endcase
    end
    return desc.ds.fmt == DS_NONE ? 0 : 1;
  endfunction

  // Largest shape whose attachments, in whole slices, fit one bank
  function automatic part_model_t partition_model(pass_desc_t desc);
    /* verilator no_inline_task */
    part_model_t model;
    int unsigned samples = 1 << desc.samples_log2;

    model.fits        = 1'b0;
    model.shape       = TILE_8X8;
    model.tile_w      = 8;
    model.tile_h      = 8;
    model.slot_slices = 0;
    for (int unsigned shape = 0; shape < NUM_SHAPES && !model.fits; shape++) begin
      int unsigned groups = shape_width(shape) * shape_height(shape) / LANES;
      int unsigned total  = 0;
      for (int unsigned a = 0; a < NUM_ATT; a++) begin
        int unsigned rows = groups * samples * att_words(desc, a);
        model.att_used[a]   = rows != 0;
        model.att_base[a]   = total;
        model.att_slices[a] = ceil_div(rows, SLICE_ROWS);
        total += model.att_slices[a];
      end
      if (total <= SLICES_PER_BANK) begin
        model.fits        = 1'b1;
        model.shape       = tile_shape_e'(shape);
        model.tile_w      = shape_width(shape);
        model.tile_h      = shape_height(shape);
        model.slot_slices = total;
      end
    end

    if (!model.fits)
      foreach (model.att_slices[a]) model.slot_slices += model.att_slices[a];

    model.tiles_x   = ceil_div(desc.width, model.tile_w);
    model.tiles_y   = ceil_div(desc.height, model.tile_h);
    model.num_slots = 2 * model.slot_slices <= SLICES_PER_BANK ? 4 : 2;
    return model;
  endfunction

  // Empty when the design's partition matches the model. The base of an
  // absent attachment is not specified and is not compared.
  function automatic string partition_diff(partition_t part, part_model_t model);
    /* verilator no_inline_task */
    string diff = "";

    if (part.shape != model.shape)
      diff = {diff, $sformatf(" shape %0d/%0d", part.shape, model.shape)};
    if (part.tile_w != model.tile_w)
      diff = {diff, $sformatf(" tile_w %0d/%0d", part.tile_w, model.tile_w)};
    if (part.tile_h != model.tile_h)
      diff = {diff, $sformatf(" tile_h %0d/%0d", part.tile_h, model.tile_h)};
    if (part.tiles_x != model.tiles_x)
      diff = {diff, $sformatf(" tiles_x %0d/%0d", part.tiles_x, model.tiles_x)};
    if (part.tiles_y != model.tiles_y)
      diff = {diff, $sformatf(" tiles_y %0d/%0d", part.tiles_y, model.tiles_y)};
    if (part.num_slots != model.num_slots)
      diff = {diff, $sformatf(" num_slots %0d/%0d", part.num_slots, model.num_slots)};
    if (part.slot_slices != model.slot_slices)
      diff = {diff, $sformatf(" slot_slices %0d/%0d", part.slot_slices, model.slot_slices)};
    for (int unsigned a = 0; a < NUM_ATT; a++) begin
      if (part.att_slices[a] != model.att_slices[a])
        diff = {diff, $sformatf(" att_slices[%0d] %0d/%0d", a, part.att_slices[a],
                                model.att_slices[a])};
      if (model.att_used[a] && part.att_base[a] != model.att_base[a])
        diff = {diff, $sformatf(" att_base[%0d] %0d/%0d", a, part.att_base[a],
                                model.att_base[a])};
    end
    return diff;
  endfunction

endpackage
