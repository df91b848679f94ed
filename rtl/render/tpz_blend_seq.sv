// =============================================================================
// tpz_blend_seq.sv : retire beats to tile-buffer row operations
// =============================================================================
`include "tpz_assert.svh"

module tpz_blend_seq
  import tpz_pkg::*;
  import tpz_blend_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pass_desc_t                          desc_i,
    input  partition_t                          part_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                in_valid_i,
    output logic                                in_ready_o,
    input  retire_beat_t                        in_i,
    // Operation leaving stage 0 this clock
    output logic                                op_issue_o,
    output blend_op_t                           op_o,
    output logic         [LANES-1:0][3:0][31:0] op_src_o
);

  localparam int unsigned QUAD_LANES = 4;
  localparam int unsigned HALVES = LANES / QUAD_LANES;

  // ---------------------------------------------------------------------------
  // Current beat
  // ---------------------------------------------------------------------------
  logic                                        alive_q;
  logic                                        cur_valid_q;
  retire_beat_t                                cur_q;
  logic                                        cur_part_q;
  logic         [MAX_SAMPLES_LOG:0]            cur_sample_q;
  logic                                        cur_word_q;

  logic                                        gen_fire;
  logic                                        gen_last;
  logic                                        op_stall;
  logic                                        op_valid_q;
  blend_op_t                                   op_q;
  logic         [        LANES-1:0][3:0][31:0] op_src_q;

  assign in_ready_o = alive_q && (!cur_valid_q || (gen_fire && gen_last));

  // ---------------------------------------------------------------------------
  // Beat shape
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  rt_desc_t                     rt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [     TARGET_W-1:0] beat_target;
  logic                         null_beat;
  logic                         wide_words;
  logic                         combined;
  logic                         two_parts;
  logic                         part_quad;  // quad of a single-quad part
  logic     [MAX_SAMPLES_LOG:0] samples;
  logic     [MAX_SAMPLES_LOG:0] last_sample;

  function automatic logic [QUAD_POS_W-1:0] group_of(logic [QUAD_POS_W-1:0] pos);
    group_of = QUAD_POS_W'(int'(pos) / QUADS_PER_CLK);
  endfunction

  function automatic int half_of(logic [QUAD_POS_W-1:0] pos);
    half_of = int'(pos) % HALVES;
  endfunction

  always_comb begin
    beat_target = cur_q.valid[0] ? cur_q.quad[0].target : cur_q.quad[QUADS_PER_CLK-1].target;
    rt = desc_i.rt[int'(beat_target)%MAX_TARGETS];
    null_beat   = (32'(beat_target) >= 32'(desc_i.num_targets)) ||
                  !(rt.fmt inside {FMT_RGBA8, FMT_RGB10A2, FMT_RGBA16F, FMT_R32F});
    wide_words = (rt.fmt == FMT_RGBA16F);
    combined = 1'b0;
    two_parts = 1'b0;
    part_quad = 1'b0;
    if (QUADS_PER_CLK > 1) begin
      if (cur_q.valid == '1) begin
        combined  = cur_q.quad[0].slot == cur_q.quad[QUADS_PER_CLK-1].slot &&
                    cur_q.quad[0].target == cur_q.quad[QUADS_PER_CLK-1].target &&
                    group_of(cur_q.quad[0].pos) == group_of(cur_q.quad[QUADS_PER_CLK-1].pos);
        two_parts = !combined;
        part_quad = cur_part_q;
      end else begin
        part_quad = !cur_q.valid[0];
      end
    end
    samples     = (MAX_SAMPLES_LOG + 1)'(1) << desc_i.samples_log2;
    last_sample = samples - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Operation of the current step
  // ---------------------------------------------------------------------------
  blend_op_t                              gen_op;
  logic      [      LANES-1:0][3:0][31:0] gen_src;
  logic                                   part_last;
  logic      [SLICE_IDX_W+1:0]            gen_slice;

  always_comb begin
    logic    [QUADS_PER_CLK-1:0] quads;
    /* verilator lint_off UNUSEDSIGNAL */
    retire_t                     lead;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    [  SLICE_IDX_W+1:0] slot_first;
    logic    [     BL_ROW_W-1:0] row;

    // Quads written by this step
    quads = '0;
    if (combined) begin
      quads = '1;
    end else begin
      quads[part_quad] = 1'b1;
    end
    lead = cur_q.quad[part_quad];

    part_last = null_beat || (cur_sample_q == last_sample && (cur_word_q || !wide_words));
    gen_last = part_last && (!two_parts || cur_part_q);

    // Row address from slot, attachment, quad group, sample and word
    slot_first = (SLICE_IDX_W + 2)'((int'(lead.slot) % 2) * SLICES_PER_BANK +
                                    (int'(lead.slot) / 2) * int'(part_i.slot_slices));
    row = BL_ROW_W'((int'(group_of(lead.pos)) * int'(samples) + int'(cur_sample_q)) *
                    (wide_words ? 2 : 1) + int'(cur_word_q));

    gen_op = '0;
    gen_op.read = !null_beat && rt.blend;
    gen_op.write = !null_beat;
    gen_op.compute = !null_beat && (!wide_words || cur_word_q);
    gen_op.high = wide_words && cur_word_q;
    gen_op.fmt = rt.fmt;
    gen_op.target = lead.target;
    gen_op.channels = rt.write_mask;
    gen_slice       = slot_first + (SLICE_IDX_W + 2)'(part_i.att_base[int'(lead.target) % MAX_TARGETS]) +
                      (SLICE_IDX_W + 2)'(row >> SLICE_ADDR_W);
    gen_op.slice = SLICE_IDX_W'(gen_slice);
    gen_op.addr = row[SLICE_ADDR_W-1:0];

    // Lanes: the quad with even position fills lanes 0 to 3
    gen_src = '0;
    for (int l = 0; l < LANES; l++) begin
      int pixel;
      pixel = l % QUAD_LANES;
      for (int q = 0; q < QUADS_PER_CLK; q++) begin
        if (quads[q] && cur_q.valid[q] && half_of(cur_q.quad[q].pos) == l / QUAD_LANES) begin
          gen_op.lanes[l] = !null_beat && cur_q.quad[q].cov[pixel][int'(cur_sample_q) % MAX_SAMPLES] &&
                            !cur_q.quad[q].discard[pixel];
          gen_src[l] = cur_q.quad[q].color[pixel];
        end
      end
    end

    // Write-back is reported with the last operation of each quad
    for (int q = 0; q < QUADS_PER_CLK; q++) begin
      gen_op.wb[q]     = part_last && quads[q] && cur_q.valid[q] && cur_q.quad[q].last;
      gen_op.wb_tag[q] = cur_q.quad[q].tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-after-write hazard
  // ---------------------------------------------------------------------------
  // An operation may not read a row that an older operation still has to
  // write. Within one render the ordering buffer keeps quads at one position
  // apart, so this only stalls on traffic that breaks that rule.
  typedef struct packed {
    logic                    valid;
    logic [SLICE_IDX_W-1:0]  slice;
    logic [SLICE_ADDR_W-1:0] addr;
    logic [LANES-1:0]        lanes;
  } score_t;

  score_t [BL_SCORE-1:0] score_q;
  logic                  hazard;

  always_comb begin
    hazard = 1'b0;
    for (int k = 0; k < BL_SCORE; k++) begin
      if (score_q[k].valid && score_q[k].slice == op_q.slice && score_q[k].addr == op_q.addr &&
          (score_q[k].lanes & op_q.lanes) != '0) begin
        hazard = 1'b1;
      end
    end
  end

  assign op_stall   = op_valid_q && op_q.read && hazard;
  assign op_issue_o = op_valid_q && !op_stall;
  assign op_o       = op_q;
  assign op_src_o   = op_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      score_q <= '0;
    end else begin
      score_q[0].valid <= op_issue_o && op_q.write;
      score_q[0].slice <= op_q.slice;
      score_q[0].addr  <= op_q.addr;
      score_q[0].lanes <= op_q.lanes;
      for (int k = 1; k < BL_SCORE; k++) begin
        score_q[k] <= score_q[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step and stage 0 registers
  // ---------------------------------------------------------------------------
  // A high word goes out one clock after its operation, so the slot after an
  // RGBA16F high-word operation is left empty unless it holds a low word.
  logic high_gap;

  assign high_gap = op_issue_o && op_q.high && !(gen_op.fmt == FMT_RGBA16F && !gen_op.high &&
                                                  gen_op.write);
  assign gen_fire = cur_valid_q && !op_stall && !high_gap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q      <= 1'b0;
      cur_valid_q  <= 1'b0;
      cur_part_q   <= 1'b0;
      cur_sample_q <= '0;
      cur_word_q   <= 1'b0;
      op_valid_q   <= 1'b0;
    end else begin
      alive_q <= 1'b1;

      if (!op_stall) begin
        op_valid_q <= gen_fire;
      end

      if (in_valid_i && in_ready_o) begin
        cur_valid_q  <= !(in_i.valid[0] && in_i.quad[0].tile_end);
        cur_part_q   <= 1'b0;
        cur_sample_q <= '0;
        cur_word_q   <= 1'b0;
      end else if (gen_fire) begin
        if (gen_last) begin
          cur_valid_q <= 1'b0;
        end else if (part_last) begin
          cur_part_q   <= 1'b1;
          cur_sample_q <= '0;
          cur_word_q   <= 1'b0;
        end else if (wide_words && !cur_word_q) begin
          cur_word_q <= 1'b1;
        end else begin
          cur_word_q   <= 1'b0;
          cur_sample_q <= cur_sample_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      cur_q <= in_i;
    end
    if (gen_fire) begin
      op_q     <= gen_op;
      op_src_q <= gen_src;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT_HANDSHAKE(a_seq_in_stable, in_valid_i, in_ready_o, in_i)
  `TPZ_ASSERT_KNOWN(a_seq_in_known, in_i.valid, in_valid_i)
  `TPZ_ASSERT_KNOWN(a_seq_ready_known, in_ready_o)
  `TPZ_ASSERT(
      a_seq_beat_targets,
      in_valid_i && in_i.valid == '1 |-> in_i.quad[0].target == in_i.quad[QUADS_PER_CLK-1].target)
  `TPZ_ASSERT(a_seq_slice_range,
              gen_fire && gen_op.write |-> gen_slice < (SLICE_IDX_W + 2)'(NUM_SLICES))

endmodule
