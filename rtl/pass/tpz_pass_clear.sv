// =============================================================================
// tpz_pass_clear.sv : zero fill of tile-table ranges
// =============================================================================
`include "tpz_assert.svh"

module tpz_pass_clear
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Command
    input  logic                         start_i,
    input  logic        [     CTX_W-1:0] ctx_i,
    input  logic        [    ADDR_W-1:0] base_i,
    input  logic        [TILE_CNT_W-1:0] first_tile_i,
    input  logic        [TILE_CNT_W-1:0] end_tile_i,
    output logic                         busy_o,
    output logic                         done_o,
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
  localparam int unsigned BEATS_W = TILE_CNT_W + 1;
  localparam int unsigned CNT_W = $clog2(CLEAR_BURSTS + 1);

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Burst split
  // ---------------------------------------------------------------------------
  // Entries are 32 bytes, so a range is an even number of beats. Bursts stop
  // at 256 beats and at every 4 KB boundary.
  logic                    active_q;
  logic                    load_q;
  logic   [TILE_CNT_W-1:0] first_q;
  logic   [TILE_CNT_W-1:0] end_q;
  logic   [    ADDR_W-1:0] base_q;
  logic   [    ADDR_W-1:0] offset_q;
  logic   [     CTX_W-1:0] ctx_q;
  logic   [    ADDR_W-1:0] addr_q;
  logic   [   BEATS_W-1:0] beats_left_d;
  logic   [   BEATS_W-1:0] beats_left_q;
  logic   [           8:0] to_boundary;
  logic   [   BEATS_W-1:0] burst_beats;
  logic                    aw_valid_q;
  burst_t                  aw_q;
  logic                    issue;
  logic                    track_ready;
  logic                    wlen_ready;

  assign to_boundary = 9'd256 - 9'(addr_q[11:4]);

  always_comb begin
    burst_beats = beats_left_q;
    if (beats_left_q > BEATS_W'(to_boundary)) begin
      burst_beats = BEATS_W'(to_boundary);
    end
  end

  // The address and the beat count are formed from the registered range in
  // the clock after the start, which keeps the context's clean-count compare
  // and range select out of both adders' clock. The address then runs on by
  // itself, so each burst's boundary test and the next address take one add.
  assign issue  = active_q && !load_q && (beats_left_q != '0) && (!aw_valid_q || aw_ready_i)
               && track_ready;

  // Beats left, with every arm written so the hold is explicit
  always_comb begin
    beats_left_d = beats_left_q;
    if (start_i) begin
      beats_left_d = '0;
    end else if (load_q) begin
      beats_left_d = {end_q - first_q, 1'b0};
    end else if (issue) begin
      beats_left_d = beats_left_q - burst_beats;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      load_q       <= 1'b0;
      first_q      <= '0;
      end_q        <= '0;
      base_q       <= '0;
      offset_q     <= '0;
      addr_q       <= '0;
      ctx_q        <= '0;
      beats_left_q <= '0;
      aw_valid_q   <= 1'b0;
      aw_q         <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        load_q   <= 1'b1;
        first_q  <= first_tile_i;
        end_q    <= end_tile_i;
        ctx_q    <= ctx_i;
        base_q   <= base_i;
        offset_q <= ADDR_W'({first_tile_i, 5'b0});
      end else if (load_q) begin
        load_q <= 1'b0;
        addr_q <= base_q + offset_q;
      end else if (issue) begin
        addr_q <= addr_q + ADDR_W'({burst_beats, 4'b0});
      end else if (done_o) begin
        active_q <= 1'b0;
      end
      beats_left_q <= beats_left_d;

      if (issue) begin
        aw_valid_q <= 1'b1;
        aw_q.addr  <= addr_q;
        aw_q.len   <= 8'(burst_beats - 1'b1);
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    aw_o      = '0;
    aw_o.id   = axi_id(CLS_BITMAP, SUB_CLEAR);
    aw_o.addr = aw_q.addr;
    aw_o.len  = aw_q.len;
    aw_o.size = 3'($clog2(BEAT_BYTES));
  end

  assign aw_valid_o = aw_valid_q;

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // Data follows its address. The track FIFO bounds the bursts in flight, so
  // the length FIFO of the same depth never fills.
  logic             wlen_valid;
  logic [      7:0] wlen_head;
  logic [CNT_W-1:0] wlen_count;
  logic [      7:0] wbeat_q;
  logic             w_last;

  tpz_fifo #(
      .WIDTH(8),
      .DEPTH(CLEAR_BURSTS)
  ) u_wlen (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_valid_q && aw_ready_i),
      .in_ready_o (wlen_ready),
      .in_data_i  (aw_q.len),
      .out_valid_o(wlen_valid),
      .out_ready_i(w_valid_o && w_ready_i && w_last),
      .out_data_o (wlen_head),
      .count_o    (wlen_count)
  );

  assign w_last    = (wbeat_q == wlen_head);
  assign w_valid_o = wlen_valid;

  always_comb begin
    w_o      = '0;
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

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  logic              track_valid;
  logic [ADDR_W-1:0] track_addr;
  logic [ CNT_W-1:0] track_count;
  logic              b_error;

  tpz_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(CLEAR_BURSTS)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue),
      .in_ready_o (track_ready),
      .in_data_i  (addr_q),
      .out_valid_o(track_valid),
      .out_ready_i(b_valid_i),
      .out_data_o (track_addr),
      .count_o    (track_count)
  );

  assign b_error = (b_i.resp == RESP_SLVERR) || (b_i.resp == RESP_DECERR);
  assign done_o  = active_q && !start_i && !load_q && (beats_left_q == '0) && !aw_valid_q
                && (track_count == '0);
  assign busy_o = active_q;

  always_comb begin
    err_o       = '0;
    err_o.valid = b_valid_i && b_error;
    err_o.code  = ERR_BUS;
    err_o.cls   = CLS_BITMAP;
    err_o.resp  = b_i.resp;
    err_o.ctx   = ctx_q;
    err_o.addr  = track_addr;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic unused_bits;
  assign unused_bits = ^{b_i.id, wlen_count};

  `TPZ_ASSERT(a_clear_wlen_room, aw_valid_o && aw_ready_i |-> wlen_ready)
  `TPZ_ASSERT(a_clear_b_expected, b_valid_i |-> track_valid)
  `TPZ_ASSERT(a_clear_no_restart, start_i |-> !active_q)
  `TPZ_ASSERT(a_clear_range, start_i |-> end_tile_i >= first_tile_i)
  `TPZ_ASSERT(a_clear_load_idle, load_q |-> (beats_left_q == '0) && !aw_valid_q)
  `TPZ_ASSERT(a_clear_in_page,
              aw_valid_o |-> (13'(aw_o.addr[11:0]) + 13'({aw_o.len, 4'b0})) < 13'd4096)
  `TPZ_ASSERT_HANDSHAKE(a_clear_aw_hs, aw_valid_o, aw_ready_i, aw_o)
  `TPZ_ASSERT_HANDSHAKE(a_clear_w_hs, w_valid_o, w_ready_i, w_o)

endmodule
