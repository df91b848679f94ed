// =============================================================================
// tpz_axi_fabric.sv : client arbitration onto the heap and render-target ports
// =============================================================================
`include "tpz_assert.svh"

module tpz_axi_fabric
  import tpz_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  // Heap-side clients
  input  axi_hp_req_t lw_req_i,
  output axi_hp_rsp_t lw_rsp_o,
  input  axi_hp_req_t heap_req_i,
  output axi_hp_rsp_t heap_rsp_o,
  input  axi_hp_req_t lr_req_i,
  output axi_hp_rsp_t lr_rsp_o,
  input  axi_hp_req_t vtx_req_i,
  output axi_hp_rsp_t vtx_rsp_o,
  input  axi_hp_req_t bm_req_i,
  output axi_hp_rsp_t bm_rsp_o,
  // Render-target client
  input  axi_rt_req_t rt_req_i,
  output axi_rt_rsp_t rt_rsp_o,
  // Ports. In the Base build every class leaves on the heap port and the
  // render-target port is unused.
  output axi_hp_req_t hp_req_o,
  input  axi_hp_rsp_t hp_rsp_i,
  output axi_rt_req_t rtp_req_o,
  input  axi_rt_rsp_t rtp_rsp_i
);

  // ---------------------------------------------------------------------------
  // Client table
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_HP  = WIDE ? 5 : 6;
  localparam int unsigned IDX_W   = 3;
  localparam int unsigned AW_FIFO = 8;

  localparam int unsigned C_LW   = 0;
  localparam int unsigned C_HEAP = 1;
  localparam int unsigned C_LR   = 2;
  localparam int unsigned C_VTX  = 3;
  localparam int unsigned C_BM   = 4;
  localparam int unsigned C_RT   = 5;

  localparam logic [NUM_HP-1:0] URGENT = WIDE ? '0 : NUM_HP'(1 << C_RT);

  localparam int unsigned NUM_SEL = 2 ** IDX_W;

  axi_hp_req_t [NUM_HP-1:0]  cl_req;
  axi_hp_rsp_t [NUM_HP-1:0]  cl_rsp;
  axi_hp_req_t [NUM_SEL-1:0] cl_sel;

  // The Base build carries the render-target client on the 128-bit heap port.
  // Its structs then have the same width as the heap structs.
  always_comb begin
    cl_req[C_LW]   = lw_req_i;
    cl_req[C_HEAP] = heap_req_i;
    cl_req[C_LR]   = lr_req_i;
    cl_req[C_VTX]  = vtx_req_i;
    cl_req[C_BM]   = bm_req_i;
    if (!WIDE) begin
      cl_req[NUM_HP-1] = axi_hp_req_t'(rt_req_i);
    end
  end

  // Client selection by a stored index reads this copy, whose entries past
  // the last client are idle. An index that no client owns then selects no
  // request rather than a value past the end of the array.
  always_comb begin
    cl_sel = '0;
    for (int c = 0; c < NUM_HP; c++) begin
      cl_sel[c] = cl_req[c];
    end
  end

  assign lw_rsp_o   = cl_rsp[C_LW];
  assign heap_rsp_o = cl_rsp[C_HEAP];
  assign lr_rsp_o   = cl_rsp[C_LR];
  assign vtx_rsp_o  = cl_rsp[C_VTX];
  assign bm_rsp_o   = cl_rsp[C_BM];

  if (WIDE) begin : g_rt_port
    logic r_ready;
    logic live_q;

    // Render-target reads pass a register slice, so the port's ready leaves
    // a register and no path runs from its valid to its ready. Ready stays
    // low in the first clock after reset as well.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q <= 1'b0;
      end else begin
        live_q <= 1'b1;
      end
    end

    tpz_skid #(
      .WIDTH($bits(axi_rt_r_t))
    ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rtp_rsp_i.r_valid && live_q),
      .in_ready_o (r_ready),
      .in_data_i  (rtp_rsp_i.r),
      .out_valid_o(rt_rsp_o.r_valid),
      .out_ready_i(rt_req_i.r_ready),
      .out_data_o (rt_rsp_o.r)
    );

    always_comb begin
      rtp_req_o         = rt_req_i;
      rtp_req_o.r_ready = r_ready && live_q;
    end

    assign rt_rsp_o.aw_ready = rtp_rsp_i.aw_ready;
    assign rt_rsp_o.w_ready  = rtp_rsp_i.w_ready;
    assign rt_rsp_o.b_valid  = rtp_rsp_i.b_valid;
    assign rt_rsp_o.b        = rtp_rsp_i.b;
    assign rt_rsp_o.ar_ready = rtp_rsp_i.ar_ready;
  end else begin : g_rt_shared
    logic unused_rtp_rsp;

    assign unused_rtp_rsp = ^rtp_rsp_i;
    assign rtp_req_o = '0;
    assign rt_rsp_o  = axi_rt_rsp_t'(cl_rsp[NUM_HP-1]);
  end

  // Response routing by the class field of the ID
  function automatic logic [IDX_W-1:0] class_client(logic [AXI_CLASS_W-1:0] cls);
    unique case (axi_class_e'(cls))
      CLS_LIST_WRITE: class_client = IDX_W'(C_LW);
      CLS_HEAP:       class_client = IDX_W'(C_HEAP);
      CLS_LIST_READ:  class_client = IDX_W'(C_LR);
      CLS_VERTEX:     class_client = IDX_W'(C_VTX);
      CLS_BITMAP:     class_client = IDX_W'(C_BM);
      default:        class_client = IDX_W'(C_RT);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  logic [NUM_HP-1:0] ar_req;
  logic              ar_grant_valid;
  logic [IDX_W-1:0]  ar_grant;
  logic              ar_out_ready;
  logic              ar_take;

  for (genvar c = 0; c < NUM_HP; c++) begin : g_ar_req
    assign ar_req[c] = cl_req[c].ar_valid;
  end

  tpz_axi_arb #(
    .N (NUM_HP)
  ) u_ar_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (ar_req),
    .urgent_i  (URGENT),
    .advance_i (ar_take),
    .valid_o   (ar_grant_valid),
    .grant_o   (ar_grant)
  );

  assign ar_take = ar_grant_valid && ar_out_ready;

  tpz_skid #(
    .WIDTH ($bits(axi_ax_t))
  ) u_ar_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (ar_grant_valid),
    .in_ready_o  (ar_out_ready),
    .in_data_i   (cl_sel[ar_grant].ar),
    .out_valid_o (hp_req_o.ar_valid),
    .out_ready_i (hp_rsp_i.ar_ready),
    .out_data_o  (hp_req_o.ar)
  );

  // ---------------------------------------------------------------------------
  // Write address, with the client order kept for the write data
  // ---------------------------------------------------------------------------
  logic [NUM_HP-1:0]         aw_req;
  logic                      aw_grant_valid;
  logic [IDX_W-1:0]          aw_grant;
  logic                      aw_out_ready;
  logic                      aw_order_ready;
  logic                      aw_take;
  logic                      w_owner_valid;
  logic [IDX_W-1:0]          w_owner;
  logic                      w_in_valid;
  logic                      w_in_ready;
  logic                      w_last_take;
  logic [$clog2(AW_FIFO+1)-1:0] unused_w_order_count;

  for (genvar c = 0; c < NUM_HP; c++) begin : g_aw_req
    assign aw_req[c] = cl_req[c].aw_valid;
  end

  tpz_axi_arb #(
    .N (NUM_HP)
  ) u_aw_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (aw_req),
    .urgent_i  (URGENT),
    .advance_i (aw_take),
    .valid_o   (aw_grant_valid),
    .grant_o   (aw_grant)
  );

  assign aw_take = aw_grant_valid && aw_out_ready && aw_order_ready;

  tpz_skid #(
    .WIDTH ($bits(axi_ax_t))
  ) u_aw_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (aw_grant_valid && aw_order_ready),
    .in_ready_o  (aw_out_ready),
    .in_data_i   (cl_sel[aw_grant].aw),
    .out_valid_o (hp_req_o.aw_valid),
    .out_ready_i (hp_rsp_i.aw_ready),
    .out_data_o  (hp_req_o.aw)
  );

  tpz_fifo #(
    .WIDTH (IDX_W),
    .DEPTH (AW_FIFO)
  ) u_w_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (aw_take),
    .in_ready_o  (aw_order_ready),
    .in_data_i   (aw_grant),
    .out_valid_o (w_owner_valid),
    .out_ready_i (w_last_take),
    .out_data_o  (w_owner),
    .count_o     (unused_w_order_count)
  );

  // Write data follows the address order; only the owner's beats pass
  assign w_in_valid  = w_owner_valid && cl_sel[w_owner].w_valid;
  assign w_last_take = w_in_valid && w_in_ready && cl_sel[w_owner].w.last;

  tpz_skid #(
    .WIDTH ($bits(axi_hp_w_t))
  ) u_w_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (w_in_valid),
    .in_ready_o  (w_in_ready),
    .in_data_i   (cl_sel[w_owner].w),
    .out_valid_o (hp_req_o.w_valid),
    .out_ready_i (hp_rsp_i.w_ready),
    .out_data_o  (hp_req_o.w)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  logic      r_valid;
  axi_hp_r_t r_beat;
  logic      r_ready;
  logic      b_valid;
  axi_b_t    b_beat;
  logic      b_ready;

  tpz_skid #(
    .WIDTH ($bits(axi_hp_r_t))
  ) u_r_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (hp_rsp_i.r_valid),
    .in_ready_o  (hp_req_o.r_ready),
    .in_data_i   (hp_rsp_i.r),
    .out_valid_o (r_valid),
    .out_ready_i (r_ready),
    .out_data_o  (r_beat)
  );

  tpz_skid #(
    .WIDTH ($bits(axi_b_t))
  ) u_b_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (hp_rsp_i.b_valid),
    .in_ready_o  (hp_req_o.b_ready),
    .in_data_i   (hp_rsp_i.b),
    .out_valid_o (b_valid),
    .out_ready_i (b_ready),
    .out_data_o  (b_beat)
  );

  logic [IDX_W-1:0] r_client;
  logic [IDX_W-1:0] b_client;

  assign r_client = class_client(r_beat.id[AXI_ID_W-1-:AXI_CLASS_W]);
  assign b_client = class_client(b_beat.id[AXI_ID_W-1-:AXI_CLASS_W]);
  assign r_ready  = cl_sel[r_client].r_ready;
  assign b_ready  = cl_sel[b_client].b_ready;

  always_comb begin
    for (int c = 0; c < NUM_HP; c++) begin
      cl_rsp[c]          = '0;
      cl_rsp[c].ar_ready = ar_take && (ar_grant == IDX_W'(c));
      cl_rsp[c].aw_ready = aw_take && (aw_grant == IDX_W'(c));
      cl_rsp[c].w_ready  = w_owner_valid && (w_owner == IDX_W'(c)) && w_in_ready;
      cl_rsp[c].r_valid  = r_valid && (r_client == IDX_W'(c));
      cl_rsp[c].r        = r_beat;
      cl_rsp[c].b_valid  = b_valid && (b_client == IDX_W'(c));
      cl_rsp[c].b        = b_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_fab_r_known_client, r_valid |-> int'(r_client) < NUM_HP)
  `TPZ_ASSERT(a_fab_b_known_client, b_valid |-> int'(b_client) < NUM_HP)
  `TPZ_ASSERT(a_fab_ar_4k, hp_req_o.ar_valid |->
              ({1'b0, hp_req_o.ar.addr[11:0]} + ((13'(hp_req_o.ar.len) + 1) << hp_req_o.ar.size))
              <= 13'h1000)
  `TPZ_ASSERT(a_fab_aw_4k, hp_req_o.aw_valid |->
              ({1'b0, hp_req_o.aw.addr[11:0]} + ((13'(hp_req_o.aw.len) + 1) << hp_req_o.aw.size))
              <= 13'h1000)

endmodule
