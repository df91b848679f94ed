// =============================================================================
// tpz_list_reader.sv : tile scan, list prefetch and vertex fetch
// =============================================================================
`include "tpz_assert.svh"

module tpz_list_reader
  import tpz_pkg::*;
  import tpz_lr_pkg::*;
  import tpz_bin_pkg::lw_flush_group_t;
  import tpz_bin_pkg::lw_flush_prog_t;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  heap_cfg_t                     heap_cfg_i,
    input  ctx_cfg_t        [NUM_CTX-1:0] ctx_cfg_i,
    input  partition_t      [NUM_CTX-1:0] ctx_part_i,
    input  logic            [  CTX_W-1:0] render_ctx_i,
    // Scan and tile hand-off
    input  logic                          scan_valid_i,
    output logic                          scan_ready_o,
    input  scan_cmd_t                     scan_i,
    input  logic                          scan_open_i,
    input  logic                          scan_stop_i,
    output logic                          scan_done_o,
    // Fence flush progress of the list writer
    input  logic                          flush_start_i,
    input  lw_flush_group_t               flush_group_i,
    input  lw_flush_prog_t                flush_prog_i,
    output logic                          found_valid_o,
    input  logic                          found_ready_i,
    output tile_found_t                   found_o,
    input  logic                          go_valid_i,
    output logic                          go_ready_o,
    input  logic            [ SLOT_W-1:0] go_slot_i,
    output logic                          idle_o,
    // Primitives to the rasterizer
    output logic                          prim_valid_o,
    input  logic                          prim_ready_i,
    output raster_prim_t                  prim_o,
    // Memory
    output axi_hp_req_t                   list_req_o,
    input  axi_hp_rsp_t                   list_rsp_i,
    output axi_hp_req_t                   vtx_req_o,
    input  axi_hp_rsp_t                   vtx_rsp_i,
    output err_report_t                   err_o
);

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  // Every ready output stays low until the clock after reset ends.
  logic live_q;
  logic scan_valid;
  logic scan_ready;
  logic go_valid;
  logic go_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign scan_valid   = scan_valid_i && live_q;
  assign scan_ready_o = scan_ready && live_q;
  assign go_valid     = go_valid_i && live_q;
  assign go_ready_o   = go_ready && live_q;

  // ---------------------------------------------------------------------------
  // Read routing
  // ---------------------------------------------------------------------------
  logic [AXI_SUB_W-1:0] list_sub;
  logic                 table_r_valid;
  logic                 chunk_r_valid;

  assign list_sub      = list_rsp_i.r.id[AXI_SUB_W-1:0];
  assign table_r_valid = list_rsp_i.r_valid && (list_sub == SUB_TABLE);
  assign chunk_r_valid = list_rsp_i.r_valid && (list_sub == SUB_CHUNK);

  // ---------------------------------------------------------------------------
  // Table scan
  // ---------------------------------------------------------------------------
  logic        [CTX_W-1:0] scan_ctx;
  logic                    scan_partial;
  logic        [SEQ_W-1:0] scan_fence;
  logic                    scan_busy;
  logic                    list_valid;
  logic                    list_ready;
  lr_list_t                list;
  logic                    table_ar_valid;
  logic                    table_ar_ready;
  axi_ax_t                 table_ar;
  err_report_t             table_err;

  tpz_lr_scan u_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_cfg_i    (ctx_cfg_i),
      .ctx_part_i   (ctx_part_i),
      .scan_valid_i (scan_valid),
      .scan_ready_o (scan_ready),
      .scan_i       (scan_i),
      .open_i       (scan_open_i),
      .stop_i       (scan_stop_i),
      .flush_start_i(flush_start_i),
      .flush_group_i(flush_group_i),
      .flush_prog_i (flush_prog_i),
      .ctx_o        (scan_ctx),
      .partial_o    (scan_partial),
      .fence_seq_o  (scan_fence),
      .busy_o       (scan_busy),
      .done_o       (scan_done_o),
      .found_valid_o(found_valid_o),
      .found_ready_i(found_ready_i),
      .found_o      (found_o),
      .list_valid_o (list_valid),
      .list_ready_i (list_ready),
      .list_o       (list),
      .ar_valid_o   (table_ar_valid),
      .ar_ready_i   (table_ar_ready),
      .ar_o         (table_ar),
      .r_valid_i    (table_r_valid),
      .r_i          (list_rsp_i.r),
      .err_o        (table_err)
  );

  // ---------------------------------------------------------------------------
  // Chunk chains
  // ---------------------------------------------------------------------------
  logic        entry_valid;
  logic        entry_ready;
  lr_entry_t   entry;
  logic        chain_busy;
  logic        chunk_ar_valid;
  logic        chunk_ar_ready;
  axi_ax_t     chunk_ar;
  err_report_t chunk_err;

  tpz_lr_chain u_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .heap_base_i  (heap_cfg_i.heap_base),
      .ctx_i        (scan_ctx),
      .list_valid_i (list_valid),
      .list_ready_o (list_ready),
      .list_i       (list),
      .ar_valid_o   (chunk_ar_valid),
      .ar_ready_i   (chunk_ar_ready),
      .ar_o         (chunk_ar),
      .r_valid_i    (chunk_r_valid),
      .r_i          (list_rsp_i.r),
      .entry_valid_o(entry_valid),
      .entry_ready_i(entry_ready),
      .entry_o      (entry),
      .busy_o       (chain_busy),
      .err_o        (chunk_err)
  );

  // ---------------------------------------------------------------------------
  // List read address arbiter
  // ---------------------------------------------------------------------------
  logic    list_ar_valid_q;
  axi_ax_t list_ar_q;
  logic    list_ar_free;
  logic    prefer_chunk_q;
  logic    grant_chunk;
  logic    grant_table;

  assign list_ar_free   = !list_ar_valid_q || list_rsp_i.ar_ready;
  assign grant_chunk    = list_ar_free && chunk_ar_valid && (prefer_chunk_q || !table_ar_valid);
  assign grant_table    = list_ar_free && table_ar_valid && !grant_chunk;
  assign chunk_ar_ready = grant_chunk;
  assign table_ar_ready = grant_table;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_ar_valid_q <= 1'b0;
      prefer_chunk_q  <= 1'b0;
    end else begin
      if (grant_chunk || grant_table) begin
        list_ar_valid_q <= 1'b1;
        prefer_chunk_q  <= grant_table;
      end else if (list_rsp_i.ar_ready) begin
        list_ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_chunk || grant_table) begin
      list_ar_q <= grant_chunk ? chunk_ar : table_ar;
    end
  end

  always_comb begin
    list_req_o          = '0;
    list_req_o.ar_valid = list_ar_valid_q;
    list_req_o.ar       = list_ar_q;
    list_req_o.r_ready  = live_q;
    list_req_o.b_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Vertex fetch and output
  // ---------------------------------------------------------------------------
  logic        vtx_busy;
  logic        vtx_r_ready;
  err_report_t vtx_err;

  tpz_lr_vertex u_vertex (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_i        (scan_ctx),
      .partial_i    (scan_partial),
      .fence_seq_i  (scan_fence),
      .entry_valid_i(entry_valid),
      .entry_ready_o(entry_ready),
      .entry_i      (entry),
      .ar_valid_o   (vtx_req_o.ar_valid),
      .ar_ready_i   (vtx_rsp_i.ar_ready),
      .ar_o         (vtx_req_o.ar),
      .r_valid_i    (vtx_rsp_i.r_valid),
      .r_i          (vtx_rsp_i.r),
      .r_ready_o    (vtx_r_ready),
      .go_valid_i   (go_valid),
      .go_ready_o   (go_ready),
      .go_slot_i    (go_slot_i),
      .prim_valid_o (prim_valid_o),
      .prim_ready_i (prim_ready_i),
      .prim_o       (prim_o),
      .busy_o       (vtx_busy),
      .err_o        (vtx_err)
  );

  assign vtx_req_o.aw_valid = 1'b0;
  assign vtx_req_o.aw       = '0;
  assign vtx_req_o.w_valid  = 1'b0;
  assign vtx_req_o.w        = '0;
  assign vtx_req_o.b_ready  = 1'b1;
  assign vtx_req_o.r_ready  = vtx_r_ready && live_q;

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------
  // The list port reports first. A vertex report that meets it waits one
  // clock, and a further vertex report during that clock is dropped, because
  // only the first error of a pass is captured.
  err_report_t list_err;
  err_report_t held_err_q;

  assign list_err = table_err.valid ? table_err : chunk_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_err_q <= '0;
    end else if (list_err.valid) begin
      if (!held_err_q.valid) begin
        held_err_q <= vtx_err;
      end
    end else begin
      held_err_q <= held_err_q.valid ? vtx_err : '0;
    end
  end

  always_comb begin
    if (list_err.valid) begin
      err_o = list_err;
    end else if (held_err_q.valid) begin
      err_o = held_err_q;
    end else begin
      err_o = vtx_err;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign idle_o = !scan_busy && !chain_busy && !vtx_busy && !list_ar_valid_q;

  logic unused_inputs;
  assign unused_inputs = ^{heap_cfg_i, list_rsp_i.aw_ready, list_rsp_i.w_ready,
                           list_rsp_i.b_valid, list_rsp_i.b, vtx_rsp_i.aw_ready,
                           vtx_rsp_i.w_ready, vtx_rsp_i.b_valid, vtx_rsp_i.b,
                           vtx_rsp_i.r.id};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_lr_sub_known, list_rsp_i.r_valid |-> table_r_valid || chunk_r_valid)
  `TPZ_ASSERT(a_lr_render_ctx, scan_busy |-> render_ctx_i == scan_ctx)
  `TPZ_ASSERT(a_lr_err_one_class, !(table_err.valid && chunk_err.valid))
  `TPZ_ASSERT_HANDSHAKE(a_lr_list_ar_hs, list_req_o.ar_valid, list_rsp_i.ar_ready, list_req_o.ar)
  `TPZ_ASSERT_HANDSHAKE(a_lr_scan_hs, scan_valid_i, scan_ready_o, scan_i)
  `TPZ_ASSERT_HANDSHAKE(a_lr_go_hs, go_valid_i, go_ready_o, go_slot_i)
  `TPZ_ASSERT_KNOWN(a_lr_err_known, err_o.valid)

endmodule
