// =============================================================================
// tpz_heap_formal.sv : heap proof harness with an abstract memory
// =============================================================================
module tpz_heap_formal
  import tpz_pkg::*;
#(
    // Cached pages below which a stack line is filled. At 1 the six pages
    // spill line 0 and fill it again.
    parameter int unsigned FILL_BELOW = 2
) (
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
    input logic      [NUM_CTX-1:0] any_port_open,
    input logic      [NUM_CTX-1:0] any_port_wait,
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

  // Memory regions
  // The harness line is 16 bytes (4 pages), so each region is 4 bytes per
  // page rounded up to a 16-byte line, 32 bytes at 6 pages. A 16-byte gap
  // follows every region.
  localparam int unsigned LINE_BYTES = 16;
  localparam int unsigned REGION_BYTES = (PAGES * 4 + LINE_BYTES - 1) / LINE_BYTES * LINE_BYTES;
  localparam int unsigned REGIONS = 5;
  localparam logic [ADDR_W-1:0] STACK_BASE = 40'h000;
  localparam logic [REGIONS-1:0][ADDR_W-1:0] REGION_BASE = {
    40'h0c0, 40'h090, 40'h060, 40'h030, STACK_BASE
  };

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
    heap_cfg.stack_base        = STACK_BASE;
    heap_cfg.low_mark          = (PAGE_W + 1)'(1);
    heap_cfg.resume_mark       = (PAGE_W + 1)'(3);
    heap_cfg.vertex_cap        = 8'd3;
    ctx_cfg                    = '0;
    ctx_cfg[0].list_log_base   = REGION_BASE[1];
    ctx_cfg[0].vertex_log_base = REGION_BASE[2];
    ctx_cfg[1].list_log_base   = REGION_BASE[3];
    ctx_cfg[1].vertex_log_base = REGION_BASE[4];
    page_req.pass              = any_page_pass ? 8'd2 : 8'd1;
  end

  tpz_heap #(
      .LINE_PAGES  (4),
      .CACHE_LINES (2),
      .SPILL_MAX   (2),
      .FILL_BELOW  (FILL_BELOW),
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
      .ctx_port_open_i (any_port_open),
      .ctx_port_wait_i (any_port_wait),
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
      .init_i      (init_i),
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

  // Every burst inside one region
  function automatic logic in_region(axi_ax_t ax, int region);
    logic [ADDR_W:0] last;
    last = (ADDR_W + 1)'(ax.addr) + (ADDR_W + 1)'((32'(ax.len) + 1) * LINE_BYTES);
    in_region = ax.addr >= REGION_BASE[region]
             && last <= (ADDR_W + 1)'(REGION_BASE[region]) + (ADDR_W + 1)'(REGION_BYTES);
  endfunction

  function automatic logic in_any_region(axi_ax_t ax);
    in_any_region = 1'b0;
    for (int region = 0; region < REGIONS; region++) begin
      if (in_region(ax, region)) in_any_region = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.aw_valid) assert (in_any_region(axi_req.aw));
      if (axi_req.ar_valid) assert (in_any_region(axi_req.ar));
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

  // Stack spills: one kept, one made stale by a later grant and dropped
  // after the free of an aborted context holding pages, and a line filled
  // again after it was spilled
  logic stack_resp;
  logic abort_seen_q;
  logic spill_kept_q;

  assign stack_resp = u_heap.u_stack.wr_resp_valid_i && u_heap.u_stack.state_q == 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
      spill_kept_q <= 1'b0;
    end else begin
      if (u_heap.u_fprops.freed_aborted) abort_seen_q <= 1'b1;
      if (stack_resp && u_heap.u_stack.wr_resp_ok_i && u_heap.u_stack.clean_q != '0) begin
        spill_kept_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (ready && free_count == '0);
      cover (free_done);
      cover (error_seen_q && ready);
      cover (u_heap.pp_grant && u_heap.push_fire);
      if (FILL_BELOW == 1) begin
        cover (u_heap.u_stack.spill_issue && u_heap.u_stack.wr_ready_i);
        cover (stack_resp && u_heap.u_stack.wr_resp_ok_i && u_heap.u_stack.clean_q != '0);
        cover (abort_seen_q && stack_resp && u_heap.u_stack.clean_q == '0);
        cover (spill_kept_q && u_heap.u_stack.fill_issue && u_heap.u_stack.rd_ready_i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // Page ownership is inductive once every page has a place: a free page at a
  // position of the free stack and a held page at a slot of its own log. The
  // ghost registers below follow each page to its place, and the assertions
  // tie the stack cache, the stack and log lines in memory, the log line
  // buffers, the transfers in flight and the free engine to that map. Each is
  // proved with the properties and none is assumed.
  localparam int unsigned LOGS = 4;
  localparam int unsigned LOG_LINES = 2;
  localparam int unsigned LINE_SLOTS = 4;
  localparam int unsigned LINE_POS_W = PAGE_W - 1;
  localparam int unsigned WRITE_TRACK = 10;
  localparam int unsigned READ_TRACK = 2;

  localparam logic [2:0] HEAP_INIT = 3'd1;
  localparam logic [2:0] HEAP_READY = 3'd2;
  localparam logic [1:0] STACK_IDLE = 2'd0;
  localparam logic [1:0] STACK_INIT_LINES = 2'd1;
  localparam logic [1:0] STACK_INIT_WAIT = 2'd2;
  localparam logic [1:0] FREE_IDLE = 2'd0;
  localparam logic [1:0] FREE_WAIT = 2'd1;
  localparam logic [1:0] FREE_RUN = 2'd2;
  localparam logic [1:0] FREE_DRAIN = 2'd3;

  // Entries of the bus unit's write and read trackers
  typedef struct packed {
    logic              src;
    logic [1:0]        log;
    logic              half;
    logic [ADDR_W-1:0] addr;
  } write_track_t;

  typedef struct packed {
    logic              src;
    logic [ADDR_W-1:0] addr;
  } read_track_t;

  // First memory word of each log, as the configuration above places them
  function automatic int log_word(int log);
    case (log)
      0:       log_word = 12;
      1:       log_word = 24;
      2:       log_word = 36;
      default: log_word = 48;
    endcase
  endfunction

  // Ghost place of every page
  logic [PAGES-1:0][2:0] ghost_pos_q;
  logic [PAGES-1:0][1:0] ghost_line_q;
  logic [PAGES-1:0][1:0] ghost_slot_q;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_heap.clear) begin
        for (int p = 0; p < PAGES; p++) ghost_pos_q[p] <= 3'(PAGES - 1 - p);
      end else begin
        if (u_heap.pop_fire && u_heap.stack_pop_page < PAGES) begin
          ghost_line_q[u_heap.stack_pop_page] <= 2'(u_heap.u_log.head_line_q[u_heap.append_log]);
          ghost_slot_q[u_heap.stack_pop_page] <= u_heap.u_log.head_off_q[u_heap.append_log];
        end
        if (u_heap.push_fire && !u_heap.pop_fire && u_heap.push_page < PAGES) begin
          ghost_pos_q[u_heap.push_page] <= 3'(u_heap.u_stack.free_count_q);
        end
      end
    end
  end

  // Views of the design state
  logic                                           heap_ready;
  logic                                           heap_init;
  logic [           2:0]                          mem_pos;
  logic [           7:0][      PAGE_W-1:0]        stack_entry;
  logic [    LOGS-1:0][LOG_LINES-1:0][LINE_SLOTS-1:0][PAGE_W-1:0] log_entry;
  logic [    LOGS-1:0][LOG_LINES-1:0][LINE_SLOTS-1:0]             log_live;
  logic [    LOGS-1:0][           4:0]            head_lines;
  logic [    LOGS-1:0][           4:0]            head_index;
  logic [           4:0]                          slot_index;
  logic [    LOGS-1:0][           4:0]            low_index;
  logic [    LOGS-1:0][           4:0]            live_count;
  logic [           5:0]                          live_total;
  logic [           1:0]                          free_log;
  logic                                           consuming;
  logic [           3:0]                          held_total;
  write_track_t [WRITE_TRACK-1:0]                          write_entry;
  read_track_t  [ READ_TRACK-1:0]                          read_entry;
  logic [           3:0]                          lines_writing;
  logic [           3:0]                          stack_writes;
  logic [           1:0]                          stack_reads;
  logic [           1:0]                          log_reads;
  logic [           1:0]                          slice_count;
  logic [           1:0][      PAGE_W-1:0]        slice_page;
  logic [           1:0][           1:0]          slice_log;
  logic [     PAGES-1:0]                          in_slice;

  // Write tracker slot i entries past the read pointer
  function automatic logic [3:0] write_slot(logic [3:0] ptr, logic [3:0] i);
    logic [4:0] sum;
    sum = 5'(ptr) + 5'(i);
    write_slot = (sum >= 5'(WRITE_TRACK)) ? 4'(sum - 5'(WRITE_TRACK)) : 4'(sum);
  endfunction

  function automatic logic [4:0] rel_line(logic [LINE_POS_W-1:0] line, logic [LINE_POS_W-1:0] base);
    rel_line = (line >= base) ? 5'(line - base) : 5'(line + LOG_LINES - base);
  endfunction

  // Lines from the base of a log to a position with its lap bit, 0 to
  // 2 * LOG_LINES - 1
  function automatic logic [4:0] lap_line(logic [LINE_POS_W-1:0] line, logic lap,
                                          logic [LINE_POS_W-1:0] base, logic base_lap);
    lap_line = rel_line(line, base);
    if ((lap != base_lap) != (line < base)) lap_line = lap_line + 5'(LOG_LINES);
  endfunction

  always_comb begin
    heap_ready = (u_heap.state_q == HEAP_READY);
    heap_init  = (u_heap.state_q == HEAP_INIT);
    mem_pos    = 3'(u_heap.u_stack.mem_lines_q) << 2;

    // Stack position q, in memory below the last spilled line
    for (int q = 0; q < 8; q++) begin
      stack_entry[q] = (q < int'(mem_pos)) ? PAGE_W'(mem_q[q]) : u_heap.u_stack.cache_q[q];
    end

    // Log slots, in the line buffer while the line is open or being written
    free_log  = u_heap.u_log.flog;
    consuming = (u_heap.u_log.fs_q == FREE_RUN) || (u_heap.u_log.fs_q == FREE_DRAIN);
    live_total = '0;
    for (int log = 0; log < LOGS; log++) begin
      head_lines[log] = lap_line(u_heap.u_log.head_line_q[log], u_heap.u_log.head_lap_q[log],
                                 u_heap.u_log.base_line_q[log], u_heap.u_log.base_lap_q[log]);
      head_index[log] = 5'(head_lines[log] * LINE_SLOTS) + 5'(u_heap.u_log.head_off_q[log]);
      low_index[log] = 5'(u_heap.u_log.base_off_q[log]);
      if (consuming && free_log == 2'(log)
          && 5'(u_heap.u_log.cons_cnt_q * LINE_SLOTS) + 5'(u_heap.u_log.cons_off_q) > low_index[log]) begin
        low_index[log] = 5'(u_heap.u_log.cons_cnt_q * LINE_SLOTS) + 5'(u_heap.u_log.cons_off_q);
      end
      live_count[log] = head_index[log] - low_index[log];
      live_total = live_total + 6'(live_count[log]);
      for (int line = 0; line < LOG_LINES; line++) begin
        for (int slot = 0; slot < LINE_SLOTS; slot++) begin
          // A head line that has come round to its base line holds the
          // new lap below the head offset in the buffer and the old lap
          // above it in memory
          if ((LINE_POS_W'(line) == u_heap.u_log.head_line_q[log]
               && 2'(slot) < u_heap.u_log.head_off_q[log])
              || ((u_heap.u_log.busy_q[log][line%2] || u_heap.u_log.wreq_q[log][line%2])
                  && u_heap.u_log.wline_q[log*2+line%2] == LINE_POS_W'(line))) begin
            log_entry[log][line][slot] = u_heap.u_log.buf_q[log*8+(line%2)*4+slot];
          end else begin
            log_entry[log][line][slot] = PAGE_W'(mem_q[log_word(log)+line*4+slot]);
          end
          slot_index = 5'(rel_line(LINE_POS_W'(line), u_heap.u_log.base_line_q[log]) * LINE_SLOTS)
                     + 5'(slot);
          log_live[log][line][slot] =
              (slot_index >= low_index[log] && slot_index < head_index[log])
              || (slot_index + 5'(LOG_LINES * LINE_SLOTS) >= low_index[log]
                  && slot_index + 5'(LOG_LINES * LINE_SLOTS) < head_index[log]);
        end
      end
    end

    held_total = '0;
    for (int p = 0; p < PAGES; p++) held_total = held_total + 4'(u_heap.u_fprops.held_q[p]);

    // Freed pages in the slice between the log and the stack, oldest first
    slice_count = u_heap.u_slice.count_q;
    in_slice    = '0;
    for (int i = 0; i < 2; i++) begin
      slice_page[i] = u_heap.u_slice.mem_q[u_heap.u_slice.rd_ptr_q ^ 1'(i)][PAGE_W-1:0];
      slice_log[i]  = u_heap.u_slice.mem_q[u_heap.u_slice.rd_ptr_q ^ 1'(i)][PAGE_W+:2];
      for (int p = 0; p < PAGES; p++) begin
        if (i < int'(slice_count) && slice_page[i] == PAGE_W'(p)) in_slice[p] = 1'b1;
      end
    end

    // Writes and reads in flight, oldest first
    lines_writing = '0;
    for (int log = 0; log < LOGS; log++) begin
      for (int half = 0; half < 2; half++) begin
        lines_writing = lines_writing + 4'(u_heap.u_log.busy_q[log][half] && !u_heap.u_log.wreq_q[log][half]);
      end
    end
    stack_writes = '0;
    for (int i = 0; i < WRITE_TRACK; i++) begin
      write_entry[i] = u_heap.u_axi.u_wr_track.mem_q[write_slot(u_heap.u_axi.u_wr_track.rd_ptr_q, 4'(i))];
      if (i < int'(u_heap.u_axi.u_wr_track.count_q) && !write_entry[i].src) begin
        stack_writes = stack_writes + 1'b1;
      end
    end
    stack_reads = '0;
    log_reads   = '0;
    for (int i = 0; i < READ_TRACK; i++) begin
      read_entry[i] = u_heap.u_axi.u_rd_track.mem_q[u_heap.u_axi.u_rd_track.rd_ptr_q ^ 1'(i)];
      if (i < int'(u_heap.u_axi.u_rd_track.count_q)) begin
        if (read_entry[i].src) log_reads = log_reads + 1'b1;
        else stack_reads = stack_reads + 1'b1;
      end
    end
  end

  // Byte address of a log line
  function automatic logic [ADDR_W-1:0] line_addr(int log, logic [LINE_POS_W-1:0] line);
    line_addr = ADDR_W'(log_word(log) * 4) + ADDR_W'(line) * 16;
  endfunction

  always @(*) begin
    // First clock after reset, every unit idle
    if (rst_n && cycle_q == 4'd1) begin
      assert (u_heap.state_q == 3'd0);
      assert (!u_heap.init_pend_q && !u_heap.rebuild_pend_q);
      assert (u_heap.u_log.fs_q == FREE_IDLE);
      assert (u_heap.u_log.busy_q == '0 && u_heap.u_log.wreq_q == '0);
      assert (u_heap.u_stack.state_q == STACK_IDLE);
      assert (!u_heap.u_stack.fill_q && u_heap.u_stack.spills_q == '0);
      assert (!u_heap.u_axi.ar_busy_q && !u_heap.u_axi.wr_busy_q);
      assert (u_heap.u_axi.u_wr_track.count_q == '0 && u_heap.u_axi.u_rd_track.count_q == '0);
      assert (wq_count_q == '0 && rq_count_q == '0);
    end

    if (rst_n && cycle_q > 4'd1) begin
      // Harness memory and FIFO bookkeeping
      assert (u_heap.state_q <= 3'd4);
      assert (wq_count_q <= 2'd2);
      assert (rq_count_q <= 2'd2);
      assert (errors_q <= 2'(ERR_MAX));
      assert (u_heap.u_axi.u_wr_track.count_q <= WRITE_TRACK);
      assert (u_heap.u_axi.u_wr_track.rd_ptr_q < WRITE_TRACK);
      assert (write_slot(u_heap.u_axi.u_wr_track.rd_ptr_q, u_heap.u_axi.u_wr_track.count_q)
              == u_heap.u_axi.u_wr_track.wr_ptr_q);
      if (u_heap.u_axi.u_wr_track.count_q != '0) begin
        assert (u_heap.u_axi.u_wr_track.head_q == write_entry[0]);
      end
      assert (u_heap.u_axi.u_rd_track.count_q <= READ_TRACK);
      assert (u_heap.u_axi.u_rd_track.rd_ptr_q < READ_TRACK);
      assert (u_heap.u_axi.u_rd_track.wr_ptr_q
              == u_heap.u_axi.u_rd_track.rd_ptr_q ^ u_heap.u_axi.u_rd_track.count_q[0]);
      if (u_heap.u_axi.u_rd_track.count_q != '0) begin
        assert (u_heap.u_axi.u_rd_track.head_q == read_entry[0]);
      end

      // Every write taken is accepted by the memory or waits whole in the
      // write register, and every read taken is accepted or waits in the
      // address register
      assert (int'(u_heap.u_axi.u_wr_track.count_q) == int'(wq_count_q)
              + int'(u_heap.u_axi.wr_busy_q));
      if (u_heap.u_axi.wr_busy_q) begin
        assert (!u_heap.u_axi.aw_done_q && !u_heap.u_axi.w_done_q);
        assert (u_heap.u_axi.beat_q == '0);
        assert (u_heap.u_axi.wr_addr_q == write_entry[int'(wq_count_q)].addr);
      end
      assert (int'(u_heap.u_axi.u_rd_track.count_q) == int'(rq_count_q)
              + int'(u_heap.u_axi.ar_busy_q));
      for (int i = 0; i < 2; i++) begin
        if (i < int'(rq_count_q)) assert (read_entry[i].addr[7:0] == rq_addr_q[i]);
      end
      if (u_heap.u_axi.ar_busy_q) begin
        assert (u_heap.u_axi.ar_addr_q == read_entry[int'(rq_count_q)].addr);
      end
      assert (u_heap.u_axi.r_bad_q == 1'b0);

      // Freed-page slice pointers and head copy
      assert (slice_count <= 2'd2);
      assert (u_heap.u_slice.wr_ptr_q == (u_heap.u_slice.rd_ptr_q ^ slice_count[0]));
      if (slice_count != '0) begin
        assert (u_heap.u_slice.head_q == u_heap.u_slice.mem_q[u_heap.u_slice.rd_ptr_q]);
      end

      // Heap of the initialization, in the stack and in the properties
      assert (u_heap.u_fprops.init_seen_q == u_heap.init_pend_q);
      if (u_heap.state_q != 3'd0) begin
        assert (u_heap.u_stack.pages_q == 21'(PAGES));
        assert (u_heap.u_stack.base_q == STACK_BASE);
        assert (u_heap.u_fprops.heap_pages_q == 21'(PAGES));
      end

      // Log bases and the log read engine's own FIFO
      for (int log = 0; log < LOGS; log++) begin
        assert (u_heap.u_log.base_addr_q[log] == line_addr(log, '0));
      end
      assert (u_heap.u_log.u_beats.count_q <= 1);
      assert (int'(u_heap.u_log.inflight_q) + int'(u_heap.u_log.u_beats.count_q) <= 1);
      assert (32'(u_heap.u_log.inflight_q) == 32'(log_reads));
    end

    // -------------------------------------------------------------------------
    // Heap being initialized
    // -------------------------------------------------------------------------
    if (rst_n && cycle_q > 4'd1 && heap_init) begin
      assert (u_heap.u_fprops.held_q == '0);
      assert (u_heap.u_fprops.held_count_q == '0);
      assert (!u_heap.u_fprops.free_busy_q);
      assert (u_heap.u_log.fs_q == FREE_IDLE);
      assert (u_heap.u_log.busy_q == '0);
      assert (u_heap.u_log.wreq_q == '0);
      assert (u_heap.u_log.head_line_q == '0);
      assert (u_heap.u_log.head_off_q == '0);
      assert (u_heap.u_log.base_line_q == '0);
      assert (u_heap.u_log.base_off_q == '0);
      assert (u_heap.u_log.head_lap_q == '0);
      assert (u_heap.u_log.base_lap_q == '0);
      assert (u_heap.u_log.u_beats.count_q == '0);
      assert (slice_count == '0);
      assert (u_heap.u_axi.u_rd_track.count_q == '0);
      assert (!u_heap.u_axi.ar_busy_q);
      assert (u_heap.u_stack.spills_q == '0);
      assert (u_heap.u_stack.clean_q == '0);
      assert (!u_heap.u_stack.fill_q);
      assert (u_heap.u_stack.spill_line_q == u_heap.u_stack.mem_lines_q);
      assert (u_heap.u_stack.state_q != 2'd3);
      for (int p = 0; p < PAGES; p++) assert (ghost_pos_q[p] == 3'(PAGES - 1 - p));

      // The one whole line of the stack, pages 5 to 2, and pages 1 and 0 in
      // the cache
      assert (u_heap.u_axi.u_wr_track.count_q <= 1);
      if (u_heap.u_axi.u_wr_track.count_q != '0) begin
        assert (write_entry[0].src == 1'b0);
        assert (write_entry[0].addr == '0);
      end
      assert (32'(u_heap.u_stack.init_out_q) == 32'(u_heap.u_axi.u_wr_track.count_q));
      if (u_heap.u_stack.state_q == STACK_INIT_LINES) begin
        assert (u_heap.u_stack.free_count_q == '0);
        assert (u_heap.u_stack.mem_lines_q == '0);
        assert (u_heap.u_stack.init_line_q <= 1);
        assert (u_heap.u_stack.init_top_q == (u_heap.u_stack.init_line_q == '0 ? 21'd5 : 21'd1));
        if (u_heap.u_stack.init_line_q == '0) assert (u_heap.u_axi.u_wr_track.count_q == '0);
      end else begin
        assert (u_heap.u_stack.cache_q[4] == PAGE_W'(1));
        assert (u_heap.u_stack.cache_q[5] == PAGE_W'(0));
      end
      if (u_heap.u_stack.state_q == STACK_INIT_WAIT) begin
        assert (u_heap.u_stack.free_count_q == '0);
        assert (u_heap.u_stack.mem_lines_q == '0);
        assert (u_heap.u_stack.init_line_q == 1);
      end
      if (u_heap.u_stack.state_q == STACK_IDLE) begin
        assert (u_heap.u_stack.free_count_q == 21'(PAGES));
        assert (u_heap.u_stack.mem_lines_q == 1);
        assert (u_heap.u_axi.u_wr_track.count_q == '0);
      end
      if (u_heap.u_stack.state_q != STACK_INIT_LINES || u_heap.u_stack.init_line_q == 1) begin
        if (u_heap.u_axi.wr_busy_q) begin
          for (int slot = 0; slot < LINE_SLOTS; slot++) begin
            assert (u_heap.u_axi.wr_line_q[slot*32+:4] == 4'(PAGES - 1 - slot));
          end
        end else if (!u_heap.init_failed_q
                     && (u_heap.u_axi.u_wr_track.count_q == '0 || wq_resp_q[0] == RESP_OKAY)) begin
          for (int slot = 0; slot < LINE_SLOTS; slot++) begin
            assert (mem_q[slot] == 4'(PAGES - 1 - slot));
          end
        end
      end
    end

    // -------------------------------------------------------------------------
    // Heap running
    // -------------------------------------------------------------------------
    if (rst_n && cycle_q > 4'd1 && heap_ready) begin
      // Free stack
      assert (u_heap.u_stack.state_q == STACK_IDLE);

      // At 6 pages only line 0 can spill, so at most one spill is in flight,
      // and only while no line is in memory
      assert (u_heap.u_stack.spills_q <= 1);
      assert (u_heap.u_stack.clean_q <= u_heap.u_stack.spills_q);
      assert (u_heap.u_stack.spill_line_q == u_heap.u_stack.mem_lines_q + u_heap.u_stack.spills_q);
      assert (32'(stack_writes) == 32'(u_heap.u_stack.spills_q));
      if (u_heap.u_stack.spills_q != '0) begin
        assert (u_heap.u_stack.mem_lines_q == '0);
        assert (!u_heap.u_stack.fill_q);
      end

      // A grant from line 0 makes its spill stale, so a clean one leaves the
      // line whole in the cache
      if (u_heap.u_stack.clean_q != '0) begin
        assert (u_heap.u_stack.free_count_q >= 21'(LINE_SLOTS));
      end
      assert (u_heap.u_stack.init_out_q == '0);
      assert (u_heap.u_stack.free_count_q <= 21'(PAGES));
      assert (u_heap.u_stack.mem_lines_q <= 1);
      assert (21'(mem_pos) <= u_heap.u_stack.free_count_q);
      assert (32'(stack_reads) == 32'(u_heap.u_stack.fill_q));
      if (u_heap.u_stack.fill_q) begin
        assert (u_heap.u_stack.mem_lines_q == 1);
        assert (u_heap.u_stack.fill_beat_q == '0);
        assert (u_heap.u_stack.fill_ok_q);
      end
      for (int i = 0; i < READ_TRACK; i++) begin
        if (i < int'(u_heap.u_axi.u_rd_track.count_q) && !read_entry[i].src) begin
          assert (read_entry[i].addr == '0);
        end
      end

      // Every free page at one stack position, and every position holding a
      // free page
      assert (held_total == u_heap.u_fprops.held_count_q);
      assert (u_heap.u_stack.free_count_q + 21'(u_heap.u_fprops.held_count_q) == 21'(PAGES));
      for (int p = 0; p < PAGES; p++) begin
        if (!u_heap.u_fprops.held_q[p]) begin
          assert (21'(ghost_pos_q[p]) < u_heap.u_stack.free_count_q);
          assert (stack_entry[ghost_pos_q[p]] == PAGE_W'(p));
        end
      end
      for (int q = 0; q < PAGES; q++) begin
        if (21'(q) < u_heap.u_stack.free_count_q) begin
          assert (stack_entry[q] < PAGE_W'(PAGES));
          if (stack_entry[q] < PAGE_W'(PAGES)) begin
            assert (!u_heap.u_fprops.held_q[stack_entry[q]]);
            assert (ghost_pos_q[stack_entry[q]] == 3'(q));
          end
        end
      end

      // Every held page in one live slot of its own log or in the slice, and
      // every live slot holding a page of that log
      assert (live_total + 6'(slice_count) == 6'(u_heap.u_fprops.held_count_q));
      for (int p = 0; p < PAGES; p++) begin
        if (u_heap.u_fprops.held_q[p] && !in_slice[p]) begin
          assert (ghost_line_q[p] < 2'(LOG_LINES));
          if (ghost_line_q[p] < 2'(LOG_LINES)) begin
          assert (log_live[u_heap.u_fprops.log_q[p]][ghost_line_q[p]][ghost_slot_q[p]]);
          assert (log_entry[u_heap.u_fprops.log_q[p]][ghost_line_q[p]][ghost_slot_q[p]]
                  == PAGE_W'(p));
          end
        end
      end
      for (int log = 0; log < LOGS; log++) begin
        assert (low_index[log] <= head_index[log]);
        for (int line = 0; line < LOG_LINES; line++) begin
          for (int slot = 0; slot < LINE_SLOTS; slot++) begin
            if (log_live[log][line][slot]) begin
              assert (log_entry[log][line][slot] < PAGE_W'(PAGES));
              if (log_entry[log][line][slot] < PAGE_W'(PAGES)) begin
              assert (u_heap.u_fprops.held_q[log_entry[log][line][slot]]);
              assert (u_heap.u_fprops.log_q[log_entry[log][line][slot]] == 2'(log));
              assert (ghost_line_q[log_entry[log][line][slot]] == 2'(line));
              assert (ghost_slot_q[log_entry[log][line][slot]] == 2'(slot));
              assert (!in_slice[log_entry[log][line][slot]]);
              end
            end
          end
        end
      end

      // Slice entries, each a distinct held page of the log being freed. The
      // slice empties before a log is finished, so it is empty while no log
      // is being read.
      if (!consuming) assert (slice_count == '0);
      if (slice_count == 2'd2) assert (slice_page[0] != slice_page[1]);
      for (int i = 0; i < 2; i++) begin
        if (i < int'(slice_count)) begin
          assert (slice_page[i] < PAGE_W'(PAGES));
          assert (slice_log[i] == free_log);
          if (slice_page[i] < PAGE_W'(PAGES)) begin
            assert (u_heap.u_fprops.held_q[slice_page[i]]);
            assert (u_heap.u_fprops.log_q[slice_page[i]] == slice_log[i]);
          end
        end
      end

      // Log rings and line buffers
      for (int log = 0; log < LOGS; log++) begin
        assert (u_heap.u_log.head_line_q[log] < LOG_LINES);
        assert (u_heap.u_log.base_line_q[log] < LOG_LINES);
        if (u_heap.u_log.head_off_q[log] != '0) begin
          assert (u_heap.u_log.wline_q[log*2+int'(u_heap.u_log.head_line_q[log][0])]
                  == u_heap.u_log.head_line_q[log]);
        end
        if (u_heap.u_log.busy_q[log][u_heap.u_log.head_line_q[log][0]]) begin
          assert (u_heap.u_log.head_off_q[log] == '0);
        end
        for (int half = 0; half < 2; half++) begin
          if (u_heap.u_log.wreq_q[log][half]) assert (u_heap.u_log.busy_q[log][half]);
          if (u_heap.u_log.busy_q[log][half]) begin
            assert (u_heap.u_log.wline_q[log*2+half] < LOG_LINES);
            assert (u_heap.u_log.wline_q[log*2+half][0] == half[0]);
            assert (rel_line(u_heap.u_log.wline_q[log*2+half], u_heap.u_log.base_line_q[log])
                    < head_lines[log]);
          end
        end
      end

      // Log line writes in flight, each for a line still marked busy, with
      // the line's own pages once accepted without error
      assert (32'(lines_writing) + 32'(stack_writes) == 32'(u_heap.u_axi.u_wr_track.count_q));
      for (int i = 0; i < 3; i++) begin
        // A spill of line 0 that is still clean carries the cached line
        if (i < int'(u_heap.u_axi.u_wr_track.count_q) && !write_entry[i].src) begin
          assert (write_entry[i].addr == '0);
          if (u_heap.u_stack.clean_q != '0) begin
            for (int slot = 0; slot < LINE_SLOTS; slot++) begin
              if (i < int'(wq_count_q) && wq_resp_q[i] == RESP_OKAY) begin
                assert (mem_q[slot] == 4'(u_heap.u_stack.cache_q[slot]));
              end
              if (i == int'(wq_count_q)) begin
                assert (u_heap.u_axi.wr_line_q[slot*32+:4] == 4'(u_heap.u_stack.cache_q[slot]));
              end
            end
          end
        end
        if (i < int'(u_heap.u_axi.u_wr_track.count_q) && write_entry[i].src) begin
          assert (u_heap.u_log.busy_q[write_entry[i].log][write_entry[i].half]);
          assert (!u_heap.u_log.wreq_q[write_entry[i].log][write_entry[i].half]);
          assert (write_entry[i].addr == line_addr(int'(write_entry[i].log),
                  u_heap.u_log.wline_q[{write_entry[i].log, write_entry[i].half}]));
          for (int j = 0; j < i; j++) begin
            if (write_entry[j].src) assert ({write_entry[j].log, write_entry[j].half} != {write_entry[i].log, write_entry[i].half});
          end
          if (i < int'(wq_count_q) && wq_resp_q[i] == RESP_OKAY) begin
            for (int slot = 0; slot < LINE_SLOTS; slot++) begin
              assert (mem_q[log_word(int'(write_entry[i].log))
                            + int'(u_heap.u_log.wline_q[{write_entry[i].log, write_entry[i].half}]) * 4 + slot]
                      == u_heap.u_log.buf_q[{{write_entry[i].log, write_entry[i].half}, 2'(slot)}][3:0]);
            end
          end
          if (i == int'(wq_count_q)) begin
            for (int slot = 0; slot < LINE_SLOTS; slot++) begin
              assert (u_heap.u_axi.wr_line_q[slot*32+:4]
                      == u_heap.u_log.buf_q[{{write_entry[i].log, write_entry[i].half}, 2'(slot)}][3:0]);
            end
          end
        end
      end

      // Free engine, against the request the properties recorded
      assert (u_heap.u_fprops.free_busy_q == (u_heap.u_log.fs_q != FREE_IDLE));
      if (u_heap.u_log.fs_q != FREE_IDLE) begin
        assert (u_heap.u_fprops.free_q == u_heap.u_log.req_q);
        if (u_heap.u_log.second_q) begin
          assert (u_heap.u_log.req_q.kind == FREE_CONTEXT);
          assert (u_heap.u_log.head_line_q[{u_heap.u_log.req_q.ctx, 1'b0}] == '0);
          assert (u_heap.u_log.head_off_q[{u_heap.u_log.req_q.ctx, 1'b0}] == '0);
          assert (u_heap.u_log.base_line_q[{u_heap.u_log.req_q.ctx, 1'b0}] == '0);
          assert (u_heap.u_log.base_off_q[{u_heap.u_log.req_q.ctx, 1'b0}] == '0);
          assert (!u_heap.u_log.head_lap_q[{u_heap.u_log.req_q.ctx, 1'b0}]);
          assert (!u_heap.u_log.base_lap_q[{u_heap.u_log.req_q.ctx, 1'b0}]);
        end
      end
      if (!consuming) begin
        assert (u_heap.u_log.inflight_q == '0);
        assert (u_heap.u_log.u_beats.count_q == '0);
      end
      if (consuming) begin
        assert (u_heap.u_log.busy_q[free_log] == '0);
        assert (u_heap.u_log.wreq_q[free_log] == '0);
        assert (u_heap.u_log.mem_total_q == LINE_POS_W'(head_lines[free_log]));
        assert (u_heap.u_log.cons_cnt_q <= u_heap.u_log.mem_total_q);
        assert (u_heap.u_log.issued_q <= u_heap.u_log.mem_total_q);
        assert (u_heap.u_log.cons_cnt_q <= u_heap.u_log.issued_q);
        assert (u_heap.u_log.cons_line_q < LOG_LINES);
        assert (u_heap.u_log.rd_line_q < LOG_LINES);
        assert (lap_line(u_heap.u_log.cons_line_q, u_heap.u_log.cons_lap_q,
                         u_heap.u_log.base_line_q[free_log], u_heap.u_log.base_lap_q[free_log])
                == 5'(u_heap.u_log.cons_cnt_q));
        assert (5'(rel_line(u_heap.u_log.rd_line_q, u_heap.u_log.base_line_q[free_log]))
                == 5'(u_heap.u_log.issued_q % LOG_LINES));
        assert (u_heap.u_log.rd_addr_q == line_addr(int'(free_log), u_heap.u_log.rd_line_q));
        if (u_heap.u_log.cons_cnt_q == u_heap.u_log.mem_total_q) begin
          assert (u_heap.u_log.cons_off_q <= u_heap.u_log.head_off_q[free_log]);
        end
        assert (int'(u_heap.u_log.issued_q) - int'(u_heap.u_log.cons_cnt_q)
                >= int'(u_heap.u_log.inflight_q) + int'(u_heap.u_log.u_beats.count_q));
        assert (int'(u_heap.u_log.issued_q) - int'(u_heap.u_log.cons_cnt_q) <= 1);
        if (u_heap.u_log.fs_q == FREE_RUN) begin
          assert (int'(u_heap.u_log.issued_q) - int'(u_heap.u_log.cons_cnt_q)
                  == int'(u_heap.u_log.inflight_q) + int'(u_heap.u_log.u_beats.count_q));
        end
        if (u_heap.u_log.fs_q == FREE_DRAIN) begin
          assert (u_heap.u_log.req_q.kind == FREE_VERTEX_TO);
          assert (5'(u_heap.u_log.cons_cnt_q * LINE_SLOTS) + 5'(u_heap.u_log.cons_off_q)
                  >= 5'(u_heap.u_log.base_off_q[free_log]));
          assert (low_index[free_log] < head_index[free_log]);
          assert (u_heap.u_log.stop_line_q == u_heap.u_log.cons_line_q);
          assert (u_heap.u_log.stop_off_q == u_heap.u_log.cons_off_q);
          assert (u_heap.u_log.stop_lap_q == u_heap.u_log.cons_lap_q);
        end

        // A line read in flight or waiting is the line being consumed
        for (int i = 0; i < READ_TRACK; i++) begin
          if (i < int'(u_heap.u_axi.u_rd_track.count_q) && read_entry[i].src) begin
            assert (read_entry[i].addr == line_addr(int'(free_log), u_heap.u_log.cons_line_q));
          end
        end
        if (u_heap.u_log.u_beats.count_q != '0) begin
          for (int slot = 0; slot < LINE_SLOTS; slot++) begin
            assert (u_heap.u_log.u_beats.head_q[slot*32+:32]
                    == 32'(mem_q[log_word(int'(free_log)) + int'(u_heap.u_log.cons_line_q) * 4 + slot]));
          end
        end
      end
    end
  end

endmodule
