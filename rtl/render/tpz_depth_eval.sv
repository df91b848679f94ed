// =============================================================================
// tpz_depth_eval.sv : plane depth at one sample of a quad, in stored format
// =============================================================================
`include "tpz_assert.svh"

module tpz_depth_eval
  import tpz_pkg::*;
  import tpz_fp_pkg::*;
  import tpz_depth_pkg::*;
#(
    localparam int unsigned QUAD_LANES = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  ds_fmt_e                             fmt_i,
    input  logic                                valid_i,
    input  depth_plane_t                        plane_i,
    input  logic         [   FRAME_W-1:0]       x_i,
    input  logic         [   FRAME_W-1:0]       y_i,
    input  sample_pos_t                         pos_i,
    input  logic         [QUAD_LANES-1:0]       active_i,
    output logic                                valid_o,
    output logic         [QUAD_LANES-1:0][31:0] value_o,
    output logic         [QUAD_LANES-1:0][31:0] key_o,
    output ds_range_t                           range_o,
    output logic                                nan_o
);

  localparam int unsigned OFFSET_W = COORD_W + 1;

  // Lane p of the quad sits in column p % 2 and row p / 2. The lanes of a
  // column share dzdx * fx and z0 + dzdx * fx, and the lanes of a row share
  // dzdy * fy, so each product is formed once and each coefficient drives two
  // multipliers instead of four.

  // ---------------------------------------------------------------------------
  // Offsets from vertex 0 in 1/256 pixel
  // ---------------------------------------------------------------------------
  logic offset_valid_q;
  logic signed [OFFSET_W-1:0] offset_x_q[2];
  logic signed [OFFSET_W-1:0] offset_y_q[2];
  logic [31:0] z0_q, dzdx_q, dzdy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= 1'b0;
    end else begin
      offset_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int side = 0; side < 2; side++) begin
      offset_x_q[side] <= $signed(
          {2'b00, FRAME_W'(x_i + FRAME_W'(side)), pos_i.x, 4'h0}
      ) - OFFSET_W'($signed(
          plane_i.x0
      ));
      offset_y_q[side] <= $signed(
          {2'b00, FRAME_W'(y_i + FRAME_W'(side)), pos_i.y, 4'h0}
      ) - OFFSET_W'($signed(
          plane_i.y0
      ));
    end
    z0_q   <= plane_i.z0;
    dzdx_q <= plane_i.dzdx;
    dzdy_q <= plane_i.dzdy;
  end

  // ---------------------------------------------------------------------------
  // fx = i2f(ex) * 2^-8 per column, fy likewise per row
  // ---------------------------------------------------------------------------
  // The offsets stay below 2^24, so converting with the scale folded into the
  // exponent gives exactly the bits of the conversion followed by fmul(2^-8).
  logic [1:0]       fx_valid;
  logic [1:0]       fy_valid;
  logic [1:0][31:0] fx;
  logic [1:0][31:0] fy;

  for (genvar side = 0; side < 2; side++) begin : g_convert
    tpz_fp_from_int #(
        .INT_W(OFFSET_W),
        .SCALE(-8)
    ) u_fx (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (offset_valid_q),
        .value_i (offset_x_q[side]),
        .valid_o (fx_valid[side]),
        .result_o(fx[side])
    );

    tpz_fp_from_int #(
        .INT_W(OFFSET_W),
        .SCALE(-8)
    ) u_fy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (offset_valid_q),
        .value_i (offset_y_q[side]),
        .valid_o (fy_valid[side]),
        .result_o(fy[side])
    );
  end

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
  // partial = fadd(z0, dzdx * fx) per column, my = dzdy * fy per row
  // ---------------------------------------------------------------------------
  logic [ 1:0]       mx_valid;
  logic [ 1:0]       my_valid;
  logic [ 1:0]       partial_valid;
  logic [ 1:0]       my_late_valid;
  logic [ 1:0][31:0] mx;
  logic [ 1:0][31:0] my;
  logic [ 1:0][31:0] partial;
  logic [ 1:0][31:0] my_late;
  logic              z0_late_valid;
  logic [31:0]       z0_late;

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

  for (genvar side = 0; side < 2; side++) begin : g_products
    tpz_fp_mul u_mx (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (fx_valid[side]),
        .a_i     (coef[63:32]),
        .b_i     (fx[side]),
        .valid_o (mx_valid[side]),
        .result_o(mx[side])
    );

    tpz_fp_mul u_my (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (fy_valid[side]),
        .a_i     (coef[31:0]),
        .b_i     (fy[side]),
        .valid_o (my_valid[side]),
        .result_o(my[side])
    );

    tpz_fp_add u_partial (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (mx_valid[side]),
        .a_i     (z0_late),
        .b_i     (mx[side]),
        .valid_o (partial_valid[side]),
        .result_o(partial[side])
    );

    tpz_raster_delay #(
        .WIDTH (32),
        .STAGES(FP_ADD_LAT)
    ) u_my_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (1'b1),
        .valid_i(my_valid[side]),
        .data_i (my[side]),
        .valid_o(my_late_valid[side]),
        .data_o (my_late[side])
    );
  end

  // ---------------------------------------------------------------------------
  // Per lane: z = fadd(partial, my), then the stored format
  // ---------------------------------------------------------------------------
  logic [31:0] scale;
  logic [QUAD_LANES-1:0] z_valid;
  logic [QUAD_LANES-1:0] scaled_valid;
  logic [QUAD_LANES-1:0] z_late_valid;
  logic [QUAD_LANES-1:0] rint_valid;
  logic [QUAD_LANES-1:0][31:0] rint_value;
  logic [QUAD_LANES-1:0][31:0] rint_key;

  assign scale = (fmt_i == DS_D16) ? FP_D16_SCALE : FP_D24_SCALE;

  for (genvar lane = 0; lane < QUAD_LANES; lane++) begin : g_lane
    logic [31:0] z;

    tpz_fp_add u_z (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (partial_valid[lane%2]),
        .a_i     (partial[lane%2]),
        .b_i     (my_late[lane/2]),
        .valid_o (z_valid[lane]),
        .result_o(z)
    );

    // Clamp: NaN, negatives and -0 give +0, anything above 1.0 gives 1.0
    logic [31:0] clamped;

    always_comb begin
      if (fp_is_nan(z[30:0]) || z[31] || fp_is_zero(z[30:23])) begin
        clamped = 32'h0;
      end else if (z[30:0] > FP_ONE[30:0]) begin
        clamped = FP_ONE;
      end else begin
        clamped = z;
      end
    end

    // Scale by 2^n - 1
    logic [31:0] scaled;
    logic [31:0] z_late;

    tpz_fp_mul u_scale (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (z_valid[lane]),
        .a_i     (clamped),
        .b_i     (scale),
        .valid_o (scaled_valid[lane]),
        .result_o(scaled)
    );

    tpz_raster_delay #(
        .WIDTH (32),
        .STAGES(FP_MUL_LAT)
    ) u_z_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (1'b1),
        .valid_i(z_valid[lane]),
        .data_i (z),
        .valid_o(z_late_valid[lane]),
        .data_o (z_late)
    );

    // rint in one clock: align the significand, round half to even
    logic        rint_valid_q;
    logic [31:0] rint_value_q;
    logic [31:0] rint_key_q;
    logic [ 5:0] right_shift;
    logic [47:0] aligned;
    logic [24:0] whole;
    logic        guard;
    logic        sticky;
    logic [31:0] rounded;

    always_comb begin
      // The scaled value is below 2^24, so the exponent is at most 127 + 23
      right_shift = 6'(8'd151 - scaled[30:23]);
      aligned     = {1'b1, scaled[22:0], 24'h0} >> right_shift;
      if (scaled[30:23] < 8'd126) begin
        aligned = '0;
      end
      whole   = aligned[47:23];
      guard   = aligned[22];
      sticky  = |aligned[21:0];
      rounded = 32'(whole + 25'(guard && (sticky || whole[0])));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rint_valid_q <= 1'b0;
      end else begin
        rint_valid_q <= scaled_valid[lane];
      end
    end

    // The order key goes with the value, for the depth bounds
    always_ff @(posedge clk_i) begin
      if (fmt_i == DS_D32F) begin
        rint_value_q <= z_late;
        rint_key_q   <= ds_order_key(fmt_i, z_late);
      end else begin
        rint_value_q <= rounded;
        rint_key_q   <= ds_order_key(fmt_i, rounded);
      end
    end

    assign rint_valid[lane] = rint_valid_q;
    assign rint_value[lane] = rint_value_q;
    assign rint_key[lane]   = rint_key_q;

    `TPZ_ASSERT(a_eval_join_scale, scaled_valid[lane] == z_late_valid[lane])
    `TPZ_ASSERT(a_eval_scaled_positive, scaled_valid[lane] |-> !scaled[31])
  end

  // ---------------------------------------------------------------------------
  // Key range of the covered lanes
  // ---------------------------------------------------------------------------
  // The lowest and highest key of the quad are merged here, in the clock
  // after the rounding, so that the depth bounds take the quad's range ready
  // made and keep one merge level of their own.
  logic                       active_valid;
  logic      [QUAD_LANES-1:0] active;
  ds_range_t                  quad_range;
  logic                       quad_nan;
  ds_fmt_e                    range_fmt_q;

  // The format of the NaN test is taken a clock late, like the depth bounds'
  // own copy, to keep the descriptor port off the merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_fmt_q <= DS_NONE;
    end else begin
      range_fmt_q <= fmt_i;
    end
  end

  tpz_raster_delay #(
      .WIDTH (QUAD_LANES),
      .STAGES(DS_EVAL_LAT - 1)
  ) u_active_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .valid_i(valid_i),
      .data_i (active_i),
      .valid_o(active_valid),
      .data_o (active)
  );

  always_comb begin
    ds_range_t [QUAD_LANES-1:0] leaf;
    quad_nan = 1'b0;
    for (int lane = 0; lane < QUAD_LANES; lane++) begin
      leaf[lane].any  = active[lane] && !ds_is_nan(range_fmt_q, rint_value[lane]);
      leaf[lane].low  = rint_key[lane];
      leaf[lane].high = rint_key[lane];
      quad_nan |= active[lane] && ds_is_nan(range_fmt_q, rint_value[lane]);
    end
    quad_range = ds_key_range_merge(ds_key_range_merge(leaf[0], leaf[1]),
                                    ds_key_range_merge(leaf[2], leaf[3]));
  end

  logic                             out_valid_q;
  logic      [QUAD_LANES-1:0][31:0] out_value_q;
  logic      [QUAD_LANES-1:0][31:0] out_key_q;
  ds_range_t                        out_range_q;
  logic                             out_nan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= rint_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    out_value_q <= rint_value;
    out_key_q   <= rint_key;
    out_range_q <= quad_range;
    out_nan_q   <= quad_nan;
  end

  assign valid_o = out_valid_q;
  assign value_o = out_value_q;
  assign key_o   = out_key_q;
  assign range_o = out_range_q;
  assign nan_o   = out_nan_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_eval_join_fx, (fx_valid == {2{coef_valid}}) && (fy_valid == fx_valid))
  `TPZ_ASSERT(a_eval_join_partial, mx_valid == {2{z0_late_valid}})
  `TPZ_ASSERT(a_eval_join_z, partial_valid == my_late_valid)
  `TPZ_ASSERT(a_eval_lanes_together, rint_valid == {QUAD_LANES{rint_valid[0]}})
  `TPZ_ASSERT(a_eval_join_active, active_valid == rint_valid[0])
  `TPZ_ASSERT_KNOWN(a_eval_value_known, value_o, valid_o)

endmodule
