// =============================================================================
// tpz_heap_formal.sv : heap proof harness with an abstract memory
// =============================================================================
module tpz_heap_formal
  import tpz_pkg::*;
(
    input logic                    clk,
    // Free inputs, chosen anew by the solver in every step
    input logic                    any_page_req_valid,
    input logic                    any_page_pass,
    input logic                    any_page_rsp_ready,
    input logic                    any_lpage_req,
    input logic                    any_lpage_ctx,
    input logic                    any_free_valid,
    input free_req_t               any_free,
    input logic                    any_rebuild,
    input logic      [NUM_CTX-1:0] any_hold,
    input logic      [NUM_CTX-1:0] any_abort,
    input logic                    any_bin_ctx,
    input logic                    any_oldest_valid,
    input logic      [        2:0] any_oldest_page,
    input logic                    any_low_mark_off,
    input logic                    any_aw_ready,
    input logic                    any_ar_ready,
    input logic                    any_b_valid,
    input logic                    any_r_valid,
    input logic                    any_wr_err,
    input logic                    any_rd_err
);

  localparam int unsigned PAGES = 6;
  localparam int unsigned WORDS = 64;
  localparam int unsigned ERR_MAX = 1;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic [3:0] cycle_q = '0;
  logic       rst_n;

  always @(posedge clk) begin
    if (cycle_q != 4'hf) cycle_q <= cycle_q + 1'b1;
  end
  assign rst_n = (cycle_q != '0);


  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  heap_cfg_t                           heap_cfg;
  ctx_cfg_t    [NUM_CTX-1:0]           ctx_cfg;
  logic                                ready;
  logic                                faulted;
  logic        [   PAGE_W:0]           free_count;
  logic        [NUM_CTX-1:0][PAGE_W:0] list_pages;
  logic        [NUM_CTX-1:0][PAGE_W:0] vertex_pages;
  logic                                page_req_ready;
  page_req_t                           page_req;
  logic                                page_rsp_valid;
  page_rsp_t                           page_rsp;
  logic        [NUM_CTX-1:0]           overflow;
  logic                                resume_ok;
  logic                                lpage_gnt;
  logic                                lpage_fail;
  logic        [ PAGE_W-1:0]           lpage;
  logic                                free_ready;
  logic                                free_done;
  logic                                heap_error;
  axi_hp_req_t                         axi_req;
  axi_hp_rsp_t                         axi_rsp;
  err_report_t                         err;

  always_comb begin
    heap_cfg                   = '0;
    heap_cfg.heap_base         = '0;
    heap_cfg.heap_pages        = (PAGE_W + 1)'(PAGES);
    heap_cfg.stack_base        = 40'h000;
    heap_cfg.low_mark          = (PAGE_W + 1)'(1);
    heap_cfg.resume_mark       = (PAGE_W + 1)'(3);
    heap_cfg.vertex_cap        = 8'd3;
    ctx_cfg                    = '0;
    ctx_cfg[0].list_log_base   = 40'h040;
    ctx_cfg[0].vertex_log_base = 40'h070;
    ctx_cfg[1].list_log_base   = 40'h0a0;
    ctx_cfg[1].vertex_log_base = 40'h0d0;
    page_req.pass              = any_page_pass ? 8'd2 : 8'd1;
  end

  tpz_heap #(
      .LINE_PAGES  (4),
      .CACHE_LINES (2),
      .SPILL_MAX   (2),
      .LOG_READS   (1),
      .WINDOW_DEPTH(4)
  ) u_heap (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .heap_cfg_i      (heap_cfg),
      .ctx_cfg_i       (ctx_cfg),
      .init_i          (cycle_q == 4'd1),
      .ready_o         (ready),
      .faulted_o       (faulted),
      .free_count_o    (free_count),
      .list_pages_o    (list_pages),
      .vertex_pages_o  (vertex_pages),
      .page_req_valid_i(any_page_req_valid),
      .page_req_ready_o(page_req_ready),
      .page_req_i      (page_req),
      .page_rsp_valid_o(page_rsp_valid),
      .page_rsp_ready_i(any_page_rsp_ready),
      .page_rsp_o      (page_rsp),
      .ctx_bound_i     (2'b11),
      .ctx_pass_i      ({8'd2, 8'd1}),
      .ctx_hold_i      (any_hold),
      .ctx_abort_i     (any_abort),
      .bin_ctx_i       (any_bin_ctx),
      .oldest_valid_i  (any_oldest_valid),
      .oldest_eop_i    (1'b0),
      .oldest_attr_i   ({29'd0, any_oldest_page, 12'd0}),
      .low_mark_off_i  (any_low_mark_off),
      .overflow_o      (overflow),
      .resume_ok_o     (resume_ok),
      .lpage_req_i     (any_lpage_req),
      .lpage_ctx_i     (any_lpage_ctx),
      .lpage_gnt_o     (lpage_gnt),
      .lpage_fail_o    (lpage_fail),
      .lpage_o         (lpage),
      .free_valid_i    (any_free_valid),
      .free_ready_o    (free_ready),
      .free_i          (any_free),
      .free_done_o     (free_done),
      .rebuild_i       (any_rebuild),
      .heap_error_o    (heap_error),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .err_o           (err)
  );

  bind tpz_heap tpz_heap_fprops #(
      .PAGES(6)
  ) u_fprops (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .running_i   (running),
      .grant_i     (pop_fire),
      .grant_page_i(stack_pop_page),
      .grant_log_i (append_log),
      .push_i      (push_fire),
      .push_page_i (push_page),
      .push_log_i  (push_log),
      .free_count_i(free_count),
      .heap_pages_i(heap_cfg_i.heap_pages),
      .abort_i     (ctx_abort_i),
      .free_take_i (free_valid_i && free_ready_o),
      .free_req_i  (free_i),
      .free_done_i (free_done_o)
  );

  // ---------------------------------------------------------------------------
  // Requester rules
  // ---------------------------------------------------------------------------
  logic      page_req_valid_q;
  logic      page_req_ready_q;
  logic      page_pass_q;
  logic      lpage_req_q;
  logic      lpage_ctx_q;
  logic      lpage_answer_q;
  logic      free_valid_q;
  logic      free_ready_q;
  free_req_t free_q;

  always @(posedge clk) begin
    page_req_valid_q <= any_page_req_valid;
    page_req_ready_q <= page_req_ready;
    page_pass_q      <= any_page_pass;
    lpage_req_q      <= any_lpage_req;
    lpage_ctx_q      <= any_lpage_ctx;
    lpage_answer_q   <= lpage_gnt || lpage_fail;
    free_valid_q     <= any_free_valid;
    free_ready_q     <= free_ready;
    free_q           <= any_free;
  end

  always @(*) begin
    if (rst_n && cycle_q > 4'd1) begin
      if (page_req_valid_q && !page_req_ready_q) begin
        assume (any_page_req_valid && any_page_pass == page_pass_q);
      end
      if (lpage_req_q && !(lpage_gnt || lpage_fail)) begin
        assume (any_lpage_req && any_lpage_ctx == lpage_ctx_q);
      end
      if (free_valid_q && !free_ready_q) begin
        assume (any_free_valid && any_free == free_q);
      end
    end
    if (cycle_q <= 4'd1) begin
      assume (!any_page_req_valid && !any_lpage_req && !any_free_valid && !any_rebuild);
    end
    assume (any_free.keep_page < PAGE_W'(8));
  end

  // ---------------------------------------------------------------------------
  // Memory, two writes and two reads outstanding, at most ERR_MAX errors
  // ---------------------------------------------------------------------------
  logic      [3:0] mem_q      [WORDS];
  logic      [1:0] wq_count_q;
  axi_resp_e       wq_resp_q  [    2];
  logic      [1:0] rq_count_q;
  logic      [7:0] rq_addr_q  [    2];
  axi_resp_e       rq_resp_q  [    2];
  logic      [1:0] errors_q;
  logic            wr_accept;
  logic            rd_accept;
  logic            wr_err;
  logic            rd_err;
  logic            b_fire;
  logic            r_fire;

  assign wr_accept = axi_req.aw_valid && axi_req.w_valid && any_aw_ready && (wq_count_q != 2'd2);
  assign rd_accept = axi_req.ar_valid && any_ar_ready && (rq_count_q != 2'd2);
  assign wr_err    = any_wr_err && (errors_q < ERR_MAX);
  assign rd_err    = any_rd_err && (errors_q + 2'(wr_accept && wr_err) < ERR_MAX);

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = wr_accept;
    axi_rsp.w_ready  = wr_accept;
    axi_rsp.ar_ready = rd_accept;
    axi_rsp.b_valid  = (wq_count_q != '0) && any_b_valid;
    axi_rsp.b.id     = axi_id(CLS_HEAP, '0);
    axi_rsp.b.resp   = wq_resp_q[0];
    axi_rsp.r_valid  = (rq_count_q != '0) && any_r_valid;
    axi_rsp.r.id     = axi_id(CLS_HEAP, '0);
    axi_rsp.r.resp   = rq_resp_q[0];
    axi_rsp.r.last   = 1'b1;
    for (int word = 0; word < 4; word++) begin
      axi_rsp.r.data[word*32+:32] = {28'd0, mem_q[rq_addr_q[0][7:2]+word]};
    end
  end

  assign b_fire = axi_rsp.b_valid && axi_req.b_ready;
  assign r_fire = axi_rsp.r_valid && axi_req.r_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_count_q <= '0;
      rq_count_q <= '0;
      errors_q   <= '0;
    end else begin
      if (wr_accept && !wr_err) begin
        for (int word = 0; word < 4; word++) begin
          mem_q[axi_req.aw.addr[7:2]+word] <= axi_req.w.data[word*32+:4];
        end
      end
      if (b_fire) begin
        wq_resp_q[0] <= wq_resp_q[1];
      end
      if (wr_accept) begin
        wq_resp_q[wq_count_q-2'(b_fire)] <= wr_err ? RESP_SLVERR : RESP_OKAY;
      end
      wq_count_q <= wq_count_q + 2'(wr_accept) - 2'(b_fire);

      if (r_fire) begin
        rq_resp_q[0] <= rq_resp_q[1];
        rq_addr_q[0] <= rq_addr_q[1];
      end
      if (rd_accept) begin
        rq_resp_q[rq_count_q-2'(r_fire)] <= rd_err ? RESP_SLVERR : RESP_OKAY;
        rq_addr_q[rq_count_q-2'(r_fire)] <= axi_req.ar.addr[7:0];
      end
      rq_count_q <= rq_count_q + 2'(rd_accept) - 2'(r_fire);
      errors_q   <= errors_q + 2'(wr_accept && wr_err) + 2'(rd_accept && rd_err);
    end
  end

  // The harness memory only covers the regions above
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.aw_valid) assume (axi_req.aw.addr < 40'h100);
      if (axi_req.ar_valid) assume (axi_req.ar.addr < 40'h100);
    end
  end

  // Reachability of the interesting states, the last one a heap rebuilt
  // after a bookkeeping error
  logic error_seen_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_seen_q <= 1'b0;
    end else if (heap_error) begin
      error_seen_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (ready && free_count == '0);
      cover (free_done);
      cover (error_seen_q && ready);
    end
  end

endmodule
