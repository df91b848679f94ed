// =============================================================================
// tpz_heap_axi.sv : heap line bursts onto the AXI port
// =============================================================================
`include "tpz_assert.svh"

module tpz_heap_axi
  import tpz_pkg::*;
#(
    parameter  int unsigned LINE_PAGES = 16,
    parameter  int unsigned WR_MAX     = 8,
    parameter  int unsigned RD_MAX     = 8,
    parameter  int unsigned SRC_TAG_W  = 3,
    localparam int unsigned LINE_W     = LINE_PAGES * 32
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Line writes, source 0 is the stack and source 1 the logs
    input  logic        [          1:0] wr_valid_i,
    output logic        [          1:0] wr_ready_o,
    input  logic        [   ADDR_W-1:0] wr_addr_i      [2],
    input  logic        [   LINE_W-1:0] wr_data_i      [2],
    input  logic        [SRC_TAG_W-1:0] wr_tag_i,
    output logic        [          1:0] wr_resp_valid_o,
    output logic                        wr_resp_ok_o,
    output logic        [SRC_TAG_W-1:0] wr_resp_tag_o,
    // Line reads, same sources
    input  logic        [          1:0] rd_valid_i,
    output logic        [          1:0] rd_ready_o,
    input  logic        [   ADDR_W-1:0] rd_addr_i      [2],
    output logic        [          1:0] rd_beat_valid_o,
    output logic        [HP_DATA_W-1:0] rd_beat_data_o,
    output logic                        rd_beat_last_o,
    output logic                        rd_beat_ok_o,
    // Status
    output logic                        idle_o,
    output logic                        error_o,
    // Memory
    output axi_hp_req_t                 axi_req_o,
    input  axi_hp_rsp_t                 axi_rsp_i,
    output err_report_t                 err_o
);

  localparam int unsigned BEATS = (LINE_W + HP_DATA_W - 1) / HP_DATA_W;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned WR_CNT_W = $clog2(WR_MAX + 1);
  localparam int unsigned RD_CNT_W = $clog2(RD_MAX + 1);

  typedef struct packed {
    logic                 src;
    logic [SRC_TAG_W-1:0] tag;
    logic [ADDR_W-1:0]    addr;
  } wr_track_t;

  typedef struct packed {
    logic              src;
    logic [ADDR_W-1:0] addr;
  } rd_track_t;

  // ---------------------------------------------------------------------------
  // Write bursts
  // ---------------------------------------------------------------------------
  // Every heap write uses one ID, so responses return in issue order.
  logic                            wr_busy_q;
  logic                            aw_done_q;
  logic      [         BEAT_W-1:0] beat_q;
  logic      [         ADDR_W-1:0] wr_addr_q;
  logic      [BEATS*HP_DATA_W-1:0] wr_line_q;
  logic                            wr_sel;
  logic                            wr_take;
  logic                            aw_fire;
  logic                            w_fire;
  logic                            w_last;
  logic                            wt_in_ready;
  logic                            wt_out_valid;
  wr_track_t                       wt_out;
  logic      [       WR_CNT_W-1:0] wt_count;

  // The logs have priority, their writes are rare and hold grants back
  assign wr_sel     = wr_valid_i[1];
  assign wr_take    = !wr_busy_q && wt_in_ready && (wr_valid_i != '0);
  assign wr_ready_o = {wr_take && wr_sel, wr_take && !wr_sel};

  assign aw_fire    = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire     = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign w_last     = (beat_q == BEAT_W'(BEATS - 1));

  logic w_done_q;
  logic aw_done_next;
  logic w_done_next;

  assign aw_done_next = aw_done_q || aw_fire;
  assign w_done_next  = w_done_q || (w_fire && w_last);

  // Burst state
  // The next state holds by default, so every branch of the reference is
  // defined and the equivalence check needs no x of the RTL
  logic              wr_busy_d;
  logic              aw_done_d;
  logic              w_done_d;
  logic [BEAT_W-1:0] beat_d;

  always_comb begin
    wr_busy_d = wr_busy_q;
    aw_done_d = aw_done_q;
    w_done_d  = w_done_q;
    beat_d    = beat_q;
    if (wr_take) begin
      wr_busy_d = 1'b1;
      aw_done_d = 1'b0;
      w_done_d  = 1'b0;
      beat_d    = '0;
    end else if (wr_busy_q) begin
      aw_done_d = aw_done_next;
      w_done_d  = w_done_next;
      if (w_fire && !w_last) begin
        beat_d = beat_q + 1'b1;
      end
      if (aw_done_next && w_done_next) begin
        wr_busy_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q <= 1'b0;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
      beat_q    <= '0;
    end else begin
      wr_busy_q <= wr_busy_d;
      aw_done_q <= aw_done_d;
      w_done_q  <= w_done_d;
      beat_q    <= beat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      wr_addr_q <= wr_addr_i[wr_sel];
      wr_line_q <= (BEATS * HP_DATA_W)'(wr_data_i[wr_sel]);
    end
  end

  tpz_fifo #(
      .WIDTH($bits(wr_track_t)),
      .DEPTH(WR_MAX)
  ) u_wr_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_take),
      .in_ready_o (wt_in_ready),
      .in_data_i  ({wr_sel, wr_tag_i, wr_addr_i[wr_sel]}),
      .out_valid_o(wt_out_valid),
      .out_ready_i(axi_rsp_i.b_valid),
      .out_data_o (wt_out),
      .count_o    (wt_count)
  );

  assign wr_resp_valid_o = {2{axi_rsp_i.b_valid}} & {wt_out.src, !wt_out.src};
  assign wr_resp_ok_o    = (axi_rsp_i.b.resp == RESP_OKAY);
  assign wr_resp_tag_o   = wt_out.tag;

  // ---------------------------------------------------------------------------
  // Read bursts
  // ---------------------------------------------------------------------------
  logic                     ar_busy_q;
  logic      [  ADDR_W-1:0] ar_addr_q;
  logic                     rd_sel;
  logic                     rd_take;
  logic                     rt_in_ready;
  logic                     rt_out_valid;
  rd_track_t                rt_out;
  logic      [RD_CNT_W-1:0] rt_count;
  logic                     r_fire;

  assign rd_sel     = rd_valid_i[1];
  assign rd_take    = !ar_busy_q && rt_in_ready && (rd_valid_i != '0);
  assign rd_ready_o = {rd_take && rd_sel, rd_take && !rd_sel};
  assign r_fire     = axi_rsp_i.r_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_busy_q <= 1'b0;
      ar_addr_q <= '0;
    end else if (rd_take) begin
      ar_busy_q <= 1'b1;
      ar_addr_q <= rd_addr_i[rd_sel];
    end else if (axi_rsp_i.ar_ready) begin
      ar_busy_q <= 1'b0;
    end
  end

  tpz_fifo #(
      .WIDTH($bits(rd_track_t)),
      .DEPTH(RD_MAX)
  ) u_rd_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_take),
      .in_ready_o (rt_in_ready),
      .in_data_i  ({rd_sel, rd_addr_i[rd_sel]}),
      .out_valid_o(rt_out_valid),
      .out_ready_i(r_fire && axi_rsp_i.r.last),
      .out_data_o (rt_out),
      .count_o    (rt_count)
  );

  assign rd_beat_valid_o = {2{r_fire}} & {rt_out.src, !rt_out.src};
  assign rd_beat_data_o  = axi_rsp_i.r.data;
  assign rd_beat_last_o  = axi_rsp_i.r.last;
  assign rd_beat_ok_o    = (axi_rsp_i.r.resp == RESP_OKAY);

  // ---------------------------------------------------------------------------
  // Port
  // ---------------------------------------------------------------------------
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = wr_busy_q && !aw_done_q;
    axi_req_o.aw.id    = axi_id(CLS_HEAP, '0);
    axi_req_o.aw.addr  = wr_addr_q;
    axi_req_o.aw.len   = 8'(BEATS - 1);
    axi_req_o.aw.size  = 3'($clog2(HP_DATA_W / 8));
    axi_req_o.w_valid  = wr_busy_q && !w_done_q;
    axi_req_o.w.data   = wr_line_q[beat_q*HP_DATA_W+:HP_DATA_W];
    axi_req_o.w.strb   = '1;
    axi_req_o.w.last   = w_last;
    axi_req_o.b_ready  = 1'b1;
    axi_req_o.ar_valid = ar_busy_q;
    axi_req_o.ar.id    = axi_id(CLS_HEAP, '0);
    axi_req_o.ar.addr  = ar_addr_q;
    axi_req_o.ar.len   = 8'(BEATS - 1);
    axi_req_o.ar.size  = 3'($clog2(HP_DATA_W / 8));
    axi_req_o.r_ready  = 1'b1;
  end

  assign idle_o = !wr_busy_q && !ar_busy_q && (wt_count == '0) && (rt_count == '0);

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  logic      b_err;
  logic      r_err;

  // A read burst is reported once, on its last beat, with the response of
  // its first failing beat
  logic      r_bad_q;
  logic      r_bad;
  axi_resp_e r_resp_q;

  assign r_bad   = r_fire && (axi_rsp_i.r.resp inside {RESP_SLVERR, RESP_DECERR});
  assign b_err   = axi_rsp_i.b_valid && (axi_rsp_i.b.resp inside {RESP_SLVERR, RESP_DECERR});
  assign r_err   = r_fire && axi_rsp_i.r.last && (r_bad || r_bad_q);
  assign error_o = b_err || r_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_bad_q <= 1'b0;
    end else if (r_fire) begin
      r_bad_q <= r_bad_q ? !axi_rsp_i.r.last : (r_bad && !axi_rsp_i.r.last);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_resp_q <= RESP_OKAY;
    end else if (r_bad && !r_bad_q) begin
      r_resp_q <= axi_rsp_i.r.resp;
    end
  end

  always_comb begin
    err_o       = '0;
    err_o.valid = error_o;
    err_o.code  = ERR_BUS;
    err_o.cls   = CLS_HEAP;
    err_o.resp  = b_err ? axi_rsp_i.b.resp : (r_bad_q ? r_resp_q : axi_rsp_i.r.resp);
    err_o.addr  = b_err ? wt_out.addr : rt_out.addr;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT_HANDSHAKE(a_axi_aw_hold, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `TPZ_ASSERT_HANDSHAKE(a_axi_w_hold, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `TPZ_ASSERT_HANDSHAKE(a_axi_ar_hold, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `TPZ_ASSERT(a_axi_b_expected, axi_rsp_i.b_valid |-> wt_out_valid)
  `TPZ_ASSERT(a_axi_r_expected, axi_rsp_i.r_valid |-> rt_out_valid)
  `TPZ_ASSERT(a_axi_b_id, axi_rsp_i.b_valid |-> axi_rsp_i.b.id == axi_id(CLS_HEAP, '0))

endmodule
