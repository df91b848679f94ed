// =============================================================================
// tpz_regs_desc_pkg.sv : descriptor word packing for the staging registers
// =============================================================================
package tpz_regs_desc_pkg;

  import tpz_pkg::*;

  // Target index of a staging address. The build's target count is a power
  // of two, so an index of this width never reads past the last target.
  localparam int unsigned RT_INDEX_W = $clog2(MAX_TARGETS);

  // Word image of one staging register, zero for an unmapped offset
  function automatic logic [31:0] desc_read(pass_desc_t d, logic [APB_ADDR_W-1:0] addr);
    logic [31:0]           word;
    logic [APB_ADDR_W-1:0] rt_offset;
    logic [RT_INDEX_W-1:0] rt_index;
    word = '0;
    unique case (addr)
      DESC_FRAME:              word = {1'b0, d.height, 1'b0, d.width};
      DESC_MODE:               word = {20'd0, d.scissor_en, d.front_ccw, d.cull,
                                       d.num_targets, 2'd0, d.samples_log2};
      DESC_SCISSOR_X:          word = {1'b0, d.scissor_x1, 1'b0, d.scissor_x0};
      DESC_SCISSOR_Y:          word = {1'b0, d.scissor_y1, 1'b0, d.scissor_y0};
      DESC_SAMPLE_POS_LO:      word = d.sample_pos[3:0];
      DESC_SAMPLE_POS_HI:      word = d.sample_pos[7:4];
      DESC_BLEND_CONST:        word = d.blend_const[0];
      DESC_BLEND_CONST + 12'h4: word = d.blend_const[1];
      DESC_BLEND_CONST + 12'h8: word = d.blend_const[2];
      DESC_BLEND_CONST + 12'hC: word = d.blend_const[3];
      DESC_DS_BASE_LO:         word = d.ds.base[31:0];
      DESC_DS_BASE_HI:         word = 32'(d.ds.base[ADDR_W-1:32]);
      DESC_DS_PITCH:           word = 32'(d.ds.pitch);
      DESC_DS_FORMAT:          word = {20'd0, d.ds.stencil_store, d.ds.depth_store,
                                       d.ds.stencil_load, d.ds.depth_load, 1'b0, d.ds.fmt};
      DESC_DS_CLEAR:           word = d.ds.clear_depth;
      DESC_DS_CONTROL:         word = {17'd0, d.ds.stencil_test, d.ds.mode, d.ds.depth_write,
                                       d.ds.depth_func, d.ds.depth_test, d.ds.clear_stencil};
      DESC_STENCIL_FRONT:      word = face_ops(d.ds.front);
      DESC_STENCIL_FRONT_MASK: word = face_masks(d.ds.front);
      DESC_STENCIL_BACK:       word = face_ops(d.ds.back);
      DESC_STENCIL_BACK_MASK:  word = face_masks(d.ds.back);
      default: begin
        if (addr >= DESC_RT_BASE &&
            addr < DESC_RT_BASE + APB_ADDR_W'(MAX_TARGETS) * DESC_RT_STRIDE) begin
          rt_index  = RT_INDEX_W'(32'(addr - DESC_RT_BASE) >> $clog2(DESC_RT_STRIDE));
          rt_offset = (addr - DESC_RT_BASE) & (DESC_RT_STRIDE - 1'b1);
          unique case (rt_offset)
            RT_BASE_LO:       word = d.rt[rt_index].base[31:0];
            RT_BASE_HI:       word = 32'(d.rt[rt_index].base[ADDR_W-1:32]);
            RT_PITCH:         word = 32'(d.rt[rt_index].pitch);
            RT_FORMAT:        word = {15'd0, d.rt[rt_index].blend, d.rt[rt_index].write_mask,
                                      2'd0, d.rt[rt_index].store, 2'd0, d.rt[rt_index].load,
                                      1'b0, d.rt[rt_index].fmt};
            RT_BLEND:         word = {9'd0, d.rt[rt_index].op_alpha, 1'b0, d.rt[rt_index].op_rgb,
                                      d.rt[rt_index].dst_alpha, d.rt[rt_index].src_alpha,
                                      d.rt[rt_index].dst_rgb, d.rt[rt_index].src_rgb};
            RT_CLEAR_LO:      word = d.rt[rt_index].clear[31:0];
            RT_CLEAR_HI:      word = d.rt[rt_index].clear[63:32];
            RT_RESOLVE_LO:    word = d.rt[rt_index].resolve_base[31:0];
            RT_RESOLVE_HI:    word = 32'(d.rt[rt_index].resolve_base[ADDR_W-1:32]);
            RT_RESOLVE_PITCH: word = 32'(d.rt[rt_index].resolve_pitch);
            default:          word = '0;
          endcase
        end
      end
    endcase
    desc_read = word;
  endfunction

  // Mapped staging offsets
  function automatic logic desc_hit(logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] rt_offset;
    unique case (addr)
      DESC_FRAME, DESC_MODE, DESC_SCISSOR_X, DESC_SCISSOR_Y, DESC_SAMPLE_POS_LO,
      DESC_SAMPLE_POS_HI, DESC_BLEND_CONST, DESC_BLEND_CONST + 12'h4,
      DESC_BLEND_CONST + 12'h8, DESC_BLEND_CONST + 12'hC, DESC_DS_BASE_LO,
      DESC_DS_BASE_HI, DESC_DS_PITCH, DESC_DS_FORMAT, DESC_DS_CLEAR, DESC_DS_CONTROL,
      DESC_STENCIL_FRONT, DESC_STENCIL_FRONT_MASK, DESC_STENCIL_BACK,
      DESC_STENCIL_BACK_MASK: desc_hit = 1'b1;
      default: begin
        if (addr >= DESC_RT_BASE &&
            addr < DESC_RT_BASE + APB_ADDR_W'(MAX_TARGETS) * DESC_RT_STRIDE) begin
          rt_offset = (addr - DESC_RT_BASE) & (DESC_RT_STRIDE - 1'b1);
          desc_hit = rt_offset <= RT_RESOLVE_PITCH && rt_offset[1:0] == 2'b00;
        end else begin
          desc_hit = 1'b0;
        end
      end
    endcase
  endfunction

  // Descriptor with one staging word replaced
  function automatic pass_desc_t desc_write(pass_desc_t d, logic [APB_ADDR_W-1:0] addr,
                                            logic [31:0] word);
    pass_desc_t            n;
    logic [APB_ADDR_W-1:0] rt_offset;
    logic [RT_INDEX_W-1:0] rt_index;
    n = d;
    unique case (addr)
      DESC_FRAME: begin
        n.width  = word[FRAME_W-1:0];
        n.height = word[16+:FRAME_W];
      end
      DESC_MODE: begin
        n.samples_log2 = word[1:0];
        n.num_targets  = word[7:4];
        n.cull         = cull_mode_e'(word[9:8]);
        n.front_ccw    = word[10];
        n.scissor_en   = word[11];
      end
      DESC_SCISSOR_X: begin
        n.scissor_x0 = word[FRAME_W-1:0];
        n.scissor_x1 = word[16+:FRAME_W];
      end
      DESC_SCISSOR_Y: begin
        n.scissor_y0 = word[FRAME_W-1:0];
        n.scissor_y1 = word[16+:FRAME_W];
      end
      DESC_SAMPLE_POS_LO:       n.sample_pos[3:0] = word;
      DESC_SAMPLE_POS_HI:       n.sample_pos[7:4] = word;
      DESC_BLEND_CONST:         n.blend_const[0] = word;
      DESC_BLEND_CONST + 12'h4: n.blend_const[1] = word;
      DESC_BLEND_CONST + 12'h8: n.blend_const[2] = word;
      DESC_BLEND_CONST + 12'hC: n.blend_const[3] = word;
      DESC_DS_BASE_LO:          n.ds.base[31:0] = word;
      DESC_DS_BASE_HI:          n.ds.base[ADDR_W-1:32] = word[ADDR_W-33:0];
      DESC_DS_PITCH:            n.ds.pitch = word[23:0];
      DESC_DS_FORMAT: begin
        n.ds.fmt           = ds_fmt_e'(word[2:0]);
        n.ds.depth_load    = load_act_e'(word[5:4]);
        n.ds.stencil_load  = load_act_e'(word[7:6]);
        n.ds.depth_store   = store_act_e'(word[9:8]);
        n.ds.stencil_store = store_act_e'(word[11:10]);
      end
      DESC_DS_CLEAR:            n.ds.clear_depth = word;
      DESC_DS_CONTROL: begin
        n.ds.clear_stencil = word[7:0];
        n.ds.depth_test    = word[8];
        n.ds.depth_func    = cmp_func_e'(word[11:9]);
        n.ds.depth_write   = word[12];
        n.ds.mode          = depth_mode_e'(word[13]);
        n.ds.stencil_test  = word[14];
      end
      DESC_STENCIL_FRONT:       n.ds.front = set_face_ops(d.ds.front, word);
      DESC_STENCIL_FRONT_MASK:  n.ds.front = set_face_masks(d.ds.front, word);
      DESC_STENCIL_BACK:        n.ds.back = set_face_ops(d.ds.back, word);
      DESC_STENCIL_BACK_MASK:   n.ds.back = set_face_masks(d.ds.back, word);
      default: begin
        if (addr >= DESC_RT_BASE &&
            addr < DESC_RT_BASE + APB_ADDR_W'(MAX_TARGETS) * DESC_RT_STRIDE) begin
          rt_index  = RT_INDEX_W'(32'(addr - DESC_RT_BASE) >> $clog2(DESC_RT_STRIDE));
          rt_offset = (addr - DESC_RT_BASE) & (DESC_RT_STRIDE - 1'b1);
          unique case (rt_offset)
            RT_BASE_LO: n.rt[rt_index].base[31:0] = word;
            RT_BASE_HI: n.rt[rt_index].base[ADDR_W-1:32] = word[ADDR_W-33:0];
            RT_PITCH:   n.rt[rt_index].pitch = word[23:0];
            RT_FORMAT: begin
              n.rt[rt_index].fmt        = color_fmt_e'(word[2:0]);
              n.rt[rt_index].load       = load_act_e'(word[5:4]);
              n.rt[rt_index].store      = store_act_e'(word[9:8]);
              n.rt[rt_index].write_mask = word[15:12];
              n.rt[rt_index].blend      = word[16];
            end
            RT_BLEND: begin
              n.rt[rt_index].src_rgb   = blend_factor_e'(word[3:0]);
              n.rt[rt_index].dst_rgb   = blend_factor_e'(word[7:4]);
              n.rt[rt_index].src_alpha = blend_factor_e'(word[11:8]);
              n.rt[rt_index].dst_alpha = blend_factor_e'(word[15:12]);
              n.rt[rt_index].op_rgb    = blend_op_e'(word[18:16]);
              n.rt[rt_index].op_alpha  = blend_op_e'(word[22:20]);
            end
            RT_CLEAR_LO:      n.rt[rt_index].clear[31:0] = word;
            RT_CLEAR_HI:      n.rt[rt_index].clear[63:32] = word;
            RT_RESOLVE_LO:    n.rt[rt_index].resolve_base[31:0] = word;
            RT_RESOLVE_HI:    n.rt[rt_index].resolve_base[ADDR_W-1:32] = word[ADDR_W-33:0];
            RT_RESOLVE_PITCH: n.rt[rt_index].resolve_pitch = word[23:0];
            default:          n = d;
          endcase
        end
      end
    endcase
    desc_write = n;
  endfunction

  function automatic logic [31:0] face_ops(stencil_face_t f);
    face_ops = {17'd0, f.zpass_op, 1'b0, f.zfail_op, 1'b0, f.fail_op, 1'b0, f.func};
  endfunction

  function automatic logic [31:0] face_masks(stencil_face_t f);
    face_masks = {8'd0, f.write_mask, f.read_mask, f.ref_value};
  endfunction

  function automatic stencil_face_t set_face_ops(stencil_face_t f, logic [31:0] word);
    stencil_face_t n;
    n          = f;
    n.func     = cmp_func_e'(word[2:0]);
    n.fail_op  = stencil_op_e'(word[6:4]);
    n.zfail_op = stencil_op_e'(word[10:8]);
    n.zpass_op = stencil_op_e'(word[14:12]);
    set_face_ops = n;
  endfunction

  function automatic stencil_face_t set_face_masks(stencil_face_t f, logic [31:0] word);
    stencil_face_t n;
    n            = f;
    n.ref_value  = word[7:0];
    n.read_mask  = word[15:8];
    n.write_mask = word[23:16];
    set_face_masks = n;
  endfunction

  // Submission checks
  function automatic logic desc_valid(pass_desc_t d);
    logic ok;
    ok = (d.width != '0) && (d.width <= FRAME_W'(16384)) &&
         (d.height != '0) && (d.height <= FRAME_W'(16384)) &&
         (int'(d.num_targets) <= MAX_TARGETS) &&
         (MAX_SAMPLES_LOG >= 3 || d.samples_log2 <= 2'(MAX_SAMPLES_LOG)) &&
         (d.ds.fmt <= DS_S8) &&
         (d.ds.depth_store != STORE_RESOLVE) && (d.ds.stencil_store != STORE_RESOLVE);
    if (d.scissor_en) begin
      ok = ok && (d.scissor_x0 < d.scissor_x1) && (d.scissor_y0 < d.scissor_y1);
    end
    for (int t = 0; t < MAX_TARGETS; t++) begin
      if (t < int'(d.num_targets)) begin
        ok = ok && (d.rt[t].fmt != FMT_NONE) && (d.rt[t].fmt <= FMT_R32F) &&
             (d.rt[t].load <= LOAD_DONTCARE) && (d.rt[t].store <= STORE_DONTCARE);
      end
    end
    desc_valid = ok;
  endfunction

endpackage
