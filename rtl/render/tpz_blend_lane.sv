// =============================================================================
// tpz_blend_lane.sv : binary32 blend of one pixel, four channels
// =============================================================================
`include "tpz_assert.svh"

module tpz_blend_lane
  import tpz_pkg::*;
  import tpz_fp_pkg::*;
  import tpz_blend_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic                      blend_i,
    input  blend_factor_e             src_rgb_i,
    input  blend_factor_e             dst_rgb_i,
    input  blend_factor_e             src_alpha_i,
    input  blend_factor_e             dst_alpha_i,
    input  blend_op_e                 op_rgb_i,
    input  blend_op_e                 op_alpha_i,
    input  logic          [3:0][31:0] src_i,
    input  logic          [3:0][31:0] dst_i,
    // Blend constant, held for the whole render
    input  logic          [3:0][31:0] const_i,
    output logic                      valid_o,
    output logic          [3:0][31:0] result_o
);

  typedef struct packed {
    logic          blend;
    blend_factor_e src_rgb;
    blend_factor_e dst_rgb;
    blend_factor_e src_alpha;
    blend_factor_e dst_alpha;
    blend_op_e     op_rgb;
    blend_op_e     op_alpha;
  } lane_ctrl_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] flush(logic [31:0] value);
    flush = fp_is_zero(value[30:23]) ? {value[31], 31'h0} : value;
  endfunction

  // Numeric order with -0 below +0
  function automatic logic [31:0] order_key(logic [31:0] value);
    order_key = value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  function automatic logic [31:0] min_max(logic [31:0] a, logic [31:0] b, logic take_max);
    logic [31:0] fa;
    logic [31:0] fb;
    logic        a_below;
    if (fp_is_nan(a[30:0]) || fp_is_nan(b[30:0])) begin
      min_max = FP_QNAN;
    end else begin
      fa      = flush(a);
      fb      = flush(b);
      a_below = order_key(fa) < order_key(fb);
      min_max = (a_below ^ take_max) ? fa : fb;
    end
  endfunction

  // Operand that a factor reads, before any 1 - x
  function automatic logic [31:0] factor_operand(blend_factor_e factor, int channel,
                                                 logic [3:0][31:0] src, logic [3:0][31:0] dst,
                                                 logic [3:0][31:0] konst);
    unique case (factor)
      BF_SRC_COLOR, BF_ONE_MINUS_SRC_COLOR:     factor_operand = src[channel];
      BF_DST_COLOR, BF_ONE_MINUS_DST_COLOR:     factor_operand = dst[channel];
      BF_SRC_ALPHA, BF_ONE_MINUS_SRC_ALPHA:     factor_operand = src[3];
      BF_DST_ALPHA, BF_ONE_MINUS_DST_ALPHA:     factor_operand = dst[3];
      BF_SRC_ALPHA_SATURATE:                    factor_operand = dst[3];
      BF_CONST_COLOR, BF_ONE_MINUS_CONST_COLOR: factor_operand = konst[channel];
      BF_CONST_ALPHA, BF_ONE_MINUS_CONST_ALPHA: factor_operand = konst[3];
      default:                                  factor_operand = 32'h0;
    endcase
  endfunction

  function automatic logic is_one_minus(blend_factor_e factor);
    is_one_minus = factor inside {BF_ONE_MINUS_SRC_COLOR, BF_ONE_MINUS_DST_COLOR,
                                  BF_ONE_MINUS_SRC_ALPHA, BF_ONE_MINUS_DST_ALPHA,
                                  BF_ONE_MINUS_CONST_COLOR, BF_ONE_MINUS_CONST_ALPHA};
  endfunction

  // Factor code 15 is reserved and reads as zero
  function automatic logic [31:0] factor_value(blend_factor_e factor, int channel,
                                               logic [31:0] operand, logic [31:0] complement,
                                               logic [31:0] src_alpha);
    unique case (factor)
      BF_ZERO: factor_value = 32'h0;
      BF_ONE:  factor_value = FP_ONE;
      BF_SRC_ALPHA_SATURATE: begin
        factor_value = (channel == 3) ? FP_ONE : min_max(src_alpha, complement, 1'b0);
      end
      default: begin
        if (is_one_minus(factor)) begin
          factor_value = complement;
        end else if (factor inside {BF_SRC_COLOR, BF_DST_COLOR, BF_SRC_ALPHA, BF_DST_ALPHA,
                                    BF_CONST_COLOR, BF_CONST_ALPHA}) begin
          factor_value = operand;
        end else begin
          factor_value = 32'h0;
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stage group 1: 1 - x for every factor that needs it
  // ---------------------------------------------------------------------------
  lane_ctrl_t ctrl_in;
  logic [3:0] src_minus_ready;
  logic [3:0][31:0] src_minus;
  logic [3:0][31:0] dst_minus;
  logic [3:0] dst_minus_ready;

  assign ctrl_in = '{
          blend: blend_i,
          src_rgb: src_rgb_i,
          dst_rgb: dst_rgb_i,
          src_alpha: src_alpha_i,
          dst_alpha: dst_alpha_i,
          op_rgb: op_rgb_i,
          op_alpha: op_alpha_i
      };

  for (genvar c = 0; c < 4; c++) begin : g_minus
    logic [31:0] src_operand;
    logic [31:0] dst_operand;

    assign src_operand = factor_operand(
        (c == 3) ? src_alpha_i : src_rgb_i, c, src_i, dst_i, const_i
    );
    assign dst_operand = factor_operand(
        (c == 3) ? dst_alpha_i : dst_rgb_i, c, src_i, dst_i, const_i
    );

    tpz_fp_add u_src_minus (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (valid_i),
        .a_i     (FP_ONE),
        .b_i     ({~src_operand[31], src_operand[30:0]}),
        .valid_o (src_minus_ready[c]),
        .result_o(src_minus[c])
    );

    tpz_fp_add u_dst_minus (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (valid_i),
        .a_i     (FP_ONE),
        .b_i     ({~dst_operand[31], dst_operand[30:0]}),
        .valid_o (dst_minus_ready[c]),
        .result_o(dst_minus[c])
    );
  end

  // Operands and control wait beside the adders
  lane_ctrl_t [FP_ADD_LAT-1:0]            ctrl_a_q;
  logic       [FP_ADD_LAT-1:0][3:0][31:0] src_a_q;
  logic       [FP_ADD_LAT-1:0][3:0][31:0] dst_a_q;

  always_ff @(posedge clk_i) begin
    ctrl_a_q[0] <= ctrl_in;
    src_a_q[0]  <= src_i;
    dst_a_q[0]  <= dst_i;
    for (int s = 1; s < FP_ADD_LAT; s++) begin
      ctrl_a_q[s] <= ctrl_a_q[s-1];
      src_a_q[s]  <= src_a_q[s-1];
      dst_a_q[s]  <= dst_a_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Factor select and multiply operands
  // ---------------------------------------------------------------------------
  lane_ctrl_t             ctrl_f;
  logic       [3:0][31:0] src_f;
  logic       [3:0][31:0] dst_f;

  logic                   mul_valid_q;
  logic [3:0][31:0] mul_src_a_q, mul_src_b_q;
  logic [3:0][31:0] mul_dst_a_q, mul_dst_b_q;
  logic [3:0][1:0] negate_m_q;

  assign ctrl_f = ctrl_a_q[FP_ADD_LAT-1];
  assign src_f  = src_a_q[FP_ADD_LAT-1];
  assign dst_f  = dst_a_q[FP_ADD_LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= src_minus_ready[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 4; c++) begin
      blend_factor_e src_factor;
      blend_factor_e dst_factor;
      blend_op_e     op;
      src_factor = (c == 3) ? ctrl_f.src_alpha : ctrl_f.src_rgb;
      dst_factor = (c == 3) ? ctrl_f.dst_alpha : ctrl_f.dst_rgb;
      op         = (c == 3) ? ctrl_f.op_alpha : ctrl_f.op_rgb;

      // MIN, MAX and a disabled blend pass one value through x * 1 + (-0)
      if (!ctrl_f.blend || op == BOP_MIN || op == BOP_MAX) begin
        mul_src_a_q[c] <= !ctrl_f.blend ? src_f[c] : min_max(src_f[c], dst_f[c], op == BOP_MAX);
        mul_src_b_q[c] <= FP_ONE;
        mul_dst_a_q[c] <= FP_NEG_ZERO;
        mul_dst_b_q[c] <= FP_ONE;
        negate_m_q[c]  <= 2'b00;
      end else begin
        mul_src_a_q[c] <= src_f[c];
        mul_src_b_q[c] <= factor_value(
            src_factor,
            c,
            factor_operand(
                src_factor, c, src_f, dst_f, const_i
            ),
            src_minus[c],
            src_f[3]
        );
        mul_dst_a_q[c] <= dst_f[c];
        mul_dst_b_q[c] <= factor_value(
            dst_factor,
            c,
            factor_operand(
                dst_factor, c, src_f, dst_f, const_i
            ),
            dst_minus[c],
            src_f[3]
        );
        // Codes 5 to 7 are reserved and add
        unique case (op)
          BOP_SUB:     negate_m_q[c] <= 2'b10;
          BOP_REV_SUB: negate_m_q[c] <= 2'b01;
          default:     negate_m_q[c] <= 2'b00;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products and sum
  // ---------------------------------------------------------------------------
  logic [           3:0]            src_prod_ready;
  logic [           3:0][31:0]      src_prod;
  logic [           3:0][31:0]      dst_prod;
  logic [           3:0]            dst_prod_ready;
  logic [FP_MUL_LAT-1:0][ 3:0][1:0] negate_q;
  logic [           3:0]            sum_ready;
  logic [           3:0][31:0]      sum;

  always_ff @(posedge clk_i) begin
    negate_q[0] <= negate_m_q;
    for (int s = 1; s < FP_MUL_LAT; s++) begin
      negate_q[s] <= negate_q[s-1];
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_blend
    logic [1:0] negate;

    assign negate = negate_q[FP_MUL_LAT-1][c];

    tpz_fp_mul u_src_mul (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (mul_valid_q),
        .a_i     (mul_src_a_q[c]),
        .b_i     (mul_src_b_q[c]),
        .valid_o (src_prod_ready[c]),
        .result_o(src_prod[c])
    );

    tpz_fp_mul u_dst_mul (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (mul_valid_q),
        .a_i     (mul_dst_a_q[c]),
        .b_i     (mul_dst_b_q[c]),
        .valid_o (dst_prod_ready[c]),
        .result_o(dst_prod[c])
    );

    // Bit 1 negates the destination term, bit 0 the source term
    tpz_fp_add u_sum (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (src_prod_ready[c]),
        .a_i     ({src_prod[c][31] ^ negate[0], src_prod[c][30:0]}),
        .b_i     ({dst_prod[c][31] ^ negate[1], dst_prod[c][30:0]}),
        .valid_o (sum_ready[c]),
        .result_o(sum[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Raw red for a disabled blend
  // ---------------------------------------------------------------------------
  // R32F is written unchanged with blending off, so red bypasses the adders,
  // which would flush it. The other formats flush on conversion anyway.
  localparam int unsigned RAW_STAGES = LANE_LAT;

  logic [RAW_STAGES-1:0][31:0] raw_q;
  logic [RAW_STAGES-1:0]       raw_use_q;

  always_ff @(posedge clk_i) begin
    raw_q[0]     <= src_i[0];
    raw_use_q[0] <= !blend_i;
    for (int s = 1; s < RAW_STAGES; s++) begin
      raw_q[s]     <= raw_q[s-1];
      raw_use_q[s] <= raw_use_q[s-1];
    end
  end

  always_comb begin
    result_o = sum;
    if (raw_use_q[RAW_STAGES-1]) begin
      result_o[0] = raw_q[RAW_STAGES-1];
    end
  end

  assign valid_o = sum_ready[0];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_lane_minus_in_step,
              src_minus_ready == {4{src_minus_ready[0]}} && dst_minus_ready == src_minus_ready)
  `TPZ_ASSERT(a_lane_mul_in_step,
              src_prod_ready == {4{src_prod_ready[0]}} && dst_prod_ready == src_prod_ready)
  `TPZ_ASSERT(a_lane_sum_in_step, sum_ready == {4{sum_ready[0]}})
  `TPZ_ASSERT_KNOWN(a_lane_valid_known, valid_o)

endmodule
