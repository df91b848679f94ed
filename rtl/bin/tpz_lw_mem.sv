// =============================================================================
// tpz_lw_mem.sv : list writer table and chunk traffic
// =============================================================================
`include "tpz_assert.svh"

module tpz_lw_mem
  import tpz_pkg::*;
  import tpz_lw_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    input  logic        [     ADDR_W-1:0]              heap_base_i,
    input  ctx_cfg_t    [    NUM_CTX-1:0]              ctx_cfg_i,
    input  logic        [    NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,
    // Table reads and the refills they return
    input  logic                                       rd_valid_i,
    output logic                                       rd_ready_o,
    input  lw_read_t                                   rd_i,
    output logic                                       rf_valid_o,
    input  logic                                       rf_pop_i,
    output lw_list_t                                   rf_data_o,
    // Write-backs and chunk beats
    input  logic                                       ev_valid_i,
    output logic                                       ev_room_o,
    input  lw_evict_t                                  ev_i,
    input  logic                                       bt_valid_i,
    output logic                                       bt_ready_o,
    input  lw_beat_t                                   bt_i,
    output logic                                       release_valid_o,
    output logic        [LW_VICTIM_W-1:0]              release_slot_o,
    output logic                                       writes_idle_o,
    output logic                                       writes_issued_o,
    output logic        [                    8:0]      writes_out_o,
    output logic                                       write_done_o,
    output logic                                       chunks_issued_o,
    output logic                                       line_done_o,
    output logic                                       line_advance_o,
    output logic        [ TILE_IDX_W-1:0]              line_tile_o,
    output logic                                       idle_o,
    // Memory
    output axi_hp_req_t                                axi_req_o,
    input  axi_hp_rsp_t                                axi_rsp_i,
    output err_report_t                                err_o
);

  // Writes in flight, enough for one per clock over a 200-cycle response
  localparam int unsigned TRACK = 256;
  localparam int unsigned TRACK_W = $clog2(TRACK + 1);
  localparam int unsigned READS_W = $clog2(LW_REFILLS + 1);
  localparam logic [AXI_SUB_W-1:0] SUB_LIST = 3'd0;

  typedef struct packed {
    logic                   tracked;
    logic                   advance;
    logic [TILE_IDX_W-1:0]  tile;
    logic                   has_slot;
    logic [LW_VICTIM_W-1:0] slot;
    logic [CTX_W-1:0]       ctx;
    logic [ADDR_W-1:0]      addr;
  } write_track_t;

  // ---------------------------------------------------------------------------
  // Base addresses
  // ---------------------------------------------------------------------------
  // Copies of the base registers, so that every address adder starts from a
  // flop. Software writes a context's registers only while it is unbound and
  // the heap registers only while the block is idle, so the copy's clock of
  // delay is never seen.
  logic [NUM_CTX-1:0][ADDR_W-1:0] table_base_q;
  logic [ ADDR_W-1:0]             heap_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_base_q <= '0;
      heap_base_q  <= '0;
    end else begin
      for (int index = 0; index < NUM_CTX; index++) begin
        table_base_q[index] <= ctx_cfg_i[index].table_base;
      end
      heap_base_q <= heap_base_i;
    end
  end

  function automatic logic [ADDR_W-1:0] table_addr(
      logic [NUM_CTX-1:0][ADDR_W-1:0] base, logic [CTX_W-1:0] ctx, logic [TILE_IDX_W-1:0] tile);
    table_addr = base[ctx] + (ADDR_W'(tile) << 5);
  endfunction

  // ---------------------------------------------------------------------------
  // Table reads
  // ---------------------------------------------------------------------------
  logic                       rq_valid;
  logic         [        2:0] rq_count;
  lw_read_t                   rq_head;
  logic                       ar_fire;
  logic                       rt_ready;
  logic                       rt_valid;
  lw_read_t                   rt_head;
  logic         [READS_W-1:0] rt_count;
  logic                       r_fire;
  logic                       r_table;
  logic         [      127:0] beat_low_q;
  logic                       r_bad_q;
  logic         [READS_W-1:0] drop_q;
  table_entry_t               entry;
  lw_list_t                   parsed;
  logic                       rf_push;
  logic                       rf_ready;
  logic         [READS_W-1:0] rf_count;
  logic                       ar_valid;
  logic                       ar_hold_q;
  lw_read_t                   ar_hold_data_q;
  lw_read_t                   ar_head;

  tpz_fifo #(
      .WIDTH($bits(lw_read_t)),
      .DEPTH(4)
  ) u_read_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (rd_valid_i),
      .in_ready_o (rd_ready_o),
      .in_data_i  (rd_i),
      .out_valid_o(rq_valid),
      .out_ready_i(ar_fire && !ar_hold_q),
      .out_data_o (rq_head),
      .count_o    (rq_count)
  );

  // A read on AR at a fence stays there until it is taken, because a request
  // may not be withdrawn, and its refill is dropped like the others
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q      <= 1'b0;
      ar_hold_data_q <= '0;
    end else if (ar_hold_q) begin
      if (axi_rsp_i.ar_ready) begin
        ar_hold_q <= 1'b0;
      end
    end else if (flush_i && ar_valid && !axi_rsp_i.ar_ready) begin
      ar_hold_q      <= 1'b1;
      ar_hold_data_q <= rq_head;
    end
  end

  assign ar_head  = ar_hold_q ? ar_hold_data_q : rq_head;
  assign ar_valid = (ar_hold_q || rq_valid) && rt_ready;
  assign ar_fire  = ar_valid && axi_rsp_i.ar_ready;

  // Reads in flight, in issue order on one ID
  tpz_fifo #(
      .WIDTH($bits(lw_read_t)),
      .DEPTH(LW_REFILLS)
  ) u_read_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_fire),
      .in_ready_o (rt_ready),
      .in_data_i  (ar_head),
      .out_valid_o(rt_valid),
      .out_ready_i(r_fire && r_table && axi_rsp_i.r.last),
      .out_data_o (rt_head),
      .count_o    (rt_count)
  );

  assign r_fire  = axi_rsp_i.r_valid;
  assign r_table = (axi_rsp_i.r.id == axi_id(CLS_LIST_WRITE, SUB_LIST));
  assign entry   = table_entry_t'({axi_rsp_i.r.data, beat_low_q});

  // An entry of another epoch is an empty list
  always_comb begin
    parsed           = '0;
    parsed.empty     = (entry.epoch != epoch_i[rt_head.ctx]);
    parsed.head      = CHUNK_W'(entry.head_chunk);
    parsed.tail      = CHUNK_W'(entry.tail_chunk);
    parsed.offset    = LW_OFFSET_W'(entry.tail_offset);
    parsed.first_seq = entry.first_seq;
    parsed.last_seq  = entry.last_seq;
    parsed.last_rec  = REC_W'(entry.last_rec);
  end

  assign rf_push = r_fire && r_table && axi_rsp_i.r.last && (drop_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_low_q <= '0;
      drop_q     <= '0;
    end else begin
      if (r_fire && r_table && !axi_rsp_i.r.last) begin
        beat_low_q <= axi_rsp_i.r.data;
      end
      // Refills of a discarded pipeline are dropped as they return
      // A read issued in the flush clock is not counted yet, so it is added,
      // and so is a read that stays on AR
      if (flush_i) begin
        drop_q <= READS_W'(rt_count) + READS_W'(ar_valid)
                - READS_W'(r_fire && r_table && axi_rsp_i.r.last);
      end else if (r_fire && r_table && axi_rsp_i.r.last && drop_q != '0) begin
        drop_q <= drop_q - 1'b1;
      end
    end
  end

  tpz_lw_ram_fifo #(
      .WIDTH($bits(lw_list_t)),
      .DEPTH(LW_REFILLS)
  ) u_refills (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (rf_push),
      .in_ready_o (rf_ready),
      .in_data_i  (parsed),
      .out_valid_o(rf_valid_o),
      .out_ready_i(rf_pop_i),
      .out_data_o (rf_data_o),
      .count_o    (rf_count)
  );

  // ---------------------------------------------------------------------------
  // Write bursts
  // ---------------------------------------------------------------------------
  logic            ev_ready;
  logic            ev_out_valid;
  lw_evict_t       ev_head;
  logic            ev_pop;
  logic      [2:0] ev_count;
  logic            bt_out_valid;
  logic      [2:0] bt_count;
  lw_beat_t        bt_head;
  logic            bt_pop;

  tpz_fifo #(
      .WIDTH($bits(lw_evict_t)),
      .DEPTH(4)
  ) u_evicts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ev_valid_i),
      .in_ready_o (ev_ready),
      .in_data_i  (ev_i),
      .out_valid_o(ev_out_valid),
      .out_ready_i(ev_pop),
      .out_data_o (ev_head),
      .count_o    (ev_count)
  );

  // Room for the eviction decided now and the one already on its way
  assign ev_room_o = (ev_count < 3'd2);

  tpz_fifo #(
      .WIDTH($bits(lw_beat_t)),
      .DEPTH(4)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bt_valid_i),
      .in_ready_o (bt_ready_o),
      .in_data_i  (bt_i),
      .out_valid_o(bt_out_valid),
      .out_ready_i(bt_pop),
      .out_data_o (bt_head),
      .count_o    (bt_count)
  );

  // One write is loaded per clock into the address and data queues, which
  // drive the AW and W channels apart, so that the address of the next write
  // goes out while the data of the last one is still waiting for its turn
  typedef struct packed {
    logic              two_beats;
    logic [ADDR_W-1:0] addr;
  } aw_item_t;

  typedef struct packed {
    logic         two_beats;
    logic [255:0] data;
    logic [ 15:0] strb;
  } w_item_t;

  logic                       part_q;
  logic                       pick_chunk_q;
  logic         [ ADDR_W-1:0] load_addr;
  logic                       load;
  logic                       load_part;
  logic                       load_table;
  logic                       load_chunk;
  logic                       wt_ready;
  logic                       wt_valid;
  write_track_t               wt_head;
  logic         [TRACK_W-1:0] wt_count;
  logic                       b_fire;
  table_entry_t               wb_entry;
  aw_item_t                   aw_in;
  aw_item_t                   aw_head;
  logic                       aw_room;
  logic                       aw_valid;
  logic         [        2:0] aw_count;
  w_item_t                    w_in;
  w_item_t                    w_head;
  logic                       w_room;
  logic                       w_valid;
  logic         [        2:0] w_count;
  logic                       w_beat_q;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       w_pop;

  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign w_pop   = w_fire && (w_beat_q == w_head.two_beats);

  // Sources alternate, and an eviction's partial beat follows its table write
  assign load_part = part_q;
  assign load_table = !part_q && ev_out_valid && wt_ready && (!bt_out_valid || !pick_chunk_q);
  assign load_chunk = !part_q && bt_out_valid && wt_ready && !load_table;
  assign load = aw_room && w_room && (load_part ? wt_ready : (load_table || load_chunk));
  assign ev_pop = load && (load_part || (load_table && ev_head.line.mask == '0));
  assign bt_pop = load && !load_part && load_chunk;

  always_comb begin
    wb_entry             = '0;
    wb_entry.epoch       = epoch_i[ev_head.ctx];
    wb_entry.head_chunk  = 32'(ev_head.line.list.head);
    wb_entry.tail_chunk  = 32'(ev_head.line.list.tail);
    wb_entry.tail_offset = 8'(ev_head.line.list.offset);
    wb_entry.first_seq   = ev_head.line.list.first_seq;
    wb_entry.last_seq    = ev_head.line.list.last_seq;
    wb_entry.last_rec    = 40'(ev_head.line.list.last_rec);
  end

  always_comb begin
    aw_in           = '0;
    w_in            = '0;
    aw_in.addr      = load_addr;
    aw_in.two_beats = load_table;
    w_in.two_beats  = load_table;
    if (load_part) begin
      w_in.data = {128'd0, ev_head.line.beat};
      w_in.strb = ev_head.line.mask;
    end else if (load_table) begin
      w_in.data = wb_entry;
      w_in.strb = '1;
    end else begin
      w_in.data = {128'd0, bt_head.data};
      w_in.strb = bt_head.strb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q       <= 1'b0;
      pick_chunk_q <= 1'b0;
      w_beat_q     <= 1'b0;
    end else begin
      if (load) begin
        if (load_part) begin
          part_q <= 1'b0;
        end else if (load_table) begin
          part_q       <= (ev_head.line.mask != '0);
          pick_chunk_q <= 1'b1;
        end else begin
          // Already low here, and written so that every arm sets it
          part_q       <= 1'b0;
          pick_chunk_q <= 1'b0;
        end
      end
      if (w_fire) begin
        w_beat_q <= w_pop ? 1'b0 : 1'b1;
      end
    end
  end

  tpz_fifo #(
      .WIDTH($bits(aw_item_t)),
      .DEPTH(4)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load),
      .in_ready_o (aw_room),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_fire),
      .out_data_o (aw_head),
      .count_o    (aw_count)
  );

  tpz_fifo #(
      .WIDTH($bits(w_item_t)),
      .DEPTH(4)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load),
      .in_ready_o (w_room),
      .in_data_i  (w_in),
      .out_valid_o(w_valid),
      .out_ready_i(w_pop),
      .out_data_o (w_head),
      .count_o    (w_count)
  );

  // Every write uses one ID, so responses return in issue order and one
  // count covers every earlier write
  write_track_t              load_track;

  always_comb begin
    if (load_table) begin
      load_addr = table_addr(table_base_q, ev_head.ctx, ev_head.tile);
    end else if (load_part) begin
      load_addr = heap_base_q + ADDR_W'({ev_head.line.list.tail, ev_head.line.list.offset[5:4],
                                         4'd0});
    end else begin
      load_addr = heap_base_q + ADDR_W'({bt_head.chunk, bt_head.beat, 4'd0});
    end
  end

  // A write error is reported with the context that owns the write
  always_comb begin
    load_track          = '0;
    load_track.tracked  = ev_pop && ev_head.tracked;
    load_track.advance  = ev_head.advance;
    load_track.tile     = ev_head.tile;
    load_track.has_slot = load_table && ev_head.has_slot;
    load_track.slot     = ev_head.slot;
    load_track.ctx      = (load_table || load_part) ? ev_head.ctx : bt_head.ctx;
    load_track.addr     = load_addr;
  end

  tpz_lw_ram_fifo #(
      .WIDTH($bits(write_track_t)),
      .DEPTH(TRACK)
  ) u_write_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load),
      .in_ready_o (wt_ready),
      .in_data_i  (load_track),
      .out_valid_o(wt_valid),
      .out_ready_i(b_fire),
      .out_data_o (wt_head),
      .count_o    (wt_count)
  );

  assign b_fire          = axi_rsp_i.b_valid;
  assign release_valid_o = b_fire && wt_head.has_slot;
  assign release_slot_o  = wt_head.slot;

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.id    = axi_id(CLS_LIST_WRITE, SUB_LIST);
    axi_req_o.aw.addr  = aw_head.addr;
    axi_req_o.aw.len   = 8'(aw_head.two_beats);
    axi_req_o.aw.size  = 3'd4;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.w.data   = w_beat_q ? w_head.data[255:128] : w_head.data[127:0];
    axi_req_o.w.strb   = w_head.strb;
    axi_req_o.w.last   = (w_beat_q == w_head.two_beats);
    axi_req_o.b_ready  = 1'b1;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.id    = axi_id(CLS_LIST_WRITE, SUB_LIST);
    axi_req_o.ar.addr  = table_addr(table_base_q, ar_head.ctx, ar_head.tile);
    axi_req_o.ar.len   = 8'd1;
    axi_req_o.ar.size  = 3'd4;
    axi_req_o.r_ready  = 1'b1;
  end

  assign writes_idle_o = !aw_valid && !w_valid && !part_q && !ev_out_valid && !bt_out_valid
                      && (wt_count == '0);
  // Every queued write is in the tracker, so the tracker count covers it
  assign writes_issued_o = !part_q && !ev_out_valid && !bt_out_valid;
  assign writes_out_o    = 9'(wt_count);
  assign write_done_o    = b_fire;
  assign chunks_issued_o = !bt_out_valid;

  // Response to the last write of a tracked line
  assign line_done_o    = b_fire && wt_head.tracked;
  assign line_advance_o = wt_head.advance;
  assign line_tile_o    = wt_head.tile;
  assign idle_o = writes_idle_o && !rq_valid && !ar_hold_q && (rt_count == '0) && (drop_q == '0);

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  logic      r_bad;
  logic      b_err;
  logic      r_err;
  axi_resp_e r_resp_q;

  assign r_bad = r_fire && (axi_rsp_i.r.resp inside {RESP_SLVERR, RESP_DECERR});
  assign b_err = b_fire && (axi_rsp_i.b.resp inside {RESP_SLVERR, RESP_DECERR});
  assign r_err = r_fire && axi_rsp_i.r.last && (r_bad || r_bad_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_bad_q <= 1'b0;
    end else if (r_fire) begin
      r_bad_q <= axi_rsp_i.r.last ? 1'b0 : (r_bad_q || r_bad);
    end
  end

  // The first failing beat of a read gives the reported response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_resp_q <= RESP_OKAY;
    end else if (r_bad && !r_bad_q) begin
      r_resp_q <= axi_rsp_i.r.resp;
    end
  end

  always_comb begin
    err_o = '0;
    err_o.valid = b_err || r_err;
    err_o.code = ERR_BUS;
    err_o.cls = CLS_LIST_WRITE;
    err_o.resp = b_err ? axi_rsp_i.b.resp : (r_bad_q ? r_resp_q : axi_rsp_i.r.resp);
    err_o.ctx = b_err ? wt_head.ctx : rt_head.ctx;
    err_o.addr = b_err ? wt_head.addr :
        table_addr(table_base_q, rt_head.ctx, rt_head.tile);
  end

  // Counts kept for the checks, and table fields a refill does not use
  logic unused_bits;
  assign unused_bits = ^{rq_count, bt_count, rf_count, aw_count, w_count, entry.reserved_hi,
                         entry.reserved_lo};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_mem_evict_room, ev_valid_i |-> ev_ready)
  `TPZ_ASSERT(a_mem_refill_room, rf_push |-> rf_ready)
  `TPZ_ASSERT(a_mem_b_expected, b_fire |-> wt_valid)
  `TPZ_ASSERT(a_mem_b_id, b_fire |-> (axi_rsp_i.b.id == axi_id(CLS_LIST_WRITE, SUB_LIST)))
  `TPZ_ASSERT(a_mem_r_expected, r_fire |-> r_table && rt_valid)
  `TPZ_ASSERT_HANDSHAKE(a_mem_aw_hold, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `TPZ_ASSERT_HANDSHAKE(a_mem_ar_hold, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `TPZ_ASSERT(a_mem_held_read_dropped, ar_hold_q |-> (drop_q != '0))

endmodule
