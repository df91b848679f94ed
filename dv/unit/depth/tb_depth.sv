// =============================================================================
// tb_depth.sv : depth and stencil unit test
// =============================================================================
`timescale 1ns / 1ps

module tb_depth;

  import tpz_pkg::*;
  import tb_fp_model_pkg::*;

  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned HALVES = QUADS_PER_CLK;
  localparam int unsigned TILE_W = 16;
  localparam int unsigned TILE_H = 16;

  logic       clk;
  logic       rst_n;
  pass_desc_t desc;
  partition_t part;
  logic quad_valid, quad_ready;
  quad_beat_t quad_in;
  logic issue_valid, issue_ready;
  quad_beat_t issue;
  logic retire_valid, retire_ready;
  retire_beat_t retire_in;
  logic blend_valid, blend_ready;
  retire_beat_t blend;
  logic rd_valid, wr_valid;
  tb_rd_t                    rd;
  tb_wr_t                    wr;
  logic        [SLICE_W-1:0] rd_data;

  logic                      job_valid;
  tile_job_t                 job;
  logic                      load_wr_valid;
  tb_wr_t                    load_wr;
  logic        [        1:0] rejects;
  logic        [        1:0] kept;

  int unsigned               passed;
  int unsigned               failed;
  int unsigned               cycles;
  int unsigned               ready_percent;
  int unsigned               valid_percent;

  tpz_depth u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .desc_i         (desc),
      .part_i         (part),
      .quad_valid_i   (quad_valid),
      .quad_ready_o   (quad_ready),
      .quad_i         (quad_in),
      .issue_valid_o  (issue_valid),
      .issue_ready_i  (issue_ready),
      .issue_o        (issue),
      .retire_valid_i (retire_valid),
      .retire_ready_o (retire_ready),
      .retire_i       (retire_in),
      .blend_valid_o  (blend_valid),
      .blend_ready_i  (blend_ready),
      .blend_o        (blend),
      .job_valid_i    (job_valid),
      .job_i          (job),
      .load_wr_valid_i(load_wr_valid),
      .load_wr_i      (load_wr),
      .rejects_o      (rejects),
      .kept_o         (kept),
      .tb_rd_valid_o  (rd_valid),
      .tb_rd_o        (rd),
      .tb_rd_data_i   (rd_data),
      .tb_wr_valid_o  (wr_valid),
      .tb_wr_o        (wr)
  );

  // ===========================================================================
  // Tile buffer: data two clocks after the read, a write seen by reads issued
  // in later clocks only
  // ===========================================================================
  logic [SLICE_W-1:0] tile_mem[NUM_SLICES][SLICE_ROWS];
  logic [SLICE_W-1:0] read_pipe[2];

  always @(posedge clk) begin
    read_pipe[1] <= read_pipe[0];
    if (rd_valid) begin
      read_pipe[0] <= tile_mem[rd.slice][rd.addr];
    end else begin
      read_pipe[0] <= 'x;
    end
    if (wr_valid) begin
      tile_mem[wr.slice][wr.addr] <= (tile_mem[wr.slice][wr.addr] & ~wr.mask) | (wr.data & wr.mask);
    end
  end

  assign rd_data = read_pipe[1];

  // ===========================================================================
  // Reference model, one sample at a time in arrival order
  // ===========================================================================
  logic [31:0] model_mem       [NUM_SLICES][SLICE_ROWS][LANES];
  int          samples;
  bit   [31:0] samples_changed;

  function automatic bit has_depth(ds_fmt_e fmt);
    return fmt == DS_D16 || fmt == DS_D24S8 || fmt == DS_D32F;
  endfunction

  function automatic bit has_stencil(ds_fmt_e fmt);
    return fmt == DS_D24S8 || fmt == DS_S8;
  endfunction

  // Sample depth from the plane, then the stored format
  function automatic bit [31:0] model_depth(depth_plane_t plane, int px, int py, int s);
    longint ex, ey;
    bit [31:0] fx, fy, z, clamped, scaled;
    ex = 256 * longint'(px) + 16 * longint'(desc.sample_pos[s].x) - longint'($signed(plane.x0));
    ey = 256 * longint'(py) + 16 * longint'(desc.sample_pos[s].y) - longint'($signed(plane.y0));
    fx = model_mul(model_i2f(ex), 32'h3b80_0000);
    fy = model_mul(model_i2f(ey), 32'h3b80_0000);
    z  = model_add(model_add(plane.z0, model_mul(plane.dzdx, fx)), model_mul(plane.dzdy, fy));
    if (desc.ds.fmt == DS_D32F) return z;
    if (is_nan(z) || z[31]) clamped = 32'h0;
    else if (to_real(z) > 1.0) clamped = 32'h3f80_0000;
    else clamped = z;
    scaled = model_mul(clamped, (desc.ds.fmt == DS_D16) ? 32'h477f_ff00 : 32'h4b7f_ffff);
    return 32'(model_rint(scaled));
  endfunction

  function automatic bit model_compare(cmp_func_e func, real a, real b, bit unordered);
    if (unordered) return func == CMP_NOTEQUAL || func == CMP_ALWAYS;
    case (func)
      CMP_NEVER:    return 0;
      CMP_LESS:     return a < b;
      CMP_EQUAL:    return a == b;
      CMP_LEQUAL:   return a <= b;
      CMP_GREATER:  return a > b;
      CMP_NOTEQUAL: return a != b;
      CMP_GEQUAL:   return a >= b;
      default:      return 1;
    endcase
  endfunction

  function automatic bit [7:0] model_stencil_op(stencil_op_e op, bit [7:0] st, bit [7:0] ref_value);
    case (op)
      SOP_KEEP:      return st;
      SOP_ZERO:      return 0;
      SOP_REPLACE:   return ref_value;
      SOP_INCR_SAT:  return (st == 255) ? 255 : st + 1;
      SOP_DECR_SAT:  return (st == 0) ? 0 : st - 1;
      SOP_INVERT:    return ~st;
      SOP_INCR_WRAP: return st + 1;
      default:       return st - 1;
    endcase
  endfunction

  // Tests one sample against the model memory; returns the pass bit
  function automatic bit model_sample(int slice, int addr, int lane, depth_plane_t plane,
                                      bit back_face, int px, int py, int s);
    ds_desc_t      ds;
    stencil_face_t face;
    bit [31:0] word, value;
    bit [7:0] st, st_new;
    bit depth_on, stencil_on, s_pass, d_pass;
    ds         = desc.ds;
    face       = back_face ? ds.back : ds.front;
    word       = model_mem[slice][addr][lane];
    depth_on   = ds.depth_test && has_depth(ds.fmt);
    stencil_on = ds.stencil_test && has_stencil(ds.fmt);
    st         = (ds.fmt == DS_S8) ? word[7:0] : word[31:24];
    s_pass     = 1;
    d_pass     = 1;
    if (stencil_on) begin
      s_pass = model_compare(face.func, real'(face.ref_value & face.read_mask),
                             real'(st & face.read_mask), 0);
    end
    if (depth_on) begin
      value = model_depth(plane, px, py, s);
      case (ds.fmt)
        DS_D16: d_pass = model_compare(ds.depth_func, real'(value[15:0]), real'(word[15:0]), 0);
        DS_D24S8: d_pass = model_compare(ds.depth_func, real'(value[23:0]), real'(word[23:0]), 0);
        default:
        d_pass = model_compare(ds.depth_func, to_real(value), to_real(word),
                               is_nan(value) || is_nan(word));
      endcase
      if (s_pass && d_pass && ds.depth_write) begin
        case (ds.fmt)
          DS_D16:   word[15:0] = value[15:0];
          DS_D24S8: word[23:0] = value[23:0];
          default:  word = value;
        endcase
        samples_changed++;
      end
    end
    if (stencil_on) begin
      st_new = model_stencil_op(!s_pass ? face.fail_op : !d_pass ? face.zfail_op : face.zpass_op,
                                st, face.ref_value);
      st_new = (st & ~face.write_mask) | (st_new & face.write_mask);
      if (ds.fmt == DS_S8) word[7:0] = st_new;
      else word[31:24] = st_new;
    end
    model_mem[slice][addr][lane] = word;
    return s_pass && d_pass;
  endfunction

  // Row of sample s of group g in the depth attachment of a slot
  function automatic void model_row(int slot, int group, int s, output int slice, output int addr);
    int row;
    row = group * samples + s;
    slice = (slot % 2) * SLICES_PER_BANK + (slot / 2) * int'(part.slot_slices)
          + int'(part.att_base[MAX_TARGETS]) + row / SLICE_ROWS;
    addr = row % SLICE_ROWS;
  endfunction

  // Coverage that passes for one beat whose halves hold cov (discards removed)
  typedef logic [HALVES-1:0][3:0][MAX_SAMPLES-1:0] beat_cov_t;

  function automatic beat_cov_t model_beat(int slot, int group, beat_cov_t cov,
                                           depth_plane_t plane[HALVES], bit back_face[HALVES],
                                           int qx[HALVES], int qy[HALVES]);
    beat_cov_t result;
    result = '0;
    for (int s = 0; s < samples; s++) begin
      int slice, addr;
      model_row(slot, group, s, slice, addr);
      for (int h = 0; h < HALVES; h++) begin
        for (int p = 0; p < 4; p++) begin
          if (cov[h][p][s]) begin
            result[h][p][s] = model_sample(slice, addr, 4 * h + p, plane[h], back_face[h],
                                           qx[h] + p % 2, qy[h] + p / 2, s);
          end
        end
      end
    end
    return result;
  endfunction

  function automatic bit tests_on();
    return (desc.ds.depth_test && has_depth(desc.ds.fmt)) ||
        (desc.ds.stencil_test && has_stencil(desc.ds.fmt));
  endfunction

  // ===========================================================================
  // Drivers, monitors and scoreboards
  // ===========================================================================
  quad_beat_t quad_send_q[$];
  int unsigned accepted, first_accept, last_accept;
  retire_beat_t retire_send_q [$];
  quad_beat_t   issue_expect_q[$];
  retire_beat_t blend_expect_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_valid   <= 1'b0;
      retire_valid <= 1'b0;
    end else begin
      if (quad_valid && quad_ready) begin
        void'(quad_send_q.pop_front());
        if (accepted == 0) first_accept = cycles;
        last_accept = cycles;
        accepted++;
      end
      if (!quad_valid || quad_ready) begin
        if (quad_send_q.size() > (quad_valid && quad_ready ? 0 : 0) && $urandom_range(
                0, 99
            ) < valid_percent) begin
          quad_valid <= 1'b1;
          quad_in    <= quad_send_q[0];
        end else begin
          quad_valid <= 1'b0;
        end
      end
      if (retire_valid && retire_ready) void'(retire_send_q.pop_front());
      if (!retire_valid || retire_ready) begin
        if (retire_send_q.size() != 0 && $urandom_range(0, 99) < valid_percent) begin
          retire_valid <= 1'b1;
          retire_in    <= retire_send_q[0];
        end else begin
          retire_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    issue_ready <= ($urandom_range(0, 99) < ready_percent);
    blend_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && issue_valid && issue_ready) begin
      if (issue_expect_q.size() == 0) begin
        failed++;
        $display("FAIL unexpected issue beat at %0t", $time);
      end else begin
        quad_beat_t expected;
        bit         match;
        expected = issue_expect_q.pop_front();
        match = (issue.valid == expected.valid);
        for (int h = 0; h < HALVES; h++) begin
          if (expected.valid[h]) match &= (issue.quad[h] == expected.quad[h]);
        end
        if (match) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 10) begin
            $display("FAIL issue beat at %0t: valid %b/%b pos %0d/%0d cov %h/%h", $time,
                     issue.valid, expected.valid, issue.quad[0].pos, expected.quad[0].pos,
                     issue.quad[0].cov, expected.quad[0].cov);
          end
        end
      end
    end
    if (rst_n && blend_valid && blend_ready) begin
      if (blend_expect_q.size() == 0) begin
        failed++;
        $display("FAIL unexpected blend beat at %0t", $time);
      end else begin
        retire_beat_t expected;
        bit           match;
        expected = blend_expect_q.pop_front();
        match = (blend.valid == expected.valid);
        for (int h = 0; h < HALVES; h++) begin
          if (expected.valid[h]) match &= (blend.quad[h] == expected.quad[h]);
        end
        if (match) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 10) begin
            $display("FAIL blend beat at %0t: valid %b/%b tag %0d/%0d target %0d/%0d cov %h/%h",
                     $time, blend.valid, expected.valid, blend.quad[0].tag, expected.quad[0].tag,
                     blend.quad[0].target, expected.quad[0].target, blend.quad[0].cov,
                     expected.quad[0].cov);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int unsigned tag;

  function automatic depth_plane_t random_plane(int qx, int qy);
    depth_plane_t plane;
    plane.x0   = COORD_W'(256 * qx + $urandom_range(0, 2000) - 1000);
    plane.y0   = COORD_W'(256 * qy + $urandom_range(0, 2000) - 1000);
    plane.z0   = {1'b0, 8'($urandom_range(118, 126)), 23'($urandom())};
    plane.dzdx = {1'($urandom()), 8'($urandom_range(110, 122)), 23'($urandom())};
    plane.dzdy = {1'($urandom()), 8'($urandom_range(110, 122)), 23'($urandom())};
    case ($urandom_range(
        0, 19
    ))
      0: plane.z0 = 32'h7fc0_0000;
      1: plane.z0 = 32'hbf80_0000;
      2: plane.z0 = 32'h4000_0000;
      3: plane.dzdx = 32'h0;
      default: ;
    endcase
    return plane;
  endfunction

  // Positions cluster on a few groups so that quads meet back to back
  function automatic int random_group(int hot);
    return ($urandom_range(0, 2) != 0) ? hot :
        $urandom_range(0, (TILE_W * TILE_H) / (4 * HALVES) - 1);
  endfunction

  function automatic beat_cov_t random_cov();
    beat_cov_t cov;
    cov = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int p = 0; p < 4; p++) begin
        for (int s = 0; s < samples; s++) cov[h][p][s] = ($urandom_range(0, 3) != 0);
      end
    end
    return cov;
  endfunction

  task automatic early_quad(int slot, int group, int tile_px, int tile_py);
    quad_beat_t beat, tested;
    beat_cov_t cov, result;
    depth_plane_t plane    [HALVES];
    bit           back_face[HALVES];
    int qx[HALVES], qy[HALVES];
    bit any;
    beat = '0;
    cov  = random_cov();
    for (int h = 0; h < HALVES; h++) begin
      int quad_index;
      quad_index = (HALVES == 2) ? 2 * group + h : group;
      qx[h] = tile_px + 2 * (quad_index % (TILE_W / 2));
      qy[h] = tile_py + 2 * (quad_index / (TILE_W / 2));
      plane[h] = random_plane(qx[h], qy[h]);
      back_face[h] = $urandom_range(0, 1);
      if (h > 0 && $urandom_range(0, 1) != 0) begin
        plane[h] = plane[0];
        back_face[h] = back_face[0];
      end
      beat.valid[h] = (cov[h] != '0);
      if (!beat.valid[h]) cov[h] = '0;
      beat.quad[h].slot      = 2'(slot);
      beat.quad[h].x         = FRAME_W'(qx[h]);
      beat.quad[h].y         = FRAME_W'(qy[h]);
      beat.quad[h].pos       = QUAD_POS_W'(quad_index);
      beat.quad[h].back_face = back_face[h];
      beat.quad[h].cov       = cov[h];
      beat.quad[h].seq       = SEQ_W'($urandom());
      beat.quad[h].attr      = ADDR_W'($urandom());
      beat.quad[h].plane     = plane[h];
    end
    if (beat.valid == '0) return;
    quad_send_q.push_back(beat);
    tested = beat;
    if (tests_on()) begin
      result = model_beat(slot, group, cov, plane, back_face, qx, qy);
      any = 0;
      for (int h = 0; h < HALVES; h++) begin
        tested.quad[h].cov = result[h];
        tested.valid[h] = beat.valid[h] && (result[h] != '0);
        any |= tested.valid[h];
      end
      if (any) issue_expect_q.push_back(tested);
    end else begin
      issue_expect_q.push_back(tested);
    end
  endtask

  task automatic tile_end_beat(int slot, bit late);
    if (late) begin
      retire_beat_t beat;
      beat = '0;
      beat.valid[0] = 1'b1;
      beat.quad[0].tile_end = 1'b1;
      beat.quad[0].slot = 2'(slot);
      retire_send_q.push_back(beat);
      blend_expect_q.push_back(beat);
    end else begin
      quad_beat_t beat;
      beat = '0;
      beat.valid[0] = 1'b1;
      beat.quad[0].tile_end = 1'b1;
      beat.quad[0].slot = 2'(slot);
      quad_send_q.push_back(beat);
      issue_expect_q.push_back(beat);
    end
  endtask

  // One retired quad (two in Wide) with a beat per colour target
  task automatic late_quad(int slot, int group, int tile_px, int tile_py, int targets, bit test);
    retire_beat_t first, beat;
    beat_cov_t cov, tested_cov, result;
    depth_plane_t plane    [HALVES];
    bit           back_face[HALVES];
    int qx[HALVES], qy[HALVES];
    first = '0;
    cov = random_cov();
    tested_cov = '0;
    for (int h = 0; h < HALVES; h++) begin
      int quad_index;
      quad_index = (HALVES == 2) ? 2 * group + h : group;
      qx[h] = tile_px + 2 * (quad_index % (TILE_W / 2));
      qy[h] = tile_py + 2 * (quad_index / (TILE_W / 2));
      plane[h] = random_plane(qx[h], qy[h]);
      back_face[h] = $urandom_range(0, 1);
      first.valid[h] = (h == 0) || ($urandom_range(0, 3) != 0);
      if (!first.valid[h]) cov[h] = '0;
      first.quad[h].slot      = 2'(slot);
      first.quad[h].pos       = QUAD_POS_W'(quad_index);
      first.quad[h].tag       = TAG_W'(tag++);
      first.quad[h].cov       = cov[h];
      first.quad[h].discard   = 4'($urandom()) & (($urandom_range(0, 2) == 0) ? 4'hf : 4'h0);
      first.quad[h].back_face = back_face[h];
      first.quad[h].plane     = plane[h];
      first.quad[h].x         = FRAME_W'(qx[h]);
      first.quad[h].y         = FRAME_W'(qy[h]);
      for (int p = 0; p < 4; p++) begin
        tested_cov[h][p] = first.quad[h].discard[p] ? '0 : cov[h][p];
      end
    end
    result = tested_cov;
    if (test) result = model_beat(slot, group, tested_cov, plane, back_face, qx, qy);
    for (int t = 0; t < targets; t++) begin
      retire_beat_t expected;
      beat = first;
      for (int h = 0; h < HALVES; h++) begin
        beat.quad[h].target = TARGET_W'(t);
        beat.quad[h].last   = (t == targets - 1);
        beat.quad[h].color  = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
      retire_send_q.push_back(beat);
      expected = beat;
      for (int h = 0; h < HALVES; h++) expected.quad[h].cov = result[h];
      blend_expect_q.push_back(expected);
    end
  endtask

  // Bypass beats of the path that is not tested
  task automatic bypass_retire(int slot, int group);
    retire_beat_t beat, expected;
    beat = '0;
    for (int h = 0; h < HALVES; h++) begin
      beat.valid[h]        = 1'b1;
      beat.quad[h].slot    = 2'(slot);
      beat.quad[h].pos     = QUAD_POS_W'((HALVES == 2) ? 2 * group + h : group);
      beat.quad[h].tag     = TAG_W'(tag++);
      beat.quad[h].cov     = random_cov() [h];
      beat.quad[h].discard = 4'($urandom());
      beat.quad[h].target  = TARGET_W'($urandom_range(0, 3));
      beat.quad[h].color   = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    retire_send_q.push_back(beat);
    expected = beat;
    for (int h = 0; h < HALVES; h++) begin
      for (int p = 0; p < 4; p++) begin
        if (beat.quad[h].discard[p]) expected.quad[h].cov[p] = '0;
      end
    end
    blend_expect_q.push_back(expected);
  endtask

  task automatic bypass_quad(int slot, int group);
    quad_beat_t beat;
    beat = '0;
    for (int h = 0; h < HALVES; h++) begin
      beat.valid[h]      = 1'b1;
      beat.quad[h].slot  = 2'(slot);
      beat.quad[h].pos   = QUAD_POS_W'((HALVES == 2) ? 2 * group + h : group);
      beat.quad[h].cov   = random_cov() [h];
      beat.quad[h].seq   = SEQ_W'($urandom());
      beat.quad[h].plane = random_plane(0, 0);
    end
    quad_send_q.push_back(beat);
    issue_expect_q.push_back(beat);
  endtask

  // ===========================================================================
  // Per-tile depth bounds, modelled from the specification
  // ===========================================================================
  typedef struct {
    bit        known;
    bit [31:0] low;
    bit [31:0] high;
    bit        cand_valid;
    bit [31:0] cand;
    bit        covered[256];
    int        count;
    int        target;
  } tile_bounds_t;

  tile_bounds_t bounds            [4];
  bit           load_stencil_only;
  int unsigned  rejects_seen;
  int unsigned  rejects_expected;

  always @(posedge clk) begin
    if (rst_n) rejects_seen += rejects;
  end

  // -1 below, 0 equal, 1 above, 2 unordered, in the stored format
  function automatic int depth_cmp(bit [31:0] a, bit [31:0] b);
    real ra, rb;
    case (desc.ds.fmt)
      DS_D16:   return (a[15:0] < b[15:0]) ? -1 : (a[15:0] == b[15:0]) ? 0 : 1;
      DS_D24S8: return (a[23:0] < b[23:0]) ? -1 : (a[23:0] == b[23:0]) ? 0 : 1;
      default: begin
        if (is_nan(a) || is_nan(b)) return 2;
        ra = to_real(a);
        rb = to_real(b);
        return (ra < rb) ? -1 : (ra == rb) ? 0 : 1;
      end
    endcase
  endfunction

  function automatic bit func_passes(cmp_func_e func, int order);
    if (order == 2) return func == CMP_NOTEQUAL || func == CMP_ALWAYS;
    case (func)
      CMP_NEVER:    return 0;
      CMP_LESS:     return order < 0;
      CMP_EQUAL:    return order == 0;
      CMP_LEQUAL:   return order <= 0;
      CMP_GREATER:  return order > 0;
      CMP_NOTEQUAL: return order != 0;
      CMP_GEQUAL:   return order >= 0;
      default:      return 1;
    endcase
  endfunction

  function automatic bit fails_on_bounds(bit [31:0] z, tile_bounds_t b);
    cmp_func_e func;
    func = desc.ds.depth_func;
    case (func)
      CMP_LESS, CMP_LEQUAL: return !func_passes(func, depth_cmp(z, b.high));
      CMP_GREATER, CMP_GEQUAL: return !func_passes(func, depth_cmp(z, b.low));
      CMP_EQUAL:
      return !func_passes(
          CMP_GEQUAL, depth_cmp(z, b.low)
      ) || !func_passes(
          CMP_LEQUAL, depth_cmp(z, b.high)
      );
      CMP_NOTEQUAL: return depth_cmp(b.low, b.high) == 0 && depth_cmp(z, b.low) == 0;
      default: return 0;
    endcase
  endfunction

  function automatic bit reject_allowed(bit back_face);
    stencil_face_t face;
    bit            keeps;
    face = back_face ? desc.ds.back : desc.ds.front;
    keeps = !(desc.ds.stencil_test && has_stencil(desc.ds.fmt)) || face.write_mask == 0 ||
        (face.fail_op == SOP_KEEP && face.zfail_op == SOP_KEEP);
    return desc.ds.mode == DEPTH_EARLY && desc.ds.depth_test && has_depth(
        desc.ds.fmt
    ) && !(desc.ds.depth_func inside {CMP_NEVER, CMP_ALWAYS}) && keeps;
  endfunction

  // A value written by a load job
  function automatic void bounds_load(int slot, bit [31:0] value);
    if (desc.ds.fmt == DS_D32F && is_nan(value)) begin
      bounds[slot].known  = 0;
      bounds[slot].target = -1;
    end else if (bounds[slot].target < 0) begin
      // poisoned until the next load job
    end else if (!bounds[slot].known) begin
      bounds[slot].known = 1;
      bounds[slot].low   = value;
      bounds[slot].high  = value;
    end else begin
      if (depth_cmp(value, bounds[slot].low) < 0) bounds[slot].low = value;
      if (depth_cmp(value, bounds[slot].high) > 0) bounds[slot].high = value;
    end
  endfunction

  // Rows of one test beat in order; returns the quads rejected
  function automatic int bounds_beat(int slot, int group, beat_cov_t cov,
                                     depth_plane_t plane[HALVES], bit back_face[HALVES],
                                     int qx[HALVES], int qy[HALVES]);
    bit quad_fails[HALVES], quad_covered[HALVES], full, writes, track, track_high, any_rejected;
    bit [31:0] visit_z[HALVES][$];
    int rejected;
    cmp_func_e func;
    any_rejected = 0;
    func = desc.ds.depth_func;
    writes = desc.ds.depth_test && has_depth(desc.ds.fmt) && desc.ds.depth_write;
    track = writes && !(desc.ds.stencil_test && has_stencil(desc.ds.fmt)) &&
        (func inside {CMP_LESS, CMP_LEQUAL, CMP_GREATER, CMP_GEQUAL});
    track_high = func inside {CMP_LESS, CMP_LEQUAL};
    full = 1;
    for (int h = 0; h < HALVES; h++) begin
      quad_fails[h]   = 1;
      quad_covered[h] = 0;
    end
    for (int s = 0; s < samples; s++) begin
      bit known, poison;
      known  = bounds[slot].known;
      poison = 0;
      for (int h = 0; h < HALVES; h++) begin
        for (int p = 0; p < 4; p++) begin
          bit [31:0] z;
          int px, py;
          px = qx[h] + p % 2;
          py = qy[h] + p / 2;
          if (!cov[h][p][s]) begin
            if (px < int'(desc.width) && py < int'(desc.height)) full = 0;
            continue;
          end
          z = model_depth(plane[h], px, py, s);
          quad_covered[h] = 1;
          if (!(known && reject_allowed(back_face[h]) && fails_on_bounds(z, bounds[slot]))) begin
            quad_fails[h] = 0;
          end
        end
      end
      if (!known) continue;
      // Updates after the whole row was checked
      for (int h = 0; h < HALVES; h++) begin
        for (int p = 0; p < 4; p++) begin
          bit [31:0] z;
          if (!cov[h][p][s]) continue;
          z = model_depth(plane[h], qx[h] + p % 2, qy[h] + p / 2, s);
          if (desc.ds.fmt == DS_D32F && is_nan(z)) begin
            poison |= writes;
            continue;
          end
          if (writes && (func inside {CMP_LESS, CMP_LEQUAL, CMP_NOTEQUAL, CMP_ALWAYS}) && depth_cmp(
                  z, bounds[slot].low
              ) < 0) begin
            bounds[slot].low = z;
          end
          if (writes && (func inside {CMP_GREATER, CMP_GEQUAL, CMP_NOTEQUAL, CMP_ALWAYS})
              && depth_cmp(
                  z, bounds[slot].high
              ) > 0) begin
            bounds[slot].high = z;
          end
          if (track) visit_z[h].push_back(z);
        end
      end
      if (s != samples - 1) begin
        if (poison) begin
          bounds[slot].known  = 0;
          bounds[slot].target = -1;
        end
        continue;
      end
      // End of the test: the quads that were not rejected raise the candidate
      for (int h = 0; h < HALVES; h++) begin
        if (quad_fails[h] && quad_covered[h]) begin
          any_rejected = 1;
          continue;
        end
        foreach (visit_z[h][i]) begin
          if (!bounds[slot].cand_valid || (track_high ? depth_cmp(
                  visit_z[h][i], bounds[slot].cand
              ) > 0 : depth_cmp(
                  visit_z[h][i], bounds[slot].cand
              ) < 0)) begin
            bounds[slot].cand = visit_z[h][i];
          end
          bounds[slot].cand_valid = 1;
        end
      end
      if (track && full && !any_rejected && !bounds[slot].covered[group]) begin
        bounds[slot].covered[group] = 1;
        bounds[slot].count++;
        if (bounds[slot].count == bounds[slot].target) begin
          if (track_high && depth_cmp(bounds[slot].cand, bounds[slot].high) < 0) begin
            bounds[slot].high = bounds[slot].cand;
          end
          if (!track_high && depth_cmp(bounds[slot].cand, bounds[slot].low) > 0) begin
            bounds[slot].low = bounds[slot].cand;
          end
          foreach (bounds[slot].covered[g]) bounds[slot].covered[g] = 0;
          bounds[slot].count      = 0;
          bounds[slot].cand_valid = 0;
        end
      end
      if (poison) begin
        bounds[slot].known  = 0;
        bounds[slot].target = -1;
      end
    end
    rejected = 0;
    for (int h = 0; h < HALVES; h++) rejected += (quad_fails[h] && quad_covered[h]);
    return rejected;
  endfunction

  // Load job of one tile: a clear value, or loaded values from a range
  task automatic load_tile(int slot, int tile_x, int tile_y, bit clear, bit [31:0] value,
                           bit [31:0] spread);
    int tile_px, tile_py, w, h;
    tile_px = tile_x * TILE_W;
    tile_py = tile_y * TILE_H;
    w = int'(desc.width) - tile_px;
    h = int'(desc.height) - tile_py;
    w = (w > TILE_W) ? TILE_W : w;
    h = (h > TILE_H) ? TILE_H : h;
    @(posedge clk);
    job_valid  <= 1'b1;
    job        <= '0;
    job.slot   <= 2'(slot);
    job.tile_x <= TILE_COORD_W'(tile_x);
    job.tile_y <= TILE_COORD_W'(tile_y);
    bounds[slot].known      = 0;
    bounds[slot].cand_valid = 0;
    bounds[slot].count      = 0;
    bounds[slot].target     = ((w + 2 * HALVES - 1) / (2 * HALVES)) * ((h + 1) / 2);
    foreach (bounds[slot].covered[g]) bounds[slot].covered[g] = 0;
    @(posedge clk);
    job_valid <= 1'b0;
    repeat (4) @(posedge clk);
    for (int group = 0; group < (TILE_W * TILE_H) / (4 * HALVES); group++) begin
      for (int s = 0; s < samples; s++) begin
        int slice, addr;
        tb_wr_t write;
        model_row(slot, group, s, slice, addr);
        write       = '0;
        write.slice = SLICE_IDX_W'(slice);
        write.addr  = SLICE_ADDR_W'(addr);
        for (int half = 0; half < HALVES; half++) begin
          for (int p = 0; p < 4; p++) begin
            int quad_index, px, py, lane;
            bit [31:0] depth, mask, word;
            quad_index = (HALVES == 2) ? 2 * group + half : group;
            px = 2 * (quad_index % (TILE_W / 2)) + p % 2;
            py = 2 * (quad_index / (TILE_W / 2)) + p / 2;
            lane = 4 * half + p;
            if (!clear && (px >= w || py >= h)) continue;
            depth = clear ? value : value + 32'($urandom_range(0, spread));
            if (!clear && desc.ds.fmt == DS_D32F && $urandom_range(0, 9) == 0) begin
              depth = {1'b0, 8'd0, 23'($urandom())};  // subnormal, taken as zero
            end
            mask = (desc.ds.fmt == DS_D16) ? 32'h0000_ffff :
                   (desc.ds.fmt == DS_D24S8) ? 32'h00ff_ffff : 32'hffff_ffff;
            // Stencil part alone, as a don't-care depth load leaves it
            if (load_stencil_only) begin
              mask  = 32'hff00_0000;
              depth = {8'($urandom()), 24'h0};
            end
            word = (model_mem[slice][addr][lane] & ~mask) | (depth & mask);
            write.data[32*lane+:32] = word;
            write.mask[32*lane+:32] = (desc.ds.fmt == DS_D32F && !load_stencil_only) ? 32'hffff_ffff
                                                                                     : mask;
            model_mem[slice][addr][lane] = word;
            tile_mem[slice][addr][32*lane+:32] = word;
            if (!load_stencil_only) bounds_load(slot, depth & mask);
          end
        end
        load_wr_valid <= 1'b1;
        load_wr       <= write;
        @(posedge clk);
      end
    end
    load_wr_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Every slot back to unknown bounds, as a don't-care load leaves them
  task automatic forget_bounds();
    for (int slot = 0; slot < 4; slot++) begin
      @(posedge clk);
      job_valid <= 1'b1;
      job       <= '0;
      job.slot  <= 2'(slot);
      bounds[slot].known = 0;
    end
    @(posedge clk);
    job_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // One early beat with a given depth and coverage, checked by both models
  task automatic bounds_quad(int slot, int group, int tile_px, int tile_py, bit [31:0] z0,
                             bit [31:0] slope, bit full);
    quad_beat_t beat, tested;
    beat_cov_t cov, result;
    depth_plane_t plane    [HALVES];
    bit           back_face[HALVES];
    int qx[HALVES], qy[HALVES];
    bit any;
    beat = '0;
    cov  = full ? '1 : random_cov();
    for (int h = 0; h < HALVES; h++) begin
      int quad_index;
      quad_index = (HALVES == 2) ? 2 * group + h : group;
      qx[h] = tile_px + 2 * (quad_index % (TILE_W / 2));
      qy[h] = tile_py + 2 * (quad_index / (TILE_W / 2));
      plane[h] = '{
          z0: z0,
          dzdx: slope,
          dzdy: 32'h0,
          x0: COORD_W'(256 * qx[h]),
          y0: COORD_W'(256 * qy[h])
      };
      back_face[h] = $urandom_range(0, 1);
      for (int p = 0; p < 4; p++) begin
        for (int s = samples; s < MAX_SAMPLES; s++) cov[h][p][s] = 1'b0;
        if (qx[h] + p % 2 >= int'(desc.width) || qy[h] + p / 2 >= int'(desc.height)) begin
          cov[h][p] = '0;
        end
      end
      beat.valid[h]          = (cov[h] != '0);
      beat.quad[h].slot      = 2'(slot);
      beat.quad[h].x         = FRAME_W'(qx[h]);
      beat.quad[h].y         = FRAME_W'(qy[h]);
      beat.quad[h].pos       = QUAD_POS_W'(quad_index);
      beat.quad[h].back_face = back_face[h];
      beat.quad[h].cov       = cov[h];
      beat.quad[h].seq       = SEQ_W'($urandom());
      beat.quad[h].plane     = plane[h];
    end
    if (beat.valid == '0) return;
    quad_send_q.push_back(beat);
    rejects_expected += bounds_beat(slot, group, cov, plane, back_face, qx, qy);
    tested = beat;
    result = model_beat(slot, group, cov, plane, back_face, qx, qy);
    any = 0;
    for (int h = 0; h < HALVES; h++) begin
      tested.quad[h].cov = result[h];
      tested.valid[h] = beat.valid[h] && (result[h] != '0);
      any |= tested.valid[h];
    end
    if (any) issue_expect_q.push_back(tested);
  endtask

  // Load, a near layer over every group, then layers behind and in front
  task automatic bounds_phase(ds_fmt_e fmt, cmp_func_e func, bit clear, bit at_edge, bit stencil,
                              output int unsigned seen);
    bit [31:0] load_value, near_z, far_z, front_z, spread;
    bit greater;
    int slot;
    int unsigned start;
    configure(fmt, 0, $urandom_range(0, (MAX_SAMPLES_LOG > 2) ? 2 : MAX_SAMPLES_LOG));
    desc.ds.depth_test   = 1'b1;
    desc.ds.depth_write  = ($urandom_range(0, 4) != 0);
    desc.ds.depth_func   = func;
    desc.ds.stencil_test = stencil;
    if (stencil) begin
      desc.ds.front.func       = CMP_ALWAYS;
      desc.ds.back.func        = CMP_ALWAYS;
      desc.ds.front.zfail_op   = SOP_INCR_SAT;
      desc.ds.back.zfail_op    = SOP_INCR_SAT;
      desc.ds.front.write_mask = 8'hff;
      desc.ds.back.write_mask  = 8'hff;
    end
    desc.width = FRAME_W'(at_edge ? 32 + 13 : 64);
    desc.height = FRAME_W'(at_edge ? 16 + 11 : 48);
    part.num_slots = 3'd4;
    part.att_slices[MAX_TARGETS] = SLICE_CNT_W'(2);
    ready_percent = $urandom_range(50, 100);
    valid_percent = $urandom_range(60, 100);
    fill_memory();
    // Depth as binary32 planes, stored after the format's conversion
    greater = func inside {CMP_GREATER, CMP_GEQUAL};
    near_z = greater ? 32'h3f60_0000 : 32'h3e80_0000;  // 0.875 or 0.25
    far_z = greater ? 32'h3e00_0000 : 32'h3f40_0000;  // 0.125 or 0.75
    front_z = greater ? 32'h3f70_0000 : 32'h3d80_0000;  // 0.9375 or 0.0625
    slot = $urandom_range(0, 3);
    start = rejects_seen;
    rejects_expected = 0;
    case (fmt)
      DS_D16: begin
        load_value = 32'hff00;
        spread = 32'h00ff;
      end
      DS_D24S8: begin
        load_value = 32'hff_0000;
        spread = 32'h00_ffff;
      end
      default: begin
        load_value = 32'h3f7f_0000;
        spread = 32'h0000_ffff;
      end
    endcase
    if (greater) load_value = (fmt == DS_D32F) ? 32'h3c00_0000 : 32'h10;
    if (clear && fmt == DS_D32F) load_value = greater ? 32'h0 : 32'h3f80_0000;
    load_tile(slot, 2, 1, clear, load_value, spread);
    for (int group = 0; group < (TILE_W * TILE_H) / (4 * HALVES); group++) begin
      bounds_quad(slot, group, 32, 16, near_z, 32'h0, 1'b1);
    end
    repeat (60) begin
      int pick;
      pick = $urandom_range(0, 9);
      bounds_quad(slot, $urandom_range(0, (TILE_W * TILE_H) / (4 * HALVES) - 1), 32, 16,
                  (pick == 0) ? front_z : (pick == 1) ? near_z : far_z,
                  (pick == 2) ? 32'h3a00_0000 : 32'h0, $urandom_range(0, 1));
    end
    tile_end_beat(slot, 0);
    wait_drained();
    compare_memory();
    seen = rejects_seen - start;
    if (seen == rejects_expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL bounds phase %s %s: %0d quads rejected, %0d expected", fmt.name(),
               func.name(), seen, rejects_expected);
    end
    forget_bounds();
  endtask

  // Tightening after rejected quads: a full layer at 0.5, the left half at
  // 0.7 (rejected), a full layer at 0.3 and a full layer at 0.4, which the
  // bounds reject only when the rejected quads were left out of the candidate
  task automatic tighten_phase(ds_fmt_e fmt);
    int groups, slot;
    int unsigned start;
    bit [31:0] layer_z[4];
    configure(fmt, 0, 0);
    desc.ds.depth_test           = 1'b1;
    desc.ds.depth_write          = 1'b1;
    desc.ds.depth_func           = CMP_LESS;
    desc.ds.stencil_test         = 1'b0;
    desc.width                   = FRAME_W'(64);
    desc.height                  = FRAME_W'(48);
    part.num_slots               = 3'd4;
    part.att_slices[MAX_TARGETS] = SLICE_CNT_W'(2);
    ready_percent                = 100;
    valid_percent                = 100;
    fill_memory();
    groups = (TILE_W * TILE_H) / (4 * HALVES);
    slot = $urandom_range(0, 3);
    start = rejects_seen;
    rejects_expected = 0;
    layer_z = '{32'h3f00_0000, 32'h3f33_3333, 32'h3e99_999a, 32'h3ecc_cccd};
    load_tile(slot, 2, 1, 1'b1,
              (fmt == DS_D32F) ? 32'h3f80_0000 : (fmt == DS_D16) ? 32'hffff : 32'hff_ffff, 0);
    for (int layer = 0; layer < 4; layer++) begin
      for (int group = 0; group < groups; group++) begin
        // Left half of the tile only for the second layer
        if (layer == 1 && (group % (TILE_W / (2 * HALVES))) >= TILE_W / (4 * HALVES)) continue;
        bounds_quad(slot, group, 32, 16, layer_z[layer], 32'h0, 1'b1);
      end
    end
    tile_end_beat(slot, 0);
    wait_drained();
    compare_memory();
    if (rejects_seen - start == rejects_expected
        && rejects_expected == (groups / 2 + groups) * HALVES) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL tightening after rejected quads: %0d rejected, model %0d, rule %0d",
               rejects_seen - start, rejects_expected, (groups / 2 + groups) * HALVES);
    end
    forget_bounds();
  endtask

  // D24S8 whose load writes only the stencil part: the bounds stay unknown,
  // so a near layer and a layer behind it reject nothing
  task automatic stencil_load_phase();
    int groups, slot;
    int unsigned start;
    configure(DS_D24S8, 0, 0);
    desc.ds.depth_test           = 1'b1;
    desc.ds.depth_write          = 1'b1;
    desc.ds.depth_func           = CMP_LESS;
    desc.ds.stencil_test         = 1'b0;
    desc.width                   = FRAME_W'(64);
    desc.height                  = FRAME_W'(48);
    part.num_slots               = 3'd4;
    part.att_slices[MAX_TARGETS] = SLICE_CNT_W'(2);
    fill_memory();
    groups = (TILE_W * TILE_H) / (4 * HALVES);
    slot = $urandom_range(0, 3);
    start = rejects_seen;
    rejects_expected = 0;
    load_stencil_only = 1'b1;
    load_tile(slot, 2, 1, 1'b1, 32'h0, 0);
    load_stencil_only = 1'b0;
    for (int group = 0; group < groups; group++)
      bounds_quad(slot, group, 32, 16, 32'h3e80_0000, 32'h0, 1'b1);
    for (int group = 0; group < groups; group++)
      bounds_quad(slot, group, 32, 16, 32'h3f40_0000, 32'h0, 1'b1);
    tile_end_beat(slot, 0);
    wait_drained();
    compare_memory();
    if (rejects_seen - start == 0 && rejects_expected == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL stencil-only load: %0d quads rejected, model %0d, none expected",
               rejects_seen - start, rejects_expected);
    end
    forget_bounds();
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================
  ds_fmt_e     formats     [5] = '{DS_D16, DS_D24S8, DS_D32F, DS_S8, DS_NONE};
  int unsigned phase_index;

  task automatic configure(ds_fmt_e fmt, bit late, int samples_log2);
    desc = '0;
    desc.samples_log2 = 2'(samples_log2);
    samples = 1 << samples_log2;
    for (int s = 0; s < 8; s++) begin
      desc.sample_pos[s].x = 4'($urandom());
      desc.sample_pos[s].y = 4'($urandom());
    end
    desc.ds.fmt          = fmt;
    desc.ds.mode         = late ? DEPTH_LATE : DEPTH_EARLY;
    desc.ds.depth_test   = ($urandom_range(0, 5) != 0);
    desc.ds.depth_write  = ($urandom_range(0, 3) != 0);
    desc.ds.depth_func   = cmp_func_e'(phase_index % 8);
    desc.ds.stencil_test = ($urandom_range(0, 3) != 0);
    for (int f = 0; f < 2; f++) begin
      stencil_face_t face;
      face.func       = cmp_func_e'((phase_index + 3 * f + 1) % 8);
      face.fail_op    = stencil_op_e'((phase_index + f) % 8);
      face.zfail_op   = stencil_op_e'((phase_index + 2 + f) % 8);
      face.zpass_op   = stencil_op_e'((phase_index + 5 + f) % 8);
      face.ref_value  = 8'($urandom());
      face.read_mask  = ($urandom_range(0, 1) != 0) ? 8'hff : 8'($urandom());
      face.write_mask = ($urandom_range(0, 1) != 0) ? 8'hff : 8'($urandom());
      if (f == 0) desc.ds.front = face;
      else desc.ds.back = face;
    end
    part = '0;
    part.tile_w = 6'(TILE_W);
    part.tile_h = 6'(TILE_H);
    part.slot_slices = SLICE_CNT_W'(4);
    part.att_base[MAX_TARGETS] = SLICE_CNT_W'($urandom_range(0, 1));
    phase_index++;
  endtask

  // Same random words in the tile buffer and the model, with clustered
  // stencil values so that compares both pass and fail
  task automatic fill_memory();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int addr = 0; addr < SLICE_ROWS; addr++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          bit [31:0] word;
          word = $urandom();
          case ($urandom_range(
              0, 5
          ))
            0: word[31:24] = desc.ds.front.ref_value;
            1: word[7:0] = desc.ds.back.ref_value;
            2: word = {1'b0, 8'($urandom_range(118, 127)), 23'($urandom())};
            3: word = ($urandom_range(0, 1) != 0) ? 32'h7fc0_0000 : 32'h0000_0001;
            default: ;
          endcase
          model_mem[slice][addr][lane] = word;
          tile_mem[slice][addr][32*lane+:32] = word;
        end
      end
    end
  endtask

  task automatic wait_drained();
    int unsigned timeout;
    timeout = 0;
    while ((quad_send_q.size() != 0 || retire_send_q.size() != 0 || issue_expect_q.size() != 0
            || blend_expect_q.size() != 0) && timeout < 100000) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= 100000) begin
      failed++;
      $display("FAIL drain timed out: send %0d/%0d expected %0d/%0d", quad_send_q.size(),
               retire_send_q.size(), issue_expect_q.size(), blend_expect_q.size());
      quad_send_q.delete();
      retire_send_q.delete();
      issue_expect_q.delete();
      blend_expect_q.delete();
    end
    // Quads that lose every sample leave no beat to wait for, but their
    // stencil writes land up to the test latency after the last beat out
    repeat (80) @(posedge clk);
  endtask

  task automatic compare_memory();
    int mismatches;
    mismatches = 0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int addr = 0; addr < SLICE_ROWS; addr++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (tile_mem[slice][addr][32*lane+:32] !== model_mem[slice][addr][lane]) begin
            mismatches++;
            if (mismatches <= 5) begin
              $display("FAIL memory slice %0d row %0d lane %0d: %08h expected %08h", slice, addr,
                       lane, tile_mem[slice][addr][32*lane+:32], model_mem[slice][addr][lane]);
            end
          end
        end
      end
    end
    if (mismatches == 0) passed++;
    else failed++;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    int phases;
    job_valid     = 1'b0;
    job           = '0;
    load_wr_valid = 1'b0;
    load_wr       = '0;
    passed        = 0;
    failed        = 0;
    phase_index   = 0;
    tag           = 0;
    ready_percent = 100;
    valid_percent = 100;
    phases        = 48;
    void'($value$plusargs("phases=%d", phases));
    rst_n = 1'b0;
    configure(DS_D24S8, 0, 0);
    repeat (4) @(posedge clk);
    #1;
    if (quad_ready !== 1'b0 || retire_ready !== 1'b0 || issue_valid !== 1'b0 || blend_valid !== 1'b0) begin
      failed++;
      $display("FAIL handshake outputs active in reset");
    end
    rst_n = 1'b1;

    // Random phases over formats, functions, operations, modes and samples
    for (int phase = 0; phase < phases; phase++) begin
      bit late;
      int hot, slot;
      late = phase % 2;
      configure(formats[(phase/2)%5], late, (phase / 10) % (MAX_SAMPLES_LOG + 1));
      fill_memory();
      ready_percent   = $urandom_range(20, 100);
      valid_percent   = $urandom_range(40, 100);
      samples_changed = 0;
      repeat (6) begin
        slot = $urandom_range(0, 3);
        hot  = $urandom_range(0, (TILE_W * TILE_H) / (4 * HALVES) - 1);
        repeat ($urandom_range(
            10, 40
        )) begin
          if (late) begin
            late_quad(slot, random_group(hot), 32, 16, $urandom_range(1, 3), tests_on());
            if ($urandom_range(0, 3) == 0) bypass_quad(slot, random_group(hot));
          end else begin
            early_quad(slot, random_group(hot), 32, 16);
            if ($urandom_range(0, 3) == 0) bypass_retire(slot, random_group(hot));
          end
        end
        tile_end_beat(slot, late);
      end
      wait_drained();
      compare_memory();
    end

    // Back-to-back quads at one position, alternately nearer and farther than
    // the one before: with LESS only the nearer ones pass, which a stale read
    // of the row would get wrong.
    for (int late = 0; late < 2; late++) begin
      configure(DS_D32F, late, 0);
      desc.ds.depth_test   = 1'b1;
      desc.ds.depth_write  = 1'b1;
      desc.ds.depth_func   = CMP_LESS;
      desc.ds.stencil_test = 1'b0;
      fill_memory();
      begin
        int slice, addr;
        model_row(0, 0, 0, slice, addr);
        for (int lane = 0; lane < LANES; lane++) begin
          model_mem[slice][addr][lane] = 32'h3f80_0000;
          tile_mem[slice][addr][32*lane+:32] = 32'h3f80_0000;
        end
      end
      ready_percent = 100;
      valid_percent = 100;
      for (int i = 0; i < 16; i++) begin
        beat_cov_t    cov;
        depth_plane_t plane    [HALVES];
        bit           back_face[HALVES];
        int qx[HALVES], qy[HALVES];
        quad_beat_t beat;
        beat = '0;
        for (int h = 0; h < HALVES; h++) begin
          qx[h] = 32 + 2 * h;
          qy[h] = 16;
          plane[h] = '{
              z0: (i % 2 == 0) ? 32'h3f00_0000 - 32'(i * 4096) : 32'h3f40_0000,
              dzdx: 32'h0,
              dzdy: 32'h0,
              x0: COORD_W'(256 * 32),
              y0: COORD_W'(256 * 16)
          };
          back_face[h] = 1'b0;
          cov[h] = '1;
        end
        if (late) begin
          retire_beat_t r;
          r = '0;
          for (int h = 0; h < HALVES; h++) begin
            r.valid[h] = 1'b1;
            r.quad[h].pos = QUAD_POS_W'(h);
            r.quad[h].cov = {4{{(MAX_SAMPLES - 1) {1'b0}}, 1'b1}};
            r.quad[h].plane = plane[h];
            r.quad[h].x = FRAME_W'(qx[h]);
            r.quad[h].y = FRAME_W'(qy[h]);
            r.quad[h].last = 1'b1;
            r.quad[h].tag = TAG_W'(tag++);
          end
          retire_send_q.push_back(r);
          for (int h = 0; h < HALVES; h++) cov[h] = r.quad[h].cov;
          cov = model_beat(0, 0, cov, plane, back_face, qx, qy);
          for (int h = 0; h < HALVES; h++) r.quad[h].cov = cov[h];
          blend_expect_q.push_back(r);
        end else begin
          for (int h = 0; h < HALVES; h++) begin
            beat.valid[h] = 1'b1;
            beat.quad[h].pos = QUAD_POS_W'(h);
            beat.quad[h].cov = {4{{(MAX_SAMPLES - 1) {1'b0}}, 1'b1}};
            beat.quad[h].plane = plane[h];
            beat.quad[h].x = FRAME_W'(qx[h]);
            beat.quad[h].y = FRAME_W'(qy[h]);
            cov[h] = beat.quad[h].cov;
          end
          quad_send_q.push_back(beat);
          cov = model_beat(0, 0, cov, plane, back_face, qx, qy);
          for (int h = 0; h < HALVES; h++) begin
            if ((cov[h] != '0) != (i % 2 == 0)) begin
              failed++;
              $display("FAIL model result for back-to-back quad %0d", i);
            end
          end
          if (i % 2 == 0) issue_expect_q.push_back(beat);
        end
      end
      wait_drained();
      compare_memory();
      for (int lane = 0; lane < LANES; lane++) begin
        int slice, addr;
        model_row(0, 0, 0, slice, addr);
        if (tile_mem[slice][addr][32*lane+:32] !== 32'h3f00_0000 - 32'(14 * 4096)) begin
          failed++;
          $display("FAIL back-to-back lane %0d holds %08h", lane,
                   tile_mem[slice][addr][32*lane+:32]);
        end else begin
          passed++;
        end
      end
    end

    // Reset in mid-traffic, then clean late and early traffic right after it
    configure(DS_D24S8, 1, 1);
    fill_memory();
    ready_percent = 60;
    valid_percent = 100;
    repeat (30) late_quad(1, random_group(3), 32, 16, 2, tests_on());
    repeat ($urandom_range(10, 50)) @(posedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      #1;
      if (quad_ready !== 1'b0 || retire_ready !== 1'b0 || issue_valid !== 1'b0
          || blend_valid !== 1'b0) begin
        failed++;
        $display("FAIL handshake outputs active in a reset under traffic");
      end
    end
    quad_send_q.delete();
    retire_send_q.delete();
    issue_expect_q.delete();
    blend_expect_q.delete();
    fill_memory();
    rst_n = 1'b1;
    repeat (20) late_quad(1, random_group(3), 32, 16, 2, tests_on());
    wait_drained();
    compare_memory();
    configure(DS_D16, 0, 0);
    fill_memory();
    repeat (20) early_quad(2, random_group(5), 32, 16);
    wait_drained();
    compare_memory();

    // Per-tile depth bounds: every format and function, clear and load,
    // edge tiles and a stencil operation on depth failure
    begin
      ds_fmt_e depth_formats[3];
      int unsigned seen, occluded;
      depth_formats = '{DS_D16, DS_D24S8, DS_D32F};
      occluded = 0;
      for (int f = 0; f < 3; f++) begin
        for (int func = 0; func < 8; func++) begin
          bounds_phase(depth_formats[f], cmp_func_e'(func), func % 2, (func / 2) % 2, 1'b0, seen);
          if (func inside {CMP_LESS, CMP_LEQUAL, CMP_GREATER, CMP_GEQUAL}) occluded += seen;
          if (func inside {CMP_NEVER, CMP_ALWAYS} && seen != 0) begin
            failed++;
            $display("FAIL bounds rejected quads under %s", cmp_func_e'(func));
          end
        end
        if (depth_formats[f] != DS_D24S8) continue;
        bounds_phase(depth_formats[f], CMP_LESS, 1'b1, 1'b0, 1'b1, seen);
        if (seen != 0) begin
          failed++;
          $display("FAIL bounds rejected quads whose depth failure writes stencil");
        end
      end
      for (int f = 0; f < 3; f++) tighten_phase(depth_formats[f]);
      stencil_load_phase();
      if (occluded == 0) begin
        failed++;
        $display("FAIL no quad rejected behind the near layers");
      end
      $display("tb_depth: %0d quads rejected on the depth bounds", occluded);
    end

    // Rate: tested early quads with no backpressure, one sample per pixel
    begin
      int unsigned start_cycle, quads;
      configure(DS_D24S8, 0, 0);
      desc.ds.depth_test = 1'b1;
      fill_memory();
      ready_percent = 100;
      valid_percent = 100;
      quads = 300;
      for (int i = 0; i < quads; i++) begin
        early_quad(0, random_group(0), 32, 16);
      end
      start_cycle = cycles;
      wait_drained();
      compare_memory();
      $display("tb_depth: %0d tested beats in %0d clocks, including the pipeline fill", quads,
               cycles - start_cycle - 80);
      if (cycles - start_cycle - 80 > quads + 60) begin
        failed++;
        $display("FAIL tested beats below one per clock");
      end
    end

    // Rate on one row and on two rows in turn, with depth and stencil tests
    // and writes on, so that every beat takes the row R3 is forming. The
    // rate is taken at the input, from the first accepted beat to the last.
    for (int pattern = 0; pattern < 2; pattern++) begin
      string name;
      name = (pattern == 0) ? "one row" : "two rows in turn";
      configure(DS_D24S8, 0, 0);
      desc.ds.depth_test   = 1'b1;
      desc.ds.depth_write  = 1'b1;
      desc.ds.stencil_test = 1'b1;
      fill_memory();
      ready_percent = 100;
      valid_percent = 100;
      accepted      = 0;
      for (int i = 0; i < 300; i++) begin
        early_quad(0, (pattern == 0) ? 0 : i % 2, 32, 16);
      end
      wait_drained();
      compare_memory();
      $display("tb_depth: %s: %0d tested beats accepted in %0d clocks", name, accepted,
               last_accept - first_accept + 1);
      if (accepted < 290 || last_accept - first_accept + 1 != accepted) begin
        failed++;
        $display("FAIL tested beats below one per clock on %s", name);
      end
    end

    $display("tb_depth: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("tb_depth failed");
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
      $display("tb_depth: %0d passed, %0d failed", passed, failed + 1);
      $error("tb_depth watchdog expired");
      $finish;
    end
  end

endmodule
