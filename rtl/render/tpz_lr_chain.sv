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

  localparam int unsigned POOL_ROWS = LR_POOL * CHUNK_BEATS;
  localparam int unsigned ROW_W = $clog2(POOL_ROWS);

  typedef logic [LR_POOL_W:0] pool_count_t;

  // ---------------------------------------------------------------------------
  // List slots
  // ---------------------------------------------------------------------------
  // Slots are taken in tile order and read out in the same order. Each slot
  // follows one chain with one read in flight, and its arrived chunks wait in
  // the shared pool, linked in chain order. The tail chunk is named by the
  // table entry, so a list of more than one chunk reads it at once into a
  // buffer of its own, and the chain stops at the link to it.
  logic        [ LR_LISTS-1:0]                busy_q;
  lr_list_t    [ LR_LISTS-1:0]                info_q;
  logic        [ LR_LISTS-1:0]                more_q;
  logic        [ LR_LISTS-1:0]                pending_q;
  logic        [ LR_LISTS-1:0][         31:0] fetch_chunk_q;
  logic        [ LR_LISTS-1:0][   ADDR_W-1:0] fetch_addr_q;
  pool_count_t [ LR_LISTS-1:0]                held_q;
  logic        [ LR_LISTS-1:0][LR_POOL_W-1:0] first_q;
  logic        [ LR_LISTS-1:0][LR_POOL_W-1:0] last_q;
  logic        [ LR_LISTS-1:0]                split_q;
  logic        [ LR_LISTS-1:0]                tail_want_q;
  logic        [ LR_LISTS-1:0]                tail_pending_q;
  logic        [ LR_LISTS-1:0]                tail_held_q;
  logic        [ LR_LISTS-1:0][LR_POOL_W-1:0] tail_buf_q;
  logic        [ LR_LISTS-1:0][   ADDR_W-1:0] tail_addr_q;
  logic        [ LR_LISTS-1:0]                chain_err_q;

  logic        [LR_LIST_W-1:0]                alloc_ptr_q;
  logic        [LR_LIST_W-1:0]                load_ptr_q;

  // Pool buffer state
  logic        [  LR_POOL-1:0][LR_POOL_W-1:0] next_q;
  logic        [  LR_POOL-1:0]                pool_head_q;
  logic        [  LR_POOL-1:0]                pool_tail_q;
  logic        [  LR_POOL-1:0]                pool_err_q;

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
  // Free pool buffers
  // ---------------------------------------------------------------------------
  // The free list is filled with every buffer number after reset, one per
  // clock, and takes back each buffer once its last beat has been read out.
  logic        [  LR_POOL_W:0] init_q;
  logic                        init_push;
  logic                        free_push;
  logic        [LR_POOL_W-1:0] free_in;
  logic                        free_in_ready;
  logic                        free_valid;
  logic        [LR_POOL_W-1:0] free_head;
  pool_count_t                 free_count;
  logic                        load_free;
  logic        [LR_POOL_W-1:0] load_free_buf;
  logic                        ar_load;

  assign init_push = (init_q != (LR_POOL_W + 1)'(LR_POOL));
  assign free_push = init_push || load_free;
  assign free_in   = init_push ? init_q[LR_POOL_W-1:0] : load_free_buf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= '0;
    end else if (init_push) begin
      init_q <= init_q + 1'b1;
    end
  end

  tpz_fifo #(
      .WIDTH(LR_POOL_W),
      .DEPTH(LR_POOL)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_push),
      .in_ready_o (free_in_ready),
      .in_data_i  (free_in),
      .out_valid_o(free_valid),
      .out_ready_i(ar_load),
      .out_data_o (free_head),
      .count_o    (free_count)
  );

  // ---------------------------------------------------------------------------
  // Chunk read issue
  // ---------------------------------------------------------------------------
  // The chain of the list at the read-out pointer may take the last free
  // buffer. Every other read leaves one, so the list being read out can
  // always advance while the lists behind it and the tails hold the rest of
  // the pool.
  logic    [ LR_LISTS-1:0] want_chain;
  logic    [ LR_LISTS-1:0] want_tail;
  logic    [ LR_LISTS-1:0] candidate;
  logic                    pick_tail;
  logic                    spare;
  logic                    pick_valid;
  logic    [LR_LIST_W-1:0] pick;
  logic                    ar_valid_q;
  axi_ax_t                 ar_q;
  logic                    order_ready;
  logic                    order_valid;
  logic                    order_tail;
  logic    [LR_LIST_W-1:0] order_list;
  logic    [LR_POOL_W-1:0] order_buf;
  logic    [LR_LIST_W+1:0] order_count;

  // A slot whose next chunk address is still being formed waits one clock
  logic                    link_valid_q;
  logic    [LR_LIST_W-1:0] link_slot_q;
  logic    [         31:0] link_chunk_q;

  assign spare = (free_count > pool_count_t'(1));

  always_comb begin
    for (int i = 0; i < LR_LISTS; i++) begin
      want_chain[i] = busy_q[i] && more_q[i] && !pending_q[i]
          && !(link_valid_q && (link_slot_q == LR_LIST_W'(unsigned'(i))))
          && !init_push && ((load_ptr_q == LR_LIST_W'(unsigned'(i))) ? free_valid : spare);
      want_tail[i] = busy_q[i] && tail_want_q[i] && !init_push && spare;
      candidate[i] = want_chain[i] || want_tail[i];
    end
  end

  // Oldest list first
  always_comb begin
    logic [LR_LIST_W-1:0] index;
    pick_valid = 1'b0;
    pick       = '0;
    for (int i = LR_LISTS - 1; i >= 0; i--) begin
      index = load_ptr_q + LR_LIST_W'(unsigned'(i));
      if (candidate[index]) begin
        pick_valid = 1'b1;
        pick       = index;
      end
    end
  end

  assign pick_tail  = !want_chain[pick];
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
      ar_q.addr <= pick_tail ? tail_addr_q[pick] : fetch_addr_q[pick];
      ar_q.len  <= 8'(CHUNK_BEATS - 1);
      ar_q.size <= 3'($clog2(HP_DATA_W / 8));
    end
  end

  // Responses come back in issue order on one ID
  tpz_fifo #(
      .WIDTH(1 + LR_LIST_W + LR_POOL_W),
      .DEPTH(2 * LR_LISTS)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_load),
      .in_ready_o (order_ready),
      .in_data_i  ({pick_tail, pick, free_head}),
      .out_valid_o(order_valid),
      .out_ready_i(r_valid_i && r_i.last),
      .out_data_o ({order_tail, order_list, order_buf}),
      .count_o    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Chunk responses
  // ---------------------------------------------------------------------------
  logic [CHUNK_BEAT_W-1:0] beat_q;
  logic                    beat_err_q;
  logic                    rsp_error;
  logic                    rsp_done;
  logic [            31:0] rsp_link;
  logic                    rsp_any_err;
  logic                    rsp_is_tail;
  logic                    rsp_is_head;
  logic                    rsp_to_tail;
  logic                    chain_done;
  logic                    tail_done;
  logic                    load_rd;
  logic [       ROW_W-1:0] load_row;
  logic [   HP_DATA_W-1:0] load_data;

  assign rsp_error   = (r_i.resp == RESP_SLVERR) || (r_i.resp == RESP_DECERR);
  assign rsp_done    = r_valid_i && r_i.last;
  assign rsp_link    = r_i.data[HP_DATA_W-1 -: 32];
  assign rsp_any_err = beat_err_q || rsp_error;
  assign rsp_is_tail = order_tail || (fetch_chunk_q[order_list] == info_q[order_list].tail);
  assign rsp_is_head = !order_tail && (fetch_chunk_q[order_list] == info_q[order_list].head);
  assign rsp_to_tail = split_q[order_list] && (rsp_link == info_q[order_list].tail);
  assign chain_done  = rsp_done && !order_tail;
  assign tail_done   = rsp_done && order_tail;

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
      .WIDTH(HP_DATA_W),
      .DEPTH(POOL_ROWS)
  ) u_pool (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (load_rd),
      .rd_addr_i(load_row),
      .rd_data_o(load_data),
      .wr_en_i  (r_valid_i),
      .wr_addr_i({order_buf, beat_q}),
      .wr_data_i(r_i.data),
      .wr_mask_i('1)
  );

  always_comb begin
    err_o       = '0;
    err_o.valid = rsp_done && rsp_any_err;
    err_o.code  = ERR_BUS;
    err_o.cls   = CLS_LIST_READ;
    err_o.resp  = beat_err_q ? beat_resp_q : r_i.resp;
    err_o.ctx   = ctx_i;
    err_o.addr  = order_tail ? tail_addr_q[order_list] : fetch_addr_q[order_list];
  end

  // ---------------------------------------------------------------------------
  // Read-out in tile order
  // ---------------------------------------------------------------------------
  // The chunk at the front of the read-out slot is copied beat by beat into
  // the fill register, and a fetched tail follows the chain. A tile without a
  // list passes as an empty chunk, and a slot is released when its last
  // chunk starts to be copied. A tail fetched for a chain that ended in an
  // error is copied too and dropped by the decoder, so its buffer returns by
  // the one free path.
  typedef enum logic [1:0] {
    FILL_EMPTY,
    FILL_COPY,
    FILL_WAIT,
    FILL_FULL
  } fill_state_e;

  fill_state_e                    fill_state_q;
  lr_chunk_t                      fill_meta_q;
  logic        [  CHUNK_BITS-1:0] fill_data_q;
  logic        [   LR_POOL_W-1:0] copy_buf_q;
  logic        [CHUNK_BEAT_W-1:0] copy_beat_q;
  logic                           data_valid_q;
  logic        [CHUNK_BEAT_W-1:0] data_beat_q;
  logic                           fill_take;
  logic                           fill_open;
  lr_list_t                       load_info;
  logic        [   LR_POOL_W-1:0] load_buf;
  logic                           load_start;
  logic                           load_empty;
  logic                           load_tail;
  logic                           load_release;
  lr_chunk_t                      load_meta;

  assign load_info = info_q[load_ptr_q];
  assign load_tail = split_q[load_ptr_q] && (held_q[load_ptr_q] == '0) && !more_q[load_ptr_q]
      && !pending_q[load_ptr_q] && tail_held_q[load_ptr_q];
  assign load_buf = load_tail ? tail_buf_q[load_ptr_q] : first_q[load_ptr_q];
  // A copy starts only into an empty fill register, a clock after the
  // decoder takes the previous chunk, so the decoder's chunk end stays out of
  // the pool read address and the slot release.
  assign fill_open = (fill_state_q == FILL_EMPTY);
  assign load_empty = busy_q[load_ptr_q] && !load_info.has_list;
  assign load_start = fill_open && busy_q[load_ptr_q] && (!load_info.has_list
                                                          || (held_q[load_ptr_q] != '0) || load_tail);
  assign load_release = load_start && (load_empty || load_tail
                                       || (!split_q[load_ptr_q] && (pool_tail_q[load_buf] || pool_err_q[load_buf])));

  always_comb begin
    load_meta             = '0;
    load_meta.tile_x      = load_info.tile_x;
    load_meta.tile_y      = load_info.tile_y;
    load_meta.has_list    = load_info.has_list;
    load_meta.tail_offset = load_info.tail_offset;
    load_meta.last        = 1'b1;
    if (load_info.has_list) begin
      load_meta.head = pool_head_q[load_buf];
      load_meta.tail = pool_tail_q[load_buf];
      load_meta.err  = pool_err_q[load_buf];
      load_meta.last = pool_tail_q[load_buf] || pool_err_q[load_buf];
      load_meta.drop = load_tail && chain_err_q[load_ptr_q];
    end
  end

  // Pool read port
  always_comb begin
    load_rd  = 1'b0;
    load_row = {copy_buf_q, copy_beat_q};
    if (load_start && !load_empty) begin
      load_rd  = 1'b1;
      load_row = {load_buf, CHUNK_BEAT_W'(0)};
    end else if (fill_state_q == FILL_COPY) begin
      load_rd = 1'b1;
    end
  end

  // A buffer is free once its last row read has been issued, because a new
  // read into it returns no earlier than a memory round trip later.
  assign load_free = (fill_state_q == FILL_COPY) && (copy_beat_q == CHUNK_BEAT_W'(CHUNK_BEATS - 1));
  assign load_free_buf = copy_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q <= FILL_EMPTY;
      copy_buf_q   <= '0;
      copy_beat_q  <= '0;
      data_valid_q <= 1'b0;
      data_beat_q  <= '0;
    end else begin
      data_valid_q <= load_rd;
      data_beat_q  <= load_start ? '0 : copy_beat_q;
      if (load_start) begin
        fill_state_q <= load_empty ? FILL_FULL : FILL_COPY;
        copy_buf_q   <= load_buf;
        copy_beat_q  <= CHUNK_BEAT_W'(1);
      end else begin
        case (fill_state_q)
          FILL_COPY: begin
            copy_beat_q <= copy_beat_q + 1'b1;
            if (load_free) begin
              fill_state_q <= FILL_WAIT;
            end
          end
          FILL_WAIT: fill_state_q <= FILL_FULL;
          FILL_FULL: begin
            if (fill_take) begin
              fill_state_q <= FILL_EMPTY;
            end
          end
          default:   ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_start) begin
      fill_meta_q <= load_meta;
    end
    if (data_valid_q) begin
      fill_data_q[data_beat_q*HP_DATA_W+:HP_DATA_W] <= load_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  logic                        dec_valid_q;
  lr_chunk_t                   dec_meta_q;
  logic      [ CHUNK_BITS-1:0] dec_data_q;
  logic      [   OFFSET_W-1:0] offset_q;
  logic      [      SEQ_W-1:0] prev_seq_q;
  logic      [      REC_W-1:0] prev_rec_q;
  logic                        out_valid_q;
  lr_entry_t                   out_q;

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
  logic                        dec_done;
  logic      [      SEQ_W-1:0] dec_seq;
  logic      [      REC_W-1:0] dec_rec;

  assign dec_data = {64'b0, dec_data_q};
  assign window   = dec_data[offset_q*8+:64];
  assign byte0    = window[7:0];
  assign is_long  = byte0[7];

  always_comb begin
    limit = (OFFSET_W + 1)'(CHUNK_PAYLOAD);
    if (dec_meta_q.tail && (dec_meta_q.tail_offset < 8'(CHUNK_PAYLOAD))) begin
      limit = (OFFSET_W + 1)'(dec_meta_q.tail_offset);
    end
  end

  assign entry_end = (OFFSET_W + 1)'(offset_q) + (is_long ? (OFFSET_W + 1)'(LONG_BYTES)
                                                          : (OFFSET_W + 1)'(SHORT_BYTES));

  // A zero byte pads the rest of the chunk. An entry that would run past the
  // payload or the tail offset also closes the chunk.
  assign chunk_end = dec_meta_q.err || (byte0 == ENTRY_PAD) || (entry_end > limit);

  always_comb begin
    if (is_long) begin
      dec_seq = window[31:8];
      dec_rec = {window[6:0], window[59:32]};
    end else begin
      dec_seq = prev_seq_q + SEQ_W'(byte0[6:0]);
      dec_rec = prev_rec_q + REC_W'(window[15:8]);
    end
  end

  assign advance = dec_valid_q && (!out_valid_q || entry_ready_i);
  assign emit_entry = advance && dec_meta_q.has_list && !dec_meta_q.drop && !chunk_end;
  assign release_buf = advance && dec_meta_q.has_list && (dec_meta_q.drop || chunk_end);
  assign emit_end    = advance && (!dec_meta_q.has_list
                                   || (release_buf && dec_meta_q.last && !dec_meta_q.drop));
  assign dec_done = release_buf || (advance && !dec_meta_q.has_list);
  assign fill_take = (fill_state_q == FILL_FULL) && (!dec_valid_q || dec_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else if (fill_take) begin
      dec_valid_q <= 1'b1;
    end else if (dec_done) begin
      dec_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_take) begin
      dec_meta_q <= fill_meta_q;
      dec_data_q <= fill_data_q;
    end
  end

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
      out_q.tile_x   <= dec_meta_q.tile_x;
      out_q.tile_y   <= dec_meta_q.tile_y;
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
      link_valid_q <= chain_done && !(rsp_any_err || rsp_is_tail || rsp_to_tail);
      if (chain_done) begin
        link_slot_q  <= order_list;
        link_chunk_q <= rsp_link;
      end
    end
  end

  // Chain of arrived chunks per slot
  logic append;
  logic take;

  assign append = chain_done;
  assign take   = load_start && !load_empty && !load_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= '0;
      more_q         <= '0;
      pending_q      <= '0;
      fetch_chunk_q  <= '0;
      fetch_addr_q   <= '0;
      info_q         <= '0;
      held_q         <= '0;
      first_q        <= '0;
      last_q         <= '0;
      split_q        <= '0;
      tail_want_q    <= '0;
      tail_pending_q <= '0;
      tail_held_q    <= '0;
      tail_buf_q     <= '0;
      tail_addr_q    <= '0;
      chain_err_q    <= '0;
      next_q         <= '0;
      pool_head_q    <= '0;
      pool_tail_q    <= '0;
      pool_err_q     <= '0;
      alloc_ptr_q    <= '0;
      load_ptr_q     <= '0;
    end else begin
      // New tile
      if (alloc) begin
        busy_q[alloc_ptr_q]        <= 1'b1;
        info_q[alloc_ptr_q]        <= list_i;
        more_q[alloc_ptr_q]        <= list_i.has_list;
        fetch_chunk_q[alloc_ptr_q] <= list_i.head;
        fetch_addr_q[alloc_ptr_q]  <= chunk_addr(heap_base_q, list_i.head);
        tail_addr_q[alloc_ptr_q]   <= chunk_addr(heap_base_q, list_i.tail);
        split_q[alloc_ptr_q]       <= list_i.has_list && (list_i.head != list_i.tail);
        tail_want_q[alloc_ptr_q]   <= list_i.has_list && (list_i.head != list_i.tail);
        tail_held_q[alloc_ptr_q]   <= 1'b0;
        chain_err_q[alloc_ptr_q]   <= 1'b0;
        alloc_ptr_q                <= alloc_ptr_q + 1'b1;
      end

      // Read issued
      if (ar_load) begin
        if (pick_tail) begin
          tail_want_q[pick]    <= 1'b0;
          tail_pending_q[pick] <= 1'b1;
        end else begin
          pending_q[pick] <= 1'b1;
        end
      end

      // Chunk complete
      if (rsp_done) begin
        pool_head_q[order_buf] <= rsp_is_head;
        pool_tail_q[order_buf] <= rsp_is_tail;
        pool_err_q[order_buf]  <= rsp_any_err;
      end
      if (chain_done) begin
        pending_q[order_list]   <= 1'b0;
        chain_err_q[order_list] <= rsp_any_err;
        if (rsp_any_err || rsp_is_tail || rsp_to_tail) begin
          more_q[order_list] <= 1'b0;
        end else begin
          fetch_chunk_q[order_list] <= rsp_link;
        end
      end
      if (tail_done) begin
        tail_pending_q[order_list] <= 1'b0;
        tail_held_q[order_list]    <= 1'b1;
        tail_buf_q[order_list]     <= order_buf;
      end

      // Next chunk address, a clock after the link arrives
      if (link_valid_q) begin
        fetch_addr_q[link_slot_q] <= chunk_addr(heap_base_q, link_chunk_q);
      end

      // Link the arrived chunk behind the slot's others. The slot being read
      // out may take its front chunk in the same clock.
      if (append) begin
        last_q[order_list] <= order_buf;
        if (held_q[order_list] == pool_count_t'(take && (load_ptr_q == order_list))) begin
          first_q[order_list] <= order_buf;
        end else begin
          next_q[last_q[order_list]] <= order_buf;
        end
      end
      if (take && !(append && (order_list == load_ptr_q) && (held_q[load_ptr_q] == pool_count_t'(1)))) begin
        first_q[load_ptr_q] <= next_q[load_buf];
      end
      for (int i = 0; i < LR_LISTS; i++) begin
        held_q[i] <= held_q[i] + pool_count_t'(append && (order_list == LR_LIST_W'(unsigned'(i))))
                               - pool_count_t'(take && (load_ptr_q == LR_LIST_W'(unsigned'(i))));
      end

      // Tile read out
      if (load_release) begin
        busy_q[load_ptr_q] <= 1'b0;
        load_ptr_q         <= load_ptr_q + 1'b1;
      end
    end
  end

  assign busy_o = (|busy_q) || (fill_state_q != FILL_EMPTY) || dec_valid_q || out_valid_q
               || ar_valid_q;

  logic unused_bits;
  assign unused_bits = ^{r_i.id, window[63:60], order_count, free_in_ready, load_info.head, load_info.tail};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_chain_rsp_expected, r_valid_i |-> order_valid)
  `TPZ_ASSERT(a_chain_rsp_last,
              r_valid_i && (beat_q == CHUNK_BEAT_W'(CHUNK_BEATS - 1)) |-> r_i.last)
  `TPZ_ASSERT(a_chain_free_room, free_push |-> free_in_ready)
  `TPZ_ASSERT(
      a_chain_release_idle,
      load_release |-> !pending_q[load_ptr_q] && !more_q[load_ptr_q] && !tail_want_q[load_ptr_q] && !tail_pending_q[load_ptr_q])
  `TPZ_ASSERT(a_chain_release_drained,
              load_release && !load_empty |-> held_q[load_ptr_q] == pool_count_t'(!load_tail))
  `TPZ_ASSERT(a_chain_tail_once, tail_done |-> split_q[order_list] && !tail_held_q[order_list])
  `TPZ_ASSERT(a_chain_split_tail, chain_done && split_q[order_list] |-> !rsp_is_tail)
  `TPZ_ASSERT(a_chain_link_settled, ar_load |-> !(link_valid_q && (link_slot_q == pick)))
  `TPZ_ASSERT(a_chain_one_read, ar_load && !pick_tail |-> !pending_q[pick])
  `TPZ_ASSERT(a_chain_pool_order,
              r_valid_i && load_rd |-> load_row[ROW_W-1:CHUNK_BEAT_W] != order_buf)
  `TPZ_ASSERT(a_chain_fill_copy, data_valid_q |-> fill_state_q inside {FILL_COPY, FILL_WAIT})
  `TPZ_ASSERT(a_chain_first_long, emit_entry && (offset_q == '0) && dec_meta_q.head |-> is_long)
  `TPZ_ASSERT_HANDSHAKE(a_chain_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `TPZ_ASSERT_HANDSHAKE(a_chain_entry_hs, entry_valid_o, entry_ready_i, entry_o)
  `TPZ_ASSERT_KNOWN(a_chain_entry_known, entry_o, entry_valid_o)

endmodule
