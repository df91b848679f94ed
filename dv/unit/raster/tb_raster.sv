// =============================================================================
// tb_raster.sv : rasterizer coverage, depth plane and throughput test
// =============================================================================
`timescale 1ns / 1ps

module tb_raster;

  import tpz_pkg::*;
  import tb_fp_model_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned HALVES = QUADS_PER_CLK;

  logic         clk;
  logic         rst_n;
  pass_desc_t   desc;
  partition_t   part;
  logic         prim_valid;
  logic         prim_ready;
  raster_prim_t prim;
  logic         quad_valid;
  logic         quad_ready;
  quad_beat_t   quad;

  int unsigned  passed;
  int unsigned  failed;
  int unsigned  cycles;
  int unsigned  ready_percent;

  tpz_raster u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .desc_i      (desc),
      .part_i      (part),
      .prim_valid_i(prim_valid),
      .prim_ready_o(prim_ready),
      .prim_i      (prim),
      .quad_valid_o(quad_valid),
      .quad_ready_i(quad_ready),
      .quad_o      (quad)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  int tile_w, tile_h, samples;
  int clip_x0, clip_x1, clip_y0, clip_y1;

  typedef struct {
    longint a[3];
    longint b[3];
    longint xa[3];
    longint ya[3];
    bit     inclusive[3];
    longint area;
  } model_edges_t;

  function automatic model_edges_t model_setup(raster_prim_t p);
    model_edges_t m;
    longint x[3], y[3];
    longint sgn;
    for (int i = 0; i < 3; i++) begin
      x[i] = longint'($signed(p.v[i].x));
      y[i] = longint'($signed(p.v[i].y));
    end
    m.area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
    sgn = (m.area < 0) ? -1 : 1;
    for (int k = 0; k < 3; k++) begin
      int va, vb;
      va = (k + 1) % 3;
      vb = (k + 2) % 3;
      m.a[k] = sgn * (y[va] - y[vb]);
      m.b[k] = sgn * (x[vb] - x[va]);
      m.xa[k] = x[va];
      m.ya[k] = y[va];
      m.inclusive[k] = (m.a[k] > 0) || (m.a[k] == 0 && m.b[k] > 0);
    end
    return m;
  endfunction

  function automatic bit model_covered(model_edges_t m, int px, int py, int s);
    longint sx, sy, e;
    if (m.area == 0) return 0;
    if (px < clip_x0 || px > clip_x1 || py < clip_y0 || py > clip_y1) return 0;
    sx = 256 * longint'(px) + 16 * longint'(desc.sample_pos[s].x);
    sy = 256 * longint'(py) + 16 * longint'(desc.sample_pos[s].y);
    for (int k = 0; k < 3; k++) begin
      e = m.a[k] * (sx - m.xa[k]) + m.b[k] * (sy - m.ya[k]);
      if (e < 0 || (e == 0 && !m.inclusive[k])) return 0;
    end
    return 1;
  endfunction

  function automatic bit [31:0] model_recip(bit [31:0] d);
    int unsigned index, entry;
    bit [31:0] y0, y1, y2;
    index = d[22:16];
    entry = ((1 << 19) + 257 + 2 * index) / (2 * (257 + 2 * index));
    y0 = {d[31], 8'(253 - int'(d[30:23])), 9'(entry - 512), 14'h0};
    y1 = model_mul(y0, model_add(32'h4000_0000, model_neg(model_mul(d, y0))));
    y2 = model_mul(y1, model_add(32'h4000_0000, model_neg(model_mul(d, y1))));
    return y2;
  endfunction

  function automatic depth_plane_t model_plane(raster_prim_t p, longint area);
    depth_plane_t plane;
    longint dx1, dy1, dx2, dy2;
    bit [31:0] dz1, dz2, na, nb, r;
    dx1 = longint'($signed(p.v[1].x)) - longint'($signed(p.v[0].x));
    dy1 = longint'($signed(p.v[1].y)) - longint'($signed(p.v[0].y));
    dx2 = longint'($signed(p.v[2].x)) - longint'($signed(p.v[0].x));
    dy2 = longint'($signed(p.v[2].y)) - longint'($signed(p.v[0].y));
    dz1 = model_add(p.v[1].z, model_neg(p.v[0].z));
    dz2 = model_add(p.v[2].z, model_neg(p.v[0].z));
    na = model_add(model_mul(dz1, model_i2f(dy2)), model_neg(model_mul(dz2, model_i2f(dy1))));
    nb = model_add(model_mul(dz2, model_i2f(dx1)), model_neg(model_mul(dz1, model_i2f(dx2))));
    r = model_recip(model_i2f(area));
    plane.z0 = p.v[0].z;
    plane.dzdx = model_mul(model_mul(na, r), 32'h4380_0000);
    plane.dzdy = model_mul(model_mul(nb, r), 32'h4380_0000);
    plane.x0 = p.v[0].x;
    plane.y0 = p.v[0].y;
    return plane;
  endfunction

  quad_beat_t expected_q[$];

  // Expected beats of one primitive, blocks in raster order over the tile
  task automatic model_prim(raster_prim_t p);
    model_edges_t m;
    depth_plane_t plane;
    quad_beat_t   beat;
    int tile_px, tile_py, block_w, blocks_x, blocks_y;
    longint min_x, max_x, min_y, max_y;
    if (p.tile_end) begin
      beat = '0;
      beat.valid[0] = 1'b1;
      beat.quad[0].tile_end = 1'b1;
      beat.quad[0].slot = p.slot;
      expected_q.push_back(beat);
      return;
    end
    m        = model_setup(p);
    plane    = model_plane(p, m.area);
    tile_px  = int'(p.tile_x) * tile_w;
    tile_py  = int'(p.tile_y) * tile_h;
    block_w  = 2 * HALVES;
    blocks_x = tile_w / block_w;
    blocks_y = tile_h / 2;
    min_x    = m.xa[0];
    max_x    = m.xa[0];
    min_y    = m.ya[0];
    max_y    = m.ya[0];
    for (int k = 1; k < 3; k++) begin
      if (m.xa[k] < min_x) min_x = m.xa[k];
      if (m.xa[k] > max_x) max_x = m.xa[k];
      if (m.ya[k] < min_y) min_y = m.ya[k];
      if (m.ya[k] > max_y) max_y = m.ya[k];
    end
    for (int by = 0; by < blocks_y; by++) begin
      // A pixel left of min_x >>> 8 or right of max_x >>> 8 holds no sample of the triangle
      if (tile_py + 2 * by + 1 < (min_y >>> 8) || tile_py + 2 * by > (max_y >>> 8)) continue;
      for (int bx = 0; bx < blocks_x; bx++) begin
        bit any;
        if (tile_px + block_w * bx + block_w - 1 < (min_x >>> 8)
            || tile_px + block_w * bx > (max_x >>> 8))
          continue;
        beat = '0;
        any  = 0;
        for (int h = 0; h < HALVES; h++) begin
          int qx;
          qx = HALVES * bx + h;
          for (int pix = 0; pix < 4; pix++) begin
            for (int s = 0; s < samples; s++) begin
              beat.quad[h].cov[pix][s] =
                  model_covered(m, tile_px + 2 * qx + pix % 2, tile_py + 2 * by + pix / 2, s);
            end
          end
          beat.valid[h] = (beat.quad[h].cov != '0);
          any |= beat.valid[h];
          beat.quad[h].slot      = p.slot;
          beat.quad[h].x         = FRAME_W'(tile_px + 2 * qx);
          beat.quad[h].y         = FRAME_W'(tile_py + 2 * by);
          beat.quad[h].pos       = QUAD_POS_W'(by * (tile_w / 2) + qx);
          beat.quad[h].back_face = desc.front_ccw ? (m.area > 0) : (m.area < 0);
          beat.quad[h].seq       = p.seq;
          beat.quad[h].attr      = p.attr;
          beat.quad[h].plane     = plane;
        end
        if (any) expected_q.push_back(beat);
      end
    end
  endtask

  // ===========================================================================
  // Monitor
  // ===========================================================================
  int mesh_count  [int];
  bit mesh_active;

  function automatic int sample_key(int x, int y, int s);
    return (y * 32768 + x) * 8 + s;
  endfunction

  task automatic compare_beat(quad_beat_t seen, quad_beat_t expected);
    bit match;
    match = (seen.valid == expected.valid);
    for (int h = 0; h < HALVES; h++) begin
      if (expected.valid[h]) begin
        match &= (seen.quad[h] == expected.quad[h]);
      end
    end
    if (match) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display(
            "FAIL beat at %0t: valid %b/%b clip x %0d..%0d y %0d..%0d tile %0dx%0d samples %0d",
            $time, seen.valid, expected.valid, clip_x0, clip_x1, clip_y0, clip_y1, tile_w, tile_h,
            samples);
        for (int h = 0; h < HALVES; h++) begin
          if (seen.valid[h] && !seen.quad[h].tile_end && sent_prims.exists(
                  int'(seen.quad[h].seq)
              )) begin
            raster_prim_t p;
            model_edges_t m;
            p = sent_prims[int'(seen.quad[h].seq)];
            m = model_setup(p);
            $display(
                "  primitive %0d: edge 0 from (%0d, %0d), 1 from (%0d, %0d), 2 from (%0d, %0d), area %0d",
                seen.quad[h].seq, m.xa[0], m.ya[0], m.xa[1], m.ya[1], m.xa[2], m.ya[2], m.area);
            for (int pix = 0; pix < 4; pix++) begin
              for (int smp = 0; smp < samples; smp++) begin
                longint sx, sy;
                sx = 256 * (longint'(seen.quad[h].x) + pix % 2) + 16 * longint'(desc.sample_pos[smp].x);
                sy = 256 * (longint'(seen.quad[h].y) + pix / 2) + 16 * longint'(desc.sample_pos[smp].y);
                $display("    pixel %0d sample %0d at (%0d, %0d): E %0d %0d %0d incl %b%b%b", pix,
                         smp, sx, sy, m.a[0] * (sx - m.xa[0]) + m.b[0] * (sy - m.ya[0]),
                         m.a[1] * (sx - m.xa[1]) + m.b[1] * (sy - m.ya[1]),
                         m.a[2] * (sx - m.xa[2]) + m.b[2] * (sy - m.ya[2]), m.inclusive[0],
                         m.inclusive[1], m.inclusive[2]);
              end
            end
          end
          $display("  half %0d seen     x %0d y %0d pos %0d end %b bf %b seq %0d cov %h z %h %h %h",
                   h, seen.quad[h].x, seen.quad[h].y, seen.quad[h].pos, seen.quad[h].tile_end,
                   seen.quad[h].back_face, seen.quad[h].seq, seen.quad[h].cov,
                   seen.quad[h].plane.z0, seen.quad[h].plane.dzdx, seen.quad[h].plane.dzdy);
          $display("  half %0d expected x %0d y %0d pos %0d end %b bf %b seq %0d cov %h z %h %h %h",
                   h, expected.quad[h].x, expected.quad[h].y, expected.quad[h].pos,
                   expected.quad[h].tile_end, expected.quad[h].back_face, expected.quad[h].seq,
                   expected.quad[h].cov, expected.quad[h].plane.z0, expected.quad[h].plane.dzdx,
                   expected.quad[h].plane.dzdy);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && quad_valid && quad_ready) begin
      if (expected_q.size() == 0) begin
        failed++;
        $display("FAIL unexpected beat at %0t", $time);
      end else begin
        compare_beat(quad, expected_q.pop_front());
      end
      if (mesh_active) begin
        for (int h = 0; h < HALVES; h++) begin
          if (quad.valid[h] && !quad.quad[h].tile_end) begin
            for (int pix = 0; pix < 4; pix++) begin
              for (int s = 0; s < MAX_SAMPLES; s++) begin
                if (quad.quad[h].cov[pix][s]) begin
                  mesh_count[sample_key(int'(quad.quad[h].x)+pix%2, int'(quad.quad[h].y)+pix/2, s)]
                      ++;
                end
              end
            end
          end
        end
      end
    end
  end

  // Random backpressure
  always @(posedge clk) begin
    quad_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  raster_prim_t send_q[$];
  int unsigned valid_percent;
  int unsigned accepted;

  // Primitives accepted again with the same three vertices
  int unsigned reuse_in_row;
  int unsigned reuse_interleaved;
  int unsigned reuse_after_four;
  string       recent_keys     [$];
  int          last_tile_x;
  int          last_tile_y;

  // The recent list holds distinct vertex sets, latest first, so the index of
  // a match is the number of other primitives seen since its last use.
  function automatic void count_reuse(raster_prim_t p);
    string key;
    int    index;
    if (p.tile_end) return;
    key   = $sformatf("%h", p.v);
    index = -1;
    foreach (recent_keys[i]) begin
      if (index < 0 && recent_keys[i] == key) index = i;
    end
    if (index == 0 && (int'(p.tile_x) != last_tile_x || int'(p.tile_y) != last_tile_y)) begin
      reuse_in_row++;
    end else if (index > 0) begin
      reuse_interleaved++;
      if (index >= 4) reuse_after_four++;
    end
    if (index >= 0) recent_keys.delete(index);
    recent_keys.push_front(key);
    if (recent_keys.size() > 16) void'(recent_keys.pop_back());
    last_tile_x = int'(p.tile_x);
    last_tile_y = int'(p.tile_y);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      prim_valid <= 1'b0;
      recent_keys.delete();
    end else begin
      if (prim_valid && prim_ready) begin
        accepted++;
        count_reuse(prim);
        void'(send_q.pop_front());
      end
      if ((!prim_valid || prim_ready)) begin
        if (send_q.size() > (prim_valid && prim_ready ? 0 : 0) && $urandom_range(
                0, 99
            ) < valid_percent) begin
          prim_valid <= 1'b1;
          prim       <= send_q[0];
        end else begin
          prim_valid <= 1'b0;
        end
      end
    end
  end

  function automatic bit [31:0] random_z();
    case ($urandom_range(
        0, 15
    ))
      0: return 32'h0000_0000;
      1: return 32'h3f80_0000;
      2: return $urandom();
      3: return 32'h8000_0000;
      default: return {1'b0, 8'($urandom_range(100, 126)), 23'($urandom())};
    endcase
  endfunction

  function automatic logic signed [COORD_W-1:0] coord(longint value);
    if (value > 64'sh7f_ffff) value = 64'sh7f_ffff;
    if (value < -64'sh80_0000) value = -64'sh80_0000;
    return COORD_W'(value);
  endfunction

  function automatic raster_prim_t random_triangle(int tile_x, int tile_y, bit [1:0] slot, int seq);
    raster_prim_t p;
    longint base_x, base_y, span;
    int mode;
    p        = '0;
    p.tile_x = TILE_COORD_W'(tile_x);
    p.tile_y = TILE_COORD_W'(tile_y);
    p.slot   = slot;
    p.seq    = SEQ_W'(seq);
    p.attr   = {$urandom(), 8'($urandom())};
    base_x   = 256 * longint'(tile_x * tile_w);
    base_y   = 256 * longint'(tile_y * tile_h);
    mode     = $urandom_range(0, 9);
    span     = (mode < 3) ? 256 * (tile_w + 8) : (mode < 5) ? 256 * 4 : 64'sh100_0000;
    for (int i = 0; i < 3; i++) begin
      longint x, y;
      x = base_x - 256 * 4 + longint'($urandom_range(0, 32'(span)));
      y = base_y - 256 * 4 + longint'($urandom_range(0, 32'(span)));
      if (mode >= 5 && mode < 7) begin
        x = x - (x % 16);
        y = y - (y % 16);
      end
      p.v[i].x = coord(x);
      p.v[i].y = coord(y);
      p.v[i].z = random_z();
    end
    case (mode)
      7: p.v[1].y = p.v[0].y;
      8: p.v[2].x = p.v[1].x;
      9: begin
        p.v[2].x = coord(2 * longint'($signed(p.v[1].x)) - longint'($signed(p.v[0].x)));
        p.v[2].y = coord(2 * longint'($signed(p.v[1].y)) - longint'($signed(p.v[0].y)));
      end
      default: ;
    endcase
    return p;
  endfunction

  raster_prim_t sent_prims[int];

  task automatic queue_prim(raster_prim_t p);
    if (!p.tile_end) sent_prims[int'(p.seq)] = p;
    send_q.push_back(p);
    model_prim(p);
  endtask

  task automatic queue_tile_end(int tile_x, int tile_y, bit [1:0] slot);
    raster_prim_t p;
    p          = '0;
    p.tile_end = 1'b1;
    p.tile_x   = TILE_COORD_W'(tile_x);
    p.tile_y   = TILE_COORD_W'(tile_y);
    p.slot     = slot;
    queue_prim(p);
  endtask

  task automatic wait_drained();
    int unsigned timeout;
    timeout = 0;
    while ((send_q.size() != 0 || expected_q.size() != 0) && timeout < 200000) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= 200000) begin
      failed++;
      $display("FAIL drain timed out: %0d to send, %0d expected", send_q.size(), expected_q.size());
      send_q.delete();
      expected_q.delete();
    end
    repeat (4) @(posedge clk);
  endtask

  // Jittered grid over the tile and a margin, every cell split in two
  // triangles of random winding. Every in-clip sample must be covered once.
  task automatic mesh_tile(int tile_x, int tile_y, bit [1:0] slot, ref int seq);
    longint spacing, jitter, origin_x, origin_y;
    int cells_x, cells_y;
    longint gx[int][int], gy[int][int];
    int tile_px, tile_py;
    spacing  = (longint'(1) << $urandom_range(7, 10));
    jitter   = spacing / 4;
    tile_px  = tile_x * tile_w;
    tile_py  = tile_y * tile_h;
    origin_x = 256 * longint'(tile_px) - 2 * spacing;
    origin_y = 256 * longint'(tile_py) - 2 * spacing;
    cells_x  = int'((256 * tile_w + 4 * spacing) / spacing) + 1;
    cells_y  = int'((256 * tile_h + 4 * spacing) / spacing) + 1;
    for (int j = 0; j <= cells_y; j++) begin
      for (int i = 0; i <= cells_x; i++) begin
        longint dx, dy;
        dx = longint'($urandom_range(0, 32'(2 * jitter))) - jitter;
        dy = longint'($urandom_range(0, 32'(2 * jitter))) - jitter;
        if ($urandom_range(0, 1) != 0) begin
          dx = dx - (dx % 16);
          dy = dy - (dy % 16);
        end
        gx[j][i] = origin_x + spacing * i + dx;
        gy[j][i] = origin_y + spacing * j + dy;
      end
    end
    mesh_count.delete();
    mesh_active = 1;
    for (int j = 0; j < cells_y; j++) begin
      for (int i = 0; i < cells_x; i++) begin
        longint cx[4], cy[4];
        int split[2][3];
        cx[0] = gx[j][i];
        cy[0] = gy[j][i];
        cx[1] = gx[j][i+1];
        cy[1] = gy[j][i+1];
        cx[2] = gx[j+1][i+1];
        cy[2] = gy[j+1][i+1];
        cx[3] = gx[j+1][i];
        cy[3] = gy[j+1][i];
        if ($urandom_range(0, 1) != 0) begin
          split = '{'{0, 1, 2}, '{0, 2, 3}};
        end else begin
          split = '{'{0, 1, 3}, '{1, 2, 3}};
        end
        for (int t = 0; t < 2; t++) begin
          raster_prim_t p;
          int rotate;
          bit reverse;
          p = '0;
          p.tile_x = TILE_COORD_W'(tile_x);
          p.tile_y = TILE_COORD_W'(tile_y);
          p.slot   = slot;
          p.seq    = SEQ_W'(seq++);
          p.attr   = ADDR_W'(seq);
          rotate   = $urandom_range(0, 2);
          reverse  = $urandom_range(0, 1);
          for (int v = 0; v < 3; v++) begin
            int corner;
            corner   = split[t][reverse?(rotate+3-v)%3 : (rotate+v)%3];
            p.v[v].x = coord(cx[corner]);
            p.v[v].y = coord(cy[corner]);
            p.v[v].z = random_z();
          end
          queue_prim(p);
        end
      end
    end
    queue_tile_end(tile_x, tile_y, slot);
    wait_drained();
    mesh_active = 0;
    for (int y = tile_py; y < tile_py + tile_h; y++) begin
      for (int x = tile_px; x < tile_px + tile_w; x++) begin
        for (int s = 0; s < samples; s++) begin
          int expected_count, seen_count;
          expected_count = (x >= clip_x0 && x <= clip_x1 && y >= clip_y0 && y <= clip_y1) ? 1 : 0;
          seen_count = mesh_count.exists(sample_key(x, y, s)) ? mesh_count[sample_key(x, y, s)] : 0;
          if (seen_count == expected_count) begin
            passed++;
          end else begin
            failed++;
            if (failed <= 10) begin
              $display("FAIL mesh sample (%0d, %0d) %0d covered %0d times, expected %0d", x, y, s,
                       seen_count, expected_count);
            end
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // One primitive over several tiles
  // ===========================================================================
  int unsigned directed_in_row;
  int unsigned directed_interleaved;
  int unsigned directed_after_four;
  int unsigned random_in_row;
  int unsigned random_interleaved;
  int unsigned random_after_four;

  function automatic raster_prim_t region_triangle(int tile_x, int tile_y, int span_x, int span_y,
                                                   int seq);
    raster_prim_t p;
    longint left, top, width, height;
    int mode;
    p      = '0;
    p.seq  = SEQ_W'(seq);
    p.attr = {$urandom(), 8'($urandom())};
    left   = 256 * (longint'(tile_x * tile_w) - 4);
    top    = 256 * (longint'(tile_y * tile_h) - 4);
    width  = 256 * longint'(span_x * tile_w + 8);
    height = 256 * longint'(span_y * tile_h + 8);
    mode   = $urandom_range(0, 9);
    for (int i = 0; i < 3; i++) begin
      longint x, y;
      x = left + longint'($urandom_range(0, 32'(width)));
      y = top + longint'($urandom_range(0, 32'(height)));
      case (mode)
        6: begin
          x = x - (x % 16);
          y = y - (y % 16);
        end
        7: begin
          x = left + longint'($urandom_range(0, 32'h0100_0000));
          y = top + longint'($urandom_range(0, 32'h0100_0000));
        end
        default: ;
      endcase
      p.v[i].x = coord(x);
      p.v[i].y = coord(y);
      p.v[i].z = random_z();
    end
    case (mode)
      8: p.v[2].x = p.v[0].x;
      9: begin
        p.v[2].x = coord(2 * longint'($signed(p.v[1].x)) - longint'($signed(p.v[0].x)));
        p.v[2].y = coord(2 * longint'($signed(p.v[1].y)) - longint'($signed(p.v[0].y)));
      end
      default: ;
    endcase
    return p;
  endfunction

  // Same triangle with one vertex field or the vertex order changed
  function automatic raster_prim_t near_twin(raster_prim_t p, int kind, int seq);
    raster_prim_t twin;
    twin      = p;
    twin.seq  = SEQ_W'(seq);
    twin.attr = {$urandom(), 8'($urandom())};
    case (kind)
      0: twin.v[0].z = p.v[0].z + 32'd1;
      1: twin.v[0].x = coord(longint'($signed(p.v[0].x)) + 1);
      2: twin.v[0].y = coord(longint'($signed(p.v[0].y)) + 1);
      3: twin.v[2].z = p.v[2].z ^ 32'h0010_0000;
      4: twin.v[1].x = coord(longint'($signed(p.v[1].x)) + 16);
      5: twin.v = {p.v[0], p.v[2], p.v[1]};
      6: twin.v = {p.v[1], p.v[2], p.v[0]};
      default: ;
    endcase
    return twin;
  endfunction

  task automatic queue_tile(int tile_x, int tile_y, bit [1:0] slot, raster_prim_t prims[$]);
    foreach (prims[i]) begin
      raster_prim_t p;
      p        = prims[i];
      p.tile_x = TILE_COORD_W'(tile_x);
      p.tile_y = TILE_COORD_W'(tile_y);
      p.slot   = slot;
      queue_prim(p);
    end
    queue_tile_end(tile_x, tile_y, slot);
  endtask

  // A large triangle A over a 2x2 tile region: A alone in every tile, A beside
  // other primitives (A B, A C, ...), A after five others in between, and A
  // beside near twins. A twin differs in one vertex field or in vertex order,
  // or keeps the vertices under another sequence number.
  task automatic reuse_directed(int tile_x, int tile_y, ref int seq);
    raster_prim_t big, other[5], twin[8];
    raster_prim_t list[$];
    int tx[4], ty[4];
    int unsigned in_row, interleaved, after_four;
    longint left, top, right, bottom;
    in_row      = reuse_in_row;
    interleaved = reuse_interleaved;
    after_four  = reuse_after_four;
    for (int t = 0; t < 4; t++) begin
      tx[t] = tile_x + t % 2;
      ty[t] = tile_y + t / 2;
    end
    left        = 256 * longint'(tile_x * tile_w);
    top         = 256 * longint'(tile_y * tile_h);
    right       = left + 256 * longint'(2 * tile_w);
    bottom      = top + 256 * longint'(2 * tile_h);
    big         = '0;
    big.seq     = SEQ_W'(seq++);
    big.attr    = ADDR_W'(40'h12_3456_789a);
    big.v[0].x  = coord(left - 256 * 2 + 37);
    big.v[0].y  = coord(top - 256 + 5);
    big.v[0].z  = 32'h3e80_0000;
    big.v[1].x  = coord(right + 256 * 3 - 91);
    big.v[1].y  = coord(top + (bottom - top) / 3 + 130);
    big.v[1].z  = 32'h3f40_0000;
    big.v[2].x  = coord(left + (right - left) / 3 - 7);
    big.v[2].y  = coord(bottom + 256 * 2 + 11);
    big.v[2].z  = 32'h3f00_1234;
    foreach (other[i]) other[i] = region_triangle(tile_x, tile_y, 2, 2, seq++);
    foreach (twin[i]) twin[i] = near_twin(big, i, seq++);

    // Alone, tile after tile
    foreach (tx[t]) queue_tile(tx[t], ty[t], 2'(t), '{big});

    // Interleaved with one other primitive per tile
    for (int visit = 0; visit < 8; visit++) begin
      queue_tile(tx[visit%4], ty[visit%4], 2'(visit), '{big, other[visit%5]});
    end

    // Five other primitives between two uses
    queue_tile(tx[0], ty[0], 2'd0, '{big});
    queue_tile(tx[1], ty[1], 2'd1, '{other[0], other[1], other[2], other[3], other[4]});
    queue_tile(tx[2], ty[2], 2'd2, '{big});

    // Near twins, four vertex sets at a time, then all together
    for (int t = 0; t < 2; t++) begin
      queue_tile(tx[t], ty[t], 2'(t), '{big, twin[0], twin[1], twin[7]});
    end
    for (int t = 2; t < 4; t++) begin
      queue_tile(tx[t], ty[t], 2'(t), '{twin[2], twin[3], twin[4], twin[5]});
    end
    list = '{big};
    foreach (twin[i]) list.push_back(twin[i]);
    queue_tile(tx[3], ty[3], 2'd3, list);

    // The last four vertex sets again, latest first. They missed within a few
    // clocks of each other, so each took its entry while an earlier plane on
    // the same entry could still be in flight.
    queue_tile(tx[0], ty[0], 2'd0, '{twin[7], twin[6], twin[5], twin[4]});
    queue_tile(tx[1], ty[1], 2'd1, '{twin[3], big});
    wait_drained();

    directed_in_row      += reuse_in_row - in_row;
    directed_interleaved += reuse_interleaved - interleaved;
    directed_after_four  += reuse_after_four - after_four;
  endtask

  // A pool of primitives over two to four tiles. Each tile takes a random
  // subset of the pool in pool order, and now and then a primitive of its own.
  // A tile can also start with the last pool primitive of the tile before.
  task automatic reuse_random(int tile_x, int tile_y, int span_x, int span_y, ref int seq);
    raster_prim_t pool[$];
    int unsigned in_row, interleaved, after_four;
    int pool_size, keep_percent, last;
    in_row       = reuse_in_row;
    interleaved  = reuse_interleaved;
    after_four   = reuse_after_four;
    pool_size    = $urandom_range(1, 7);
    keep_percent = $urandom_range(40, 100);
    for (int i = 0; i < pool_size; i++) begin
      if (i > 0 && $urandom_range(0, 3) == 0) begin
        pool.push_back(near_twin(pool[$urandom_range(0, i - 1)], $urandom_range(0, 7), seq++));
      end else begin
        pool.push_back(region_triangle(tile_x, tile_y, span_x, span_y, seq++));
      end
    end
    last = -1;
    for (int ty = tile_y; ty < tile_y + span_y; ty++) begin
      for (int tx = tile_x; tx < tile_x + span_x; tx++) begin
        raster_prim_t list[$];
        int first;
        first = 0;
        if (last >= 0 && $urandom_range(0, 2) == 0) begin
          list.push_back(pool[last]);
          first = last + 1;
        end
        for (int i = first; i < pool_size; i++) begin
          if ($urandom_range(0, 99) < keep_percent) list.push_back(pool[i]);
        end
        last = -1;
        foreach (pool[i]) begin
          if (list.size() != 0 && list[list.size()-1].seq == pool[i].seq) last = i;
        end
        if ($urandom_range(0, 3) == 0) begin
          list.push_back(region_triangle(tx, ty, 1, 1, seq++));
        end
        queue_tile(tx, ty, 2'($urandom()), list);
      end
    end
    wait_drained();
    random_in_row      += reuse_in_row - in_row;
    random_interleaved += reuse_interleaved - interleaved;
    random_after_four  += reuse_after_four - after_four;
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================
  task automatic configure(tile_shape_e shape, int samples_log2, int tile_x, int tile_y,
                           int span_x = 1, int span_y = 1);
    int width, height;
    case (shape)
      TILE_32X32: begin
        tile_w = 32;
        tile_h = 32;
      end
      TILE_32X16: begin
        tile_w = 32;
        tile_h = 16;
      end
      TILE_16X16: begin
        tile_w = 16;
        tile_h = 16;
      end
      TILE_16X8: begin
        tile_w = 16;
        tile_h = 8;
      end
      default: begin
        tile_w = 8;
        tile_h = 8;
      end
    endcase
    samples = 1 << samples_log2;
    width   = (tile_x + span_x - 1) * tile_w + $urandom_range(1, tile_w + 16);
    height  = (tile_y + span_y - 1) * tile_h + $urandom_range(1, tile_h + 16);
    if ($urandom_range(0, 2) == 0) begin
      width  = (tile_x + span_x) * tile_w;
      height = (tile_y + span_y) * tile_h;
    end
    if (width > 16384) width = 16384;
    if (height > 16384) height = 16384;
    desc              = '0;
    desc.width        = FRAME_W'(width);
    desc.height       = FRAME_W'(height);
    desc.samples_log2 = 2'(samples_log2);
    desc.front_ccw    = $urandom_range(0, 1);
    for (int s = 0; s < 8; s++) begin
      desc.sample_pos[s].x = 4'($urandom());
      desc.sample_pos[s].y = 4'($urandom());
    end
    if ($urandom_range(0, 3) == 0) begin
      desc.sample_pos[0].x = 4'd0;
      desc.sample_pos[0].y = 4'd0;
    end
    clip_x0 = 0;
    clip_y0 = 0;
    clip_x1 = width - 1;
    clip_y1 = height - 1;
    if ($urandom_range(0, 2) == 0) begin
      desc.scissor_en = 1'b1;
      desc.scissor_x0 = FRAME_W'(tile_x * tile_w + $urandom_range(0, tile_w / 2));
      desc.scissor_y0 = FRAME_W'(tile_y * tile_h + $urandom_range(0, tile_h / 2));
      desc.scissor_x1 = FRAME_W'(int'(desc.scissor_x0) + $urandom_range(0, span_x * tile_w + 8));
      desc.scissor_y1 = FRAME_W'(int'(desc.scissor_y0) + $urandom_range(0, span_y * tile_h + 8));
      clip_x0 = int'(desc.scissor_x0);
      clip_y0 = int'(desc.scissor_y0);
      if (int'(desc.scissor_x1) < width) clip_x1 = int'(desc.scissor_x1) - 1;
      if (int'(desc.scissor_y1) < height) clip_y1 = int'(desc.scissor_y1) - 1;
    end
    part = '0;
    part.shape = shape;
    part.tile_w = 6'(tile_w);
    part.tile_h = 6'(tile_h);
    part.tiles_x = TILE_COORD_W'((width + tile_w - 1) / tile_w);
    part.tiles_y = TILE_COORD_W'((height + tile_h - 1) / tile_h);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    static tile_shape_e shapes[5] = '{TILE_32X32, TILE_32X16, TILE_16X16, TILE_16X8, TILE_8X8};
    static int shape_widths[5] = '{32, 32, 16, 16, 8};
    int seq;
    int rounds;
    int unsigned start_cycle, prims;
    passed        = 0;
    failed        = 0;
    ready_percent = 100;
    valid_percent = 100;
    rounds        = 2;
    seq           = 0;
    void'($value$plusargs("rounds=%d", rounds));
    rst_n       = 1'b0;
    mesh_active = 0;
    configure(TILE_32X32, 0, 1, 1);
    repeat (4) @(posedge clk);
    #1;
    if (prim_ready !== 1'b0 || quad_valid !== 1'b0) begin
      failed++;
      $display("FAIL ready or valid high in reset");
    end
    rst_n = 1'b1;

    // Every tile shape and sample count, random triangles, then a mesh
    for (int round = 0; round < rounds; round++) begin
      foreach (shapes[i]) begin
        for (int samples_log2 = 0; samples_log2 <= MAX_SAMPLES_LOG; samples_log2++) begin
          int tile_x, tile_y;
          tile_x = $urandom_range(0, 5);
          tile_y = $urandom_range(0, 5);
          if ($urandom_range(0, 7) == 0) begin
            tile_x = 16384 / 32 - 1;
            tile_y = 0;
          end
          configure(shapes[i], samples_log2, tile_x, tile_y);
          ready_percent = $urandom_range(30, 100);
          valid_percent = $urandom_range(30, 100);
          for (int t = 0; t < 3; t++) begin
            bit [1:0] slot;
            slot = 2'($urandom());
            repeat ($urandom_range(
                0, 12
            )) begin
              queue_prim(random_triangle(tile_x, tile_y, slot, seq++));
            end
            queue_tile_end(tile_x, tile_y, slot);
          end
          wait_drained();
          mesh_tile(tile_x, tile_y, 2'($urandom()), seq);
        end
      end
    end

    // Primitives over several tiles, every tile shape and sample count
    for (int round = 0; round < rounds; round++) begin
      foreach (shapes[i]) begin
        for (int samples_log2 = 0; samples_log2 <= MAX_SAMPLES_LOG; samples_log2++) begin
          int tile_x, tile_y, span_x, span_y;
          span_x = $urandom_range(1, 3);
          span_y = (span_x == 1) ? $urandom_range(2, 3) : (span_x == 2) ? $urandom_range(1, 2) : 1;
          tile_x = $urandom_range(0, 5);
          tile_y = $urandom_range(0, 5);
          if ($urandom_range(0, 7) == 0) tile_x = 16384 / shape_widths[i] - span_x;
          configure(shapes[i], samples_log2, tile_x, tile_y, span_x, span_y);
          ready_percent = $urandom_range(30, 100);
          valid_percent = $urandom_range(30, 100);
          reuse_random(tile_x, tile_y, span_x, span_y, seq);
          if (round == 0 && samples_log2 == i % (MAX_SAMPLES_LOG + 1)) begin
            tile_x = $urandom_range(0, 5);
            tile_y = $urandom_range(0, 5);
            configure(shapes[i], samples_log2, tile_x, tile_y, 2, 2);
            ready_percent = $urandom_range(50, 100);
            valid_percent = 100;
            reuse_directed(tile_x, tile_y, seq);
          end
        end
      end
    end
    $display("tb_raster: same vertices in a row / interleaved / after four others:");
    $display("tb_raster:   directed %0d / %0d / %0d, random %0d / %0d / %0d", directed_in_row,
             directed_interleaved, directed_after_four, random_in_row, random_interleaved,
             random_after_four);
    if (directed_in_row == 0 || directed_interleaved == 0 || directed_after_four == 0) begin
      failed++;
      $display("FAIL directed scenario sent no primitive again over several tiles");
    end
    if (random_in_row == 0 || random_interleaved == 0) begin
      failed++;
      $display("FAIL random scenario sent no primitive again over several tiles");
    end

    // Reset in mid-traffic, then a clean tile right after it ends
    configure(TILE_16X16, 0, 1, 1);
    ready_percent = 70;
    valid_percent = 100;
    repeat (40) queue_prim(random_triangle(1, 1, 2'd1, seq++));
    repeat ($urandom_range(20, 60)) @(posedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      #1;
      if (prim_ready !== 1'b0 || quad_valid !== 1'b0) begin
        failed++;
        $display("FAIL ready or valid high in a reset under traffic");
      end
    end
    send_q.delete();
    expected_q.delete();
    rst_n = 1'b1;
    for (int t = 0; t < 2; t++) begin
      repeat (8) queue_prim(random_triangle(1, 1, 2'd1, seq++));
      queue_tile_end(1, 1, 2'd1);
    end
    wait_drained();

    // Throughput: one-quad triangles back to back with no backpressure
    configure(TILE_32X32, MAX_SAMPLES_LOG, 0, 0);
    desc.scissor_en = 1'b0;
    clip_x0 = 0;
    clip_y0 = 0;
    clip_x1 = int'(desc.width) - 1;
    clip_y1 = int'(desc.height) - 1;
    ready_percent = 100;
    valid_percent = 100;
    repeat (10) @(posedge clk);
    prims = 400;
    for (int i = 0; i < prims; i++) begin
      raster_prim_t p;
      int qx, qy;
      p = '0;
      qx = i % 16;
      qy = (i / 16) % 16;
      p.seq = SEQ_W'(seq++);
      p.v[0].x = coord(256 * (2 * qx) + 8);
      p.v[0].y = coord(256 * (2 * qy) + 8);
      p.v[1].x = coord(256 * (2 * qx + 2) - 8);
      p.v[1].y = coord(256 * (2 * qy) + 8);
      p.v[2].x = coord(256 * (2 * qx) + 8);
      p.v[2].y = coord(256 * (2 * qy + 2) - 8);
      queue_prim(p);
    end
    queue_tile_end(0, 0, 2'd0);
    start_cycle = cycles;
    wait_drained();
    $display("tb_raster: %0d one-quad triangles in %0d clocks, including the pipeline fill", prims,
             cycles - start_cycle - 4);
    if (cycles - start_cycle - 4 > prims + 120) begin
      failed++;
      $display("FAIL throughput below one triangle per clock");
    end

    $display("tb_raster: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("tb_raster failed");
    $finish;
  end

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================
  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("tb_raster: %0d passed, %0d failed", passed, failed + 1);
      $error("tb_raster watchdog expired");
      $finish;
    end
  end

endmodule
