// =============================================================================
// tpz_blend.sv : binary32 blend, format conversion and write mask
// =============================================================================
`include "tpz_assert.svh"

module tpz_blend
  import tpz_pkg::*;
  import tpz_blend_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  pass_desc_t                                  desc_i,
    input  partition_t                                  part_i,
    input  logic                                        in_valid_i,
    output logic                                        in_ready_o,
    input  retire_beat_t                                in_i,
    output logic         [QUADS_PER_CLK-1:0]            wb_done_o,
    output logic         [QUADS_PER_CLK-1:0][TAG_W-1:0] wb_done_tag_o,
    // Tile buffer
    output logic                                        tb_rd_valid_o,
    output tb_rd_t                                      tb_rd_o,
    input  logic         [      SLICE_W-1:0]            tb_rd_data_i,
    output logic                                        tb_wr_valid_o,
    output tb_wr_t                                      tb_wr_o
);

  // ---------------------------------------------------------------------------
  // Sequencer, stage 0
  // ---------------------------------------------------------------------------
  logic                             op_issue;
  blend_op_t                        op;
  logic      [LANES-1:0][3:0][31:0] op_src;

  tpz_blend_seq u_seq (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .desc_i    (desc_i),
      .part_i    (part_i),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_i      (in_i),
      .op_issue_o(op_issue),
      .op_o      (op),
      .op_src_o  (op_src)
  );

  assign tb_rd_valid_o = op_issue && op.read;
  assign tb_rd_o       = '{slice: op.slice, addr: op.addr};

  // ---------------------------------------------------------------------------
  // Operation pipeline
  // ---------------------------------------------------------------------------
  // Stage k of the pipeline holds the operation issued k clocks ago
  logic      [ BL_WR_STAGE:1]                       pipe_valid_q;
  blend_op_t [ BL_WR_STAGE:1]                       pipe_q;
  logic      [BL_DST_STAGE:1][LANES-1:0][3:0][31:0] src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[BL_WR_STAGE-1:1], op_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q[1] <= op;
    src_q[1]  <= op_src;
    for (int s = 2; s <= BL_WR_STAGE; s++) begin
      pipe_q[s] <= pipe_q[s-1];
    end
    for (int s = 2; s <= BL_DST_STAGE; s++) begin
      src_q[s] <= src_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Destination, collected and converted
  // ---------------------------------------------------------------------------
  localparam int unsigned RD_STAGE = TB_RD_LAT;

  /* verilator lint_off UNUSEDSIGNAL */

  blend_op_t                         rd_op;

  /* verilator lint_on UNUSEDSIGNAL */
  logic      [LANES-1:0][31:0]       low_word_q;
  logic      [LANES-1:0][63:0]       dst_word;
  logic      [LANES-1:0][ 3:0][31:0] dst_f32;
  logic      [LANES-1:0][ 3:0][31:0] dst_q;

  assign rd_op = pipe_q[RD_STAGE];

  // An RGBA16F low word waits for its high word in the next clock
  always_ff @(posedge clk_i) begin
    if (pipe_valid_q[RD_STAGE] && rd_op.fmt == FMT_RGBA16F && !rd_op.high) begin
      low_word_q <= tb_rd_data_i;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_dst
    always_comb begin
      dst_word[l] = '0;
      if (pipe_valid_q[RD_STAGE] && rd_op.read) begin
        dst_word[l] = rd_op.high ? {tb_rd_data_i[l*32+:32], low_word_q[l]}
                                 : {32'h0, tb_rd_data_i[l*32+:32]};
      end
    end

    tpz_conv_to_f32 u_to_f32 (
        .fmt_i (rd_op.fmt),
        .word_i(dst_word[l]),
        .rgba_o(dst_f32[l])
    );
  end

  always_ff @(posedge clk_i) begin
    dst_q <= dst_f32;
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  blend_op_t                         lane_op;
  blend_op_t                         pre_lane_op;
  rt_desc_t                          lane_rt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      3:0][31:0]       lane_const_q;
  logic                              lane_start;
  logic      [LANES-1:0]             lane_done;
  logic      [LANES-1:0][ 3:0][31:0] lane_result;

  assign lane_op     = pipe_q[BL_DST_STAGE];
  assign pre_lane_op = pipe_q[BL_DST_STAGE-1];
  assign lane_start  = pipe_valid_q[BL_DST_STAGE] && lane_op.compute;

  // The target's blend state is taken from the descriptor a clock ahead and
  // registered here, so the render's context select does not reach the lanes'
  // operand logic in the same clock. It is constant within a pass.
  always_ff @(posedge clk_i) begin
    lane_rt_q    <= desc_i.rt[int'(pre_lane_op.target)%MAX_TARGETS];
    lane_const_q <= desc_i.blend_const;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    tpz_blend_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (lane_start),
        .blend_i    (lane_rt_q.blend),
        .src_rgb_i  (lane_rt_q.src_rgb),
        .dst_rgb_i  (lane_rt_q.dst_rgb),
        .src_alpha_i(lane_rt_q.src_alpha),
        .dst_alpha_i(lane_rt_q.dst_alpha),
        .op_rgb_i   (lane_rt_q.op_rgb),
        .op_alpha_i (lane_rt_q.op_alpha),
        .src_i      (src_q[BL_DST_STAGE][l]),
        .dst_i      (dst_q[l]),
        .const_i    (lane_const_q),
        .valid_o    (lane_done[l]),
        .result_o   (lane_result[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Conversion to the target format
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  blend_op_t                   res_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [LANES-1:0]       conv_done;
  logic      [LANES-1:0][63:0] conv_word;

  assign res_op = pipe_q[BL_RES_STAGE];

  for (genvar l = 0; l < LANES; l++) begin : g_conv
    tpz_conv_from_f32 u_from_f32 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (1'b1),
        .valid_i(lane_done[l]),
        .fmt_i  (res_op.fmt),
        .rgba_i (lane_result[l]),
        .valid_o(conv_done[l]),
        .word_o (conv_word[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Write and write-back report
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  blend_op_t                                wr_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     wr_live;
  logic                                     high_valid_q;
  tb_wr_t                                   high_wr_q;
  logic      [QUADS_PER_CLK-1:0]            high_wb_q;
  logic      [QUADS_PER_CLK-1:0][TAG_W-1:0] high_wb_tag_q;
  tb_wr_t                                   low_wr;
  tb_wr_t                                   high_wr;

  assign wr_op   = pipe_q[BL_WR_STAGE];
  assign wr_live = pipe_valid_q[BL_WR_STAGE];

  always_comb begin
    logic [63:0] bits;
    bits          = channel_bits(wr_op.fmt, wr_op.channels);
    low_wr        = '0;
    high_wr       = '0;
    low_wr.slice  = wr_op.slice;
    high_wr.slice = wr_op.slice;
    high_wr.addr  = wr_op.addr;
    // The low word of an RGBA16F sample sits in the row before the high word
    low_wr.addr   = wr_op.high ? wr_op.addr - 1'b1 : wr_op.addr;
    for (int l = 0; l < LANES; l++) begin
      low_wr.data[l*32+:32]  = conv_word[l][31:0];
      high_wr.data[l*32+:32] = conv_word[l][63:32];
      low_wr.mask[l*32+:32]  = wr_op.lanes[l] ? bits[31:0] : '0;
      high_wr.mask[l*32+:32] = wr_op.lanes[l] ? bits[63:32] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_valid_q <= 1'b0;
      high_wb_q    <= '0;
    end else begin
      high_valid_q <= wr_live && wr_op.compute && wr_op.high;
      high_wb_q    <= (wr_live && wr_op.high) ? wr_op.wb : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    high_wr_q     <= high_wr;
    high_wb_tag_q <= wr_op.wb_tag;
  end

  always_comb begin
    tb_wr_valid_o = 1'b0;
    tb_wr_o       = low_wr;
    wb_done_o     = '0;
    wb_done_tag_o = wr_op.wb_tag;
    if (high_valid_q) begin
      tb_wr_valid_o = 1'b1;
      tb_wr_o       = high_wr_q;
      wb_done_o     = high_wb_q;
      wb_done_tag_o = high_wb_tag_q;
    end else if (wr_live) begin
      tb_wr_valid_o = wr_op.compute && wr_op.write;
      wb_done_o     = wr_op.high ? '0 : wr_op.wb;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_blend_conv_in_step, conv_done == {LANES{conv_done[0]}})
  `TPZ_ASSERT(a_blend_lane_timing, lane_done[0] == (pipe_valid_q[BL_RES_STAGE] && res_op.compute))
  `TPZ_ASSERT(a_blend_conv_timing, conv_done[0] == (wr_live && wr_op.compute))
  `TPZ_ASSERT(a_blend_high_gap, high_valid_q |-> !(wr_live && (wr_op.compute || wr_op.wb != '0)))
  `TPZ_ASSERT(
      a_blend_wb_once,
      wb_done_o[0] && QUADS_PER_CLK > 1 |-> wb_done_tag_o[0] != wb_done_tag_o[QUADS_PER_CLK-1] || !wb_done_o[QUADS_PER_CLK-1])
  `TPZ_ASSERT_KNOWN(a_blend_wr_valid_known, tb_wr_valid_o)
  `TPZ_ASSERT_KNOWN(a_blend_wr_known, tb_wr_o, tb_wr_valid_o)
  `TPZ_ASSERT_KNOWN(a_blend_rd_known, tb_rd_o, tb_rd_valid_o)
  `TPZ_ASSERT_KNOWN(a_blend_wb_known, wb_done_o)

endmodule
