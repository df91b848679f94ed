// =============================================================================
// tpz_raster_setup.sv : edge, bounding-box and depth-plane setup
// =============================================================================
`include "tpz_assert.svh"

module tpz_raster_setup
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
  import tpz_raster_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     front_ccw_i,
    input  logic signed  [FRAME_W:0] clip_x0_i,
    input  logic signed  [FRAME_W:0] clip_x1_i,
    input  logic signed  [FRAME_W:0] clip_y0_i,
    input  logic signed  [FRAME_W:0] clip_y1_i,
    input  logic         [      5:0] tile_w_i,
    input  logic         [      5:0] tile_h_i,
    input  logic                     prim_valid_i,
    output logic                     prim_ready_o,
    input  raster_prim_t             prim_i,
    output logic                     rec_valid_o,
    input  logic                     rec_ready_i,
    output rast_record_t             rec_o
);

  // At most 52 primitives sit between the queue input and the plane output
  localparam int unsigned FIFO_DEPTH = 56;
  localparam int unsigned BOX_W = COORD_W - 8 + 1;

  typedef struct packed {
    raster_prim_t       prim;
    logic [FRAME_W-1:0] tile_px_x;
    logic [FRAME_W-1:0] tile_px_y;
  } setup_user_t;

  logic en;
  logic active_q;
  logic plane_valid;

  // The whole setup pipeline stalls together when the walker is full
  assign en           = !plane_valid || rec_ready_i;
  assign prim_ready_o = active_q && en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Edge functions at the tile origin
  // ---------------------------------------------------------------------------
  setup_user_t in_user;
  logic signed [2:0][COORD_W-1:0] in_x, in_y;
  logic signed [COORD_W-1:0] origin_x, origin_y;

  always_comb begin
    in_user.prim      = prim_i;
    in_user.tile_px_x = FRAME_W'(prim_i.tile_x * tile_w_i);
    in_user.tile_px_y = FRAME_W'(prim_i.tile_y * tile_h_i);
    origin_x          = COORD_W'({in_user.tile_px_x, 8'h00});
    origin_y          = COORD_W'({in_user.tile_px_y, 8'h00});
    for (int i = 0; i < 3; i++) begin
      in_x[i] = prim_i.v[i].x;
      in_y[i] = prim_i.v[i].y;
    end
  end

  logic                       edge_valid;
  edge_eq_t    [         2:0] edges;
  logic signed [EDGE_C_W-1:0] area;
  setup_user_t                edge_user;

  tpz_edge #(
      .USER_W($bits(setup_user_t))
  ) u_edge (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en),
      .valid_i   (prim_valid_i && prim_ready_o),
      .x_i       (in_x),
      .y_i       (in_y),
      .origin_x_i(origin_x),
      .origin_y_i(origin_y),
      .user_i    (in_user),
      .valid_o   (edge_valid),
      .edges_o   (edges),
      .area_o    (area),
      .user_o    (edge_user)
  );

  // ---------------------------------------------------------------------------
  // Depth plane
  // ---------------------------------------------------------------------------
  logic signed [2:0][COORD_W-1:0] edge_x, edge_y;
  logic [2:0][31:0] edge_z;
  logic [31:0] dzdx, dzdy;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      edge_x[i] = edge_user.prim.v[i].x;
      edge_y[i] = edge_user.prim.v[i].y;
      edge_z[i] = edge_user.prim.v[i].z;
    end
  end

  tpz_raster_plane u_plane (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en),
      .valid_i(edge_valid),
      .area_i (area),
      .x_i    (edge_x),
      .y_i    (edge_y),
      .z_i    (edge_z),
      .valid_o(plane_valid),
      .dzdx_o (dzdx),
      .dzdy_o (dzdy)
  );

  // ---------------------------------------------------------------------------
  // Stage 9: vertex extremes, facing, fill rule, clamped edges
  // ---------------------------------------------------------------------------
  logic       s9_valid_q;
  rast_prim_t s9_rec_q;
  logic signed [COORD_W-1:0] s9_min_x_q, s9_max_x_q, s9_min_y_q, s9_max_y_q;
  logic s9_zero_area_q;

  function automatic logic signed [COORD_W-1:0] min3(
      logic signed [COORD_W-1:0] a, logic signed [COORD_W-1:0] b, logic signed [COORD_W-1:0] c);
    logic a_b, a_c, b_c;
    a_b = (a <= b);
    a_c = (a <= c);
    b_c = (b <= c);
    if (a_b && a_c) return a;
    if (!a_b && b_c) return b;
    return c;
  endfunction

  function automatic logic signed [COORD_W-1:0] max3(
      logic signed [COORD_W-1:0] a, logic signed [COORD_W-1:0] b, logic signed [COORD_W-1:0] c);
    logic a_b, a_c, b_c;
    a_b = (a >= b);
    a_c = (a >= c);
    b_c = (b >= c);
    if (a_b && a_c) return a;
    if (!a_b && b_c) return b;
    return c;
  endfunction

  function automatic logic signed [RAST_TILE_W-1:0] clamp_tile(logic signed [EDGE_C_W-1:0] value);
    if (value > EDGE_C_W'(TILE_CLAMP)) return TILE_CLAMP;
    if (value < -EDGE_C_W'(TILE_CLAMP)) return -TILE_CLAMP;
    return RAST_TILE_W'(value);
  endfunction

  rast_prim_t s9_rec_d;

  always_comb begin
    s9_rec_d           = '0;
    s9_rec_d.tile_end  = edge_user.prim.tile_end;
    s9_rec_d.slot      = edge_user.prim.slot;
    s9_rec_d.seq       = edge_user.prim.seq;
    s9_rec_d.attr      = edge_user.prim.attr;
    s9_rec_d.tile_px_x = edge_user.tile_px_x;
    s9_rec_d.tile_px_y = edge_user.tile_px_y;
    s9_rec_d.z0        = edge_user.prim.v[0].z;
    s9_rec_d.x0        = edge_user.prim.v[0].x;
    s9_rec_d.y0        = edge_user.prim.v[0].y;
    // Positive area is clockwise on the screen
    s9_rec_d.back_face = front_ccw_i ? (area > 0) : (area < 0);
    for (int k = 0; k < 3; k++) begin
      s9_rec_d.edges[k].a = $signed(edges[k].a);
      s9_rec_d.edges[k].b = $signed(edges[k].b);
      s9_rec_d.edges[k].c = clamp_tile($signed(edges[k].c));
      s9_rec_d.edges[k].inclusive = ($signed(edges[k].a) > 0) ||
          ($signed(edges[k].a) == 0 && $signed(edges[k].b) > 0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid_q <= 1'b0;
    end else if (en) begin
      s9_valid_q <= edge_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s9_rec_q       <= s9_rec_d;
      s9_min_x_q     <= min3(edge_x[0], edge_x[1], edge_x[2]);
      s9_max_x_q     <= max3(edge_x[0], edge_x[1], edge_x[2]);
      s9_min_y_q     <= min3(edge_y[0], edge_y[1], edge_y[2]);
      s9_max_y_q     <= max3(edge_y[0], edge_y[1], edge_y[2]);
      s9_zero_area_q <= (area == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: pixel box clipped to the frame and scissor
  // ---------------------------------------------------------------------------
  logic       s10_valid_q;
  rast_prim_t s10_rec_q;
  logic       s10_zero_area_q;
  logic signed [BOX_W-1:0] s10_px0_q, s10_px1_q, s10_py0_q, s10_py1_q;

  logic signed [BOX_W-1:0] clip_x0, clip_x1, clip_y0, clip_y1;
  logic signed [BOX_W-1:0] box_x0, box_x1, box_y0, box_y1;

  always_comb begin
    clip_x0 = BOX_W'(clip_x0_i);
    clip_x1 = BOX_W'(clip_x1_i);
    clip_y0 = BOX_W'(clip_y0_i);
    clip_y1 = BOX_W'(clip_y1_i);
    box_x0  = BOX_W'(s9_min_x_q >>> 8);
    box_x1  = BOX_W'(s9_max_x_q >>> 8);
    box_y0  = BOX_W'(s9_min_y_q >>> 8);
    box_y1  = BOX_W'(s9_max_y_q >>> 8);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_valid_q <= 1'b0;
    end else if (en) begin
      s10_valid_q <= s9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s10_rec_q       <= s9_rec_q;
      s10_zero_area_q <= s9_zero_area_q;
      s10_px0_q       <= (box_x0 > clip_x0) ? box_x0 : clip_x0;
      s10_px1_q       <= (box_x1 < clip_x1) ? box_x1 : clip_x1;
      s10_py0_q       <= (box_y0 > clip_y0) ? box_y0 : clip_y0;
      s10_py1_q       <= (box_y1 < clip_y1) ? box_y1 : clip_y1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 11: box inside the tile, into the primitive queue
  // ---------------------------------------------------------------------------
  logic signed [BOX_W-1:0] tile_x0, tile_x1, tile_y0, tile_y1;
  logic signed [BOX_W-1:0] in_x0, in_x1, in_y0, in_y1;
  rast_prim_t queue_in;
  logic       queue_ready;
  logic       queue_valid;
  rast_prim_t queue_out;

  always_comb begin
    tile_x0        = BOX_W'(s10_rec_q.tile_px_x);
    tile_y0        = BOX_W'(s10_rec_q.tile_px_y);
    tile_x1        = tile_x0 + BOX_W'(tile_w_i) - BOX_W'(1);
    tile_y1        = tile_y0 + BOX_W'(tile_h_i) - BOX_W'(1);
    in_x0          = (s10_px0_q > tile_x0) ? s10_px0_q : tile_x0;
    in_x1          = (s10_px1_q < tile_x1) ? s10_px1_q : tile_x1;
    in_y0          = (s10_py0_q > tile_y0) ? s10_py0_q : tile_y0;
    in_y1          = (s10_py1_q < tile_y1) ? s10_py1_q : tile_y1;

    queue_in       = s10_rec_q;
    queue_in.px0   = RAST_PIX_W'(in_x0 - tile_x0);
    queue_in.px1   = RAST_PIX_W'(in_x1 - tile_x0);
    queue_in.py0   = RAST_PIX_W'(in_y0 - tile_y0);
    queue_in.py1   = RAST_PIX_W'(in_y1 - tile_y0);
    queue_in.empty = s10_zero_area_q || (in_x0 > in_x1) || (in_y0 > in_y1);
  end

  // Holds each primitive while its depth plane is computed
  tpz_raster_fifo #(
      .WIDTH($bits(rast_prim_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (en && s10_valid_q),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(plane_valid && rec_ready_i),
      .out_data_o (queue_out)
  );

  assign rec_valid_o = plane_valid;
  assign rec_o.prim  = queue_out;
  assign rec_o.dzdx  = dzdx;
  assign rec_o.dzdy  = dzdy;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_setup_queue_room, en && s10_valid_q |-> queue_ready)
  `TPZ_ASSERT(a_setup_queue_ready, plane_valid |-> queue_valid)
  `TPZ_ASSERT_HANDSHAKE(a_setup_rec_hold, rec_valid_o, rec_ready_i, rec_o)
  `TPZ_ASSERT_KNOWN(a_setup_prim_known, prim_i, prim_valid_i)
  `TPZ_ASSERT(a_setup_ready_in_reset, !active_q |-> !prim_ready_o)

endmodule
