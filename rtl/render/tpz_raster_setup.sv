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

  localparam int unsigned FIFO_DEPTH = 56;
  localparam int unsigned BOX_W = COORD_W - 8 + 1;
  localparam int unsigned PLANE_ENTRIES = 4;
  localparam int unsigned ENTRY_W = $clog2(PLANE_ENTRIES);
  // Misses in flight are bounded by the queue and the stages ahead of it
  localparam int unsigned TICKET_W = 7;
  localparam int unsigned MISS_CNT_W = TICKET_W + 1;

  // Depth plane of a record: carried from the cache, or owed by the plane
  // pipeline and then written into cache entry `entry` if `ticket` still owns it
  typedef struct packed {
    logic                known;
    logic [ENTRY_W-1:0]  entry;
    logic [TICKET_W-1:0] ticket;
    logic [31:0]         dzdx;
    logic [31:0]         dzdy;
  } plane_ref_t;

  typedef struct packed {
    raster_prim_t       prim;
    logic [FRAME_W-1:0] tile_px_x;
    logic [FRAME_W-1:0] tile_px_y;
    plane_ref_t         plane;
  } setup_user_t;

  typedef struct packed {
    rast_prim_t prim;
    plane_ref_t plane;
  } queue_entry_t;

  logic front_en;
  logic plane_en;
  logic plane_take;
  logic active_q;
  logic plane_valid;
  logic [31:0] dzdx;
  logic [31:0] dzdy;
  logic s10_valid_q;
  logic queue_ready;
  logic queue_valid;
  queue_entry_t queue_out;

  // The edge and box stages stall only on a full queue, or on a miss that
  // cannot enter the plane pipeline. The plane pipeline stalls only while its
  // result waits behind older records at the queue head.
  logic edge_valid;
  setup_user_t edge_user;
  logic edge_needs_plane;

  assign edge_needs_plane = edge_valid && !edge_user.plane.known;
  assign plane_take       = plane_valid && queue_valid && !queue_out.plane.known && rec_ready_i;
  assign plane_en         = !plane_valid || plane_take;
  assign front_en         = (!s10_valid_q || queue_ready) && (!edge_needs_plane || plane_en);
  assign prim_ready_o     = active_q && front_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Depth-plane cache
  // ---------------------------------------------------------------------------
  // The gradients depend on the three vertices alone, so a primitive seen in
  // a recent tile reuses them and skips the long plane pipeline. Entries are
  // allocated in turn on a miss and filled when the miss leaves the queue.
  logic       [PLANE_ENTRIES-1:0]               cache_full_q;
  vertex_t    [PLANE_ENTRIES-1:0][         2:0] cache_key_q;
  logic       [PLANE_ENTRIES-1:0][TICKET_W-1:0] cache_ticket_q;
  logic       [PLANE_ENTRIES-1:0][        31:0] cache_dzdx_q;
  logic       [PLANE_ENTRIES-1:0][        31:0] cache_dzdy_q;
  logic       [      ENTRY_W-1:0]               alloc_q;
  logic       [     TICKET_W-1:0]               ticket_q;
  logic       [   MISS_CNT_W-1:0]               misses_q;

  logic       [PLANE_ENTRIES-1:0]               cache_match;
  plane_ref_t                                   lookup;
  logic                                         accept;
  logic                                         allocate;
  logic                                         fill;

  always_comb begin
    for (int e = 0; e < PLANE_ENTRIES; e++) begin
      cache_match[e] = cache_full_q[e] && (cache_key_q[e] == prim_i.v);
    end
    lookup        = '0;
    lookup.known  = prim_i.tile_end || (cache_match != '0);
    lookup.entry  = alloc_q;
    lookup.ticket = ticket_q;
    for (int e = PLANE_ENTRIES - 1; e >= 0; e--) begin
      if (cache_match[e]) begin
        lookup.dzdx = cache_dzdx_q[e];
        lookup.dzdy = cache_dzdy_q[e];
      end
    end
  end

  assign accept   = prim_valid_i && prim_ready_o;
  assign allocate = accept && !lookup.known;
  assign fill     = plane_take && (cache_ticket_q[queue_out.plane.entry] == queue_out.plane.ticket);

  // A fill and an allocation of one entry in the same clock leave it empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_full_q   <= '0;
      cache_ticket_q <= '0;
      alloc_q        <= '0;
      ticket_q       <= '0;
      misses_q       <= '0;
    end else begin
      if (fill) begin
        cache_full_q[queue_out.plane.entry] <= 1'b1;
      end
      if (allocate) begin
        cache_full_q[alloc_q]   <= 1'b0;
        cache_ticket_q[alloc_q] <= ticket_q;
        alloc_q                 <= alloc_q + 1'b1;
        ticket_q                <= ticket_q + 1'b1;
      end
      misses_q <= misses_q + MISS_CNT_W'(allocate) - MISS_CNT_W'(plane_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill) begin
      cache_dzdx_q[queue_out.plane.entry] <= dzdx;
      cache_dzdy_q[queue_out.plane.entry] <= dzdy;
    end
    if (allocate) begin
      cache_key_q[alloc_q] <= prim_i.v;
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
    in_user.plane     = lookup;
    origin_x          = COORD_W'({in_user.tile_px_x, 8'h00});
    origin_y          = COORD_W'({in_user.tile_px_y, 8'h00});
    for (int i = 0; i < 3; i++) begin
      in_x[i] = prim_i.v[i].x;
      in_y[i] = prim_i.v[i].y;
    end
  end

  edge_eq_t    [         2:0] edges;
  logic signed [EDGE_C_W-1:0] area;

  tpz_edge #(
      .USER_W($bits(setup_user_t))
  ) u_edge (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (front_en),
      .valid_i   (accept),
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
      .en_i   (plane_en),
      .valid_i(edge_needs_plane && front_en),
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
  plane_ref_t s9_plane_q;
  logic signed [COORD_W-1:0] s9_min_x_q, s9_max_x_q, s9_min_y_q, s9_max_y_q;
  logic s9_zero_area_q;

  function automatic logic signed [COORD_W-1:0] min3(
      logic signed [COORD_W-1:0] a, logic signed [COORD_W-1:0] b, logic signed [COORD_W-1:0] c);
    logic a_b, a_c, b_c;
    a_b = (a <= b);
    a_c = (a <= c);
    b_c = (b <= c);
    if (a_b && a_c) begin
      min3 = a;
    end else if (!a_b && b_c) begin
      min3 = b;
    end else begin
      min3 = c;
    end
  endfunction

  function automatic logic signed [COORD_W-1:0] max3(
      logic signed [COORD_W-1:0] a, logic signed [COORD_W-1:0] b, logic signed [COORD_W-1:0] c);
    logic a_b, a_c, b_c;
    a_b = (a >= b);
    a_c = (a >= c);
    b_c = (b >= c);
    if (a_b && a_c) begin
      max3 = a;
    end else if (!a_b && b_c) begin
      max3 = b;
    end else begin
      max3 = c;
    end
  endfunction

  function automatic logic signed [RAST_TILE_W-1:0] clamp_tile(logic signed [EDGE_C_W-1:0] value);
    if (value > EDGE_C_W'(TILE_CLAMP)) begin
      clamp_tile = TILE_CLAMP;
    end else if (value < -EDGE_C_W'(TILE_CLAMP)) begin
      clamp_tile = -TILE_CLAMP;
    end else begin
      clamp_tile = RAST_TILE_W'(value);
    end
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
    end else if (front_en) begin
      s9_valid_q <= edge_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (front_en) begin
      s9_rec_q       <= s9_rec_d;
      s9_plane_q     <= edge_user.plane;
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
  rast_prim_t s10_rec_q;
  plane_ref_t s10_plane_q;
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
    end else if (front_en) begin
      s10_valid_q <= s9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (front_en) begin
      s10_rec_q       <= s9_rec_q;
      s10_plane_q     <= s9_plane_q;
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
  rast_prim_t   entry_in;
  queue_entry_t queue_in;

  always_comb begin
    tile_x0        = BOX_W'(s10_rec_q.tile_px_x);
    tile_y0        = BOX_W'(s10_rec_q.tile_px_y);
    tile_x1        = tile_x0 + BOX_W'(tile_w_i) - BOX_W'(1);
    tile_y1        = tile_y0 + BOX_W'(tile_h_i) - BOX_W'(1);
    in_x0          = (s10_px0_q > tile_x0) ? s10_px0_q : tile_x0;
    in_x1          = (s10_px1_q < tile_x1) ? s10_px1_q : tile_x1;
    in_y0          = (s10_py0_q > tile_y0) ? s10_py0_q : tile_y0;
    in_y1          = (s10_py1_q < tile_y1) ? s10_py1_q : tile_y1;

    entry_in       = s10_rec_q;
    entry_in.px0   = RAST_PIX_W'(in_x0 - tile_x0);
    entry_in.px1   = RAST_PIX_W'(in_x1 - tile_x0);
    entry_in.py0   = RAST_PIX_W'(in_y0 - tile_y0);
    entry_in.py1   = RAST_PIX_W'(in_y1 - tile_y0);
    entry_in.empty = s10_zero_area_q || (in_x0 > in_x1) || (in_y0 > in_y1);
  end

  assign queue_in.prim  = entry_in;
  assign queue_in.plane = s10_plane_q;

  // Holds each primitive while its depth plane is computed
  tpz_raster_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (front_en && s10_valid_q),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(rec_valid_o && rec_ready_i),
      .out_data_o (queue_out)
  );

  assign rec_valid_o = queue_valid && (queue_out.plane.known || plane_valid);
  assign rec_o.prim  = queue_out.prim;
  assign rec_o.dzdx  = queue_out.plane.known ? queue_out.plane.dzdx : dzdx;
  assign rec_o.dzdy  = queue_out.plane.known ? queue_out.plane.dzdy : dzdy;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [PLANE_ENTRIES-1:0] cache_clash;

  always_comb begin
    for (int e = 0; e < PLANE_ENTRIES; e++) begin
      cache_clash[e] = fill && cache_full_q[e] && (cache_key_q[e] == cache_key_q[queue_out.plane.entry])
                    && ({cache_dzdx_q[e], cache_dzdy_q[e]} != {dzdx, dzdy});
    end
  end

  `TPZ_ASSERT(a_setup_plane_owed, plane_valid |-> queue_valid && misses_q != '0)
  `TPZ_ASSERT(a_setup_plane_order, queue_valid && !queue_out.plane.known |-> misses_q != '0)
  `TPZ_ASSERT(a_setup_ticket_room, misses_q < MISS_CNT_W'(1 << TICKET_W))
  `TPZ_ASSERT(a_setup_tile_end_known,
              edge_valid && edge_user.prim.tile_end |-> edge_user.plane.known)
  `TPZ_ASSERT(a_setup_cache_agrees, cache_clash == '0)
  `TPZ_ASSERT_KNOWN(a_setup_lookup_known, lookup.known, prim_valid_i)
  `TPZ_ASSERT_HANDSHAKE(a_setup_rec_hold, rec_valid_o, rec_ready_i, rec_o)
  `TPZ_ASSERT_KNOWN(a_setup_prim_known, prim_i, prim_valid_i)
  `TPZ_ASSERT(a_setup_ready_in_reset, !active_q |-> !prim_ready_o)

endmodule
