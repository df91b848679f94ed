// =============================================================================
// tpz_lr_chain.sv : chunk chain fetch and entry decoding
// =============================================================================
`include "tpz_assert.svh"

module tpz_lr_chain
  import tpz_pkg::*;
  import tpz_lr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic        [ADDR_W-1:0] heap_base_i,
    input  logic        [ CTX_W-1:0] ctx_i,
    // Visited tiles
    input  logic                     list_valid_i,
    output logic                     list_ready_o,
    input  lr_list_t                 list_i,
    // Chunk reads
    output logic                     ar_valid_o,
    input  logic                     ar_ready_i,
    output axi_ax_t                  ar_o,
    input  logic                     r_valid_i,
    input  axi_hp_r_t                r_i,
    // Decoded entries
    output logic                     entry_valid_o,
    input  logic                     entry_ready_i,
    output lr_entry_t                entry_o,
    output logic                     busy_o,
    output err_report_t              err_o
);

  localparam int unsigned BEAT_W = $clog2(CHUNK_BEATS);

  // ---------------------------------------------------------------------------
  // List slots
  // ---------------------------------------------------------------------------
  // Each list slot follows one tile's chain with two chunk buffers, so the
  // next chunk is in flight while the current one is decoded.
  logic     [ LR_LISTS-1:0]                             busy_q;
  lr_list_t [ LR_LISTS-1:0]                             info_q;
  logic     [ LR_LISTS-1:0]                             more_q;
  logic     [ LR_LISTS-1:0]                             pending_q;
  logic     [ LR_LISTS-1:0][      31:0]                 fetch_chunk_q;
  logic     [ LR_LISTS-1:0][ADDR_W-1:0]                 fetch_addr_q;
  logic     [ LR_LISTS-1:0]                             wr_sel_q;
  logic     [ LR_LISTS-1:0]                             rd_sel_q;
  logic     [ LR_LISTS-1:0][       1:0]                 buf_valid_q;
  logic     [ LR_LISTS-1:0][       1:0]                 buf_err_q;
  logic     [ LR_LISTS-1:0][       1:0][          31:0] buf_chunk_q;
  logic     [ LR_LISTS-1:0][       1:0][CHUNK_BITS-1:0] buf_data_q;

  logic     [LR_LIST_W-1:0]                             alloc_ptr_q;
  logic     [LR_LIST_W-1:0]                             dec_ptr_q;

  function automatic logic [ADDR_W-1:0] chunk_addr(logic [ADDR_W-1:0] base, logic [31:0] chunk);
    return base + ADDR_W'({chunk, 6'b0});
  endfunction

  // Heap base copy. The base register is written only while no pass is
  // bound, so a copy a clock late is exact, and the input port stays out of
  // the address adds.
  logic [ADDR_W-1:0] heap_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heap_base_q <= '0;
    end else begin
      heap_base_q <= heap_base_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  logic alloc;

  assign list_ready_o = !busy_q[alloc_ptr_q];
  assign alloc        = list_valid_i && list_ready_o;

  // ---------------------------------------------------------------------------
  // Chunk read issue
  // ---------------------------------------------------------------------------
  logic    [ LR_LISTS-1:0] candidate;
  logic                    pick_valid;
  logic    [LR_LIST_W-1:0] pick;
  logic                    ar_valid_q;
  axi_ax_t                 ar_q;
  logic                    ar_load;
  logic                    order_ready;
  logic                    order_valid;
  logic    [LR_LIST_W-1:0] order_head;
  logic    [  LR_LIST_W:0] order_count;

  // A slot whose next chunk address is still being formed waits one clock
  logic                 link_valid_q;
  logic [LR_LIST_W-1:0] link_slot_q;
  logic [         31:0] link_chunk_q;

  always_comb begin
    for (int i = 0; i < LR_LISTS; i++) begin
      candidate[i] = busy_q[i] && more_q[i] && !pending_q[i] && !buf_valid_q[i][wr_sel_q[i]]
          && !(link_valid_q && (link_slot_q == LR_LIST_W'(unsigned'(i))));
    end
  end

  // Oldest list first
  always_comb begin
    logic [LR_LIST_W-1:0] index;
    pick_valid = 1'b0;
    pick       = '0;
    for (int i = LR_LISTS - 1; i >= 0; i--) begin
      index = dec_ptr_q + LR_LIST_W'(unsigned'(i));
      if (candidate[index]) begin
        pick_valid = 1'b1;
        pick       = index;
      end
    end
  end

  assign ar_load    = pick_valid && (!ar_valid_q || ar_ready_i) && order_ready;
  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q      <= '0;
      ar_q.id   <= axi_id(CLS_LIST_READ, SUB_CHUNK);
      ar_q.addr <= fetch_addr_q[pick];
      ar_q.len  <= 8'(CHUNK_BEATS - 1);
      ar_q.size <= 3'($clog2(HP_DATA_W / 8));
    end
  end

  // Responses come back in issue order on one ID
  tpz_fifo #(
      .WIDTH(LR_LIST_W),
      .DEPTH(LR_LISTS)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_load),
      .in_ready_o (order_ready),
      .in_data_i  (pick),
      .out_valid_o(order_valid),
      .out_ready_i(r_valid_i && r_i.last),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Chunk responses
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] beat_q;
  logic              beat_err_q;
  logic              rsp_error;
  logic              rsp_done;
  logic [      31:0] rsp_link;
  logic              rsp_any_err;
  logic              rsp_is_tail;

  assign rsp_error   = (r_i.resp == RESP_SLVERR) || (r_i.resp == RESP_DECERR);
  assign rsp_done    = r_valid_i && r_i.last;
  assign rsp_link    = r_i.data[HP_DATA_W-1 -: 32];
  assign rsp_any_err = beat_err_q || rsp_error;
  assign rsp_is_tail = (fetch_chunk_q[order_head] == info_q[order_head].tail);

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

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      buf_data_q[order_head][wr_sel_q[order_head]][beat_q*HP_DATA_W+:HP_DATA_W] <= r_i.data;
    end
  end

  always_comb begin
    err_o       = '0;
    err_o.valid = rsp_done && rsp_any_err;
    err_o.code  = ERR_BUS;
    err_o.cls   = CLS_LIST_READ;
    err_o.resp  = rsp_error ? r_i.resp : RESP_SLVERR;
    err_o.ctx   = ctx_i;
    err_o.addr  = fetch_addr_q[order_head];
  end

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  logic      [   OFFSET_W-1:0] offset_q;
  logic      [      SEQ_W-1:0] prev_seq_q;
  logic      [      REC_W-1:0] prev_rec_q;
  logic                        out_valid_q;
  lr_entry_t                   out_q;

  lr_list_t                    dec_info;
  logic                        dec_sel;
  logic                        dec_buf_valid;
  logic                        dec_buf_err;
  logic                        dec_is_tail;
  logic      [CHUNK_BITS+63:0] dec_data;
  logic      [           63:0] window;
  logic      [            7:0] byte0;
  logic                        is_long;
  logic      [     OFFSET_W:0] limit;
  logic      [     OFFSET_W:0] entry_end;
  logic                        chunk_end;
  logic                        advance;
  logic                        emit_entry;
  logic                        emit_end;
  logic                        release_buf;
  logic      [      SEQ_W-1:0] dec_seq;
  logic      [      REC_W-1:0] dec_rec;

  assign dec_info      = info_q[dec_ptr_q];
  assign dec_sel       = rd_sel_q[dec_ptr_q];
  assign dec_buf_valid = buf_valid_q[dec_ptr_q][dec_sel];
  assign dec_buf_err   = buf_err_q[dec_ptr_q][dec_sel];
  assign dec_is_tail   = (buf_chunk_q[dec_ptr_q][dec_sel] == dec_info.tail);
  assign dec_data      = {64'b0, buf_data_q[dec_ptr_q][dec_sel]};
  assign window        = dec_data[offset_q*8+:64];
  assign byte0         = window[7:0];
  assign is_long       = byte0[7];

  always_comb begin
    limit = (OFFSET_W + 1)'(CHUNK_PAYLOAD);
    if (dec_is_tail && (dec_info.tail_offset < 8'(CHUNK_PAYLOAD))) begin
      limit = (OFFSET_W + 1)'(dec_info.tail_offset);
    end
  end

  assign entry_end = (OFFSET_W + 1)'(offset_q) + (is_long ? (OFFSET_W + 1)'(LONG_BYTES)
                                                          : (OFFSET_W + 1)'(SHORT_BYTES));

  // A zero byte pads the rest of the chunk. An entry that would run past the
  // payload or the tail offset also closes the chunk.
  assign chunk_end = dec_buf_err || (byte0 == ENTRY_PAD) || (entry_end > limit);

  always_comb begin
    if (is_long) begin
      dec_seq = window[31:8];
      dec_rec = {window[6:0], window[59:32]};
    end else begin
      dec_seq = prev_seq_q + SEQ_W'(byte0[6:0]);
      dec_rec = prev_rec_q + REC_W'(window[15:8]);
    end
  end

  assign advance = busy_q[dec_ptr_q] && (!out_valid_q || entry_ready_i);
  assign emit_entry = advance && dec_info.has_list && dec_buf_valid && !chunk_end;
  assign release_buf = advance && dec_info.has_list && dec_buf_valid && chunk_end;
  assign emit_end    = advance && (!dec_info.has_list || (release_buf && (dec_is_tail || dec_buf_err)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (emit_entry || emit_end) begin
      out_valid_q <= 1'b1;
    end else if (entry_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_entry || emit_end) begin
      out_q.tile_end <= emit_end;
      out_q.tile_x   <= dec_info.tile_x;
      out_q.tile_y   <= dec_info.tile_y;
      out_q.seq      <= emit_end ? '0 : dec_seq;
      out_q.rec      <= emit_end ? '0 : dec_rec;
    end
  end

  assign entry_valid_o = out_valid_q;
  assign entry_o       = out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q   <= '0;
      prev_seq_q <= '0;
      prev_rec_q <= '0;
    end else begin
      if (emit_entry || release_buf) begin
        offset_q <= release_buf ? '0 : entry_end[OFFSET_W-1:0];
      end
      if (emit_entry) begin
        prev_seq_q <= dec_seq;
        prev_rec_q <= dec_rec;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // The link of a chunk is registered before the address add, because it
  // arrives late on the read data and the add would follow it in one clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_slot_q  <= '0;
      link_chunk_q <= '0;
    end else begin
      link_valid_q <= rsp_done && !(rsp_any_err || rsp_is_tail);
      if (rsp_done) begin
        link_slot_q  <= order_head;
        link_chunk_q <= rsp_link;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      more_q        <= '0;
      pending_q     <= '0;
      wr_sel_q      <= '0;
      rd_sel_q      <= '0;
      buf_valid_q   <= '0;
      buf_err_q     <= '0;
      buf_chunk_q   <= '0;
      fetch_chunk_q <= '0;
      fetch_addr_q  <= '0;
      info_q        <= '0;
      alloc_ptr_q   <= '0;
      dec_ptr_q     <= '0;
    end else begin
      // New tile
      if (alloc) begin
        busy_q[alloc_ptr_q]        <= 1'b1;
        info_q[alloc_ptr_q]        <= list_i;
        more_q[alloc_ptr_q]        <= list_i.has_list;
        fetch_chunk_q[alloc_ptr_q] <= list_i.head;
        fetch_addr_q[alloc_ptr_q]  <= chunk_addr(heap_base_q, list_i.head);
        wr_sel_q[alloc_ptr_q]      <= 1'b0;
        rd_sel_q[alloc_ptr_q]      <= 1'b0;
        alloc_ptr_q                <= alloc_ptr_q + 1'b1;
      end

      // Read issued
      if (ar_load) begin
        pending_q[pick] <= 1'b1;
      end

      // Chunk complete
      if (rsp_done) begin
        pending_q[order_head]                         <= 1'b0;
        buf_valid_q[order_head][wr_sel_q[order_head]] <= 1'b1;
        buf_err_q[order_head][wr_sel_q[order_head]]   <= rsp_any_err;
        buf_chunk_q[order_head][wr_sel_q[order_head]] <= fetch_chunk_q[order_head];
        wr_sel_q[order_head]                          <= !wr_sel_q[order_head];
        if (rsp_any_err || rsp_is_tail) begin
          more_q[order_head] <= 1'b0;
        end else begin
          fetch_chunk_q[order_head] <= rsp_link;
        end
      end

      // Next chunk address, a clock after the link arrives
      if (link_valid_q) begin
        fetch_addr_q[link_slot_q] <= chunk_addr(heap_base_q, link_chunk_q);
      end

      // Chunk consumed
      if (release_buf) begin
        buf_valid_q[dec_ptr_q][dec_sel] <= 1'b0;
        rd_sel_q[dec_ptr_q]             <= !dec_sel;
      end

      // Tile finished
      if (emit_end) begin
        busy_q[dec_ptr_q] <= 1'b0;
        dec_ptr_q         <= dec_ptr_q + 1'b1;
      end
    end
  end

  assign busy_o = (|busy_q) || out_valid_q || ar_valid_q;

  logic unused_bits;
  assign unused_bits = ^{r_i.id, window[63:60], order_count};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_chain_rsp_expected, r_valid_i |-> order_valid)
  `TPZ_ASSERT(a_chain_rsp_buffer_free, r_valid_i |-> !buf_valid_q[order_head][wr_sel_q[order_head]])
  `TPZ_ASSERT(a_chain_rsp_last, r_valid_i && (beat_q == BEAT_W'(CHUNK_BEATS - 1)) |-> r_i.last)
  `TPZ_ASSERT(a_chain_free_idle, emit_end |-> !pending_q[dec_ptr_q])
  `TPZ_ASSERT(a_chain_link_settled, ar_load |-> !(link_valid_q && (link_slot_q == pick)))
  `TPZ_ASSERT(
      a_chain_first_long,
      emit_entry && (offset_q == '0) && (buf_chunk_q[dec_ptr_q][dec_sel] == dec_info.head) |-> is_long)
  `TPZ_ASSERT_HANDSHAKE(a_chain_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `TPZ_ASSERT_HANDSHAKE(a_chain_entry_hs, entry_valid_o, entry_ready_i, entry_o)
  `TPZ_ASSERT_KNOWN(a_chain_entry_known, entry_o, entry_valid_o)

endmodule
