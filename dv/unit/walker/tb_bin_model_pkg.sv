// =============================================================================
// tb_bin_model_pkg.sv : binning reference model for the setup and walker tests
// =============================================================================
package tb_bin_model_pkg;

  import tpz_pkg::*;
  import tpz_bin_pkg::*;

  // ---------------------------------------------------------------------------
  // Pass settings seen by binning
  // ---------------------------------------------------------------------------
  typedef struct {
    int          width;
    int          height;
    bit          scissor_en;
    int          sx0;
    int          sx1;
    int          sy0;
    int          sy1;
    cull_mode_e  cull;
    tile_shape_e shape;
  } bin_cfg_t;

  function automatic int shape_w(tile_shape_e shape);
    case (shape)
      TILE_32X32, TILE_32X16: return 32;
      TILE_16X16, TILE_16X8:  return 16;
      default:                return 8;
    endcase
  endfunction

  function automatic int shape_h(tile_shape_e shape);
    case (shape)
      TILE_32X32:             return 32;
      TILE_32X16, TILE_16X16: return 16;
      default:                return 8;
    endcase
  endfunction

  function automatic int tiles_across(bin_cfg_t cfg);
    return (cfg.width + shape_w(cfg.shape) - 1) / shape_w(cfg.shape);
  endfunction

  function automatic int tiles_down(bin_cfg_t cfg);
    return (cfg.height + shape_h(cfg.shape) - 1) / shape_h(cfg.shape);
  endfunction

  // ---------------------------------------------------------------------------
  // Expected result of one input beat
  // ---------------------------------------------------------------------------
  typedef struct {
    bit     eop;
    bit     culled;
    int     ctx;
    int     seq;
    longint attr;
    int     tx0;
    int     tx1;
    int     ty0;
    int     ty1;
    longint a[3];
    longint b[3];
    longint xa[3];
    longint ya[3];
    int     tiles[$];
  } bin_prim_t;

  function automatic longint max2(longint p, longint q);
    return (p > q) ? p : q;
  endfunction

  function automatic longint min2(longint p, longint q);
    return (p < q) ? p : q;
  endfunction

  // Edge value at a point, in 2^-16 square pixel
  function automatic longint edge_at(bin_prim_t p, int k, longint big_x, longint big_y);
    return p.a[k] * (big_x - p.xa[k]) + p.b[k] * (big_y - p.ya[k]);
  endfunction

  // Value at the test corner of tile (tx, ty)
  function automatic longint corner_value(bin_prim_t p, int k, bin_cfg_t cfg, int tx, int ty);
    longint big_x, big_y;
    big_x = 256 * longint'(shape_w(cfg.shape)) * (tx + ((p.a[k] > 0) ? 1 : 0));
    big_y = 256 * longint'(shape_h(cfg.shape)) * (ty + ((p.b[k] > 0) ? 1 : 0));
    return edge_at(p, k, big_x, big_y);
  endfunction

  // Coordinates, area, culling, clip rectangle and bounding box, then the
  // corner test on every tile of the range, in row-major order
  function automatic bin_prim_t bin_model(tri_beat_t beat, int ctx, bin_cfg_t cfg, bit with_tiles);
    bin_prim_t p;
    longint x[3], y[3];
    longint area, sgn;
    longint cx0, cx1, cy0, cy1;
    longint px0, px1, py0, py1;
    int tw, th, across;

    p.eop    = beat.eop;
    p.culled = 1'b0;
    p.ctx    = ctx;
    p.seq    = int'(beat.seq);
    p.attr   = longint'(beat.attr);
    p.tx0    = 0;
    p.tx1    = 0;
    p.ty0    = 0;
    p.ty1    = 0;
    p.tiles.delete();
    if (beat.eop) begin
      return p;
    end

    for (int i = 0; i < 3; i++) begin
      x[i] = longint'($signed(beat.v[i].x));
      y[i] = longint'($signed(beat.v[i].y));
    end
    area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
    sgn  = (area < 0) ? -1 : 1;
    for (int k = 0; k < 3; k++) begin
      int va, vb;
      va      = (k + 1) % 3;
      vb      = (k + 2) % 3;
      p.a[k]  = sgn * (y[va] - y[vb]);
      p.b[k]  = sgn * (x[vb] - x[va]);
      p.xa[k] = x[va];
      p.ya[k] = y[va];
    end

    cx0 = 0;
    cx1 = cfg.width;
    cy0 = 0;
    cy1 = cfg.height;
    if (cfg.scissor_en) begin
      cx0 = max2(0, cfg.sx0);
      cx1 = min2(cfg.width, cfg.sx1);
      cy0 = max2(0, cfg.sy0);
      cy1 = min2(cfg.height, cfg.sy1);
    end
    px0 = max2(cx0, min2(x[0], min2(x[1], x[2])) >>> 8);
    px1 = min2(cx1 - 1, max2(x[0], max2(x[1], x[2])) >>> 8);
    py0 = max2(cy0, min2(y[0], min2(y[1], y[2])) >>> 8);
    py1 = min2(cy1 - 1, max2(y[0], max2(y[1], y[2])) >>> 8);

    if (area == 0 || (cfg.cull == CULL_CW && area > 0) || (cfg.cull == CULL_CCW && area < 0)
        || px0 > px1 || py0 > py1) begin
      p.culled = 1'b1;
      return p;
    end

    tw     = shape_w(cfg.shape);
    th     = shape_h(cfg.shape);
    across = tiles_across(cfg);
    p.tx0  = int'(px0 / tw);
    p.tx1  = int'(px1 / tw);
    p.ty0  = int'(py0 / th);
    p.ty1  = int'(py1 / th);
    // Corner values stepped across the range; each step is exact
    if (with_tiles) begin
      longint row_value[3];
      longint value[3];
      longint step_x[3];
      longint step_y[3];
      for (int k = 0; k < 3; k++) begin
        row_value[k] = corner_value(p, k, cfg, p.tx0, p.ty0);
        step_x[k]    = p.a[k] * 256 * tw;
        step_y[k]    = p.b[k] * 256 * th;
      end
      for (int ty = p.ty0; ty <= p.ty1; ty++) begin
        value = row_value;
        for (int tx = p.tx0; tx <= p.tx1; tx++) begin
          if (value[0] >= 0 && value[1] >= 0 && value[2] >= 0) begin
            p.tiles.push_back(ty * across + tx);
          end
          for (int k = 0; k < 3; k++) begin
            value[k] += step_x[k];
          end
        end
        for (int k = 0; k < 3; k++) begin
          row_value[k] += step_y[k];
        end
      end
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Setup output fields, as defined for walk_edge_t
  // ---------------------------------------------------------------------------
  typedef struct {
    longint start;
    longint step_x;
    longint step_y;
    longint step_x3;
    longint block_max;
    longint block_min;
  } walk_model_t;

  // The block offsets are taken from the four corners of the 4x4-tile block
  // at the first tile. Every corner difference is a multiple of 2^11.
  function automatic walk_model_t walk_model(bin_prim_t p, int k, bin_cfg_t cfg);
    walk_model_t w;
    longint corner, value, hi, lo;
    longint unit_x, unit_y;
    unit_x    = 256 * longint'(shape_w(cfg.shape));
    unit_y    = 256 * longint'(shape_h(cfg.shape));
    w.step_x  = (edge_at(p, k, unit_x, 0) - edge_at(p, k, 0, 0)) >>> STEP_SHIFT;
    w.step_y  = (edge_at(p, k, 0, unit_y) - edge_at(p, k, 0, 0)) >>> STEP_SHIFT;
    w.step_x3 = 3 * w.step_x;
    corner    = corner_value(p, k, cfg, p.tx0, p.ty0);
    w.start   = corner >>> STEP_SHIFT;
    hi        = corner;
    lo        = corner;
    for (int cx = 0; cx < 2; cx++) begin
      for (int cy = 0; cy < 2; cy++) begin
        value = edge_at(p, k, unit_x * (p.tx0 + 4 * cx), unit_y * (p.ty0 + 4 * cy));
        hi    = max2(hi, value);
        lo    = min2(lo, value);
      end
    end
    w.block_max = (hi - corner) >>> STEP_SHIFT;
    w.block_min = (lo - corner) >>> STEP_SHIFT;
    return w;
  endfunction

endpackage
