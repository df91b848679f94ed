// =============================================================================
// tpz_raster_plane.sv : binary32 depth-plane gradients
// =============================================================================
`include "tpz_assert.svh"

module tpz_raster_plane
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
  import tpz_fp_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    en_i,
    input  logic                                    valid_i,
    input  logic signed [EDGE_C_W-1:0]              area_i,
    input  logic signed [         2:0][COORD_W-1:0] x_i,
    input  logic signed [         2:0][COORD_W-1:0] y_i,
    input  logic        [         2:0][       31:0] z_i,
    output logic                                    valid_o,
    output logic        [        31:0]              dzdx_o,
    output logic        [        31:0]              dzdy_o
);

  localparam int unsigned DIFF_W = COORD_W + 1;
  localparam logic [31:0] FP_256 = 32'h4380_0000;

  function automatic logic [31:0] negate(logic [31:0] value);
    negate = {~value[31], value[30:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Reciprocal of the area
  // ---------------------------------------------------------------------------
  logic        area_valid;
  logic [31:0] area_fp;

  tpz_fp_from_int #(
      .INT_W(EDGE_C_W),
      .SCALE(0)
  ) u_area (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (valid_i),
      .value_i (area_i),
      .valid_o (area_valid),
      .result_o(area_fp)
  );

  // Seed: sign, exponent 253 - e, the table entry as the top mantissa bits
  logic        seed_valid_q;
  logic [31:0] seed_divisor_q;
  logic [31:0] seed_q;
  logic [ 8:0] seed_entry;

  tpz_recip_table u_table (
      .index_i(area_fp[22:16]),
      .seed_o (seed_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_valid_q <= 1'b0;
    end else if (en_i) begin
      seed_valid_q <= area_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      seed_divisor_q <= area_fp;
      seed_q         <= {area_fp[31], 8'd253 - area_fp[30:23], seed_entry, 14'h0};
    end
  end

  // First Newton-Raphson step
  logic t1_valid, u1_valid, y1_valid, seed_late_valid, divisor_late_valid;
  logic [31:0] t1, u1, y1, seed_late, divisor_late;

  tpz_fp_mul u_t1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (seed_valid_q),
      .a_i     (seed_divisor_q),
      .b_i     (seed_q),
      .valid_o (t1_valid),
      .result_o(t1)
  );

  tpz_fp_add u_u1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (t1_valid),
      .a_i     (FP_TWO),
      .b_i     (negate(t1)),
      .valid_o (u1_valid),
      .result_o(u1)
  );

  tpz_raster_delay #(
      .WIDTH (32),
      .STAGES(FP_MUL_LAT + FP_ADD_LAT)
  ) u_seed_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .valid_i(seed_valid_q),
      .data_i (seed_q),
      .valid_o(seed_late_valid),
      .data_o (seed_late)
  );

  tpz_fp_mul u_y1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (u1_valid),
      .a_i     (seed_late),
      .b_i     (u1),
      .valid_o (y1_valid),
      .result_o(y1)
  );

  // Second Newton-Raphson step
  logic t2_valid, u2_valid, y2_valid, y1_late_valid;
  logic [31:0] t2, u2, y2, y1_late;

  tpz_raster_delay #(
      .WIDTH (32),
      .STAGES(2 * FP_MUL_LAT + FP_ADD_LAT)
  ) u_divisor_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .valid_i(seed_valid_q),
      .data_i (seed_divisor_q),
      .valid_o(divisor_late_valid),
      .data_o (divisor_late)
  );

  tpz_fp_mul u_t2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (y1_valid),
      .a_i     (divisor_late),
      .b_i     (y1),
      .valid_o (t2_valid),
      .result_o(t2)
  );

  tpz_fp_add u_u2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (t2_valid),
      .a_i     (FP_TWO),
      .b_i     (negate(t2)),
      .valid_o (u2_valid),
      .result_o(u2)
  );

  tpz_raster_delay #(
      .WIDTH (32),
      .STAGES(FP_MUL_LAT + FP_ADD_LAT)
  ) u_y1_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .valid_i(y1_valid),
      .data_i (y1),
      .valid_o(y1_late_valid),
      .data_o (y1_late)
  );

  tpz_fp_mul u_y2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (u2_valid),
      .a_i     (y1_late),
      .b_i     (u2),
      .valid_o (y2_valid),
      .result_o(y2)
  );

  // ---------------------------------------------------------------------------
  // Numerators
  // ---------------------------------------------------------------------------
  // Index 0 dx1, 1 dy1, 2 dx2, 3 dy2; every conversion is exact.
  logic                          diff_valid_q;
  logic signed [3:0][DIFF_W-1:0] diff_q;
  logic [3:0] conv_valid, conv_late_valid;
  logic [3:0][31:0] conv, conv_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
    end else if (en_i) begin
      diff_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      diff_q[0] <= DIFF_W'($signed(x_i[1])) - DIFF_W'($signed(x_i[0]));
      diff_q[1] <= DIFF_W'($signed(y_i[1])) - DIFF_W'($signed(y_i[0]));
      diff_q[2] <= DIFF_W'($signed(x_i[2])) - DIFF_W'($signed(x_i[0]));
      diff_q[3] <= DIFF_W'($signed(y_i[2])) - DIFF_W'($signed(y_i[0]));
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_conv
    tpz_fp_from_int #(
        .INT_W(DIFF_W),
        .SCALE(0)
    ) u_conv (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (diff_valid_q),
        .value_i ($signed(diff_q[i])),
        .valid_o (conv_valid[i]),
        .result_o(conv[i])
    );

    tpz_raster_delay #(
        .WIDTH (32),
        .STAGES(FP_ADD_LAT - FP_CONV_LAT - 1)
    ) u_conv_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .valid_i(conv_valid[i]),
        .data_i (conv[i]),
        .valid_o(conv_late_valid[i]),
        .data_o (conv_late[i])
    );
  end

  logic [1:0]       dz_valid;
  logic [1:0][31:0] dz;

  for (genvar i = 0; i < 2; i++) begin : g_dz
    tpz_fp_add u_dz (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_i),
        .a_i     (z_i[i+1]),
        .b_i     (negate(z_i[0])),
        .valid_o (dz_valid[i]),
        .result_o(dz[i])
    );
  end

  // na = dz1*dy2 - dz2*dy1, nb = dz2*dx1 - dz1*dx2
  logic [3:0]       product_valid;
  logic [3:0][31:0] product;
  logic [1:0] numerator_valid, numerator_late_valid;
  logic [1:0][31:0] numerator, numerator_late;

  localparam int unsigned PRODUCT_DZ[4] = '{0, 1, 1, 0};
  localparam int unsigned PRODUCT_DIFF[4] = '{3, 1, 0, 2};

  for (genvar i = 0; i < 4; i++) begin : g_product
    tpz_fp_mul u_product (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (dz_valid[0]),
        .a_i     (dz[PRODUCT_DZ[i]]),
        .b_i     (conv_late[PRODUCT_DIFF[i]]),
        .valid_o (product_valid[i]),
        .result_o(product[i])
    );
  end

  for (genvar i = 0; i < 2; i++) begin : g_numerator
    tpz_fp_add u_numerator (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (product_valid[2*i]),
        .a_i     (product[2*i]),
        .b_i     (negate(product[2*i+1])),
        .valid_o (numerator_valid[i]),
        .result_o(numerator[i])
    );

    tpz_raster_delay #(
        .WIDTH (32),
        .STAGES(FP_CONV_LAT + 1 + 3 * FP_MUL_LAT)
    ) u_numerator_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .valid_i(numerator_valid[i]),
        .data_i (numerator[i]),
        .valid_o(numerator_late_valid[i]),
        .data_o (numerator_late[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Gradients: numerator * reciprocal * 256
  // ---------------------------------------------------------------------------
  logic [1:0] ratio_valid, gradient_valid;
  logic [1:0][31:0] ratio, gradient;

  for (genvar i = 0; i < 2; i++) begin : g_gradient
    tpz_fp_mul u_ratio (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (y2_valid),
        .a_i     (numerator_late[i]),
        .b_i     (y2),
        .valid_o (ratio_valid[i]),
        .result_o(ratio[i])
    );

    tpz_fp_mul u_scale (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (ratio_valid[i]),
        .a_i     (ratio[i]),
        .b_i     (FP_256),
        .valid_o (gradient_valid[i]),
        .result_o(gradient[i])
    );
  end

  assign valid_o = gradient_valid[0];
  assign dzdx_o  = gradient[0];
  assign dzdy_o  = gradient[1];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Operands of every unit must belong to the same primitive
  `TPZ_ASSERT(a_plane_join_y1, u1_valid == seed_late_valid)
  `TPZ_ASSERT(a_plane_join_t2, y1_valid == divisor_late_valid)
  `TPZ_ASSERT(a_plane_join_y2, u2_valid == y1_late_valid)
  `TPZ_ASSERT(a_plane_join_products, dz_valid == {2{conv_late_valid[0]}})
  `TPZ_ASSERT(a_plane_join_conv, &conv_late_valid == |conv_late_valid)
  `TPZ_ASSERT(a_plane_join_ratio, numerator_late_valid == {2{y2_valid}})
  `TPZ_ASSERT(a_plane_join_out, gradient_valid[1] == gradient_valid[0])
  `TPZ_ASSERT(a_plane_join_product_pairs, &product_valid == |product_valid)

endmodule
