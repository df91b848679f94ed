// =============================================================================
// tpz_lr_vertex.sv : fence filter, vertex fetch and primitive output
// =============================================================================
`include "tpz_assert.svh"

module tpz_lr_vertex
  import tpz_pkg::*;
  import tpz_lr_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic         [ CTX_W-1:0] ctx_i,
    input  logic                      partial_i,
    input  logic         [ SEQ_W-1:0] fence_seq_i,
    // Decoded entries
    input  logic                      entry_valid_i,
    output logic                      entry_ready_o,
    input  lr_entry_t                 entry_i,
    // Vertex reads
    output logic                      ar_valid_o,
    input  logic                      ar_ready_i,
    output axi_ax_t                   ar_o,
    input  logic                      r_valid_i,
    input  axi_hp_r_t                 r_i,
    output logic                      r_ready_o,
    // Slot hand-off and output
    input  logic                      go_valid_i,
    output logic                      go_ready_o,
    input  logic         [SLOT_W-1:0] go_slot_i,
    output logic                      prim_valid_o,
    input  logic                      prim_ready_i,
    output raster_prim_t              prim_o,
    output logic                      busy_o,
    output err_report_t               err_o
);

  localparam int unsigned REC_BITS = $bits(vertex_rec_t);
  localparam int unsigned REC_BEATS = REC_BITS / HP_DATA_W;
  localparam int unsigned SKID = 3;
  localparam int unsigned SKID_W = $clog2(SKID + 1);
  localparam int unsigned ISSUE_CNT_W = $clog2(LR_ISSUE + 1);

  typedef struct packed {
    logic [LR_RING_W-1:0] index;
    logic [ADDR_W-1:0]    addr;
  } fetch_t;

  // ---------------------------------------------------------------------------
  // Fence filter and ring allocation
  // ---------------------------------------------------------------------------
  logic   [  LR_RING-1:0] tile_end_q;
  logic   [  LR_RING-1:0] done_q;
  logic   [  LR_RING-1:0] err_q;
  logic   [  LR_RING_W:0] wr_ptr_q;
  logic   [  LR_RING_W:0] rd_ptr_q;
  logic                   ring_full;
  logic                   ring_empty;
  logic                   keep;
  logic                   take;
  logic                   alloc;
  logic   [LR_RING_W-1:0] wr_index;
  logic   [LR_RING_W-1:0] rd_index;
  fetch_t                 fetch_in;
  logic                   fetch_ready;

  assign wr_index       = wr_ptr_q[LR_RING_W-1:0];
  assign rd_index       = rd_ptr_q[LR_RING_W-1:0];
  assign ring_full      = (wr_ptr_q == {~rd_ptr_q[LR_RING_W], rd_index});
  assign ring_empty     = (wr_ptr_q == rd_ptr_q);

  assign keep           = entry_i.tile_end || !partial_i || (entry_i.seq < fence_seq_i);
  assign entry_ready_o  = !keep || (!ring_full && fetch_ready);
  assign take           = entry_valid_i && entry_ready_o;
  assign alloc          = take && keep;

  assign fetch_in.index = wr_index;
  assign fetch_in.addr  = {entry_i.rec, 5'b0};

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  fetch_t                   fetch_out;
  logic   [ISSUE_CNT_W-1:0] fetch_count;
  logic   [    LR_RING_W:0] inflight_count;
  logic                     rsp_ready;
  logic                     rsp_valid;
  logic   [  LR_RING_W-1:0] rsp_index;
  logic                     ar_take;

  tpz_fifo #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(LR_ISSUE)
  ) u_fetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc && !entry_i.tile_end),
      .in_ready_o (fetch_ready),
      .in_data_i  (fetch_in),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (fetch_out),
      .count_o    (fetch_count)
  );

  assign ar_take = ar_valid_o && ar_ready_i;

  always_comb begin
    ar_o      = '0;
    ar_o.id   = axi_id(CLS_VERTEX, SUB_VERTEX);
    ar_o.addr = fetch_out.addr;
    ar_o.len  = 8'(REC_BEATS - 1);
    ar_o.size = 3'($clog2(HP_DATA_W / 8));
  end

  // Responses return in issue order on one ID
  tpz_fifo #(
      .WIDTH(LR_RING_W),
      .DEPTH(LR_RING)
  ) u_inflight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_take),
      .in_ready_o (rsp_ready),
      .in_data_i  (fetch_out.index),
      .out_valid_o(rsp_valid),
      .out_ready_i(r_valid_i && r_i.last),
      .out_data_o (rsp_index),
      .count_o    (inflight_count)
  );

  // Record addresses for error reports. The address of the oldest read is
  // read out a clock ahead, and a response has two beats, so it is ready at
  // the last beat.
  logic [ADDR_W-1:0] rsp_addr;

  tpz_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(LR_RING)
  ) u_addresses (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (1'b1),
      .rd_addr_i(rsp_index),
      .rd_data_o(rsp_addr),
      .wr_en_i  (alloc && !entry_i.tile_end),
      .wr_addr_i(wr_index),
      .wr_data_i(fetch_in.addr),
      .wr_mask_i('1)
  );

  // ---------------------------------------------------------------------------
  // Record store
  // ---------------------------------------------------------------------------
  localparam int unsigned BEAT_W = (REC_BEATS > 1) ? $clog2(REC_BEATS) : 1;

  logic [  BEAT_W-1:0] beat_q;
  logic                beat_err_q;
  logic                rsp_error;
  logic                rsp_any_err;
  logic                rsp_done;
  logic [REC_BITS-1:0] ram_wr_data;
  logic [REC_BITS-1:0] ram_wr_mask;
  logic                ram_rd_en;
  logic [REC_BITS-1:0] ram_rd_data;

  assign r_ready_o   = 1'b1;
  assign rsp_error   = (r_i.resp == RESP_SLVERR) || (r_i.resp == RESP_DECERR);
  assign rsp_any_err = beat_err_q || rsp_error;
  assign rsp_done    = r_valid_i && r_i.last;

  always_comb begin
    ram_wr_data = {REC_BEATS{r_i.data}};
    ram_wr_mask = '0;
    ram_wr_mask[beat_q*HP_DATA_W+:HP_DATA_W] = '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q     <= '0;
      beat_err_q <= 1'b0;
    end else if (rsp_done) begin
      beat_q     <= '0;
      beat_err_q <= 1'b0;
    end else if (r_valid_i) begin
      beat_q     <= beat_q + 1'b1;
      beat_err_q <= rsp_any_err;
    end
  end

  // The first failing beat of a read gives the reported response
  axi_resp_e beat_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_resp_q <= RESP_OKAY;
    end else if (r_valid_i && rsp_error && !beat_err_q) begin
      beat_resp_q <= r_i.resp;
    end
  end

  tpz_ram_1r1w #(
      .WIDTH(REC_BITS),
      .DEPTH(LR_RING)
  ) u_records (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(rd_index),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (r_valid_i),
      .wr_addr_i(rsp_index),
      .wr_data_i(ram_wr_data),
      .wr_mask_i(ram_wr_mask)
  );

  always_comb begin
    err_o       = '0;
    err_o.valid = rsp_done && rsp_any_err;
    err_o.code  = ERR_BUS;
    err_o.cls   = CLS_VERTEX;
    err_o.resp  = beat_err_q ? beat_resp_q : r_i.resp;
    err_o.ctx   = ctx_i;
    err_o.addr  = rsp_addr;
  end

  // ---------------------------------------------------------------------------
  // Ring read-out
  // ---------------------------------------------------------------------------
  // A primitive whose record read failed is dropped here. Its tile still ends
  // normally, and the error report aborts the pass.
  logic                      head_done;
  logic                      head_drop;
  logic                      pop;
  logic                      read_q;
  lr_entry_t                 read_meta;
  logic         [SKID_W-1:0] skid_count;
  logic                      skid_valid;
  logic                      skid_ready;
  raster_prim_t              skid_in;
  raster_prim_t              skid_out;
  logic                      skid_pop;
  vertex_rec_t               record;

  assign head_done = !ring_empty && done_q[rd_index];
  assign head_drop = head_done && err_q[rd_index] && !tile_end_q[rd_index];
  assign ram_rd_en = head_done && !head_drop
                  && ((SKID_W + 1)'(skid_count) + (SKID_W + 1)'(read_q) < (SKID_W + 1)'(SKID));
  assign pop = ram_rd_en || head_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_rd_en;
    end
  end

  // Entries are read with their records, a clock after the read
  tpz_ram_1r1w #(
      .WIDTH($bits(lr_entry_t)),
      .DEPTH(LR_RING)
  ) u_entries (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(rd_index),
      .rd_data_o(read_meta),
      .wr_en_i  (alloc),
      .wr_addr_i(wr_index),
      .wr_data_i(entry_i),
      .wr_mask_i('1)
  );

  assign record = vertex_rec_t'(ram_rd_data);

  always_comb begin
    skid_in          = '0;
    skid_in.tile_end = read_meta.tile_end;
    skid_in.tile_x   = read_meta.tile_x;
    skid_in.tile_y   = read_meta.tile_y;
    if (!read_meta.tile_end) begin
      skid_in.seq  = read_meta.seq;
      skid_in.attr = {read_meta.rec, 5'b0};
      for (int i = 0; i < 3; i++) begin
        skid_in.v[i].x = $signed(record.xy[i][0]);
        skid_in.v[i].y = $signed(record.xy[i][1]);
        skid_in.v[i].z = record.z[i];
      end
    end
  end

  tpz_fifo #(
      .WIDTH($bits(raster_prim_t)),
      .DEPTH(SKID)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_q),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_in),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .out_data_o (skid_out),
      .count_o    (skid_count)
  );

  // ---------------------------------------------------------------------------
  // Slot hand-off
  // ---------------------------------------------------------------------------
  logic              go_head_valid;
  logic [SLOT_W-1:0] go_head;
  logic [  SLOT_W:0] go_count;

  tpz_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_go (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (go_valid_i),
      .in_ready_o (go_ready_o),
      .in_data_i  (go_slot_i),
      .out_valid_o(go_head_valid),
      .out_ready_i(skid_pop && skid_out.tile_end),
      .out_data_o (go_head),
      .count_o    (go_count)
  );

  always_comb begin
    prim_o      = skid_out;
    prim_o.slot = go_head;
  end

  assign prim_valid_o = skid_valid && go_head_valid;
  assign skid_pop     = prim_valid_o && prim_ready_i;

  // ---------------------------------------------------------------------------
  // Ring state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      tile_end_q <= '0;
      done_q     <= '0;
      err_q      <= '0;
    end else begin
      if (alloc) begin
        wr_ptr_q             <= wr_ptr_q + 1'b1;
        tile_end_q[wr_index] <= entry_i.tile_end;
        done_q[wr_index]     <= entry_i.tile_end;
        err_q[wr_index]      <= 1'b0;
      end
      if (rsp_done) begin
        done_q[rsp_index] <= 1'b1;
        err_q[rsp_index]  <= rsp_any_err;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  assign busy_o = !ring_empty || read_q || skid_valid;

  logic unused_bits;
  assign unused_bits = ^{r_i.id, record.reserved, fetch_count, inflight_count, go_count};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_vtx_rsp_expected, r_valid_i |-> rsp_valid)
  `TPZ_ASSERT(a_vtx_inflight_room, ar_take |-> rsp_ready)
  `TPZ_ASSERT(a_vtx_rsp_last, r_valid_i && (beat_q == BEAT_W'(REC_BEATS - 1)) |-> r_i.last)
  `TPZ_ASSERT(a_vtx_skid_room, read_q |-> skid_ready)
  `TPZ_ASSERT(a_vtx_alloc_order, alloc && rsp_done |-> wr_index != rsp_index)
  `TPZ_ASSERT(a_vtx_err_addr_ready, rsp_done |-> $stable(rsp_index))
  `TPZ_ASSERT_HANDSHAKE(a_vtx_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `TPZ_ASSERT_HANDSHAKE(a_vtx_prim_hs, prim_valid_o, prim_ready_i, prim_o)
  `TPZ_ASSERT_KNOWN(a_vtx_prim_known, prim_o, prim_valid_o)

endmodule
