// =============================================================================
// tpz_pass_bitmap.sv : stored-bitmap reads, reload bits and merged writes
// =============================================================================
`include "tpz_assert.svh"

module tpz_pass_bitmap
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Command
    input  logic                         start_i,
    input  logic        [     CTX_W-1:0] ctx_i,
    input  logic        [    ADDR_W-1:0] base_i,
    input  logic        [TILE_CNT_W-1:0] tiles_i,
    input  logic                         read_i,
    input  logic                         write_i,
    input  logic                         scan_done_i,
    output logic                         busy_o,
    // Tile started ahead of the scan
    input  logic                         first_i,
    input  logic        [TILE_IDX_W-1:0] first_tile_i,
    input  logic                         first_reload_i,
    output logic                         first_known_o,
    output logic                         first_reload_o,
    // Found tiles in increasing index
    input  logic                         tile_valid_i,
    input  logic        [TILE_IDX_W-1:0] tile_i,
    output logic                         tile_ready_o,
    output logic                         reload_o,
    input  logic                         tile_take_i,
    // Read channels
    output logic                         ar_valid_o,
    input  logic                         ar_ready_i,
    output axi_ax_t                      ar_o,
    input  logic                         r_valid_i,
    input  axi_hp_r_t                    r_i,
    // Write channels
    output logic                         aw_valid_o,
    input  logic                         aw_ready_i,
    output axi_ax_t                      aw_o,
    output logic                         w_valid_o,
    input  logic                         w_ready_i,
    output axi_hp_w_t                    w_o,
    input  logic                         b_valid_i,
    input  axi_b_t                       b_i,
    output err_report_t                  err_o
);

  localparam int unsigned BEAT_BYTES = HP_DATA_W / 8;
  localparam int unsigned RD_CNT_W = $clog2(BM_RD_DEPTH + 1);
  localparam int unsigned WR_CNT_W = $clog2(BM_WR_DEPTH + 1);
  localparam int unsigned LEN_W = $clog2(BM_BURST + 1);

  typedef logic [BM_WORD_W-1:0] word_idx_t;
  typedef logic [BM_WORD_BITS-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  logic                  active_q;
  logic      [CTX_W-1:0] ctx_q;
  word_idx_t             words_q;
  logic                  read_q;
  logic                  write_q;
  logic                  scan_done_q;
  word_idx_t             cur_q;
  word_t                 acc_q;
  logic                  done;

  // Burst length: at most BM_BURST words, never past the last word or a 4 KB
  // boundary, which the 64-byte aligned base can put inside a burst
  function automatic logic [LEN_W-1:0] burst_len(logic [7:0] page_word, word_idx_t next,
                                                 word_idx_t words);
    word_idx_t left;
    word_idx_t to_page;
    word_idx_t len;
    left    = words - next;
    to_page = word_idx_t'(256) - word_idx_t'(page_word);
    len     = word_idx_t'(BM_BURST);
    if (left < len) begin
      len = left;
    end
    if (to_page < len) begin
      len = to_page;
    end
    burst_len = LEN_W'(len);
  endfunction

  // ---------------------------------------------------------------------------
  // Reads, issued ahead of the tiles
  // ---------------------------------------------------------------------------
  // Credits cover every word requested and not yet consumed, so the data FIFO
  // never refuses a beat and r_ready stays high.
  word_idx_t                  rd_next_q;
  logic      [  RD_CNT_W-1:0] rd_owed_q;
  logic      [     LEN_W-1:0] rd_len;
  logic                       rd_issue;
  logic                       ar_valid_q;
  axi_ax_t                    ar_q;
  logic                       rd_track_ready;
  logic                       rd_valid;
  word_t                      rd_word;
  logic                       rd_pop;
  logic      [  RD_CNT_W-1:0] rd_count;
  logic                       rd_fifo_ready;

  logic      [    ADDR_W-1:0] rd_addr_q;

  // The stored bit of the first tile comes with the command, because the
  // sequencer reads its word before the render starts
  logic                       first_q;
  logic                       first_reload_q;
  logic      [TILE_IDX_W-1:0] first_tile_q;

  // Burst lengths and the words-left test are registered, so each address
  // add starts from a register and its enable is short. An issue leaves one
  // clock for the next length.
  logic      [     LEN_W-1:0] rd_len_q;
  logic                       rd_len_ok_q;
  logic                       rd_more_q;

  assign rd_len = rd_len_q;
  assign rd_issue = active_q && read_q && rd_len_ok_q && rd_more_q
                 && (!ar_valid_q || ar_ready_i) && rd_track_ready
                 && ((rd_owed_q + RD_CNT_W'(rd_len)) <= RD_CNT_W'(BM_RD_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else if (rd_issue) begin
      ar_valid_q <= 1'b1;
      ar_q.id    <= axi_id(CLS_BITMAP, SUB_BITMAP);
      ar_q.addr  <= rd_addr_q;
      ar_q.len   <= 8'(rd_len - 1'b1);
      ar_q.size  <= 3'($clog2(BEAT_BYTES));
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  tpz_fifo #(
      .WIDTH(BM_WORD_BITS),
      .DEPTH(BM_RD_DEPTH)
  ) u_rd_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (r_valid_i),
      .in_ready_o (rd_fifo_ready),
      .in_data_i  (r_i.data),
      .out_valid_o(rd_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_word),
      .count_o    (rd_count)
  );

  // Burst addresses for error reports
  logic              rd_track_valid;
  logic [ADDR_W-1:0] rd_track_addr;
  logic [       2:0] rd_track_count;

  tpz_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(2 * BM_RD_BURSTS)
  ) u_rd_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_issue),
      .in_ready_o (rd_track_ready),
      .in_data_i  (rd_addr_q),
      .out_valid_o(rd_track_valid),
      .out_ready_i(r_valid_i && r_i.last),
      .out_data_o (rd_track_addr),
      .count_o    (rd_track_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q        <= 1'b0;
      first_reload_q <= 1'b0;
      first_tile_q   <= '0;
    end else if (start_i) begin
      first_q        <= first_i;
      first_reload_q <= first_i && read_i && first_reload_i;
      first_tile_q   <= first_tile_i;
    end
  end

  assign first_known_o  = first_q;
  assign first_reload_o = first_reload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_len_q    <= '0;
      rd_len_ok_q <= 1'b0;
      rd_more_q   <= 1'b0;
    end else begin
      rd_len_q    <= burst_len(rd_addr_q[11:4], rd_next_q, words_q);
      rd_len_ok_q <= !(start_i || rd_issue);
      rd_more_q   <= (rd_next_q != words_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_next_q <= '0;
      rd_addr_q <= '0;
      rd_owed_q <= '0;
    end else begin
      if (start_i) begin
        rd_next_q <= '0;
        rd_addr_q <= base_i;
      end else if (rd_issue) begin
        rd_next_q <= rd_next_q + word_idx_t'(rd_len);
        rd_addr_q <= rd_addr_q + ADDR_W'({rd_len, 4'b0});
      end
      rd_owed_q <= rd_owed_q + (rd_issue ? RD_CNT_W'(rd_len) : '0) - RD_CNT_W'(rd_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Current word
  // ---------------------------------------------------------------------------
  // Tiles arrive in increasing index. The current word moves on when a tile
  // of a later word is presented or the scan has ended, and every word it
  // leaves is merged with the stored bits of its tiles and queued for writing.
  word_idx_t tile_word;
  logic      word_ready;
  logic      advance;
  logic      wr_room;
  logic      wd_push;
  word_t     merged;

  assign tile_word = word_idx_t'(tile_i >> BM_BIT_W);
  assign word_ready = !read_q || rd_valid;
  assign tile_ready_o = active_q && (tile_word == cur_q) && word_ready;
  assign reload_o = read_q && rd_word[tile_i[BM_BIT_W-1:0]];

  assign advance = active_q && (cur_q != words_q) && word_ready && (!write_q || wr_room)
                && ((tile_valid_i && (tile_word != cur_q)) || (scan_done_q && !tile_valid_i));
  // The first tile is not in the scan, so its stored bit joins its word here
  word_t first_bit;

  always_comb begin
    first_bit = '0;
    if (first_q && write_q && (word_idx_t'(first_tile_q >> BM_BIT_W) == cur_q)) begin
      first_bit[first_tile_q[BM_BIT_W-1:0]] = 1'b1;
    end
  end

  assign merged  = (read_q ? rd_word : '0) | acc_q | first_bit;
  assign rd_pop  = advance && read_q;
  assign wd_push = advance && write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      ctx_q       <= '0;
      words_q     <= '0;
      read_q      <= 1'b0;
      write_q     <= 1'b0;
      scan_done_q <= 1'b0;
      cur_q       <= '0;
      acc_q       <= '0;
    end else begin
      if (start_i) begin
        active_q    <= 1'b1;
        ctx_q       <= ctx_i;
        words_q     <= word_idx_t'((tiles_i + TILE_CNT_W'(BM_WORD_BITS - 1)) >> BM_BIT_W);
        read_q      <= read_i;
        write_q     <= write_i;
        scan_done_q <= 1'b0;
        cur_q       <= '0;
        acc_q       <= '0;
      end else begin
        if (done) begin
          active_q <= 1'b0;
        end
        if (active_q && scan_done_i) begin
          scan_done_q <= 1'b1;
        end
        if (advance) begin
          cur_q <= cur_q + 1'b1;
          acc_q <= '0;
        end else if (tile_take_i && write_q) begin
          acc_q[tile_i[BM_BIT_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // A burst address goes out only once all of its words are queued, so the
  // fabric never holds other writers' data behind this burst.
  word_idx_t                wr_next_q;
  logic      [   LEN_W-1:0] wr_len;
  logic                     wr_issue;
  logic                     aw_valid_q;
  axi_ax_t                  aw_q;
  logic      [WR_CNT_W-1:0] wd_count;
  logic                     wd_valid;
  word_t                    wd_word;
  logic                     wlen_valid;
  logic      [         7:0] wlen_head;
  logic                     wlen_ready;
  logic      [         3:0] wlen_count;
  logic      [         7:0] wbeat_q;
  logic                     w_last;
  logic                     wr_track_ready;
  logic                     wr_track_valid;
  logic      [  ADDR_W-1:0] wr_track_addr;
  logic      [         3:0] wr_track_count;
  logic      [WR_CNT_W-1:0] wd_claimed_q;

  logic      [  ADDR_W-1:0] wr_addr_q;

  logic      [   LEN_W-1:0] wr_len_q;
  logic                     wr_len_ok_q;
  logic                     wr_more_q;

  assign wr_len = wr_len_q;
  assign wr_issue = active_q && write_q && wr_len_ok_q && wr_more_q
                 && (!aw_valid_q || aw_ready_i)
                 && wr_track_ready && wlen_ready
                 && ((wd_count - wd_claimed_q) >= WR_CNT_W'(wr_len));

  tpz_fifo #(
      .WIDTH(BM_WORD_BITS),
      .DEPTH(BM_WR_DEPTH)
  ) u_wr_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wd_push),
      .in_ready_o (wr_room),
      .in_data_i  (merged),
      .out_valid_o(wd_valid),
      .out_ready_i(w_valid_o && w_ready_i),
      .out_data_o (wd_word),
      .count_o    (wd_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_len_q    <= '0;
      wr_len_ok_q <= 1'b0;
      wr_more_q   <= 1'b0;
    end else begin
      wr_len_q    <= burst_len(wr_addr_q[11:4], wr_next_q, words_q);
      wr_len_ok_q <= !(start_i || wr_issue);
      wr_more_q   <= (wr_next_q != words_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_next_q    <= '0;
      wr_addr_q    <= '0;
      wd_claimed_q <= '0;
      aw_valid_q   <= 1'b0;
      aw_q         <= '0;
    end else begin
      if (start_i) begin
        wr_next_q <= '0;
        wr_addr_q <= base_i;
      end else if (wr_issue) begin
        wr_next_q <= wr_next_q + word_idx_t'(wr_len);
        wr_addr_q <= wr_addr_q + ADDR_W'({wr_len, 4'b0});
      end
      wd_claimed_q <= wd_claimed_q + (wr_issue ? WR_CNT_W'(wr_len) : '0)
                    - WR_CNT_W'(w_valid_o && w_ready_i);
      if (wr_issue) begin
        aw_valid_q <= 1'b1;
        aw_q.id    <= axi_id(CLS_BITMAP, SUB_BITMAP);
        aw_q.addr  <= wr_addr_q;
        aw_q.len   <= 8'(wr_len - 1'b1);
        aw_q.size  <= 3'($clog2(BEAT_BYTES));
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // Data of issued bursts, in address order
  tpz_fifo #(
      .WIDTH(8),
      .DEPTH(BM_WR_BURSTS)
  ) u_wlen (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_issue),
      .in_ready_o (wlen_ready),
      .in_data_i  (8'(wr_len - 1'b1)),
      .out_valid_o(wlen_valid),
      .out_ready_i(w_valid_o && w_ready_i && w_last),
      .out_data_o (wlen_head),
      .count_o    (wlen_count)
  );

  assign w_last    = (wbeat_q == wlen_head);
  assign w_valid_o = wlen_valid && wd_valid;

  always_comb begin
    w_o      = '0;
    w_o.data = wd_word;
    w_o.strb = '1;
    w_o.last = w_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q <= '0;
    end else if (w_valid_o && w_ready_i) begin
      wbeat_q <= w_last ? '0 : wbeat_q + 1'b1;
    end
  end

  tpz_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(BM_WR_BURSTS)
  ) u_wr_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_issue),
      .in_ready_o (wr_track_ready),
      .in_data_i  (wr_addr_q),
      .out_valid_o(wr_track_valid),
      .out_ready_i(b_valid_i),
      .out_data_o (wr_track_addr),
      .count_o    (wr_track_count)
  );

  // ---------------------------------------------------------------------------
  // Completion and errors
  // ---------------------------------------------------------------------------
  assign done = active_q && !start_i && (cur_q == words_q) && (rd_owed_q == '0)
             && !ar_valid_q && (rd_track_count == '0)
             && (!write_q || (wr_next_q == words_q)) && !aw_valid_q
             && (wd_count == '0) && (wr_track_count == '0);
  assign busy_o = active_q;

  always_comb begin
    err_o      = '0;
    err_o.code = ERR_BUS;
    err_o.cls  = CLS_BITMAP;
    err_o.ctx  = ctx_q;
    if (b_valid_i && (b_i.resp inside {RESP_SLVERR, RESP_DECERR})) begin
      err_o.valid = 1'b1;
      err_o.resp  = b_i.resp;
      err_o.addr  = wr_track_addr;
    end else if (r_valid_i && (r_i.resp inside {RESP_SLVERR, RESP_DECERR})) begin
      err_o.valid = 1'b1;
      err_o.resp  = r_i.resp;
      err_o.addr  = rd_track_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic unused_bits;
  assign unused_bits = ^{b_i.id, r_i.id, rd_count, wlen_count};

  `TPZ_ASSERT(a_bm_no_restart, start_i |-> !active_q)
  `TPZ_ASSERT(a_bm_tile_order, active_q && tile_valid_i |-> tile_word >= cur_q)
  `TPZ_ASSERT(a_bm_tile_range, active_q && tile_valid_i |-> tile_word < words_q)
  `TPZ_ASSERT(a_bm_take_ready, tile_take_i |-> tile_ready_o)
  `TPZ_ASSERT(a_bm_rd_room, r_valid_i |-> rd_track_valid && rd_fifo_ready)
  `TPZ_ASSERT(a_bm_rd_expected, r_valid_i |-> active_q && read_q)
  `TPZ_ASSERT(a_bm_b_expected, b_valid_i |-> wr_track_valid)
  `TPZ_ASSERT(a_bm_wr_claim, wd_claimed_q <= wd_count)
  `TPZ_ASSERT(a_bm_ar_page,
              ar_valid_o |-> (13'(ar_o.addr[11:0]) + 13'({ar_o.len, 4'b0})) < 13'd4096)
  `TPZ_ASSERT(a_bm_aw_page,
              aw_valid_o |-> (13'(aw_o.addr[11:0]) + 13'({aw_o.len, 4'b0})) < 13'd4096)
  `TPZ_ASSERT_HANDSHAKE(a_bm_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `TPZ_ASSERT_HANDSHAKE(a_bm_aw_hs, aw_valid_o, aw_ready_i, aw_o)
  `TPZ_ASSERT_HANDSHAKE(a_bm_w_hs, w_valid_o, w_ready_i, w_o)
  `TPZ_ASSERT_KNOWN(a_bm_ctrl_known, {busy_o, tile_ready_o, ar_valid_o, aw_valid_o, w_valid_o})

endmodule
