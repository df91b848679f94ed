// =============================================================================
// tpz_depth_eval.sv : plane depth at one sample, in stored format
// =============================================================================
`include "tpz_assert.svh"

module tpz_depth_eval
  import tpz_pkg::*;
  import tpz_fp_pkg::*;
  import tpz_depth_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ds_fmt_e                    fmt_i,
    input  logic                       valid_i,
    input  depth_plane_t               plane_i,
    input  logic         [FRAME_W-1:0] x_i,
    input  logic         [FRAME_W-1:0] y_i,
    input  sample_pos_t                pos_i,
    output logic                       valid_o,
    output logic         [       31:0] value_o,
    output logic         [       31:0] key_o
);

  localparam int unsigned OFFSET_W = COORD_W + 1;

  // ---------------------------------------------------------------------------
  // Offsets from vertex 0 in 1/256 pixel
  // ---------------------------------------------------------------------------
  logic offset_valid_q;
  logic signed [OFFSET_W-1:0] offset_x_q, offset_y_q;
  logic [31:0] z0_q, dzdx_q, dzdy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= 1'b0;
    end else begin
      offset_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    offset_x_q <= $signed({2'b00, x_i, pos_i.x, 4'h0}) - OFFSET_W'($signed(plane_i.x0));
    offset_y_q <= $signed({2'b00, y_i, pos_i.y, 4'h0}) - OFFSET_W'($signed(plane_i.y0));
    z0_q       <= plane_i.z0;
    dzdx_q     <= plane_i.dzdx;
    dzdy_q     <= plane_i.dzdy;
  end

  // ---------------------------------------------------------------------------
  // fx = i2f(ex) * 2^-8, fy likewise
  // ---------------------------------------------------------------------------
  // The offsets stay below 2^24, so converting with the scale folded into the
  // exponent gives exactly the bits of the conversion followed by fmul(2^-8).
  logic fx_valid, fy_valid;
  logic [31:0] fx, fy;

  tpz_fp_from_int #(
      .INT_W(OFFSET_W),
      .SCALE(-8)
  ) u_fx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (offset_valid_q),
      .value_i (offset_x_q),
      .valid_o (fx_valid),
      .result_o(fx)
  );

  tpz_fp_from_int #(
      .INT_W(OFFSET_W),
      .SCALE(-8)
  ) u_fy (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (offset_valid_q),
      .value_i (offset_y_q),
      .valid_o (fy_valid),
      .result_o(fy)
  );

  logic        coef_valid;
  logic [95:0] coef;

  tpz_raster_delay #(
      .WIDTH (96),
      .STAGES(FP_CONV_LAT)
  ) u_coef_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .valid_i(offset_valid_q),
      .data_i ({z0_q, dzdx_q, dzdy_q}),
      .valid_o(coef_valid),
      .data_o (coef)
  );

  // ---------------------------------------------------------------------------
  // z = fadd(fadd(z0, dzdx * fx), dzdy * fy)
  // ---------------------------------------------------------------------------
  logic mx_valid, my_valid, z0_late_valid, partial_valid, my_late_valid, z_valid;
  logic [31:0] mx, my, z0_late, partial, my_late, z;

  tpz_fp_mul u_mx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (fx_valid),
      .a_i     (coef[63:32]),
      .b_i     (fx),
      .valid_o (mx_valid),
      .result_o(mx)
  );

  tpz_fp_mul u_my (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (fy_valid),
      .a_i     (coef[31:0]),
      .b_i     (fy),
      .valid_o (my_valid),
      .result_o(my)
  );

  tpz_raster_delay #(
      .WIDTH (32),
      .STAGES(FP_MUL_LAT)
  ) u_z0_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .valid_i(coef_valid),
      .data_i (coef[95:64]),
      .valid_o(z0_late_valid),
      .data_o (z0_late)
  );

  tpz_fp_add u_partial (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (mx_valid),
      .a_i     (z0_late),
      .b_i     (mx),
      .valid_o (partial_valid),
      .result_o(partial)
  );

  tpz_raster_delay #(
      .WIDTH (32),
      .STAGES(FP_ADD_LAT)
  ) u_my_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .valid_i(my_valid),
      .data_i (my),
      .valid_o(my_late_valid),
      .data_o (my_late)
  );

  tpz_fp_add u_z (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (partial_valid),
      .a_i     (partial),
      .b_i     (my_late),
      .valid_o (z_valid),
      .result_o(z)
  );

  // ---------------------------------------------------------------------------
  // Stored format: clamp, scale by 2^n - 1, round to an integer
  // ---------------------------------------------------------------------------
  logic [31:0] clamped;
  logic [31:0] scale;

  // NaN, negatives and -0 give +0, anything above 1.0 gives 1.0
  always_comb begin
    if (fp_is_nan(z[30:0]) || z[31] || fp_is_zero(z[30:23])) begin
      clamped = 32'h0;
    end else if (z[30:0] > FP_ONE[30:0]) begin
      clamped = FP_ONE;
    end else begin
      clamped = z;
    end
    scale = (fmt_i == DS_D16) ? FP_D16_SCALE : FP_D24_SCALE;
  end

  logic scaled_valid, z_late_valid;
  logic [31:0] scaled, z_late;

  tpz_fp_mul u_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (z_valid),
      .a_i     (clamped),
      .b_i     (scale),
      .valid_o (scaled_valid),
      .result_o(scaled)
  );

  tpz_raster_delay #(
      .WIDTH (32),
      .STAGES(FP_MUL_LAT)
  ) u_z_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .valid_i(z_valid),
      .data_i (z),
      .valid_o(z_late_valid),
      .data_o (z_late)
  );

  // rint, first stage: align the significand, keep guard and sticky
  logic rint_valid_q, out_valid_q;
  logic [24:0] rint_whole_q;
  logic rint_guard_q, rint_sticky_q;
  logic [31:0] rint_float_q, out_value_q, out_key_q;
  logic [31:0] rounded;

  logic [ 5:0] right_shift;
  logic [47:0] aligned;

  always_comb begin
    // The scaled value is below 2^24, so the exponent is at most 127 + 23
    right_shift = 6'(8'd151 - scaled[30:23]);
    aligned     = {1'b1, scaled[22:0], 24'h0} >> right_shift;
    if (scaled[30:23] < 8'd126) begin
      aligned = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rint_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      rint_valid_q <= scaled_valid;
      out_valid_q  <= rint_valid_q;
    end
  end

  assign rounded = 32'(rint_whole_q + 25'(rint_guard_q && (rint_sticky_q || rint_whole_q[0])));

  always_ff @(posedge clk_i) begin
    rint_whole_q  <= aligned[47:23];
    rint_guard_q  <= aligned[22];
    rint_sticky_q <= |aligned[21:0];
    rint_float_q  <= z_late;
    // rint, second stage: round half to even
    // The order key goes with the value, for the depth bounds
    if (fmt_i == DS_D32F) begin
      out_value_q <= rint_float_q;
      out_key_q   <= ds_order_key(fmt_i, rint_float_q);
    end else begin
      out_value_q <= rounded;
      out_key_q   <= ds_order_key(fmt_i, rounded);
    end
  end

  assign valid_o = out_valid_q;
  assign value_o = out_value_q;
  assign key_o   = out_key_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_eval_join_fx, fx_valid == coef_valid && fy_valid == fx_valid)
  `TPZ_ASSERT(a_eval_join_partial, mx_valid == z0_late_valid)
  `TPZ_ASSERT(a_eval_join_z, partial_valid == my_late_valid)
  `TPZ_ASSERT(a_eval_join_scale, scaled_valid == z_late_valid)
  `TPZ_ASSERT(a_eval_scaled_positive, scaled_valid |-> !scaled[31])
  `TPZ_ASSERT_KNOWN(a_eval_value_known, value_o, valid_o)

endmodule
