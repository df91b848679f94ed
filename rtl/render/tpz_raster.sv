// =============================================================================
// tpz_raster.sv : edge and depth-plane setup, quad generation
// =============================================================================
`include "tpz_assert.svh"

module tpz_raster
  import tpz_pkg::*;
  import tpz_raster_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  pass_desc_t   desc_i,
    input  partition_t   part_i,
    input  logic         prim_valid_i,
    output logic         prim_ready_o,
    input  raster_prim_t prim_i,
    output logic         quad_valid_o,
    input  logic         quad_ready_i,
    output quad_beat_t   quad_o
);

  // ---------------------------------------------------------------------------
  // Clip rectangle, inclusive pixel bounds
  // ---------------------------------------------------------------------------
  logic signed [FRAME_W:0] clip_x0, clip_x1, clip_y0, clip_y1;

  always_comb begin
    clip_x0 = '0;
    clip_y0 = '0;
    clip_x1 = $signed({1'b0, desc_i.width}) - (FRAME_W + 1)'(1);
    clip_y1 = $signed({1'b0, desc_i.height}) - (FRAME_W + 1)'(1);
    if (desc_i.scissor_en) begin
      clip_x0 = $signed({1'b0, desc_i.scissor_x0});
      clip_y0 = $signed({1'b0, desc_i.scissor_y0});
      if (desc_i.scissor_x1 < desc_i.width) begin
        clip_x1 = $signed({1'b0, desc_i.scissor_x1}) - (FRAME_W + 1)'(1);
      end
      if (desc_i.scissor_y1 < desc_i.height) begin
        clip_y1 = $signed({1'b0, desc_i.scissor_y1}) - (FRAME_W + 1)'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass settings
  // ---------------------------------------------------------------------------
  // The descriptor is selected by the render context in front of every render
  // unit, so its fields are registered here before they reach the multipliers.
  // The render context changes many clocks before the first primitive of its
  // tile arrives, which the check below holds.
  typedef struct packed {
    logic signed [FRAME_W:0] clip_x0;
    logic signed [FRAME_W:0] clip_x1;
    logic signed [FRAME_W:0] clip_y0;
    logic signed [FRAME_W:0] clip_y1;
    logic                    front_ccw;
    logic [1:0]              samples_log2;
    sample_pos_t [7:0]       sample_pos;
    logic [5:0]              tile_w;
    logic [5:0]              tile_h;
  } settings_t;

  settings_t settings;
  settings_t settings_q;

  always_comb begin
    settings.clip_x0      = clip_x0;
    settings.clip_x1      = clip_x1;
    settings.clip_y0      = clip_y0;
    settings.clip_y1      = clip_y1;
    settings.front_ccw    = desc_i.front_ccw;
    settings.samples_log2 = desc_i.samples_log2;
    settings.sample_pos   = desc_i.sample_pos;
    settings.tile_w       = part_i.tile_w;
    settings.tile_h       = part_i.tile_h;
  end

  always_ff @(posedge clk_i) begin
    settings_q <= settings;
  end

  // ---------------------------------------------------------------------------
  // Setup and walk
  // ---------------------------------------------------------------------------
  logic         rec_valid;
  logic         rec_ready;
  rast_record_t rec;

  tpz_raster_setup u_setup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .front_ccw_i (settings_q.front_ccw),
      .clip_x0_i   (settings_q.clip_x0),
      .clip_x1_i   (settings_q.clip_x1),
      .clip_y0_i   (settings_q.clip_y0),
      .clip_y1_i   (settings_q.clip_y1),
      .tile_w_i    (settings_q.tile_w),
      .tile_h_i    (settings_q.tile_h),
      .prim_valid_i(prim_valid_i),
      .prim_ready_o(prim_ready_o),
      .prim_i      (prim_i),
      .rec_valid_o (rec_valid),
      .rec_ready_i (rec_ready),
      .rec_o       (rec)
  );

  tpz_raster_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .samples_log2_i(settings_q.samples_log2),
      .sample_pos_i  (settings_q.sample_pos),
      .tile_w_i      (settings_q.tile_w),
      .rec_valid_i   (rec_valid),
      .rec_ready_o   (rec_ready),
      .rec_i         (rec),
      .quad_valid_o  (quad_valid_o),
      .quad_ready_i  (quad_ready_i),
      .quad_o        (quad_o)
  );

  // Only the rasterizer's own descriptor fields are read
  logic unused_desc;
  assign unused_desc = ^{desc_i, part_i};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT_HANDSHAKE(a_raster_prim_hold, prim_valid_i, prim_ready_o, prim_i)
  `TPZ_ASSERT_HANDSHAKE(a_raster_quad_hold, quad_valid_o, quad_ready_i, quad_o)
  `TPZ_ASSERT(a_raster_settings_settled, (prim_valid_i || rec_valid) |-> settings_q == settings)
  if (MAX_SAMPLES_LOG < 3) begin : g_sample_check
    `TPZ_ASSERT(a_raster_samples, desc_i.samples_log2 <= 2'(MAX_SAMPLES_LOG))
  end

endmodule
