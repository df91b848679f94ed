// =============================================================================
// tpz_edge.sv : exact integer edge functions and signed area
// =============================================================================
`include "tpz_assert.svh"

module tpz_edge
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
#(
    parameter int unsigned USER_W = 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    en_i,
    input  logic                                    valid_i,
    input  logic signed [         2:0][COORD_W-1:0] x_i,
    input  logic signed [         2:0][COORD_W-1:0] y_i,
    input  logic signed [ COORD_W-1:0]              origin_x_i,
    input  logic signed [ COORD_W-1:0]              origin_y_i,
    input  logic        [  USER_W-1:0]              user_i,
    output logic                                    valid_o,
    output edge_eq_t    [         2:0]              edges_o,
    output logic signed [EDGE_C_W-1:0]              area_o,
    output logic        [  USER_W-1:0]              user_o
);

  localparam int unsigned NUM_STAGES = 8;
  localparam int unsigned DIFF_W = COORD_W + 1;
  localparam int unsigned LOW_W = 12;
  localparam int unsigned HIGH_W = DIFF_W - LOW_W;
  localparam int unsigned SPLIT_W = 26;
  localparam int unsigned NUM_CROSS = 4;

  // Cross products 0 to 2 are the edge values at the origin, 3 is the area
  typedef logic signed [DIFF_W-1:0] diff_t;

  // ---------------------------------------------------------------------------
  // Valid and user pipeline
  // ---------------------------------------------------------------------------
  logic [NUM_STAGES-1:0] valid_q;
  logic [    USER_W-1:0] user_q  [NUM_STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[NUM_STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      user_q[0] <= user_i;
      for (int i = 1; i < NUM_STAGES; i++) begin
        user_q[i] <= user_q[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: coordinate differences and raw coefficients
  // ---------------------------------------------------------------------------
  diff_t [NUM_CROSS-1:0] s1_ua_q, s1_va_q, s1_ub_q, s1_vb_q;
  diff_t [2:0] s1_a_q, s1_b_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int k = 0; k < 3; k++) begin
        // Edge k runs from vertex (k+1)%3 to vertex (k+2)%3
        s1_ua_q[k] <= DIFF_W'($signed(x_i[(k+1)%3])) - DIFF_W'(origin_x_i);
        s1_va_q[k] <= DIFF_W'($signed(y_i[(k+1)%3])) - DIFF_W'(origin_y_i);
        s1_ub_q[k] <= DIFF_W'($signed(x_i[(k+2)%3])) - DIFF_W'(origin_x_i);
        s1_vb_q[k] <= DIFF_W'($signed(y_i[(k+2)%3])) - DIFF_W'(origin_y_i);
        s1_a_q[k]  <= DIFF_W'($signed(y_i[(k+1)%3])) - DIFF_W'($signed(y_i[(k+2)%3]));
        s1_b_q[k]  <= DIFF_W'($signed(x_i[(k+2)%3])) - DIFF_W'($signed(x_i[(k+1)%3]));
      end
      s1_ua_q[3] <= DIFF_W'($signed(x_i[1])) - DIFF_W'($signed(x_i[0]));
      s1_va_q[3] <= DIFF_W'($signed(y_i[1])) - DIFF_W'($signed(y_i[0]));
      s1_ub_q[3] <= DIFF_W'($signed(x_i[2])) - DIFF_W'($signed(x_i[0]));
      s1_vb_q[3] <= DIFF_W'($signed(y_i[2])) - DIFF_W'($signed(y_i[0]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial products of ua*vb and ub*va, 13x13 at most
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [2*HIGH_W-1:0]   high;
    logic signed [HIGH_W+LOW_W:0] mid_a;
    logic signed [HIGH_W+LOW_W:0] mid_b;
    logic [2*LOW_W-1:0]           low;
  } partial_t;

  function automatic partial_t partial_products(diff_t left, diff_t right);
    partial_t result;
    logic signed [HIGH_W-1:0] left_high, right_high;
    logic signed [LOW_W:0] left_low, right_low;
    left_high        = left[DIFF_W-1:LOW_W];
    right_high       = right[DIFF_W-1:LOW_W];
    left_low         = {1'b0, left[LOW_W-1:0]};
    right_low        = {1'b0, right[LOW_W-1:0]};
    result.high      = left_high * right_high;
    result.mid_a     = left_high * right_low;
    result.mid_b     = left_low * right_high;
    result.low       = left[LOW_W-1:0] * right[LOW_W-1:0];
    partial_products = result;
  endfunction

  partial_t [NUM_CROSS-1:0] s2_pos_q, s2_neg_q;
  diff_t [2:0] s2_a_q, s2_b_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int k = 0; k < NUM_CROSS; k++) begin
        s2_pos_q[k] <= partial_products(s1_ua_q[k], s1_vb_q[k]);
        s2_neg_q[k] <= partial_products(s1_ub_q[k], s1_va_q[k]);
      end
      s2_a_q <= s1_a_q;
      s2_b_q <= s1_b_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 6: difference of the two products, one add per stage
  // ---------------------------------------------------------------------------
  localparam int unsigned H_W = 2 * HIGH_W + 1;
  localparam int unsigned M_W = HIGH_W + LOW_W + 3;
  localparam int unsigned L_W = 2 * LOW_W + 1;
  localparam int unsigned T_W = M_W + 1;

  logic signed [NUM_CROSS-1:0][H_W-1:0] s3_high_q, s4_high_q, s5_high_q;
  logic signed [NUM_CROSS-1:0][M_W-1:0] s3_mid_pos_q, s3_mid_neg_q, s4_mid_q;
  logic signed [NUM_CROSS-1:0][L_W-1:0] s3_low_q, s4_low_q;
  logic signed [NUM_CROSS-1:0][T_W-1:0] s5_sum_q;
  logic [NUM_CROSS-1:0][LOW_W-1:0] s5_bits_q, s6_bits_low_q, s6_bits_mid_q;
  logic signed [NUM_CROSS-1:0][EDGE_C_W-2*LOW_W-1:0] s6_top_q;
  diff_t [2:0] s3_a_q, s3_b_q, s4_a_q, s4_b_q, s5_a_q, s5_b_q, s6_a_q, s6_b_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int k = 0; k < NUM_CROSS; k++) begin
        s3_high_q[k] <= H_W'($signed(s2_pos_q[k].high)) - H_W'($signed(s2_neg_q[k].high));
        s3_mid_pos_q[k] <= M_W'($signed(s2_pos_q[k].mid_a)) + M_W'($signed(s2_pos_q[k].mid_b));
        s3_mid_neg_q[k] <= M_W'($signed(s2_neg_q[k].mid_a)) + M_W'($signed(s2_neg_q[k].mid_b));
        s3_low_q[k] <= $signed({1'b0, s2_pos_q[k].low}) - $signed({1'b0, s2_neg_q[k].low});

        s4_high_q[k] <= s3_high_q[k];
        s4_mid_q[k] <= s3_mid_pos_q[k] - s3_mid_neg_q[k];
        s4_low_q[k] <= s3_low_q[k];

        s5_high_q[k] <= s4_high_q[k];
        s5_sum_q[k] <= T_W'($signed(s4_mid_q[k])) + T_W'($signed(s4_low_q[k]) >>> LOW_W);
        s5_bits_q[k] <= s4_low_q[k][LOW_W-1:0];

        s6_top_q[k] <= (EDGE_C_W - 2 * LOW_W)'($signed(
            s5_sum_q[k]
        ) >>> LOW_W) + (EDGE_C_W - 2 * LOW_W)'($signed(
            s5_high_q[k]
        ));
        s6_bits_mid_q[k] <= s5_sum_q[k][LOW_W-1:0];
        s6_bits_low_q[k] <= s5_bits_q[k];
      end
      s3_a_q <= s2_a_q;
      s3_b_q <= s2_b_q;
      s4_a_q <= s3_a_q;
      s4_b_q <= s3_b_q;
      s5_a_q <= s4_a_q;
      s5_b_q <= s4_b_q;
      s6_a_q <= s5_a_q;
      s6_b_q <= s5_b_q;
    end
  end

  logic signed [NUM_CROSS-1:0][EDGE_C_W-1:0] s6_value;

  always_comb begin
    for (int k = 0; k < NUM_CROSS; k++) begin
      s6_value[k] = {s6_top_q[k], s6_bits_mid_q[k], s6_bits_low_q[k]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 7 and 8: orientation, negating the low half first
  // ---------------------------------------------------------------------------
  logic s7_flip_q;
  logic signed [EDGE_C_W-1:0] s7_area_q, s8_area_q;
  logic [2:0][           SPLIT_W:0] s7_low_q;
  logic [2:0][EDGE_C_W-SPLIT_W-1:0] s7_high_q;
  logic [2:0][         SPLIT_W-1:0] s8_low_q;
  logic [2:0][EDGE_C_W-SPLIT_W-1:0] s8_high_q;
  diff_t [2:0] s7_a_q, s7_b_q, s8_a_q, s8_b_q;

  logic s6_flip;

  assign s6_flip = s6_value[3][EDGE_C_W-1];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s7_flip_q <= s6_flip;
      s7_area_q <= s6_value[3];
      for (int k = 0; k < 3; k++) begin
        if (s6_flip) begin
          s7_low_q[k] <= {1'b0, ~s6_value[k][SPLIT_W-1:0]} + (SPLIT_W + 1)'(1);
          s7_high_q[k] <= ~s6_value[k][EDGE_C_W-1:SPLIT_W];
          s7_a_q[k] <= -s6_a_q[k];
          s7_b_q[k] <= -s6_b_q[k];
        end else begin
          s7_low_q[k] <= {1'b0, s6_value[k][SPLIT_W-1:0]};
          s7_high_q[k] <= s6_value[k][EDGE_C_W-1:SPLIT_W];
          s7_a_q[k] <= s6_a_q[k];
          s7_b_q[k] <= s6_b_q[k];
        end
      end

      s8_area_q <= s7_area_q;
      for (int k = 0; k < 3; k++) begin
        s8_low_q[k]  <= s7_low_q[k][SPLIT_W-1:0];
        s8_high_q[k] <= s7_high_q[k] + (EDGE_C_W - SPLIT_W)'(s7_low_q[k][SPLIT_W] && s7_flip_q);
        s8_a_q[k]    <= s7_a_q[k];
        s8_b_q[k]    <= s7_b_q[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      edges_o[k].a = s8_a_q[k];
      edges_o[k].b = s8_b_q[k];
      edges_o[k].c = {s8_high_q[k], s8_low_q[k]};
    end
  end

  assign valid_o = valid_q[NUM_STAGES-1];
  assign area_o  = s8_area_q;
  assign user_o  = user_q[NUM_STAGES-1];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT_KNOWN(a_edge_valid_known, valid_o)
  `TPZ_ASSERT_KNOWN(a_edge_out_known, {edges_o, area_o}, valid_o)

endmodule
