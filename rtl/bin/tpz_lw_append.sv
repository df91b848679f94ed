// =============================================================================
// tpz_lw_append.sv : line RAM, append loop and chunk allocation
// =============================================================================
`include "tpz_assert.svh"

module tpz_lw_append
  import tpz_pkg::*;
  import tpz_lw_pkg::*;
#(
    parameter int unsigned STORE_LINES = LW_STORE_LINES,
    localparam int unsigned STORE_W = $clog2(STORE_LINES)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    flush_i,
    input  logic     [    NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,
    // Look-ahead queue head
    input  logic                                    q_valid_i,
    output logic                                    q_ready_o,
    input  lw_item_t                                q_item_i,
    // Walk reads, which take the read port while the loop is held
    input  logic                                    hold_i,
    input  logic                                    walk_rd_en_i,
    input  logic     [  LW_LINE_W-1:0]              walk_rd_line_i,
    output lw_line_t                                line_data_o,
    // Refill sources
    input  logic                                    rf_valid_i,
    input  lw_list_t                                rf_data_i,
    output logic                                    rf_pop_o,
    output logic                                    vr_en_o,
    output logic     [LW_VICTIM_W-1:0]              vr_addr_o,
    input  lw_list_t                                vr_data_i,
    output logic                                    unpin_valid_o,
    output logic     [LW_VICTIM_W-1:0]              unpin_slot_o,
    // Line writes, mirrored into the eviction copy
    output logic                                    wr_en_o,
    output logic     [  LW_LINE_W-1:0]              wr_line_o,
    output lw_line_t                                wr_data_o,
    output logic                                    commit_o,
    output logic     [      SEQ_W-1:0]              commit_seq_o,
    // Chunk beats
    output logic                                    beat_valid_o,
    input  logic                                    beat_ready_i,
    output lw_beat_t                                beat_o,
    // List pages
    input  logic                                    spare_ok_i,
    output logic                                    lpage_req_o,
    output logic     [      CTX_W-1:0]              lpage_ctx_o,
    input  logic                                    lpage_gnt_i,
    input  logic                                    lpage_fail_i,
    input  logic                                    pages_freed_i,
    input  logic     [    NUM_CTX-1:0]              resume_i,
    input  logic     [     PAGE_W-1:0]              lpage_i,
    output logic                                    busy_o,
    output logic                                    buffered_o
);

  localparam int unsigned CHUNK_IDX_W = CHUNK_W - PAGE_W;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  logic                     s1_valid_q;
  lw_item_t                 s1_item_q;
  logic                     s2_valid_q;
  lw_item_t                 s2_item_q;
  lw_line_t                 s2_state_q;
  logic     [         63:0] s2_bytes_q;
  logic                     s2_long_q;
  logic                     s3_valid_q;
  lw_item_t                 s3_item_q;
  lw_line_t                 s3_state_q;
  logic                     s3_beat_valid_q;
  lw_beat_t                 s3_beat_q;
  logic                     s4_valid_q;
  logic     [LW_LINE_W-1:0] s4_line_q;
  lw_line_t                 s4_state_q;

  // The line written back is copied for the decoders outside the loop. The
  // copy has no reset, so that synthesis keeps it apart from s3_item_q and
  // the line's fan-out is split between the two. It is read only with wr_en_o.
  logic     [LW_LINE_W-1:0] s3_line_copy_q;

  // Same-line compares between stages, formed a clock ahead so that the
  // forwarding selects and the chunk check start from registers
  logic                     s1_eq_s2_q;
  logic                     s1_eq_s3_q;
  logic                     s1_eq_s4_q;
  logic                     s2_eq_s3_q;

  logic                     advance;
  logic                     issue;
  lw_line_t                 ram_data;
  logic                     need_chunk;
  logic                     chunk_ok;
  logic     [  CHUNK_W-1:0] chunk;

  // ---------------------------------------------------------------------------
  // S0: state read
  // ---------------------------------------------------------------------------
  logic     [LW_LINE_W-1:0] rd_line;
  logic                     rd_store;
  logic                     rd_cache_q;
  logic                     s3_store;
  logic                     s3_first_q;
  logic                     store_room;
  logic                     store_stall;
  logic                     store_empty;
  lw_line_t                 store_data;
  lw_line_t                 cache_data;

  assign issue     = advance && q_valid_i && !hold_i;
  assign q_ready_o = issue;
  assign vr_en_o   = issue && (q_item_i.fill == FILL_VICTIM);
  assign vr_addr_o = q_item_i.victim;
  assign rd_line   = walk_rd_en_i ? walk_rd_line_i : q_item_i.line;
  assign rd_store  = (rd_line < LW_LINE_W'(STORE_LINES));
  assign s3_store  = (s3_item_q.line < LW_LINE_W'(STORE_LINES));

  // The read made in this clock, and the read that the loop may make in it
  // whether or not it advances. The second leaves out the hold of a walk,
  // which comes late with its start, so the queue head's bank stays closed
  // to the drain while a walk holds the loop.
  logic rd_read;
  logic rd_want;
  assign rd_read = rd_store && (walk_rd_en_i || (issue && q_item_i.fill == FILL_NONE));
  assign rd_want = walk_rd_en_i ? (walk_rd_line_i < LW_LINE_W'(STORE_LINES))
                                : (q_valid_i && !store_stall
                                   && (q_item_i.fill == FILL_NONE)
                                   && (q_item_i.line < LW_LINE_W'(STORE_LINES)));

  // A first entry of a store line needs no read, which leaves its bank free
  // for a buffered write
  tpz_lw_store #(
      .STORE_LINES(STORE_LINES)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_en_i        (rd_read),
      .rd_want_i      (rd_want),
      .rd_walk_i      (walk_rd_en_i),
      .rd_walk_line_i (STORE_W'(walk_rd_line_i)),
      .rd_queue_line_i(STORE_W'(q_item_i.line)),
      .rd_head_i      (walk_rd_en_i),
      .rd_line_i      (STORE_W'(rd_line)),
      .rd_data_o      (store_data),
      .wr_line_i      (STORE_W'(s3_item_q.line)),
      .wr_next_load_i (advance && !flush_i),
      .wr_next_line_i (STORE_W'(s2_item_q.line)),
      .wr_room_o      (store_room),
      .wr_en_i        (wr_en_o && s3_store),
      .wr_held_i      (s3_valid_q && !s3_item_q.no_tile && s3_store),
      .wr_first_i     (s3_first_q),
      .wr_data_i      (wr_data_o),
      .empty_o        (store_empty)
  );

  tpz_ram_1r1w #(
      .WIDTH($bits(lw_line_t)),
      .DEPTH(LW_CACHE_LINES)
  ) u_cache (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (!rd_store && (issue || walk_rd_en_i)),
      .rd_addr_i(LW_CACHE_W'(rd_line - LW_LINE_W'(STORE_LINES))),
      .rd_data_o(cache_data),
      .wr_en_i  (wr_en_o && !s3_store),
      .wr_addr_i(LW_CACHE_W'(s3_item_q.line - LW_LINE_W'(STORE_LINES))),
      .wr_data_i(wr_data_o),
      .wr_mask_i({$bits(lw_line_t) {1'b1}})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cache_q <= 1'b0;
    end else if (issue || walk_rd_en_i) begin
      rd_cache_q <= !rd_store;
    end
  end

  assign ram_data = rd_cache_q ? cache_data : store_data;

  // A write-back that finds the buffer full of other lines holds the loop
  // for a clock, in which no read is made and a buffered line drains
  assign store_stall = s3_valid_q && !s3_item_q.no_tile && s3_store && !store_room;

  // ---------------------------------------------------------------------------
  // S1: deltas and entry bytes
  // ---------------------------------------------------------------------------
  // The read misses the writes of the three entries ahead. Full state is taken
  // from S3 and S4, and the last sequence number and record from S2, whose own
  // inputs are all the next entry needs from it.
  logic                 s1_first;
  lw_line_t             s1_base;
  logic                 s1_empty;
  logic     [SEQ_W-1:0] s1_last_seq;
  logic     [REC_W-1:0] s1_last_rec;
  logic     [      6:0] seq_delta;
  logic     [SEQ_W-8:0] seq_high_less;
  logic                 seq_near;
  logic     [      6:0] rec_delta;
  logic                 s1_short;
  logic     [     63:0] s1_bytes;

  assign s1_first = (s1_item_q.fill != FILL_NONE);

  always_comb begin
    s1_base = ram_data;
    case (s1_item_q.fill)
      FILL_EMPTY: begin
        s1_base            = '0;
        s1_base.list.empty = 1'b1;
      end
      FILL_MEM: begin
        s1_base      = '0;
        s1_base.list = rf_data_i;
      end
      FILL_VICTIM: begin
        s1_base      = '0;
        s1_base.list = vr_data_i;
      end
      default: begin
        if (s3_valid_q && !s3_item_q.no_tile && s1_eq_s3_q) begin
          s1_base = s3_state_q;
        end else if (s4_valid_q && s1_eq_s4_q) begin
          s1_base = s4_state_q;
        end
      end
    endcase

    s1_empty    = s1_base.list.empty;
    s1_last_seq = s1_base.list.last_seq;
    s1_last_rec = s1_base.list.last_rec;
    if (!s1_first && s2_valid_q && !s2_item_q.no_tile && s1_eq_s2_q) begin
      s1_empty    = 1'b0;
      s1_last_seq = s2_item_q.seq;
      s1_last_rec = s2_item_q.rec;
    end
  end

  // Short form needs a sequence delta of 1 to 127 and a record in the same
  // 4 KB page at most 127 records later. The delta is in range when the high
  // bits are equal and the low bits larger, or when the high bits are one
  // apart and the low bits smaller. The high bits less one come from the
  // register, so no carry chain follows the read data.
  assign seq_high_less = s1_item_q.seq[SEQ_W-1:7] - 1'b1;
  assign seq_near = ((s1_item_q.seq[SEQ_W-1:7] == s1_last_seq[SEQ_W-1:7])
                     && (s1_item_q.seq[6:0] > s1_last_seq[6:0]))
                 || ((seq_high_less == s1_last_seq[SEQ_W-1:7])
                     && (s1_item_q.seq[6:0] < s1_last_seq[6:0]));
  assign seq_delta = s1_item_q.seq[6:0] - s1_last_seq[6:0];
  assign rec_delta = s1_item_q.rec[6:0] - s1_last_rec[6:0];
  assign s1_short  = !s1_empty && seq_near
                  && (s1_item_q.rec[REC_W-1:7] == s1_last_rec[REC_W-1:7])
                  && (s1_item_q.rec[6:0] >= s1_last_rec[6:0]);
  assign s1_bytes  = s1_short
      ? {48'd0, 1'b0, rec_delta, 1'b0, seq_delta}
      : {4'd0, s1_item_q.rec[27:0], s1_item_q.seq, 1'b1, s1_item_q.rec[REC_W-1:28]};

  assign rf_pop_o = advance && s1_valid_q && (s1_item_q.fill == FILL_MEM);
  assign unpin_valid_o = advance && s1_valid_q && (s1_item_q.fill == FILL_VICTIM);
  assign unpin_slot_o = s1_item_q.victim;

  // ---------------------------------------------------------------------------
  // S2: placement in the tail chunk
  // ---------------------------------------------------------------------------
  lw_line_t                 st;
  lw_line_t                 s2_next;
  logic                     s2_emit;
  lw_beat_t                 s2_beat;
  logic     [          3:0] size;
  logic     [LW_OFFSET_W:0] end_offset;
  logic     [          3:0] pos;
  logic     [        255:0] ins_data;
  logic     [         31:0] ins_mask;
  logic     [        127:0] merged;
  logic     [        127:0] byte_bits;

  always_comb begin
    st = s2_state_q;
    if (!(s2_item_q.fill != FILL_NONE) && s3_valid_q && !s3_item_q.no_tile && s2_eq_s3_q) begin
      st = s3_state_q;
    end
  end

  assign size = s2_long_q ? 4'd8 : 4'd2;
  assign end_offset = (LW_OFFSET_W + 1)'(st.list.offset) + (LW_OFFSET_W + 1)'(size);
  assign need_chunk = s2_valid_q && !s2_item_q.no_tile
                   && (st.list.empty || end_offset > (LW_OFFSET_W + 1)'(LW_PAYLOAD));
  assign pos = st.list.offset[3:0];
  assign ins_data = {192'd0, s2_bytes_q} << (8 * pos);
  assign ins_mask = {24'd0, s2_long_q ? 8'hff : 8'h03} << pos;

  always_comb begin
    for (int byte_index = 0; byte_index < LW_BEAT_BYTES; byte_index++) begin
      byte_bits[byte_index*8+:8] = {8{ins_mask[byte_index]}};
    end
    merged = (st.beat & ~byte_bits) | ins_data[127:0];
  end

  always_comb begin
    s2_next               = st;
    s2_next.list.last_seq = s2_item_q.seq;
    s2_next.list.last_rec = s2_item_q.rec;
    s2_emit               = 1'b0;
    s2_beat               = '0;
    s2_beat.ctx           = s2_item_q.ctx;
    s2_beat.chunk         = st.list.tail;
    s2_beat.beat          = st.list.offset[5:4];

    if (st.list.empty) begin
      s2_next.list.empty     = 1'b0;
      s2_next.list.head      = chunk;
      s2_next.list.tail      = chunk;
      s2_next.list.first_seq = s2_item_q.seq;
      s2_next.list.offset    = LW_OFFSET_W'(size);
      s2_next.beat           = {64'd0, s2_bytes_q};
      s2_next.mask           = s2_long_q ? 16'h00ff : 16'h0003;
    end else if (end_offset > (LW_OFFSET_W + 1)'(LW_PAYLOAD)) begin
      // Pad the rest of the payload and link the next chunk
      s2_emit      = 1'b1;
      s2_beat.beat = 2'd3;
      s2_beat.data = st.beat;
      s2_beat.strb = st.mask | 16'hf000;
      for (int byte_index = 0; byte_index < 12; byte_index++) begin
        if (byte_index >= int'(pos)) begin
          s2_beat.data[byte_index*8+:8] = ENTRY_PAD;
          s2_beat.strb[byte_index]      = 1'b1;
        end
      end
      s2_beat.data[127:96] = 32'(chunk);
      s2_next.list.tail    = chunk;
      s2_next.list.offset  = LW_OFFSET_W'(size);
      s2_next.beat         = {64'd0, s2_bytes_q};
      s2_next.mask         = s2_long_q ? 16'h00ff : 16'h0003;
    end else begin
      s2_next.list.offset = LW_OFFSET_W'(end_offset);
      if (5'(pos) + 5'(size) >= 5'd16) begin
        s2_emit      = 1'b1;
        s2_beat.data = merged;
        s2_beat.strb = st.mask | ins_mask[15:0];
        s2_next.beat = ins_data[255:128];
        s2_next.mask = ins_mask[31:16];
      end else begin
        s2_next.beat = merged;
        s2_next.mask = st.mask | ins_mask[15:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk allocation from the context's list page
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0]                  cur_valid_q;
  logic [NUM_CTX-1:0][     PAGE_W-1:0] cur_page_q;
  logic [NUM_CTX-1:0][CHUNK_IDX_W-1:0] next_idx_q;
  logic [NUM_CTX-1:0]                  spare_valid_q;
  logic [NUM_CTX-1:0][     PAGE_W-1:0] spare_page_q;
  logic [NUM_CTX-1:0]                  failed_q;
  logic [NUM_CTX-1:0]                  started_q;
  logic [  CTX_W-1:0]                  active_q;
  logic [NUM_CTX-1:0][    EPOCH_W-1:0] epoch_q;
  logic                                req_q;
  logic [  CTX_W-1:0]                  req_ctx_q;
  logic [  CTX_W-1:0]                  ctx;
  logic                                take_chunk;

  assign ctx        = s2_item_q.ctx;
  assign chunk_ok   = cur_valid_q[ctx];
  assign chunk      = {cur_page_q[ctx], next_idx_q[ctx]};
  assign take_chunk = advance && need_chunk;

  // The first page of an epoch is asked for at once, because the first entry
  // needs it, and the next one when an entry needs a chunk that the page does
  // not have. A spare page is fetched when half of the page is used, but only
  // once a primitive of the epoch has committed. Before that the low
  // watermark is off after a flush, and a failed spare request would abort a
  // pass whose triangle still fits the current page.
  logic want_first;
  logic want_next;
  logic want_spare;
  logic want_page;
  assign want_first = !started_q[active_q] && !cur_valid_q[active_q]
                   && !spare_valid_q[active_q] && !failed_q[active_q];
  assign want_next = need_chunk && !chunk_ok && !spare_valid_q[ctx] && !failed_q[ctx];
  assign want_spare = spare_ok_i && cur_valid_q[active_q] && next_idx_q[active_q][CHUNK_IDX_W-1]
                   && !spare_valid_q[active_q] && !failed_q[active_q];
  assign want_page = want_next || want_first || want_spare;

  assign lpage_req_o = req_q;
  assign lpage_ctx_o = req_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= '0;
      cur_page_q    <= '0;
      next_idx_q    <= '0;
      spare_valid_q <= '0;
      spare_page_q  <= '0;
      failed_q      <= '0;
      started_q     <= '0;
      active_q      <= '0;
      epoch_q       <= '0;
      req_q         <= 1'b0;
      req_ctx_q     <= '0;
    end else begin
      if (s1_valid_q) begin
        active_q <= s1_item_q.ctx;
      end

      // Request handshake
      if (req_q) begin
        if (lpage_gnt_i || lpage_fail_i) begin
          req_q <= 1'b0;
        end
      end else if (want_page) begin
        req_q     <= 1'b1;
        req_ctx_q <= want_next ? ctx : active_q;
      end

      for (int index = 0; index < NUM_CTX; index++) begin
        logic                   cur_valid;
        logic [     PAGE_W-1:0] cur_page;
        logic [CHUNK_IDX_W-1:0] next_idx;
        logic                   spare_valid;
        logic [     PAGE_W-1:0] spare_page;
        cur_valid   = cur_valid_q[index];
        cur_page    = cur_page_q[index];
        next_idx    = next_idx_q[index];
        spare_valid = spare_valid_q[index];
        spare_page  = spare_page_q[index];

        if (take_chunk && ctx == CTX_W'(index)) begin
          started_q[index] <= 1'b1;
          next_idx = next_idx + 1'b1;
          if (next_idx == '0) begin
            cur_valid = 1'b0;
          end
        end
        if (req_q && lpage_gnt_i && req_ctx_q == CTX_W'(index)) begin
          spare_valid = 1'b1;
          spare_page  = lpage_i;
        end
        if (!cur_valid && spare_valid) begin
          cur_valid   = 1'b1;
          cur_page    = spare_page;
          next_idx    = '0;
          spare_valid = 1'b0;
        end
        if (req_q && lpage_fail_i && req_ctx_q == CTX_W'(index)) begin
          failed_q[index] <= 1'b1;
        end

        // A new epoch means the context's list pages were freed
        if (epoch_i[index] != epoch_q[index]) begin
          cur_valid   = 1'b0;
          spare_valid = 1'b0;
          failed_q[index]  <= 1'b0;
          started_q[index] <= 1'b0;
        end
        // The wait also ends when the context resumes binning after an older
        // pass, or when pages are freed while entries wait in the loop. A free
        // alone leaves an idle loop's flag set, so that the frees of an aborted
        // pass draw no page into a context that has nothing to bin.
        if (flush_i || resume_i[index] || (pages_freed_i && busy_o)) begin
          failed_q[index] <= 1'b0;
        end
        cur_valid_q[index]   <= cur_valid;
        cur_page_q[index]    <= cur_page;
        next_idx_q[index]    <= next_idx;
        spare_valid_q[index] <= spare_valid;
        spare_page_q[index]  <= spare_page;
      end
      epoch_q <= epoch_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  assign advance = !(s3_valid_q && s3_beat_valid_q && !beat_ready_i) && !store_stall
                && !(need_chunk && !chunk_ok)
                && !(s1_valid_q && s1_item_q.fill == FILL_MEM && !rf_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q      <= 1'b0;
      s1_item_q       <= '0;
      s2_valid_q      <= 1'b0;
      s2_item_q       <= '0;
      s2_state_q      <= '0;
      s2_bytes_q      <= '0;
      s2_long_q       <= 1'b0;
      s3_valid_q      <= 1'b0;
      s3_item_q       <= '0;
      s3_state_q      <= '0;
      s3_beat_valid_q <= 1'b0;
      s3_beat_q       <= '0;
      s3_first_q      <= 1'b0;
      s4_valid_q      <= 1'b0;
      s4_line_q       <= '0;
      s4_state_q      <= '0;
      s1_eq_s2_q      <= 1'b0;
      s1_eq_s3_q      <= 1'b0;
      s1_eq_s4_q      <= 1'b0;
      s2_eq_s3_q      <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q      <= 1'b0;
      s2_valid_q      <= 1'b0;
      s3_valid_q      <= 1'b0;
      s3_beat_valid_q <= 1'b0;
      s4_valid_q      <= 1'b0;
    end else if (advance) begin
      s1_valid_q      <= issue;
      s1_item_q       <= q_item_i;
      s2_valid_q      <= s1_valid_q;
      s2_item_q       <= s1_item_q;
      s2_state_q      <= s1_base;
      s2_bytes_q      <= s1_bytes;
      s2_long_q       <= !s1_short;
      s3_valid_q      <= s2_valid_q;
      s3_item_q       <= s2_item_q;
      s3_state_q      <= s2_next;
      s3_beat_valid_q <= s2_valid_q && !s2_item_q.no_tile && s2_emit;
      s3_beat_q       <= s2_beat;
      s3_first_q      <= st.list.empty;
      s4_valid_q      <= s3_valid_q && !s3_item_q.no_tile;
      s4_line_q       <= s3_item_q.line;
      s4_state_q      <= s3_state_q;
      s1_eq_s2_q      <= (q_item_i.line == s1_item_q.line);
      s1_eq_s3_q      <= (q_item_i.line == s2_item_q.line);
      s1_eq_s4_q      <= (q_item_i.line == s3_item_q.line);
      s2_eq_s3_q      <= (s1_item_q.line == s2_item_q.line);
    end else if (beat_valid_o && beat_ready_i) begin
      // The beat leaves while the loop waits on a page or a refill, so it is
      // marked sent and not written again
      s3_beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && !flush_i) begin
      s3_line_copy_q <= s2_item_q.line;
    end
  end

  // ---------------------------------------------------------------------------
  // S3: write back
  // ---------------------------------------------------------------------------
  assign wr_en_o      = advance && s3_valid_q && !s3_item_q.no_tile;
  assign wr_line_o    = s3_line_copy_q;
  assign wr_data_o    = s3_state_q;
  assign commit_o     = advance && s3_valid_q && s3_item_q.last;
  assign commit_seq_o = s3_item_q.seq;
  assign beat_valid_o = s3_valid_q && s3_beat_valid_q;
  assign beat_o       = s3_beat_q;
  assign busy_o       = s1_valid_q || s2_valid_q || s3_valid_q;
  assign buffered_o   = !store_empty;
  assign line_data_o  = ram_data;

  // Item fields that only the allocation and the queue use
  logic unused_item;
  assign unused_item = ^{s3_item_q.eop, s3_item_q.ctx, s3_item_q.rec,
                         s3_item_q.fill, s3_item_q.victim};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_append_no_eop, q_valid_i |-> !q_item_i.eop)
  `TPZ_ASSERT(a_append_eq_s2,
              s1_valid_q && s2_valid_q |-> s1_eq_s2_q == (s1_item_q.line == s2_item_q.line))
  `TPZ_ASSERT(a_append_eq_s3,
              s1_valid_q && s3_valid_q |-> s1_eq_s3_q == (s1_item_q.line == s3_item_q.line))
  `TPZ_ASSERT(a_append_eq_s4,
              s1_valid_q && s4_valid_q |-> s1_eq_s4_q == (s1_item_q.line == s4_line_q))
  `TPZ_ASSERT(a_append_eq_s23,
              s2_valid_q && s3_valid_q |-> s2_eq_s3_q == (s2_item_q.line == s3_item_q.line))
  `TPZ_ASSERT(a_append_short_delta,
              s1_valid_q && s1_short |-> (s1_item_q.seq - s1_last_seq) == SEQ_W'(seq_delta))
  `TPZ_ASSERT(
      a_append_near_delta,
      s1_valid_q && !s1_empty |-> seq_near == (SEQ_W'(s1_item_q.seq - s1_last_seq) inside {[1 : 127]}))
  `TPZ_ASSERT(a_append_line_copy, s3_valid_q |-> s3_line_copy_q == s3_item_q.line)
  `TPZ_ASSERT(a_append_walk_port, walk_rd_en_i |-> hold_i && !busy_o)
  // S4 changes only when the loop advances, so an entry held in S1 keeps the
  // write-back made in the clock of its read
  `TPZ_ASSERT(a_append_s4_held, !advance && !flush_i |=> $stable(s4_valid_q) && $stable(s4_line_q)
                                && $stable(s4_state_q))
  // The head is written with a list's first entry
  `TPZ_ASSERT(
      a_append_first_head,
      wr_en_o && s3_first_q |-> (s3_state_q.list.first_seq == s3_item_q.seq) && (s3_state_q.list.head == s3_state_q.list.tail))
  `TPZ_ASSERT(
      a_append_offset,
      s3_valid_q && !s3_item_q.no_tile |-> s3_state_q.list.offset <= LW_OFFSET_W'(LW_PAYLOAD))
  `TPZ_ASSERT(a_append_first_long, s2_valid_q && !s2_item_q.no_tile && st.list.empty |-> s2_long_q)
  `TPZ_ASSERT(a_append_beat_once, beat_valid_o && beat_ready_i && !advance |=> !beat_valid_o)
  `TPZ_ASSERT_HANDSHAKE(a_append_lpage_hold, lpage_req_o, lpage_gnt_i || lpage_fail_i, lpage_ctx_o)
  `TPZ_ASSERT_KNOWN(a_append_beat_known, beat_o, beat_valid_o)

endmodule
