// =============================================================================
// tb_blend.sv : blend against an independent binary32 model
// =============================================================================
`timescale 1ns / 1ps

module tb_blend;

  import tpz_pkg::*;

  localparam int unsigned L = QUADS_PER_CLK;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned QUADS = 160;
  localparam int unsigned POS_SPAN = 16;  // positions used per round
  localparam logic [31:0] QNAN = 32'h7fc0_0000;
  localparam logic [31:0] ONE = 32'h3f80_0000;

  logic                                  clk;
  logic                                  rst_n;

  pass_desc_t                            desc;
  partition_t                            part;
  logic                                  in_valid;
  logic                                  in_ready;
  retire_beat_t                          in_beat;
  logic         [      L-1:0]            wb_done;
  logic         [      L-1:0][TAG_W-1:0] wb_done_tag;
  logic                                  bl_rd_valid;
  tb_rd_t                                bl_rd;
  logic         [SLICE_W-1:0]            bl_rd_data;
  logic                                  bl_wr_valid;
  tb_wr_t                                bl_wr;
  logic                                  ls_rd_valid;
  tb_rd_t                                ls_rd;
  logic         [SLICE_W-1:0]            ls_rd_data;
  logic                                  ls_wr_valid;
  tb_wr_t                                ls_wr;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  tpz_blend u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .desc_i       (desc),
      .part_i       (part),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_i         (in_beat),
      .wb_done_o    (wb_done),
      .wb_done_tag_o(wb_done_tag),
      .tb_rd_valid_o(bl_rd_valid),
      .tb_rd_o      (bl_rd),
      .tb_rd_data_i (bl_rd_data),
      .tb_wr_valid_o(bl_wr_valid),
      .tb_wr_o      (bl_wr)
  );

  tpz_tile_buffer u_tile_buffer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ds_rd_valid_i(1'b0),
      .ds_rd_i      ('0),
      .ds_rd_data_o (),
      .ds_wr_valid_i(1'b0),
      .ds_wr_i      ('0),
      .bl_rd_valid_i(bl_rd_valid),
      .bl_rd_i      (bl_rd),
      .bl_rd_data_o (bl_rd_data),
      .bl_wr_valid_i(bl_wr_valid),
      .bl_wr_i      (bl_wr),
      .ls_rd_valid_i(ls_rd_valid),
      .ls_rd_i      (ls_rd),
      .ls_rd_data_o (ls_rd_data),
      .ls_wr_valid_i(ls_wr_valid),
      .ls_wr_i      (ls_wr)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Binary32 model
  // ---------------------------------------------------------------------------
  // Products and sums of two binary32 values are formed in binary64 and then
  // rounded once more to 24 bits. With 53 >= 2*24 + 2 bits the second
  // rounding gives the correctly rounded binary32 result.
  function automatic bit is_nan(logic [31:0] x);
    return x[30:23] == 8'hff && x[22:0] != '0;
  endfunction

  function automatic bit is_inf(logic [31:0] x);
    return x[30:23] == 8'hff && x[22:0] == '0;
  endfunction

  function automatic logic [31:0] flush(logic [31:0] x);
    return (x[30:23] == 8'h00) ? {x[31], 31'h0} : x;
  endfunction

  function automatic real to_real(logic [31:0] x);
    logic [63:0] bits;
    if (x[30:23] == 8'h00) begin
      return 0.0;
    end
    bits = {x[31], 11'(int'(x[30:23]) - 127 + 1023), x[22:0], 29'h0};
    return $bitstoreal(bits);
  endfunction

  // Round a finite nonzero binary64 value to 24 bits with an unbounded exponent
  function automatic logic [31:0] round_f32(real value);
    logic [63:0] bits;
    logic [52:0] mant;
    logic [24:0] kept;
    int          exponent;
    bit          guard;
    bit          sticky;
    bits     = $realtobits(value);
    mant     = {1'b1, bits[51:0]};
    exponent = int'(bits[62:52]) - 1023;
    kept     = {1'b0, mant[52:29]};
    guard    = mant[28];
    sticky   = mant[27:0] != '0;
    if (guard && (sticky || kept[0])) begin
      kept = kept + 1;
    end
    if (kept[24]) begin
      kept     = kept >> 1;
      exponent = exponent + 1;
    end
    if (exponent > 127) begin
      return {bits[63], 8'hff, 23'h0};
    end
    if (exponent < -126) begin
      return {bits[63], 31'h0};
    end
    return {bits[63], 8'(exponent + 127), kept[22:0]};
  endfunction

  function automatic logic [31:0] fadd(logic [31:0] a, logic [31:0] b);
    real sum;
    a = flush(a);
    b = flush(b);
    if (is_nan(a) || is_nan(b) || (is_inf(a) && is_inf(b) && a[31] != b[31])) begin
      return QNAN;
    end
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    if (a[30:0] == '0 && b[30:0] == '0) begin
      return {a[31] & b[31], 31'h0};
    end
    sum = to_real(a) + to_real(b);
    if (sum == 0.0) begin
      return 32'h0;
    end
    return round_f32(sum);
  endfunction

  function automatic logic [31:0] fmul(logic [31:0] a, logic [31:0] b);
    logic sign;
    a    = flush(a);
    b    = flush(b);
    sign = a[31] ^ b[31];
    if (is_nan(a) || is_nan(b)) return QNAN;
    if ((is_inf(a) && b[30:0] == '0) || (is_inf(b) && a[30:0] == '0)) return QNAN;
    if (is_inf(a) || is_inf(b)) return {sign, 8'hff, 23'h0};
    if (a[30:0] == '0 || b[30:0] == '0) return {sign, 31'h0};
    return round_f32(to_real(a) * to_real(b));
  endfunction

  function automatic logic [31:0] neg(logic [31:0] x);
    return {~x[31], x[30:0]};
  endfunction

  function automatic logic [31:0] fmin_max(logic [31:0] a, logic [31:0] b, bit take_max);
    real ra;
    real rb;
    a = flush(a);
    b = flush(b);
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (a[30:0] == '0 && b[30:0] == '0) begin
      // -0 is below +0
      return take_max ? {a[31] & b[31], 31'h0} : {a[31] | b[31], 31'h0};
    end
    ra = is_inf(a) ? (a[31] ? -1.0e300 : 1.0e300) : to_real(a);
    rb = is_inf(b) ? (b[31] ? -1.0e300 : 1.0e300) : to_real(b);
    if (take_max) return (ra >= rb) ? a : b;
    return (ra <= rb) ? a : b;
  endfunction

  function automatic longint rint(real value);
    real    whole;
    real    rest;
    longint n;
    whole = $floor(value);
    rest  = value - whole;
    n     = longint'(whole);
    if (rest > 0.5 || (rest == 0.5 && (n % 2) != 0)) begin
      n = n + 1;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Format model
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] unorm_read(int code, int bits);
    if (code == 0) return 32'h0;
    return round_f32(real'(code) / real'((1 << bits) - 1));
  endfunction

  function automatic int unorm_write(logic [31:0] x, int bits);
    logic [31:0] c;
    logic [31:0] scale;
    if (is_nan(x) || x[31] || x[30:0] == '0) begin
      c = 32'h0;
    end else if (x[30:0] > ONE[30:0]) begin
      c = ONE;
    end else begin
      c = x;
    end
    scale = round_f32(real'((1 << bits) - 1));
    return int'(rint(to_real(fmul(c, scale))));
  endfunction

  function automatic real pow2(int k);
    return $bitstoreal({1'b0, 11'(k + 1023), 52'h0});
  endfunction

  function automatic logic [31:0] half_read(logic [15:0] h);
    if (h[14:10] == 5'h00) return {h[15], 31'h0};
    if (h[14:10] == 5'h1f) return (h[9:0] == '0) ? {h[15], 8'hff, 23'h0} : QNAN;
    return round_f32(
        (h[15] ? -1.0 : 1.0) * (1.0 + real'(h[9:0]) / 1024.0) * pow2(int'(h[14:10]) - 15)
    );
  endfunction

  function automatic logic [15:0] half_write(logic [31:0] x);
    real    magnitude;
    int     k;
    longint q;
    x = flush(x);
    if (is_nan(x)) return 16'h7e00;
    if (is_inf(x)) return {x[31], 15'h7c00};
    if (x[30:0] == '0) return {x[31], 15'h0};
    magnitude = to_real({1'b0, x[30:0]});
    k = int'(x[30:23]) - 127;
    q = rint(magnitude / pow2(k) * 1024.0);
    if (q == 2048) begin
      q = 1024;
      k = k + 1;
    end
    if (k >= 16) return {x[31], 15'h7c00};
    if (k < -14) return {x[31], 15'h0};
    return {x[31], 5'(k + 15), 10'(q - 1024)};
  endfunction

  function automatic logic [3:0][31:0] read_sample(color_fmt_e fmt, logic [63:0] word);
    logic [3:0][31:0] rgba;
    rgba = {ONE, 32'h0, 32'h0, 32'h0};
    case (fmt)
      FMT_RGBA8: for (int c = 0; c < 4; c++) rgba[c] = unorm_read(int'(word[c*8+:8]), 8);
      FMT_RGB10A2: begin
        for (int c = 0; c < 3; c++) rgba[c] = unorm_read(int'(word[c*10+:10]), 10);
        rgba[3] = unorm_read(int'(word[31:30]), 2);
      end
      FMT_RGBA16F: for (int c = 0; c < 4; c++) rgba[c] = half_read(word[c*16+:16]);
      FMT_R32F: rgba[0] = is_nan(word[31:0]) ? QNAN : flush(word[31:0]);
      default: ;
    endcase
    return rgba;
  endfunction

  // Packed sample and the bits that the channel mask lets through
  function automatic logic [63:0] write_sample(color_fmt_e fmt, logic [3:0][31:0] rgba);
    logic [63:0] word;
    word = '0;
    case (fmt)
      FMT_RGBA8: for (int c = 0; c < 4; c++) word[c*8+:8] = 8'(unorm_write(rgba[c], 8));
      FMT_RGB10A2: begin
        for (int c = 0; c < 3; c++) word[c*10+:10] = 10'(unorm_write(rgba[c], 10));
        word[31:30] = 2'(unorm_write(rgba[3], 2));
      end
      FMT_RGBA16F: for (int c = 0; c < 4; c++) word[c*16+:16] = half_write(rgba[c]);
      FMT_R32F: word[31:0] = rgba[0];
      default: ;
    endcase
    return word;
  endfunction

  function automatic logic [63:0] mask_sample(color_fmt_e fmt, logic [3:0] channels);
    logic [63:0] mask;
    mask = '0;
    case (fmt)
      FMT_RGBA8: for (int c = 0; c < 4; c++) if (channels[c]) mask[c*8+:8] = '1;
      FMT_RGB10A2: begin
        for (int c = 0; c < 3; c++) if (channels[c]) mask[c*10+:10] = '1;
        if (channels[3]) mask[31:30] = '1;
      end
      FMT_RGBA16F: for (int c = 0; c < 4; c++) if (channels[c]) mask[c*16+:16] = '1;
      FMT_R32F: if (channels[0]) mask[31:0] = '1;
      default: ;
    endcase
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Blend model
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] factor(blend_factor_e f, int c, logic [3:0][31:0] s,
                                         logic [3:0][31:0] d, logic [3:0][31:0] k);
    case (f)
      BF_ZERO:                  return 32'h0;
      BF_ONE:                   return ONE;
      BF_SRC_COLOR:             return s[c];
      BF_ONE_MINUS_SRC_COLOR:   return fadd(ONE, neg(s[c]));
      BF_DST_COLOR:             return d[c];
      BF_ONE_MINUS_DST_COLOR:   return fadd(ONE, neg(d[c]));
      BF_SRC_ALPHA:             return s[3];
      BF_ONE_MINUS_SRC_ALPHA:   return fadd(ONE, neg(s[3]));
      BF_DST_ALPHA:             return d[3];
      BF_ONE_MINUS_DST_ALPHA:   return fadd(ONE, neg(d[3]));
      BF_CONST_COLOR:           return k[c];
      BF_ONE_MINUS_CONST_COLOR: return fadd(ONE, neg(k[c]));
      BF_CONST_ALPHA:           return k[3];
      BF_ONE_MINUS_CONST_ALPHA: return fadd(ONE, neg(k[3]));
      BF_SRC_ALPHA_SATURATE:    return (c == 3) ? ONE : fmin_max(s[3], fadd(ONE, neg(d[3])), 0);
      default:                  return 32'hdead_beef;
    endcase
  endfunction

  function automatic logic [3:0][31:0] blend_model(rt_desc_t rt, logic [3:0][31:0] s,
                                                   logic [3:0][31:0] d, logic [3:0][31:0] k);
    logic [3:0][31:0] out;
    for (int c = 0; c < 4; c++) begin
      blend_factor_e        f;
      blend_factor_e        g;
      blend_op_e            op;
      logic          [31:0] sf;
      logic          [31:0] dg;
      f  = (c == 3) ? rt.src_alpha : rt.src_rgb;
      g  = (c == 3) ? rt.dst_alpha : rt.dst_rgb;
      op = (c == 3) ? rt.op_alpha : rt.op_rgb;
      if (!rt.blend) begin
        out[c] = s[c];
        continue;
      end
      sf = fmul(s[c], factor(f, c, s, d, k));
      dg = fmul(d[c], factor(g, c, s, d, k));
      case (op)
        BOP_ADD:     out[c] = fadd(sf, dg);
        BOP_SUB:     out[c] = fadd(sf, neg(dg));
        BOP_REV_SUB: out[c] = fadd(dg, neg(sf));
        BOP_MIN:     out[c] = fmin_max(s[c], d[c], 0);
        BOP_MAX:     out[c] = fmin_max(s[c], d[c], 1);
        default:     out[c] = 32'hdead_beef;
      endcase
    end
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  int unsigned               passed;
  int unsigned               failed;
  longint                    cycle;

  logic        [SLICE_W-1:0] model       [             NUM_SLICES] [SLICE_ROWS];
  // Writes seen per row and quad half (lanes 0 to 3, 4 to 7)
  int                        model_writes[NUM_SLICES*SLICE_ROWS*L];
  int                        dut_writes  [NUM_SLICES*SLICE_ROWS*L];

  typedef struct {
    int tag;
    int rows[$];
    int need[$];
  } quad_rows_t;

  quad_rows_t   wb_expect  [$];
  retire_beat_t beat_q     [$];
  int           slots_used;
  int           in_percent;
  int           sent_beats;

  function automatic logic [31:0] random_f32();
    int bits;
    case ($urandom_range(
        13
    ))
      // Values whose scaled code lands on or next to one half
      12, 13: begin
        bits = ($urandom_range(2) == 0) ? 8 : (($urandom_range(1) == 0) ? 10 : 2);
        return round_f32((real'($urandom_range((1 << bits) - 2)) + 0.5) / real'((1 << bits) - 1));
      end
      0: return QNAN | $urandom_range(255);
      1: return {1'($urandom), 8'hff, 23'h0};
      2: return {1'($urandom), 8'h00, 23'($urandom)};
      3: return {1'($urandom), 31'h0};
      4: return ONE;
      5: return {1'b1, $urandom_range(32'h3f7f_ffff)};
      6, 7, 8: return $urandom_range(32'h3f80_0000);
      9: return $urandom;
      default: return {1'b0, 8'($urandom_range(100, 140)), 23'($urandom)};
    endcase
  endfunction

  task automatic fail(string message);
    failed++;
    $error("tb_blend: %s (cycle %0d)", message, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration of one round
  // ---------------------------------------------------------------------------
  task automatic configure(int targets, int samples_log2, bit wide_formats, int force_fmt);
    int base;
    int rows;
    desc = '0;
    part = '0;
    desc.num_targets = 4'(targets);
    desc.samples_log2 = 2'(samples_log2);
    for (int c = 0; c < 4; c++) begin
      desc.blend_const[c] = random_f32();
    end
    base = 0;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      rt_desc_t rt;
      rt     = '0;
      rt.fmt = color_fmt_e'((force_fmt > 0) ? force_fmt : $urandom_range(4, 1));
      if (!wide_formats && rt.fmt == FMT_RGBA16F) begin
        rt.fmt = FMT_RGBA8;
      end
      rt.blend           = ($urandom_range(3) != 0);
      rt.src_rgb         = blend_factor_e'($urandom_range(14));
      rt.dst_rgb         = blend_factor_e'($urandom_range(14));
      rt.src_alpha       = blend_factor_e'($urandom_range(14));
      rt.dst_alpha       = blend_factor_e'($urandom_range(14));
      rt.op_rgb          = blend_op_e'($urandom_range(4));
      rt.op_alpha        = blend_op_e'($urandom_range(4));
      rt.write_mask      = ($urandom_range(2) == 0) ? 4'($urandom) : 4'hf;
      desc.rt[t]         = rt;
      rows               = (POS_SPAN / L) * (1 << samples_log2) * ((rt.fmt == FMT_RGBA16F) ? 2 : 1);
      part.att_base[t]   = SLICE_CNT_W'(base);
      part.att_slices[t] = SLICE_CNT_W'((rows + SLICE_ROWS - 1) / SLICE_ROWS);
      base               = base + (rows + SLICE_ROWS - 1) / SLICE_ROWS;
    end
    part.slot_slices = SLICE_CNT_W'(base);
    slots_used = (2 * base <= SLICES_PER_BANK) ? NUM_SLOTS : 2;
  endtask

  // ---------------------------------------------------------------------------
  // Model of one beat
  // ---------------------------------------------------------------------------
  task automatic model_beat(retire_beat_t beat);
    int       samples;
    int       words;
    rt_desc_t rt;
    int       target;
    target = int'(beat.quad[beat.valid[0]?0 : L-1].target);
    if (target >= int'(desc.num_targets)) begin
      return;
    end
    rt      = desc.rt[target];
    samples = 1 << desc.samples_log2;
    words   = (rt.fmt == FMT_RGBA16F) ? 2 : 1;
    for (int q = 0; q < L; q++) begin
      retire_t r;
      int      slot_first;
      int      att_first;
      int      group;
      if (!beat.valid[q]) continue;
      r = beat.quad[q];
      slot_first = (int'(r.slot) % 2) * SLICES_PER_BANK + (int'(r.slot) / 2) * int'(part.slot_slices);
      att_first = slot_first + int'(part.att_base[target]);
      group = int'(r.pos) / L;
      for (int s = 0; s < samples; s++) begin
        for (int p = 0; p < 4; p++) begin
          int                lane;
          int                row    [2];
          logic [63:0]       word;
          logic [63:0]       mask;
          logic [ 3:0][31:0] result;
          if (!r.cov[p][s] || r.discard[p]) continue;
          lane = (int'(r.pos) % L) * 4 + p;
          word = '0;
          for (int e = 0; e < words; e++) begin
            row[e] = (group * samples + s) * words + e;
            word[e*32+:32] = model[att_first+row[e]/SLICE_ROWS][row[e]%SLICE_ROWS][lane*32+:32];
          end
          result = blend_model(rt, r.color[p], read_sample(rt.fmt, word), desc.blend_const);
          mask   = mask_sample(rt.fmt, rt.write_mask);
          word   = (word & ~mask) | (write_sample(rt.fmt, result) & mask);
          for (int e = 0; e < words; e++) begin
            model[att_first+row[e]/SLICE_ROWS][row[e]%SLICE_ROWS][lane*32+:32] = word[e*32+:32];
          end
        end
      end
    end
  endtask

  // Rows a quad writes, with the number of writes each must have seen
  task automatic note_rows(retire_t r, int target, int entry);
    int samples;
    int words;
    int att_first;
    rt_desc_t rt;
    if (target >= int'(desc.num_targets)) return;
    rt = desc.rt[target];
    samples = 1 << desc.samples_log2;
    words = (rt.fmt == FMT_RGBA16F) ? 2 : 1;
    att_first = (int'(r.slot) % 2) * SLICES_PER_BANK + (int'(r.slot) / 2) * int'(part.slot_slices) +
                int'(part.att_base[target]);
    if (mask_sample(rt.fmt, rt.write_mask) == '0) return;
    for (int s = 0; s < samples; s++) begin
      bit any;
      any = 1'b0;
      for (int p = 0; p < 4; p++) any |= r.cov[p][s] && !r.discard[p];
      if (!any) continue;
      for (int e = 0; e < words; e++) begin
        int row;
        int index;
        row = ((int'(r.pos) / L) * samples + s) * words + e;
        index = ((att_first + row / SLICE_ROWS) * SLICE_ROWS + row % SLICE_ROWS) * L +
                int'(r.pos) % L;
        if (mask_sample(rt.fmt, rt.write_mask) [e*32+:32] == '0) continue;
        model_writes[index]++;
        wb_expect[entry].rows.push_back(index);
        wb_expect[entry].need.push_back(model_writes[index]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus: one quad (or Wide pair) with a beat per target
  // ---------------------------------------------------------------------------
  int next_tag;

  task automatic make_quads(int slot, int pos, bit pair);
    int              targets;
    retire_t         q       [L];
    logic    [L-1:0] valid;
    targets = (desc.num_targets == 0) ? 1 : int'(desc.num_targets);
    valid   = '0;
    for (int i = 0; i < L; i++) begin
      q[i]         = '0;
      q[i].slot    = SLOT_W'(slot);
      q[i].pos     = QUAD_POS_W'(pos - pos % L + i);
      q[i].tag     = TAG_W'(next_tag);
      next_tag     = (next_tag + 1) % NUM_TAGS;
      q[i].discard = ($urandom_range(3) == 0) ? 4'($urandom) : 4'h0;
      for (int p = 0; p < 4; p++) q[i].cov[p] = MAX_SAMPLES'($urandom);
    end
    if (L == 1 || pair) begin
      valid = '1;
    end else begin
      valid[pos%L] = 1'b1;
    end
    for (int t = 0; t < targets; t++) begin
      retire_beat_t b;
      b = '0;
      for (int i = 0; i < L; i++) begin
        b.quad[i]        = q[i];
        b.quad[i].target = TARGET_W'(t);
        b.quad[i].last   = (t == targets - 1);
        for (int p = 0; p < 4; p++) begin
          for (int c = 0; c < 4; c++) b.quad[i].color[p][c] = random_f32();
        end
      end
      // Quads swap lanes at random, as the lane carries no meaning here
      if (L > 1 && $urandom_range(1) == 1) begin
        retire_t tmp;
        tmp         = b.quad[0];
        b.quad[0]   = b.quad[L-1];
        b.quad[L-1] = tmp;
        b.valid     = {valid[0], valid[L-1]};
      end else begin
        b.valid = valid;
      end
      beat_q.push_back(b);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers and monitors
  // ---------------------------------------------------------------------------
  bit beat_taken;

  // A beat stays up until taken, then the next one may wait
  always @(negedge clk) begin
    if (!(in_valid && !beat_taken)) begin
      beat_taken = 1'b0;
      if (rst_n && beat_q.size() > 0 && $urandom_range(99) < in_percent) begin
        in_valid = 1'b1;
        in_beat  = beat_q[0];
      end else begin
        in_valid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (in_ready !== 1'b0) begin
        fail("ready high in reset");
      end
    end else begin
      // Writes first: a write-back may be reported with its last write
      if (bl_wr_valid) begin
        for (int h = 0; h < L; h++) begin
          if (bl_wr.mask[h*128+:128] != '0) begin
            dut_writes[(int'(bl_wr.slice)*SLICE_ROWS+int'(bl_wr.addr))*L+h]++;
          end
        end
      end
      for (int w = 0; w < L; w++) begin
        if (wb_done[w]) begin
          int index;
          index = -1;
          foreach (wb_expect[i]) begin
            if (wb_expect[i].tag == int'(wb_done_tag[w])) begin
              index = i;
              break;
            end
          end
          if (index < 0) begin
            fail($sformatf("unexpected write-back of tag %0d", wb_done_tag[w]));
          end else begin
            foreach (wb_expect[index].rows[k]) begin
              if (dut_writes[wb_expect[index].rows[k]] < wb_expect[index].need[k]) begin
                fail($sformatf(
                     "tag %0d write-back before its write of row %0d",
                     wb_done_tag[w],
                     wb_expect[index].rows[k]
                     ));
              end
            end
            wb_expect.delete(index);
            passed++;
          end
        end
      end
      if (in_valid && in_ready) begin
        retire_beat_t b;
        b = beat_q.pop_front();
        beat_taken = 1'b1;
        sent_beats++;
        model_beat(b);
        for (int q = 0; q < L; q++) begin
          if (b.valid[q]) begin
            quad_rows_t entry;
            int         found;
            found = -1;
            foreach (wb_expect[i]) begin
              if (wb_expect[i].tag == int'(b.quad[q].tag)) found = i;
            end
            if (found < 0) begin
              entry.tag = int'(b.quad[q].tag);
              wb_expect.push_back(entry);
              found = wb_expect.size() - 1;
            end
            note_rows(b.quad[q], int'(b.quad[q].target), found);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile-buffer fill and check through the load/store port
  // ---------------------------------------------------------------------------
  task automatic fill_tile_buffer();
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int a = 0; a < SLICE_ROWS; a++) begin
        logic [SLICE_W-1:0] word;
        for (int i = 0; i < SLICE_W / 32; i++) word[i*32+:32] = random_f32();
        model[s][a] = word;
        @(negedge clk);
        ls_wr_valid = 1'b1;
        ls_wr       = '{slice: SLICE_IDX_W'(s), addr: SLICE_ADDR_W'(a), data: word, mask: '1};
      end
    end
    @(negedge clk);
    ls_wr_valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic check_tile_buffer(string round);
    int bad;
    bad = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int a = 0; a < SLICE_ROWS; a++) begin
        @(negedge clk);
        ls_rd_valid = 1'b1;
        ls_rd       = '{slice: SLICE_IDX_W'(s), addr: SLICE_ADDR_W'(a)};
        @(negedge clk);
        ls_rd_valid = 1'b0;
        @(negedge clk);
        if (ls_rd_data !== model[s][a]) begin
          bad++;
          if (bad <= 4) begin
            fail($sformatf(
                 "%s: slice %0d row %0d is %h, expected %h", round, s, a, ls_rd_data, model[s][a]));
          end
        end
      end
    end
    if (bad == 0) begin
      passed++;
    end else begin
      fail($sformatf("%s: %0d rows differ", round, bad));
    end
  endtask

  task automatic run_round(string name, int targets, int samples_log2, int force_fmt,
                           int collide_percent);
    int guard;
    configure(targets, samples_log2, 1'b1, force_fmt);
    for (int i = 0; i < NUM_SLICES * SLICE_ROWS * L; i++) begin
      model_writes[i] = 0;
      dut_writes[i]   = 0;
    end
    fill_tile_buffer();
    begin
      int last_pos;
      int last_slot;
      last_pos  = 0;
      last_slot = 0;
      for (int n = 0; n < QUADS; n++) begin
        int slot;
        int pos;
        if ($urandom_range(99) < collide_percent) begin
          slot = last_slot;
          pos  = last_pos;
        end else begin
          slot = $urandom_range(slots_used - 1);
          pos  = $urandom_range(POS_SPAN - 1);
        end
        make_quads(slot, pos, $urandom_range(3) != 0);
        last_slot = slot;
        last_pos  = pos;
      end
    end
    guard = 0;
    while ((beat_q.size() > 0 || wb_expect.size() > 0) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 200000) begin
      fail($sformatf(
           "%s: %0d beats unsent, %0d write-backs missing", name, beat_q.size(), wb_expect.size()));
      beat_q.delete();
      wb_expect.delete();
    end
    repeat (40) @(negedge clk);
    check_tile_buffer(name);
    $display("tb_blend: %s done at cycle %0d", name, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin : sequence_main
    longint start_cycle;
    int     start_beats;
    real    rate;

    passed      = 0;
    failed      = 0;
    cycle       = 0;
    next_tag    = 0;
    sent_beats  = 0;
    in_valid    = 1'b0;
    in_beat     = '0;
    in_percent  = 70;
    ls_rd_valid = 1'b0;
    ls_rd       = '0;
    ls_wr_valid = 1'b0;
    ls_wr       = '0;
    desc        = '0;
    part        = '0;

    // Start high so the reset has a falling edge
    rst_n       = 1'b1;
    #0.2;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Every format alone, then mixed targets and sample counts
    for (int f = 1; f <= 4; f++) begin
      run_round($sformatf("format %0d", f), 1, 0, f, 20);
    end
    for (int r = 0; r < ROUNDS; r++) begin
      run_round($sformatf("round %0d", r), $urandom_range(MAX_TARGETS), $urandom_range(
                MAX_SAMPLES_LOG), 0, (r % 3 == 0) ? 60 : 10);
    end

    // Reset in the middle of traffic: nothing from before it may come out,
    // and a beat is offered in the first clock after it
    configure(2, 1, 1'b1, 0);
    in_percent = 100;
    for (int n = 0; n < 200; n++) begin
      make_quads(n % 2, (n * L) % POS_SPAN, 1'b1);
    end
    repeat (150) @(negedge clk);
    rst_n = 1'b0;
    beat_q.delete();
    wb_expect.delete();
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
    // Blending off, so these writes do not depend on rows left by the reset
    configure(1, 0, 1'b1, int'(FMT_RGBA8));
    desc.rt[0].blend = 1'b0;
    for (int n = 0; n < 4; n++) begin
      make_quads(0, n * L, 1'b1);
    end
    for (int i = 0; i < NUM_SLICES * SLICE_ROWS * L; i++) begin
      model_writes[i] = 0;
      dut_writes[i]   = 0;
    end
    rst_n = 1'b1;
    begin
      int guard;
      guard = 0;
      while ((beat_q.size() > 0 || wb_expect.size() > 0) && guard < 1000) begin
        @(negedge clk);
        guard++;
      end
      if (guard >= 1000) begin
        fail("no write-back after reset");
      end else begin
        passed++;
      end
    end
    run_round("after reset", 1, 0, int'(FMT_RGBA8), 10);

    // Throughput: one RGBA8 target, one sample, no gaps
    configure(1, 0, 1'b0, int'(FMT_RGBA8));
    in_percent = 100;
    for (int n = 0; n < 3000; n++) begin
      make_quads((n / (POS_SPAN / L)) % slots_used, (n * L) % POS_SPAN, 1'b1);
    end
    repeat (200) @(negedge clk);
    start_cycle = cycle;
    start_beats = sent_beats;
    repeat (2000) @(negedge clk);
    rate = real'(sent_beats - start_beats) * L / real'(cycle - start_cycle);
    $display("tb_blend: blend rate %0.3f quads per clock at 1x RGBA8 (build peak %0d)", rate, L);
    if (rate < 0.95 * L) begin
      fail($sformatf("blend rate %0.3f below %0.2f", rate, 0.95 * L));
    end else begin
      passed++;
    end
    while (beat_q.size() > 0 || wb_expect.size() > 0) @(negedge clk);
    repeat (40) @(negedge clk);
    check_tile_buffer("throughput");

    $display("tb_blend: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $error("tb_blend FAILED");
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("tb_blend: watchdog expired after %0d cycles", cycle);
      $display("tb_blend: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
