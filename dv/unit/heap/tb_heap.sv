// =============================================================================
// tb_heap.sv : heap manager unit testbench
// =============================================================================
`timescale 1ns / 1ps

module tb_heap;

  import tpz_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;
  localparam logic [ADDR_W-1:0] HEAP_BASE = 40'h01_0000_0000;
  localparam logic [ADDR_W-1:0] STACK_BASE = 40'h00_8000_0000;
  localparam logic [ADDR_W-1:0] LOG_BASE = 40'h00_9000_0000;
  localparam int unsigned LOG_STRIDE = 32'h0010_0000;
  localparam int FREE = -1;
  localparam int FREEING = -2;
  localparam int unsigned RSP_ABORTED = 32'hffff_ffff;
  localparam int unsigned RSP_RETRY = 32'hffff_fffe;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                     clk;
  logic                                     rst_n;
  heap_cfg_t                                heap_cfg;
  ctx_cfg_t    [NUM_CTX-1:0]                ctx_cfg;
  logic                                     init;
  logic                                     ready;
  logic                                     faulted;
  logic        [   PAGE_W:0]                free_count;
  logic        [NUM_CTX-1:0][     PAGE_W:0] list_pages;
  logic        [NUM_CTX-1:0][     PAGE_W:0] vertex_pages;
  logic                                     page_req_valid;
  logic                                     page_req_ready;
  page_req_t                                page_req;
  logic                                     page_rsp_valid;
  logic                                     page_rsp_ready;
  page_rsp_t                                page_rsp;
  logic        [NUM_CTX-1:0]                ctx_bound;
  logic        [NUM_CTX-1:0][PASS_ID_W-1:0] ctx_pass;
  logic        [NUM_CTX-1:0]                ctx_hold;
  logic        [NUM_CTX-1:0]                ctx_abort;
  logic        [NUM_CTX-1:0]                ctx_port_open;
  logic        [NUM_CTX-1:0]                ctx_port_wait;
  logic        [  CTX_W-1:0]                bin_ctx;
  logic                                     oldest_valid;
  logic                                     oldest_eop;
  logic        [ ADDR_W-1:0]                oldest_attr;
  logic                                     low_mark_off;
  logic        [NUM_CTX-1:0]                overflow;
  logic                                     resume_ok;
  logic                                     lpage_req;
  logic        [  CTX_W-1:0]                lpage_ctx;
  logic                                     lpage_gnt;
  logic                                     lpage_fail;
  logic        [ PAGE_W-1:0]                lpage;
  logic                                     free_valid;
  logic                                     free_ready;
  free_req_t                                free_req;
  logic                                     free_done;
  logic                                     rebuild;
  logic                                     heap_error;
  axi_hp_req_t                              axi_req;
  axi_hp_rsp_t                              axi_rsp;
  err_report_t                              err;

  tpz_heap u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .heap_cfg_i      (heap_cfg),
      .ctx_cfg_i       (ctx_cfg),
      .init_i          (init),
      .ready_o         (ready),
      .faulted_o       (faulted),
      .free_count_o    (free_count),
      .list_pages_o    (list_pages),
      .vertex_pages_o  (vertex_pages),
      .page_req_valid_i(page_req_valid),
      .page_req_ready_o(page_req_ready),
      .page_req_i      (page_req),
      .page_rsp_valid_o(page_rsp_valid),
      .page_rsp_ready_i(page_rsp_ready),
      .page_rsp_o      (page_rsp),
      .ctx_bound_i     (ctx_bound),
      .ctx_pass_i      (ctx_pass),
      .ctx_hold_i      (ctx_hold),
      .ctx_abort_i     (ctx_abort),
      .ctx_port_open_i (ctx_port_open),
      .ctx_port_wait_i (ctx_port_wait),
      .bin_ctx_i       (bin_ctx),
      .oldest_valid_i  (oldest_valid),
      .oldest_eop_i    (oldest_eop),
      .oldest_attr_i   (oldest_attr),
      .low_mark_off_i  (low_mark_off),
      .overflow_o      (overflow),
      .resume_ok_o     (resume_ok),
      .lpage_req_i     (lpage_req),
      .lpage_ctx_i     (lpage_ctx),
      .lpage_gnt_o     (lpage_gnt),
      .lpage_fail_o    (lpage_fail),
      .lpage_o         (lpage),
      .free_valid_i    (free_valid),
      .free_ready_o    (free_ready),
      .free_i          (free_req),
      .free_done_o     (free_done),
      .rebuild_i       (rebuild),
      .heap_error_o    (heap_error),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .err_o           (err)
  );

  tb_hp_mem #(
      .SEED(7)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned pages;
  int owner[];  // FREE, FREEING or ctx*2+kind
  int unsigned plog[2*NUM_CTX][$];  // pages in grant order per log
  int oldest_page[NUM_CTX];
  int unsigned expect_rsp[$];  // 0..pages-1, or -1 for aborted
  int unsigned grants;
  int unsigned frees_done;
  int unsigned cap_checks;
  int unsigned retries;
  bit cap_progress;
  bit freeing;
  int free_log[2];
  int unsigned stall_cycles[NUM_CTX];
  int unsigned open_pass[$];  // passes of accepted requests not yet answered
  int unsigned log_sizes[3] = '{17, 16, 19};
  bind tpz_heap tpz_heap_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (init_i),
      .clear_i     (clear),
      .running_i   (running),
      .grant_i     (pop_fire),
      .grant_page_i(stack_pop_page),
      .push_i      (push_fire),
      .push_page_i (push_page),
      .free_count_i(free_count),
      .heap_cfg_i  (heap_cfg_i),
      .ctx_cfg_i   (ctx_cfg_i),
      .axi_req_i   (axi_req_o)
  );
  bit          run_traffic;
  bit          manual;
  // First error report since the test cleared err_taken
  bit          err_taken;
  err_report_t err_kept;
  string       phase;
  int unsigned req_pct;
  int unsigned lpage_pct;

  function automatic void check(bit cond, string what);
    if (cond) passed++;
    else begin
      failed++;
      if (failed < 50) $display("tb_heap: ERROR %s (cycle %0d, %s)", what, cycle, phase);
    end
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic int held_count();
    int n = 0;
    foreach (owner[p]) if (owner[p] != FREE) n++;
    return n;
  endfunction

  function automatic int model_ahead(int ctx);
    int pos = -1;
    if (ctx != bin_ctx) return plog[ctx*2+1].size();
    for (int i = 0; i < plog[ctx*2+1].size(); i++) begin
      if (plog[ctx*2+1][i] == oldest_page[ctx]) pos = i;
    end
    return plog[ctx*2+1].size() - pos - 1;
  endfunction

  // Vertex pages allowed beyond the anchor, one more while the replay buffer
  // holds no triangle because the next triangle's page is among them
  function automatic int cap_limit(int ctx);
    bit triangle = ctx == bin_ctx && oldest_valid && !oldest_eop;
    return int'(heap_cfg.vertex_cap) + (triangle ? 0 : 1);
  endfunction

  // A retry is legal for a pass that is not bound, or whose context does not
  // wait and is closed, held, at its cap, or finds no free page
  function automatic void check_retry(logic [PASS_ID_W-1:0] pass);
    int ctx = -1;
    for (int c = 0; c < NUM_CTX; c++) if (ctx_bound[c] && ctx_pass[c] == pass) ctx = c;
    retries++;
    if (ctx < 0) return;
    check(!ctx_abort[ctx] && !ctx_port_wait[ctx] && (!ready || !ctx_port_open[ctx] || ctx_hold[ctx]
          || model_ahead(ctx) >= cap_limit(ctx) || pages == held_count()), $sformatf(
          "retry for pass %0d of ctx %0d (open %0d, wait %0d, %0d pages counted, limit %0d)", pass,
          ctx, ctx_port_open[ctx], ctx_port_wait[ctx], model_ahead(ctx), cap_limit(ctx)));
  endfunction

  function automatic void model_reset();
    owner = new[pages];
    foreach (owner[p]) owner[p] = FREE;
    for (int log = 0; log < 2 * NUM_CTX; log++) plog[log].delete();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) oldest_page[ctx] = -1;
    oldest_valid = 1'b0;
    expect_rsp.delete();
    freeing = 1'b0;
  endfunction

  // A grant moves a free page to a log
  function automatic void model_grant(int log, int unsigned page);
    check(page < pages, $sformatf("page %0d out of range", page));
    if (page < pages) begin
      check(owner[page] == FREE, $sformatf("page %0d granted while held by %0d", page, owner[page]
            ));
      owner[page] = log;
    end
    if (log[0] == 1'b1) begin
      check(ctx_port_open[log/2], $sformatf("vertex page granted to closed ctx %0d", log / 2));
      check(model_ahead(log / 2) < cap_limit(log / 2), $sformatf(
            "vertex cap exceeded in ctx %0d (limit %0d beyond the anchor)", log / 2, cap_limit(log / 2)));
      cap_checks++;
    end
    plog[log].push_back(page);
    grants++;
  endfunction

  // Pages a free request will return, marked until the heap pushes them
  function automatic void model_free(free_req_t req);
    int logs[$];
    case (req.kind)
      FREE_LIST_ALL:   logs = '{req.ctx * 2};
      FREE_VERTEX_ALL: logs = '{req.ctx * 2 + 1};
      FREE_VERTEX_TO:  logs = '{req.ctx * 2 + 1};
      default:         logs = '{req.ctx * 2, req.ctx * 2 + 1};
    endcase
    foreach (logs[i]) begin
      int log = logs[i];
      int stop = plog[log].size();
      if (req.kind == FREE_VERTEX_TO) begin
        for (int k = plog[log].size() - 1; k >= 0; k--) begin
          if (plog[log][k] == req.keep_page) stop = k;
        end
      end
      for (int k = 0; k < stop; k++) begin
        owner[plog[log][0]] = FREEING;
        void'(plog[log].pop_front());
      end
    end
    if (req.kind == FREE_VERTEX_ALL || req.kind == FREE_CONTEXT) begin
      oldest_page[req.ctx] = -1;
      if (req.ctx == bin_ctx) oldest_valid = 1'b0;
    end
    freeing = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("tb_heap: watchdog expired in phase '%s' at cycle %0d", phase, cycle);
      $display("tb_heap: ready %0d error %0d free %0d state %0d req %0d lreq %0d freeing %0d",
               ready, heap_error, free_count, u_dut.state_q, page_req_valid, lpage_req,
               u_dut.free_busy);
      $display(
          "tb_heap: pass %0d abort %b rsp %0d found %0d take %0d idle %0d rbp %0d wb %0d ab %0d wt %0d rt %0d",
          page_req.pass, ctx_abort, page_rsp_valid, u_dut.req_found, u_dut.pp_take, u_dut.axi_idle,
          u_dut.rebuild_pend_q, u_dut.u_axi.wr_busy_q, u_dut.u_axi.ar_busy_q, u_dut.u_axi.wt_count,
          u_dut.u_axi.rt_count);
      $display("tb_heap: %0d passed, %0d failed", passed, failed + 1);
      $error("tb_heap: FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  // Freed-page slice: clocks with both entries taken, clocks in which a page
  // waits because the stack cache is full, and grants taken from the slice
  int unsigned slice_full_clocks;
  int unsigned slice_stack_full;
  int unsigned slice_grants;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ready && u_dut.u_slice.count_q == 2'd2) slice_full_clocks++;
      if (ready && u_dut.push_valid && !u_dut.stack_can_push && !u_dut.pop_fire) slice_stack_full++;
      if (ready && u_dut.pop_fire && u_dut.push_fire) slice_grants++;

      // Grants and pushes, in the order the heap applies them
      if (u_dut.push_fire) begin
        int unsigned page;
        page = u_dut.push_page;
        check(page < pages && owner[page] == FREEING, $sformatf(
              "page %0d pushed but not being freed", page));
        if (page < pages) owner[page] = FREE;
      end
      if (u_dut.pp_grant) model_grant(u_dut.req_ctx * 2 + 1, u_dut.stack_pop_page);
      if (u_dut.lp_grant) model_grant(lpage_ctx * 2, u_dut.stack_pop_page);
      if (u_dut.pp_retry) check_retry(u_dut.preq.pass);
      if (u_dut.pp_take)
        expect_rsp.push_back(u_dut.pp_abort ? RSP_ABORTED :
                             u_dut.pp_retry ? RSP_RETRY : u_dut.stack_pop_page);
      if (free_valid && free_ready) model_free(free_req);

      // Responses
      if (page_rsp_valid && page_rsp_ready) begin
        int unsigned want;
        want = expect_rsp.pop_front();
        if (want == RSP_ABORTED)
          check(page_rsp.status == PAGE_ABORTED, "abort response expected");
        else if (want == RSP_RETRY)
          check(page_rsp.status == PAGE_RETRY && page_rsp.addr == '0, "retry response expected");
        else
          check(page_rsp.status == PAGE_OK && page_rsp.addr == HEAP_BASE + (ADDR_W'(want) << 12),
                "page response address");
      end
      if (lpage_gnt) check(lpage_req, "list grant without request");

      // Counts at rest
      if (free_done) begin
        foreach (owner[p])
        if (owner[p] == FREEING) begin
          check(1'b0, $sformatf("page %0d not returned by the free", p));
          owner[p] = FREE;
        end
        freeing = 1'b0;
        frees_done++;
      end
      if (ready && !freeing && !u_dut.free_busy && !u_dut.push_fire && !u_dut.pop_fire) begin
        int list_n  [NUM_CTX];
        int vertex_n[NUM_CTX];
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          list_n[ctx]   = plog[ctx*2].size();
          vertex_n[ctx] = plog[ctx*2+1].size();
          if (list_pages[ctx] != list_n[ctx] || vertex_pages[ctx] != vertex_n[ctx]) begin
            check(1'b0, $sformatf(
                  "ctx %0d counts %0d/%0d, model %0d/%0d",
                  ctx,
                  list_pages[ctx],
                  vertex_pages[ctx],
                  list_n[ctx],
                  vertex_n[ctx]
                  ));
          end
        end
        if (free_count != pages - held_count())
          check(1'b0, $sformatf("free count %0d, model %0d", free_count, pages - held_count()));
      end

      // Watermarks
      if (ready && !low_mark_off && free_count < heap_cfg.low_mark)
        check(overflow == '1, "overflow below the low watermark");
      if (ready) check(resume_ok == (free_count >= heap_cfg.resume_mark), "resume_ok");
      if (err.valid) check(err.cls == CLS_HEAP && err.code == ERR_BUS, "error report class");
      if (err.valid && !err_taken) begin
        err_taken = 1'b1;
        err_kept  = err;
      end
    end
  end

  // Requests taken by the port and not yet answered, oldest first
  always @(posedge clk) begin
    if (!rst_n) open_pass.delete();
    else begin
      if (page_rsp_valid && page_rsp_ready) begin
        check(open_pass.size() != 0, "page response without a request");
        if (open_pass.size() != 0) void'(open_pass.pop_front());
      end
      if (page_req_valid && page_req_ready) open_pass.push_back(page_req.pass);
    end
  end

  // Stack pops and pushes that land in a line whose spill has no response yet.
  // A spill burst covers 16 slots, and the stack top is slot free_count - 1.
  bit          spill_watch;
  int unsigned pops_in_flight;
  int unsigned pushes_in_flight;
  int unsigned spills_held;
  always @(posedge clk) begin
    if (rst_n && spill_watch) begin
      longint      top_addr;
      int unsigned held;
      longint      line_end;
      held = u_mem.pending_writes(STACK_BASE, STACK_BASE + 40'h10_0000, top_addr);
      if (held != 0) begin
        line_end = (top_addr - STACK_BASE) / 4 + 16;
        if (u_dut.pop_fire && !u_dut.push_fire && longint'(free_count) <= line_end) pops_in_flight++;
        if (u_dut.push_fire && !u_dut.pop_fire && longint'(free_count) < line_end) pushes_in_flight++;
      end
      if (u_mem.hold_wr && held > spills_held) spills_held = held;
    end
  end

  // Traffic classes seen on the port
  int unsigned stack_writes, stack_reads, log_writes, log_reads;
  always @(posedge clk) begin
    if (rst_n && axi_req.aw_valid && axi_rsp.aw_ready) begin
      if (axi_req.aw.addr >= LOG_BASE) log_writes++;
      else stack_writes++;
    end
    if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready) begin
      if (axi_req.ar.addr >= LOG_BASE) log_reads++;
      else stack_reads++;
    end
  end

  // Progress: the oldest open request is answered when the rules allow it.
  // By default only a request two pages under VERTEX_CAP must be answered,
  // and with +cap_progress every request within the cap limit.
  always @(posedge clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (rst_n && ready && run_traffic && open_pass.size() != 0 && !page_rsp_valid
          && ctx_bound[ctx] && ctx_pass[ctx] == open_pass[0] && !ctx_hold[ctx] && !ctx_abort[ctx]
          && !freeing && (cap_progress ? model_ahead(ctx) < cap_limit(ctx)
                                       : model_ahead(ctx) + 2 < int'(heap_cfg.vertex_cap))
          && pages - held_count() > 2) begin
        stall_cycles[ctx]++;
        if (stall_cycles[ctx] == 400)
          check(1'b0, $sformatf("vertex request for ctx %0d stalls (%0d pages counted, limit %0d)",
                                ctx, model_ahead(ctx), cap_limit(ctx)));
      end else stall_cycles[ctx] = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (manual) begin
      page_rsp_ready <= 1'b1;
    end else if (!rst_n) begin
      page_req_valid <= 1'b0;
      lpage_req      <= 1'b0;
      page_rsp_ready <= 1'b0;
    end else begin
      page_rsp_ready <= ($urandom % 100) < 70;
      if (!page_req_valid || page_req_ready) begin
        page_req_valid <= run_traffic && (($urandom % 100) < req_pct);
        page_req.pass  <= ctx_pass[$urandom%NUM_CTX];
      end
      if (lpage_req && (lpage_gnt || lpage_fail)) lpage_req <= 1'b0;
      else if (!lpage_req && run_traffic && (($urandom % 100) < lpage_pct)) begin
        lpage_req <= 1'b1;
        lpage_ctx <= $urandom % NUM_CTX;
      end
    end
  end

  // Oldest primitive of the binning context walks forward through its pages.
  // An aborted context drops its primitives, so its oldest one stays put.
  always @(posedge clk) begin
    if (rst_n && run_traffic && !ctx_abort[bin_ctx] && ($urandom % 100) < 3) begin
      int log;
      int pos;
      log = bin_ctx * 2 + 1;
      pos = -1;
      for (int i = 0; i < plog[log].size(); i++) if (plog[log][i] == oldest_page[bin_ctx]) pos = i;
      if (pos + 1 < plog[log].size()) begin
        oldest_page[bin_ctx] = plog[log][pos+1];
        oldest_valid <= 1'b1;
        oldest_eop <= 1'b0;
        oldest_attr  <= HEAP_BASE + (ADDR_W'(plog[log][pos+1]) << 12) + ADDR_W'(($urandom % 128) * 32);
      end
    end
  end

  task automatic set_bin(int ctx);
    bin_ctx = CTX_W'(ctx);
    ctx_port_wait = NUM_CTX'(1) << ctx;
    oldest_valid = (oldest_page[ctx] >= 0);
    oldest_attr = HEAP_BASE + (ADDR_W'(oldest_page[ctx]) << 12);
  endtask

  task automatic grant_list(int ctx, int unsigned n);
    repeat (n) begin
      lpage_req <= 1'b1;
      lpage_ctx <= CTX_W'(ctx);
      do @(negedge clk); while (!lpage_gnt && !lpage_fail);
      @(posedge clk);
      lpage_req <= 1'b0;
      @(posedge clk);
    end
  endtask

  // One page request, handed over on the port
  task automatic request_page(logic [PASS_ID_W-1:0] pass);
    @(posedge clk);
    page_req_valid <= 1'b1;
    page_req.pass  <= pass;
    do @(negedge clk); while (!page_req_ready);
    @(posedge clk);
    page_req_valid <= 1'b0;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_free(int ctx, free_kind_e kind, int keep);
    @(posedge clk);
    free_valid         <= 1'b1;
    free_req.ctx       <= CTX_W'(ctx);
    free_req.kind      <= kind;
    free_req.keep_page <= PAGE_W'(keep);
    do @(negedge clk); while (!free_ready && !heap_error);
    @(posedge clk);
    free_valid <= 1'b0;
    if (heap_error) return;
    do @(negedge clk); while (!free_done && !heap_error);
    @(posedge clk);
  endtask

  // List pages for ctx until n are granted or the heap is empty; returns the grants
  task automatic take_list(int ctx, int unsigned n, output int unsigned got);
    bit granted;
    got = 0;
    while (got < n) begin
      lpage_req <= 1'b1;
      lpage_ctx <= CTX_W'(ctx);
      do @(negedge clk); while (!lpage_gnt && !lpage_fail);
      granted = lpage_gnt;
      @(posedge clk);
      lpage_req <= 1'b0;
      @(posedge clk);
      if (!granted) break;
      got++;
    end
  endtask

  // Wait until a stack write is held and the stack top lies in or below its line
  task automatic wait_held_spill(int unsigned limit);
    longint top_addr;
    for (int unsigned t = 0; t < limit; t++) begin
      if (u_mem.pending_writes(STACK_BASE, STACK_BASE + 40'h10_0000, top_addr) != 0) return;
      @(posedge clk);
    end
  endtask

  task automatic wait_ready();
    int unsigned limit = 0;
    while (!ready && limit < 100_000) begin
      @(posedge clk);
      limit++;
    end
    check(ready, "heap ready");
  endtask

  task automatic do_init();
    oldest_valid = 1'b0;
    @(posedge clk);
    init <= 1'b1;
    @(posedge clk);
    init <= 1'b0;
    @(posedge clk);
    wait_ready();
    model_reset();
  endtask

  // New heap size, taken in reset because the configuration is static
  task automatic resize_heap(int unsigned size);
    wait_cycles(500);
    @(posedge clk);
    rst_n = 1'b0;
    pages                = size;
    heap_cfg.heap_pages  = (PAGE_W + 1)'(pages);
    heap_cfg.low_mark    = (PAGE_W + 1)'(pages / 8);
    heap_cfg.resume_mark = (PAGE_W + 1)'(pages / 4);
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    do_init();
  endtask

  // Free the binning context's vertex pages up to its oldest page, then its lists
  task automatic fence_free(int ctx);
    if (oldest_page[ctx] >= 0) do_free(ctx, FREE_VERTEX_TO, oldest_page[ctx]);
    do_free(ctx, FREE_LIST_ALL, 0);
  endtask

  task automatic traffic(int unsigned cycles, int unsigned req, int unsigned lreq);
    manual      = 1'b0;
    req_pct     = req;
    lpage_pct   = lreq;
    run_traffic = 1'b1;
    wait_cycles(cycles);
    run_traffic = 1'b0;
    wait_cycles(20);
    begin
      int unsigned stuck = 0;
      logic [NUM_CTX-1:0] abort_entry = ctx_abort;
      ctx_hold = '0;
      while (page_req_valid || lpage_req || open_pass.size() != 0) begin
        @(posedge clk);
        stuck++;
        // After a heap error the sequencer aborts both contexts
        if (heap_error) begin
          ctx_abort    = '1;
          oldest_valid = 1'b0;
        end
        // A request that waits on an empty heap or on the cap is released by
        // freeing its context
        if (stuck == 300 && open_pass.size() != 0 && ready) begin
          for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
            if (ctx_pass[ctx] == open_pass[0]) do_free(ctx, FREE_CONTEXT, 0);
          end
          stuck = 0;
        end
      end
      ctx_abort = abort_entry;
    end
    wait_cycles(5);
    manual = 1'b1;
  endtask

  task automatic error_and_rebuild(string what);
    int unsigned limit = 0;
    phase = what;
    while (!heap_error && limit < 20_000) begin
      @(posedge clk);
      limit++;
    end
    check(heap_error, $sformatf("heap error after %s", what));
    if (!heap_error) return;
    check(!ready, $sformatf("allocation stops after %s", what));
    ctx_abort    = '1;
    oldest_valid = 1'b0;
    traffic(200, 30, 5);
    ctx_abort = '0;
    @(posedge clk);
    rebuild <= 1'b1;
    @(posedge clk);
    rebuild <= 1'b0;
    wait_ready();
    check(!heap_error && !faulted, $sformatf("rebuild after %s", what));
    check(free_count == pages, $sformatf("every page free after rebuild (%s)", what));
    model_reset();
  endtask

  // A read error on one beat of a stack fill or a log read. The report must
  // carry the response of the first failing beat.
  task automatic beat_error(bit log_read, int beat, axi_resp_e resp, axi_resp_e after);
    string what;
    what = $sformatf("%s error on beat %0d, response %0d then %0d",
                     log_read ? "log read" : "stack fill", beat, resp, after);
    u_mem.err_resp     = resp;
    u_mem.err_rd_beat  = beat;
    u_mem.err_rd_after = after;
    err_taken          = 1'b0;
    if (log_read) begin
      traffic(800, 50, 5);
      grant_list(0, 40);
      wait_cycles(300);
      u_mem.err_rd_lo    = LOG_BASE;
      u_mem.err_rd_hi    = LOG_BASE + 40'h100_0000;
      u_mem.err_rd_count = 1;
      ctx_abort          = 2'b01;
      do_free(0, FREE_CONTEXT, 0);
      ctx_abort = '0;
    end else begin
      u_mem.err_rd_lo    = STACK_BASE;
      u_mem.err_rd_hi    = STACK_BASE + 40'h10_0000;
      u_mem.err_rd_count = 1;
      traffic(1500, 60, 10);
    end
    error_and_rebuild(what);
    check(err_taken && err_kept.resp == resp,
          $sformatf("%s reported with response %0d", what, err_kept.resp));
    u_mem.err_rd_count = 0;
    u_mem.err_resp     = RESP_SLVERR;
    u_mem.err_rd_beat  = -1;
    u_mem.err_rd_after = RESP_OKAY;
  endtask

  // ---------------------------------------------------------------------------
  // Page logs at the size of their regions
  // ---------------------------------------------------------------------------
  localparam logic [31:0] GUARD = 32'h5a5a_c3c3;

  function automatic longint region_bytes(int unsigned size);
    return ((longint'(size) * 4 + 63) / 64) * 64;
  endfunction

  // Each log is placed at its region size with a guard line after it
  function automatic logic [ADDR_W-1:0] packed_log_base(int log, int unsigned size);
    return LOG_BASE + ADDR_W'(log * (region_bytes(size) + 64));
  endfunction

  task automatic place_logs(int unsigned size);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_cfg[ctx].list_log_base   = packed_log_base(ctx * 2, size);
      ctx_cfg[ctx].vertex_log_base = packed_log_base(ctx * 2 + 1, size);
    end
    for (int log = 0; log < 2 * NUM_CTX; log++) begin
      for (int word = 0; word < 16; word++) begin
        u_mem.write_word(packed_log_base(log, size) + region_bytes(size) + word * 4, GUARD);
      end
    end
  endtask

  function automatic int unsigned guards_hit(int unsigned size);
    int unsigned hits = 0;
    for (int log = 0; log < 2 * NUM_CTX; log++) begin
      for (int word = 0; word < 16; word++) begin
        if (u_mem.read_word(packed_log_base(log, size) + region_bytes(size) + word * 4) != GUARD)
          hits++;
      end
    end
    return hits;
  endfunction

  // One page request, answered before the task returns
  task automatic vertex_page(int ctx);
    int unsigned grants_seen = grants;
    request_page(ctx_pass[ctx]);
    for (int unsigned t = 0; t < 2000 && grants == grants_seen; t++) @(posedge clk);
    check(grants != grants_seen, $sformatf("vertex page granted to ctx %0d", ctx));
  endtask

  // A context's vertex-page log is run round its ring by grants and fence
  // frees, and is filled once with every page of the heap while its base
  // lies inside a line. The list-page log of the other context is filled
  // whole as well.
  task automatic log_ring_rounds(int unsigned size, int unsigned target);
    int unsigned vertex_grants = 0;
    int unsigned got;
    bit          full_seen = 1'b0;
    set_bin(0);
    while (vertex_grants < target || !full_seen) begin
      int unsigned held;
      int unsigned room;
      int unsigned keep;
      held = plog[1].size();
      room = size - held;
      if (vertex_grants >= target / 2 && !full_seen && (vertex_grants - held) % 16 != 0) begin
        // Fill the ring up to the heap size with the base inside a line
        repeat (room) vertex_page(0);
        vertex_grants += room;
        check(plog[1].size() == size && free_count == 0,
              $sformatf("vertex log holds all %0d pages (%0d)", size, plog[1].size()));
        full_seen = 1'b1;
        keep      = rand_range(1, size - 1);
      end else begin
        int unsigned count = rand_range(1, room);
        repeat (count) vertex_page(0);
        vertex_grants += count;
        keep = (plog[1].size() > 1) ? rand_range(1, plog[1].size() - 1) : 0;
      end
      do_free(0, FREE_VERTEX_TO, plog[1][keep]);
    end
    do_free(0, FREE_CONTEXT, 0);
    take_list(1, size + 1, got);
    check(got == size, $sformatf("list log holds all %0d pages (%0d)", size, got));
    do_free(1, FREE_LIST_ALL, 0);
    check(free_count == size, $sformatf("every page back after the log rounds (%0d of %0d)",
                                        free_count, size));
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    cap_progress = $test$plusargs("cap_progress");
    void'($urandom(seed));
    pages                = rand_range(180, 420);

    heap_cfg             = '0;
    heap_cfg.heap_base   = HEAP_BASE;
    heap_cfg.heap_pages  = (PAGE_W + 1)'(pages);
    heap_cfg.stack_base  = STACK_BASE;
    heap_cfg.low_mark    = (PAGE_W + 1)'(pages / 8);
    heap_cfg.resume_mark = (PAGE_W + 1)'(pages / 4);
    heap_cfg.vertex_cap  = 8'(rand_range(6, 20));
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_cfg[ctx]                 = '0;
      ctx_cfg[ctx].list_log_base   = LOG_BASE + ADDR_W'(2 * ctx * LOG_STRIDE);
      ctx_cfg[ctx].vertex_log_base = LOG_BASE + ADDR_W'((2 * ctx + 1) * LOG_STRIDE);
    end
    ctx_bound      = '1;
    ctx_pass       = {8'd21, 8'd20};
    ctx_hold       = '0;
    ctx_abort      = '0;
    bin_ctx        = '0;
    ctx_port_open  = '1;
    ctx_port_wait  = NUM_CTX'(1);
    oldest_valid   = 1'b0;
    oldest_eop     = 1'b0;
    oldest_attr    = '0;
    low_mark_off   = 1'b0;
    init           = 1'b0;
    rebuild        = 1'b0;
    free_valid     = 1'b0;
    free_req       = '0;
    run_traffic    = 1'b0;
    manual         = 1'b1;
    page_req_valid = 1'b0;
    page_req       = '0;
    lpage_req      = 1'b0;
    lpage_ctx      = '0;
    spill_watch    = 1'b0;
    model_reset();

    // Reset
    phase = "Reset";
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    check(!ready && !faulted && !page_req_ready && !lpage_gnt && !free_ready, "quiet out of reset");
    @(posedge clk);
    #0.1;
    check(!ready && !faulted && !lpage_gnt && !free_ready && !page_rsp_valid,
          "quiet in the first clock after reset");
    $display("tb_heap: seed %0d, %0d pages, cap %0d", seed, pages, heap_cfg.vertex_cap);

    // Initialization image
    phase = "Initialization image";
    do_init();
    for (int slot = 0; slot < (pages / 16) * 16; slot++) begin
      if (u_mem.read_word(STACK_BASE + slot * 4) != pages - 1 - slot)
        check(1'b0, $sformatf("stack slot %0d after init", slot));
    end
    check(free_count == pages, "free count after init");

    // First allocation takes page 0
    phase = "First allocation takes page 0";
    @(posedge clk);
    lpage_req <= 1'b1;
    lpage_ctx <= 1'b0;
    do @(negedge clk); while (!lpage_gnt && !lpage_fail);
    @(posedge clk);
    check(lpage_gnt && lpage == 0, "page 0 allocated first");
    lpage_req <= 1'b0;

    // Random allocation with hold, overlap and fence frees
    phase = "Random allocation with hold, overlap and fence frees";
    for (int round = 0; round < 6; round++) begin
      set_bin(round % NUM_CTX);
      ctx_hold = (round == 3) ? 2'b10 : 2'b00;
      traffic(rand_range(300, 900), 40, 6);
      fence_free(bin_ctx);
      if (round % 2 == 1) do_free(1 - bin_ctx, FREE_CONTEXT, 0);
    end
    ctx_hold = '0;

    // Exhaust the heap: list requests fail and overflow is raised
    phase = "Exhaust the heap: list requests fail and overflow is raised";
    heap_cfg.vertex_cap = 8'd255;
    set_bin(1);
    traffic(3000, 0, 40);
    check(free_count < heap_cfg.low_mark, "heap drained below the low watermark");
    low_mark_off = 1'b1;
    wait_cycles(2);
    check(overflow == '0 || free_count == 0, "low watermark ignored while off");
    low_mark_off = 1'b0;
    while (free_count != 0) begin
      traffic(200, 0, 60);
    end
    @(posedge clk);
    lpage_req <= 1'b1;
    lpage_ctx <= 1'b1;
    do @(negedge clk); while (!lpage_gnt && !lpage_fail);
    @(posedge clk);
    check(lpage_fail, "list page request fails on an empty heap");
    lpage_req <= 1'b0;
    check(overflow[1], "overflow after a failed allocation");
    begin
      int unsigned retries_before;
      retries_before = retries;
      request_page(ctx_pass[0]);
      wait_cycles(10);
      check(open_pass.size() == 0 && retries == retries_before + 1,
            "request of a context that is not binning answered retry on an empty heap");
    end
    request_page(ctx_pass[1]);
    wait_cycles(50);
    check(!page_rsp_valid && open_pass.size() == 1, $sformatf(
          "vertex request of the binning context waits on an empty heap (free %0d, rsp %0d, open %0d)",
          free_count,
          page_rsp_valid,
          open_pass.size()
          ));
    check(overflow[1], "overflow while a vertex request waits on an empty heap");
    do_free(0, FREE_CONTEXT, 0);
    do @(negedge clk); while (open_pass.size() != 0);
    wait_cycles(4);
    do_free(1, FREE_CONTEXT, 0);
    check(free_count == pages, "every page back after freeing both contexts");

    // A pass that is not bound is answered retry, and an aborted one aborted
    phase = "A pass that is not bound is answered retry, and an aborted one aborted";
    heap_cfg.vertex_cap = 8'd16;
    set_bin(0);
    begin
      int unsigned retries_before;
      int unsigned grants_before;
      retries_before = retries;
      grants_before = grants;
      request_page(8'd99);
      wait_cycles(10);
      check(open_pass.size() == 0 && retries == retries_before + 1,
            "request for an unbound pass answered retry");
      ctx_pass[1] = 8'd99;
      request_page(8'd99);
      wait_cycles(10);
      check(open_pass.size() == 0 && grants == grants_before + 1,
            "request granted once its pass is bound");
    end
    ctx_abort = 2'b01;
    request_page(ctx_pass[0]);
    wait_cycles(10);
    check(open_pass.size() == 0, "request of an aborted pass answered");
    ctx_abort   = '0;
    ctx_pass[1] = 8'd21;
    do_free(1, FREE_CONTEXT, 0);

    // Requests of a capped BOUND pass and of an unbound pass ahead of a
    // request of the binning pass. Context 1 asks VERTEX_CAP + 2 pages before
    // context 0 asks one; the last of them is answered retry and context 0's
    // request is granted behind it.
    phase = "Capped and unbound passes ahead of the binning pass";
    for (int ctx = 0; ctx < NUM_CTX; ctx++) do_free(ctx, FREE_CONTEXT, 0);
    heap_cfg.vertex_cap = 8'd2;
    set_bin(0);
    wait_cycles(4);
    begin
      int unsigned retries_before;
      int unsigned limit;
      retries_before = retries;
      limit = 0;
      repeat (int'(heap_cfg.vertex_cap) + 2) request_page(ctx_pass[1]);
      request_page(ctx_pass[0]);
      while (open_pass.size() != 0 && limit < 200) begin
        @(posedge clk);
        limit++;
      end
      check(open_pass.size() == 0, "binning pass granted behind a capped BOUND pass");
      check(vertex_pages[1] == (PAGE_W + 1)'(heap_cfg.vertex_cap) + 1 && vertex_pages[0] == 1,
            $sformatf("pages after the capped BOUND pass (%0d and %0d)", vertex_pages[1],
                      vertex_pages[0]));
      check(retries == retries_before + 1, "one retry for the capped BOUND pass");

      request_page(8'd77);
      request_page(ctx_pass[0]);
      limit = 0;
      while (open_pass.size() != 0 && limit < 200) begin
        @(posedge clk);
        limit++;
      end
      check(open_pass.size() == 0 && vertex_pages[0] == 2 && retries == retries_before + 2,
            "binning pass granted behind an unbound pass");
    end

    // Once binning, the same pass waits at its cap until its anchor moves
    set_bin(1);
    request_page(ctx_pass[1]);
    wait_cycles(50);
    check(open_pass.size() == 1 && !page_rsp_valid, "binning pass waits at its cap");
    oldest_page[1] = plog[3][plog[3].size()-1];
    oldest_valid   = 1'b1;
    oldest_attr    = HEAP_BASE + (ADDR_W'(oldest_page[1]) << 12);
    wait_cycles(20);
    check(open_pass.size() == 0 && vertex_pages[1] == (PAGE_W + 1)'(heap_cfg.vertex_cap) + 2,
          "binning pass granted once its anchor moves");
    oldest_valid = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) do_free(ctx, FREE_CONTEXT, 0);
    heap_cfg.vertex_cap = 8'd16;
    set_bin(0);

    // A bound context past its marker (QUEUED to DONE) gets no page
    phase = "A bound context that is closed is answered retry";
    ctx_port_open = 2'b01;
    begin
      int unsigned retries_before;
      retries_before = retries;
      request_page(ctx_pass[1]);
      wait_cycles(10);
      check(open_pass.size() == 0 && retries == retries_before + 1 && vertex_pages[1] == 0,
            "request of a closed context with no pages answered retry");
    end
    ctx_port_open = '1;

    // Stack lines popped and pushed again while their spill is held. The
    // spills' write responses are withheld, so memory still has the old
    // contents of those lines, and the cache must keep them. Every page is
    // then drained from the stack and must come out exactly once.
    phase = "Stack lines touched while their spill is in flight";
    for (int ctx = 0; ctx < NUM_CTX; ctx++) do_free(ctx, FREE_CONTEXT, 0);
    u_mem.hold_wr_lo = STACK_BASE;
    u_mem.hold_wr_hi = STACK_BASE + 40'h10_0000;
    spill_watch      = 1'b1;
    for (int round = 0; round < 24; round++) begin
      int unsigned got;
      int unsigned back;
      take_list(0, rand_range(20, pages / 2), got);
      take_list(1, rand_range(20, pages / 3), got);
      wait_cycles(300);
      u_mem.hold_wr = 1'b1;
      fork
        do_free(1, FREE_LIST_ALL, 0);
        begin
          wait_held_spill(4000);
          wait_cycles(rand_range(0, 40));
          take_list(0, rand_range(10, 120), back);
          do_free(0, FREE_LIST_ALL, 0);
        end
        begin
          wait_held_spill(4000);
          wait_cycles(rand_range(0, 600));
          u_mem.hold_wr = 1'b0;
        end
      join
      u_mem.hold_wr = 1'b0;
    end
    spill_watch = 1'b0;
    $display("tb_heap: %0d pops and %0d pushes in lines with a held spill, up to %0d held",
             pops_in_flight, pushes_in_flight, spills_held);
    check(spills_held != 0 && pops_in_flight != 0 && pushes_in_flight != 0,
          "stack lines popped and pushed while their spill was held");
    for (int ctx = 0; ctx < NUM_CTX; ctx++) do_free(ctx, FREE_CONTEXT, 0);
    begin
      int unsigned got;
      take_list(0, pages + 1, got);
      check(got == pages, $sformatf("every page drawn once after held spills (%0d of %0d)", got,
                                    pages));
      do_free(0, FREE_LIST_ALL, 0);
      check(free_count == pages, "every page back after held spills");
    end

    // Lowest held spill touched with one line in memory. The case arises only
    // when the memory line count is not a multiple of four, so the heap is
    // set up for it at 258 pages. Context 1 keeps 160 pages and context 0
    // takes 50, which leaves 48 free pages, line 0 in memory and line 1 above
    // it. Freeing context 0 with stack writes held spills lines 1 to 3, and
    // popping 66 pages down into line 1 must make all three spills stale.
    // The log writes of those pops wait behind the held spills, and each log
    // takes two lines of them, so the pops are spread over both list logs
    // and a vertex log.
    phase = "Lowest held spill touched with one line in memory";
    begin
      int unsigned got;
      int unsigned spills_seen;
      int unsigned kept_pages;
      longint      top_addr;
      kept_pages = pages;
      resize_heap(258);
      take_list(1, 160, got);
      take_list(0, 50, got);
      wait_cycles(400);
      check(free_count == 48 && u_dut.u_stack.mem_lines_q == 1,
            $sformatf("stack at 48 pages with one line in memory (%0d pages, %0d lines)",
                      free_count, u_dut.u_stack.mem_lines_q));

      u_mem.hold_wr = 1'b1;
      do_free(0, FREE_LIST_ALL, 0);
      wait_cycles(20);
      spills_seen = u_mem.pending_writes(STACK_BASE, STACK_BASE + 40'h10_0000, top_addr);
      check(spills_seen == 3 && free_count == 98,
            $sformatf("three spills held above one line in memory (%0d held, %0d pages)",
                      spills_seen, free_count));
      set_bin(0);
      repeat (2) request_page(ctx_pass[0]);
      take_list(1, 32, got);
      take_list(0, 32, got);
      wait_cycles(4);
      check(free_count == 32, $sformatf("popped into the lowest held line (%0d pages)", free_count));
      wait_cycles(rand_range(0, 40));
      u_mem.hold_wr = 1'b0;
      wait_cycles(400);

      for (int ctx = 0; ctx < NUM_CTX; ctx++) do_free(ctx, FREE_CONTEXT, 0);
      take_list(0, pages + 1, got);
      check(got == pages, $sformatf("every page drawn once after stale spills (%0d of %0d)", got,
                                    pages));
      do_free(0, FREE_LIST_ALL, 0);
      check(free_count == pages, "every page back after stale spills");

      resize_heap(kept_pages);
    end

    // Errors on a stack spill, a stack fill, a log write and a log read
    phase = "Errors on a stack spill, a stack fill, a log write and a log read";
    traffic(600, 50, 5);
    begin
      // Enough pages held that their free spills a stack line
      int unsigned got;
      take_list(0, pages / 2, got);
    end
    u_mem.err_wr_lo    = STACK_BASE;
    u_mem.err_wr_hi    = STACK_BASE + 40'h10_0000;
    u_mem.err_wr_count = 1;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) do_free(ctx, FREE_CONTEXT, 0);
    error_and_rebuild("stack spill");

    u_mem.err_rd_lo    = STACK_BASE;
    u_mem.err_rd_hi    = STACK_BASE + 40'h10_0000;
    u_mem.err_rd_count = 1;
    traffic(1500, 60, 10);
    error_and_rebuild("stack fill");

    u_mem.err_wr_lo    = LOG_BASE;
    u_mem.err_wr_hi    = LOG_BASE + 40'h100_0000;
    u_mem.err_wr_count = 1;
    traffic(800, 50, 5);
    error_and_rebuild("log write");

    // An aborted context that holds pages returns them all
    phase = "An aborted context that holds pages returns them all";
    grant_list(0, 8);
    wait_cycles(50);
    ctx_abort = 2'b01;
    do_free(0, FREE_CONTEXT, 0);
    ctx_abort = '0;
    wait_cycles(50);

    traffic(800, 50, 5);
    grant_list(0, 40);
    wait_cycles(300);
    u_mem.err_rd_lo    = LOG_BASE;
    u_mem.err_rd_hi    = LOG_BASE + 40'h100_0000;
    u_mem.err_rd_count = 1;
    ctx_abort = 2'b01;
    do_free(0, FREE_CONTEXT, 0);
    ctx_abort = '0;
    error_and_rebuild("log read");

    // A read error on one beat keeps the response of the first failing beat
    phase = "A read error on one beat keeps the response of the first failing beat";
    beat_error(1'b0, 0, RESP_DECERR, RESP_OKAY);
    beat_error(1'b0, 1, RESP_DECERR, RESP_OKAY);
    beat_error(1'b0, 3, RESP_DECERR, RESP_OKAY);
    beat_error(1'b0, 0, RESP_DECERR, RESP_SLVERR);
    beat_error(1'b0, 1, RESP_SLVERR, RESP_DECERR);
    beat_error(1'b1, 0, RESP_DECERR, RESP_OKAY);
    beat_error(1'b1, 1, RESP_DECERR, RESP_OKAY);

    // A failed rebuild leaves the heap faulted until it is initialized
    phase = "A failed rebuild leaves the heap faulted until it is initialized";
    u_mem.err_wr_lo    = LOG_BASE;
    u_mem.err_wr_hi    = LOG_BASE + 40'h100_0000;
    u_mem.err_wr_count = 1;
    traffic(800, 50, 5);
    wait_cycles(200);
    check(heap_error, "error on a log write before the failed rebuild");
    u_mem.err_wr_lo    = STACK_BASE;
    u_mem.err_wr_hi    = STACK_BASE + 40'h10_0000;
    u_mem.err_wr_count = 1000;
    oldest_valid       = 1'b0;
    @(posedge clk);
    rebuild <= 1'b1;
    @(posedge clk);
    rebuild <= 1'b0;
    wait_cycles(3000);
    check(faulted && !ready && heap_error, "faulted after a failed rebuild");
    u_mem.err_wr_count = 0;
    do_init();
    check(!faulted && !heap_error && free_count == pages, "initialized after a fault");

    // Reset in mid-traffic, with requests present in the first clock after it
    phase = "Reset in mid-traffic, with requests present in the first clock after it";
    fork
      traffic(400, 50, 10);
      begin
        wait_cycles(200);
        rst_n = 1'b0;
        run_traffic = 1'b0;
        manual = 1'b1;
        page_req_valid <= 1'b0;
        lpage_req      <= 1'b0;
        wait_cycles(3);
        rst_n          <= 1'b1;
        page_req_valid <= 1'b1;
        page_req.pass  <= ctx_pass[0];
        lpage_req      <= 1'b1;
        #0.1;
        check(!page_req_ready && !ready && !free_ready,
              "nothing taken in the first clock after reset");
        @(posedge clk);
        #0.1;
        page_req_valid = 1'b0;
        check(!ready && !free_ready && !page_rsp_valid && open_pass.size() == 0,
              "no grant in the first clock after reset");
        @(posedge clk);
        check(lpage_fail && !lpage_gnt, "list request refused before initialization");
        lpage_req <= 1'b0;
      end
    join
    do_init();
    traffic(500, 50, 10);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) do_free(ctx, FREE_CONTEXT, 0);
    check(free_count == pages, "no page lost at the end");

    // A full stack cache behind held spills stops the freed-page slice. With
    // every page held and the stack writes held, a free fills the 128-page
    // cache, and the slice must keep its pages until the spills complete.
    phase = "A full stack cache behind held spills stops the freed-page slice";
    begin
      int unsigned got;
      int unsigned stuck_before;
      take_list(0, pages, got);
      check(got == pages && free_count == 0, $sformatf("every page held (%0d of %0d)", got, pages));
      stuck_before     = slice_stack_full;
      u_mem.hold_wr_lo = STACK_BASE;
      u_mem.hold_wr_hi = STACK_BASE + 40'h10_0000;
      u_mem.hold_wr    = 1'b1;
      fork
        do_free(0, FREE_LIST_ALL, 0);
        begin
          for (int unsigned t = 0; t < 4000 && slice_stack_full == stuck_before; t++) begin
            @(posedge clk);
          end
          check(slice_stack_full != stuck_before, "freed page waits on a full stack cache");
          check(!free_done && u_dut.free_busy, "free not done while the slice holds pages");
          wait_cycles(rand_range(1, 200));
          u_mem.hold_wr = 1'b0;
        end
      join
      u_mem.hold_wr = 1'b0;
      check(free_count == pages, "every page back after the slice waited on the stack");
    end

    // Page logs at the size of their regions, the heap a multiple of 16
    // pages and not. A burst outside a region fires the region properties,
    // and the guard line after each region must be left as written.
    phase = "Page logs at the size of their regions";
    begin
      int unsigned kept_pages;
      int unsigned kept_cap;
      kept_pages = pages;
      kept_cap   = heap_cfg.vertex_cap;
      foreach (log_sizes[i]) begin
        int unsigned size = log_sizes[i];
        resize_heap(size);
        heap_cfg.low_mark    = (PAGE_W + 1)'(2);
        heap_cfg.resume_mark = (PAGE_W + 1)'(2);
        heap_cfg.vertex_cap  = 8'd255;
        place_logs(size);
        log_ring_rounds(size, 70);
        wait_cycles(200);
        check(guards_hit(size) == 0, $sformatf("%0d guard words written after the logs of a %0d-page heap",
                                               guards_hit(size), size));
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        ctx_cfg[ctx].list_log_base   = LOG_BASE + ADDR_W'(2 * ctx * LOG_STRIDE);
        ctx_cfg[ctx].vertex_log_base = LOG_BASE + ADDR_W'((2 * ctx + 1) * LOG_STRIDE);
      end
      heap_cfg.vertex_cap = 8'(kept_cap);
      resize_heap(kept_pages);
    end

    // Heap registers written on an idle, initialized heap take effect only
    // with the next initialization, and a rebuild keeps the old heap
    phase = "Heap registers written on an idle, initialized heap";
    begin
      int unsigned got;
      int unsigned new_pages;
      new_pages = pages + 36;

      heap_cfg.heap_pages = (PAGE_W + 1)'(new_pages);
      wait_cycles(20);
      check(free_count == pages, "free count kept after a larger HEAP_PAGES");
      take_list(0, pages + 1, got);
      check(got == pages, $sformatf("larger HEAP_PAGES: %0d of %0d pages drawn", got, pages));
      do_free(0, FREE_LIST_ALL, 0);

      heap_cfg.heap_pages = (PAGE_W + 1)'(pages - 40);
      wait_cycles(20);
      check(free_count == pages, "free count kept after a smaller HEAP_PAGES");

      heap_cfg.stack_base = STACK_BASE + 40'h4_0000;
      take_list(1, pages + 1, got);
      check(got == pages, $sformatf("new STACK_BASE: %0d of %0d pages drawn", got, pages));
      do_free(1, FREE_LIST_ALL, 0);
      check(free_count == pages, "every page back with the registers changed");

      // Log bases of unbound contexts move with no log open
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        ctx_cfg[ctx].list_log_base   = LOG_BASE + ADDR_W'((2 * ctx + 8) * LOG_STRIDE);
        ctx_cfg[ctx].vertex_log_base = LOG_BASE + ADDR_W'((2 * ctx + 9) * LOG_STRIDE);
      end
      traffic(600, 50, 5);
      for (int ctx = 0; ctx < NUM_CTX; ctx++) do_free(ctx, FREE_CONTEXT, 0);

      // A rebuild restores the heap of the last initialization
      u_mem.err_wr_lo    = LOG_BASE;
      u_mem.err_wr_hi    = LOG_BASE + 40'h100_0000;
      u_mem.err_wr_count = 1;
      traffic(800, 50, 5);
      error_and_rebuild("log write with the heap registers changed");
      check(u_mem.read_word(STACK_BASE) == pages - 1, "rebuild writes the old stack");

      // The next initialization takes the new registers
      heap_cfg.heap_pages = (PAGE_W + 1)'(new_pages);
      do_init();
      pages = new_pages;
      model_reset();
      check(free_count == pages, "free count after the initialization with the new registers");
      check(u_mem.read_word(STACK_BASE + 40'h4_0000) == pages - 1, "new stack written");
      take_list(0, pages + 1, got);
      check(got == pages, $sformatf("new heap: %0d of %0d pages drawn", got, pages));
      do_free(0, FREE_LIST_ALL, 0);
      check(free_count == pages, "every page of the new heap back");
    end

    $display("tb_heap: slice full %0d clocks, waiting on a full stack cache %0d, %0d grants from it",
             slice_full_clocks, slice_stack_full, slice_grants);
    check(slice_full_clocks != 0 && slice_stack_full != 0 && slice_grants != 0,
          "freed pages held in a full slice, behind a full stack cache, and granted from it");
    $display("tb_heap: %0d grants, %0d retries, %0d frees, %0d cap checks, %0d memory errors injected",
             grants, retries, frees_done, cap_checks, u_mem.errors_given);
    $display("tb_heap: bursts: %0d stack writes, %0d stack reads, %0d log writes, %0d log reads",
             stack_writes, stack_reads, log_writes, log_reads);
    check(stack_reads > 0 && log_writes > 0 && log_reads > 0, "every burst kind exercised");
    $display("tb_heap: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_heap: FAILED");
    $finish;
  end

endmodule
