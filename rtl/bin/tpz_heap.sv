// =============================================================================
// tpz_heap.sv : page heap, free stack, page logs and page port
// =============================================================================
`include "tpz_assert.svh"

module tpz_heap
  import tpz_pkg::*;
#(
    parameter int unsigned LINE_PAGES   = 16,
    parameter int unsigned CACHE_LINES  = 8,
    parameter int unsigned SPILL_MAX    = 4,
    // Cached pages below which a stack line is filled
    parameter int unsigned FILL_BELOW   = LINE_PAGES * CACHE_LINES / 4,
    parameter int unsigned LOG_READS    = 4,
    parameter int unsigned WINDOW_DEPTH = 256
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  heap_cfg_t                                heap_cfg_i,
    input  ctx_cfg_t    [NUM_CTX-1:0]                ctx_cfg_i,
    input  logic                                     init_i,
    output logic                                     ready_o,
    output logic                                     faulted_o,
    output logic        [   PAGE_W:0]                free_count_o,
    output logic        [NUM_CTX-1:0][     PAGE_W:0] list_pages_o,
    output logic        [NUM_CTX-1:0][     PAGE_W:0] vertex_pages_o,
    // Page port
    input  logic                                     page_req_valid_i,
    output logic                                     page_req_ready_o,
    input  page_req_t                                page_req_i,
    output logic                                     page_rsp_valid_o,
    input  logic                                     page_rsp_ready_i,
    output page_rsp_t                                page_rsp_o,
    // Contexts
    input  logic        [NUM_CTX-1:0]                ctx_bound_i,
    input  logic        [NUM_CTX-1:0][PASS_ID_W-1:0] ctx_pass_i,
    input  logic        [NUM_CTX-1:0]                ctx_hold_i,
    input  logic        [NUM_CTX-1:0]                ctx_abort_i,
    input  logic        [NUM_CTX-1:0]                ctx_port_open_i,
    input  logic        [NUM_CTX-1:0]                ctx_port_wait_i,
    input  logic        [  CTX_W-1:0]                bin_ctx_i,
    input  logic                                     oldest_valid_i,
    input  logic                                     oldest_eop_i,
    input  logic        [ ADDR_W-1:0]                oldest_attr_i,
    // Watermarks
    input  logic                                     low_mark_off_i,
    output logic        [NUM_CTX-1:0]                overflow_o,
    output logic                                     resume_ok_o,
    // List pages
    input  logic                                     lpage_req_i,
    input  logic        [  CTX_W-1:0]                lpage_ctx_i,
    output logic                                     lpage_gnt_o,
    output logic                                     lpage_fail_o,
    output logic        [ PAGE_W-1:0]                lpage_o,
    // Freeing and rebuild
    input  logic                                     free_valid_i,
    output logic                                     free_ready_o,
    input  free_req_t                                free_i,
    output logic                                     free_done_o,
    input  logic                                     rebuild_i,
    output logic                                     heap_error_o,
    // Memory
    output axi_hp_req_t                              axi_req_o,
    input  axi_hp_rsp_t                              axi_rsp_i,
    output err_report_t                              err_o
);

  localparam int unsigned LINE_W = LINE_PAGES * 32;
  localparam int unsigned NUM_LOGS = NUM_CTX * 2;
  localparam int unsigned LOG_W = $clog2(NUM_LOGS);
  localparam int unsigned WIN_W = $clog2(WINDOW_DEPTH + 1);
  localparam int unsigned PAGE_SHIFT = 12;

  typedef enum logic [2:0] {
    HS_OFF,
    HS_INIT,
    HS_READY,
    HS_ERROR,
    HS_FAULT
  } heap_state_e;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // The heap registers are copied into flops at the unit's input, so that no
  // configuration port feeds the page accounting, the watermark compares or
  // the address adds in the clock it arrives. Software writes them in APB
  // transfers ahead of the one that starts the initialization, so the copy is
  // current when the heap starts.
  heap_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= heap_cfg_i;
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  heap_state_e state_d, state_q;
  logic init_pend_d, init_pend_q;
  logic rebuild_pend_d, rebuild_pend_q;
  logic init_failed_d, init_failed_q;
  logic err_flag_d, err_flag_q;
  logic                 clear;
  logic                 stack_start;
  logic                 stack_halt;
  logic                 log_halt;
  logic                 running;

  logic                 stack_init_busy;
  logic [     PAGE_W:0] heap_pages;
  logic                 stack_can_pop;
  logic [   PAGE_W-1:0] stack_pop_page;
  logic                 stack_can_push;
  logic [     PAGE_W:0] free_count;
  logic                 stack_wr_valid;
  logic [   ADDR_W-1:0] stack_wr_addr;
  logic [   LINE_W-1:0] stack_wr_data;
  logic                 stack_rd_valid;
  logic [   ADDR_W-1:0] stack_rd_addr;

  logic [ NUM_LOGS-1:0] can_append;
  logic                 append;
  logic [    LOG_W-1:0] append_log;
  logic                 free_busy;
  logic [    CTX_W-1:0] free_ctx;
  logic                 free_vertex_all;
  logic                 log_push_valid;
  logic                 log_push_ready;
  logic [   PAGE_W-1:0] log_push_page;
  logic [    LOG_W-1:0] log_push_log;
  logic                 slice_idle;
  logic                 push_valid;
  logic                 push_ready;
  logic [   PAGE_W-1:0] push_page;
  logic [    LOG_W-1:0] push_log;
  logic                 log_wr_valid;
  logic [   ADDR_W-1:0] log_wr_addr;
  logic [   LINE_W-1:0] log_wr_data;
  logic [      LOG_W:0] log_wr_tag;
  logic                 log_rd_valid;
  logic [   ADDR_W-1:0] log_rd_addr;

  logic [          1:0] wr_ready;
  logic [          1:0] wr_resp_valid;
  logic                 wr_resp_ok;
  logic [      LOG_W:0] wr_resp_tag;
  logic [          1:0] rd_ready;
  logic [          1:0] rd_beat_valid;
  logic [HP_DATA_W-1:0] rd_beat_data;
  logic                 rd_beat_last;
  logic                 rd_beat_ok;
  logic                 axi_idle;
  logic                 bus_error;

  assign running = (state_q == HS_READY) && !init_pend_q;
  assign stack_halt = (state_q == HS_ERROR) || (state_q == HS_FAULT) || init_pend_q
                   || (state_q == HS_OFF);
  assign log_halt = !running;

  // ---------------------------------------------------------------------------
  // Initialization, errors and rebuild
  // ---------------------------------------------------------------------------
  // Every transfer in flight is drained before the stack is written again, so
  // no late response can land in a rebuilt heap.
  always_comb begin
    state_d        = state_q;
    init_pend_d    = init_pend_q || init_i;
    rebuild_pend_d = rebuild_pend_q || (rebuild_i && (state_q == HS_ERROR));
    init_failed_d  = init_failed_q;
    err_flag_d     = err_flag_q || bus_error;
    clear          = 1'b0;
    stack_start    = 1'b0;

    case (state_q)
      HS_INIT: begin
        if (bus_error) begin
          init_failed_d = 1'b1;
        end
        if (!stack_init_busy && !stack_start) begin
          if (init_failed_d) begin
            state_d = HS_FAULT;
          end else begin
            state_d    = HS_READY;
            err_flag_d = 1'b0;
          end
        end
      end
      HS_READY: begin
        if (bus_error) begin
          state_d = HS_ERROR;
        end
      end
      default: ;
    endcase

    if ((init_pend_q || (rebuild_pend_q && state_q == HS_ERROR)) && axi_idle
        && (state_q != HS_INIT)) begin
      clear          = 1'b1;
      stack_start    = 1'b1;
      init_pend_d    = 1'b0;
      rebuild_pend_d = 1'b0;
      init_failed_d  = 1'b0;
      state_d        = HS_INIT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= HS_OFF;
      init_pend_q    <= 1'b0;
      rebuild_pend_q <= 1'b0;
      init_failed_q  <= 1'b0;
      err_flag_q     <= 1'b0;
    end else begin
      state_q        <= state_d;
      init_pend_q    <= init_pend_d;
      rebuild_pend_q <= rebuild_pend_d;
      init_failed_q  <= init_failed_d;
      err_flag_q     <= err_flag_d;
    end
  end

  assign ready_o      = running;
  assign faulted_o    = (state_q == HS_FAULT);
  assign heap_error_o = err_flag_q;

  // ---------------------------------------------------------------------------
  // Page port input buffer
  // ---------------------------------------------------------------------------
  // Requests are taken into a two-entry buffer, so the port's ready depends
  // on no input. The grant rules below apply to the request at the buffer
  // head. Only a request of the binning pass before its marker waits there.
  // Any other request that cannot be granted is answered PAGE_RETRY at once,
  // because its cap or binding can only be lifted by the binning pass, whose
  // requests would queue behind it.
  logic            alive_q;
  logic            preq_ready;
  logic            preq_valid;
  page_req_t       preq;
  logic            preq_pop;
  logic      [1:0] preq_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign page_req_ready_o = alive_q && preq_ready;

  logic unused_count;
  assign unused_count = ^preq_count;

  tpz_fifo #(
      .WIDTH($bits(page_req_t)),
      .DEPTH(2)
  ) u_page_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (page_req_valid_i && page_req_ready_o),
      .in_ready_o (preq_ready),
      .in_data_i  (page_req_i),
      .out_valid_o(preq_valid),
      .out_ready_i(preq_pop),
      .out_data_o (preq),
      .count_o    (preq_count)
  );

  // ---------------------------------------------------------------------------
  // Page port context lookup
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] pass_match;
  logic               req_found;
  logic [  CTX_W-1:0] req_ctx;

  always_comb begin
    req_found = 1'b0;
    req_ctx   = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      pass_match[ctx] = ctx_bound_i[ctx] && (ctx_pass_i[ctx] == preq.pass);
      if (pass_match[ctx]) begin
        req_found = 1'b1;
        req_ctx   = CTX_W'(ctx);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vertex cap
  // ---------------------------------------------------------------------------
  logic                          target_valid_q;
  logic [  CTX_W-1:0]            target_ctx_q;
  logic [ PAGE_W-1:0]            target_page_q;
  logic [NUM_CTX-1:0][WIN_W-1:0] window_ahead;
  logic [NUM_CTX-1:0]            window_full;
  logic [NUM_CTX-1:0]            window_clear;
  logic [NUM_CTX-1:0]            window_push;
  logic [NUM_CTX-1:0]            ctx_binning;
  logic [NUM_CTX-1:0]            ctx_holds_triangle;
  logic [NUM_CTX-1:0]            window_below_cap;
  logic [NUM_CTX-1:0]            window_at_cap;
  logic [NUM_CTX-1:0]            count_at_cap;
  logic [NUM_CTX-1:0]            ctx_cap_ok;
  logic [NUM_CTX-1:0]            ctx_open;
  logic [NUM_CTX-1:0]            ctx_room;
  logic [NUM_CTX-1:0]            ctx_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_valid_q <= 1'b0;
      target_ctx_q   <= '0;
      target_page_q  <= '0;
    end else begin
      target_valid_q <= oldest_valid_i && !oldest_eop_i;
      target_ctx_q <= bin_ctx_i;
      target_page_q  <= PAGE_W'((oldest_attr_i >> PAGE_SHIFT)
                                - (cfg_q.heap_base >> PAGE_SHIFT));
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_window
    assign window_clear[ctx] = clear || (free_vertex_all && (free_ctx == CTX_W'(ctx)));

    tpz_heap_window #(
        .DEPTH(WINDOW_DEPTH)
    ) u_window (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (window_clear[ctx]),
        .push_i        (window_push[ctx]),
        .push_page_i   (stack_pop_page),
        .full_o        (window_full[ctx]),
        .target_valid_i(target_valid_q && (target_ctx_q == CTX_W'(ctx))),
        .target_page_i (target_page_q),
        .ahead_o       (window_ahead[ctx])
    );
  end

  // Vertex grant conditions of each context
  // They are formed for both contexts ahead of the pass lookup, which settles
  // late, so the lookup only selects one. The cap compares come from
  // registers, and the binning context only selects among them.
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_cap
    assign window_below_cap[ctx] = (PAGE_W + 1)'(window_ahead[ctx])
                                 < (PAGE_W + 1)'(cfg_q.vertex_cap);
    assign window_at_cap[ctx]    = (PAGE_W + 1)'(window_ahead[ctx])
                                 <= (PAGE_W + 1)'(cfg_q.vertex_cap);
    assign count_at_cap[ctx] = vertex_pages_o[ctx] <= (PAGE_W + 1)'(cfg_q.vertex_cap);

    // Every vertex page of a bound context that is not binning counts as
    // ahead. With no triangle in the replay buffer the next triangle has no
    // record yet, and one more page is allowed for it. The window follows the
    // anchor a few clocks late, which can only overcount.
    assign ctx_binning[ctx] = (CTX_W'(ctx) == bin_ctx_i);
    assign ctx_holds_triangle[ctx] = ctx_binning[ctx] && oldest_valid_i && !oldest_eop_i;
    assign ctx_cap_ok[ctx]         = !ctx_binning[ctx]        ? count_at_cap[ctx]
                                   : ctx_holds_triangle[ctx]  ? window_below_cap[ctx]
                                   :                            window_at_cap[ctx];

    assign ctx_open[ctx] = running && ctx_port_open_i[ctx] && !ctx_hold_i[ctx] && ctx_cap_ok[ctx];
    assign ctx_room[ctx] = !(free_busy && free_ctx == CTX_W'(ctx)) && can_append[{CTX_W'(ctx), 1'b1}]
                        && !window_full[ctx];
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  logic                         pop_avail;
  logic                         stack_empty;
  logic                         lp_pending_q;
  logic                         lp_grant;
  logic                         lp_fail;
  logic                         pp_grant;
  logic                         pp_abort;
  logic                         pp_retry;
  logic                         pp_take;
  logic                         pop_fire;
  logic                         push_fire;
  logic [NUM_CTX-1:0]           empty_set;
  logic [NUM_CTX-1:0]           empty_q;
  logic [NUM_CTX-1:0][PAGE_W:0] list_pages_q;
  logic [NUM_CTX-1:0][PAGE_W:0] list_up_q;
  logic [NUM_CTX-1:0][PAGE_W:0] list_down_q;
  logic [NUM_CTX-1:0][PAGE_W:0] vertex_pages_q;
  logic [NUM_CTX-1:0][PAGE_W:0] vertex_up_q;
  logic [NUM_CTX-1:0][PAGE_W:0] vertex_down_q;
  logic [NUM_CTX-1:0]           list_inc;
  logic [NUM_CTX-1:0]           list_dec;
  logic [NUM_CTX-1:0]           vertex_inc;
  logic [NUM_CTX-1:0]           vertex_dec;
  logic                         rsp_free;

  assign pop_avail   = stack_can_pop || push_valid;
  assign stack_empty = (free_count == '0) && !push_valid;
  assign rsp_free    = !page_rsp_valid_o || page_rsp_ready_i;

  // Retry of a context whose requests do not wait
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_retry
    assign ctx_retry[ctx] = !ctx_port_wait_i[ctx] && !(ctx_open[ctx] && !stack_empty);
  end

  always_comb begin
    lp_grant  = 1'b0;
    lp_fail   = 1'b0;
    pp_grant  = 1'b0;
    pp_abort  = 1'b0;
    pp_retry  = 1'b0;
    empty_set = '0;

    // List pages first, they are rare and stall binning
    if (lpage_req_i && !lp_pending_q) begin
      if (!running || ctx_abort_i[lpage_ctx_i]) begin
        lp_fail = 1'b1;
      end else if (stack_empty) begin
        lp_fail                = 1'b1;
        empty_set[lpage_ctx_i] = 1'b1;
      end else if (!(free_busy && free_ctx == lpage_ctx_i) && can_append[{lpage_ctx_i, 1'b0}]
                   && pop_avail) begin
        lp_grant = 1'b1;
      end
    end

    if (preq_valid && rsp_free) begin
      if (!req_found) begin
        pp_retry = 1'b1;
      end else if (ctx_abort_i[req_ctx]) begin
        pp_abort = 1'b1;
      end else if (ctx_retry[req_ctx]) begin
        pp_retry = 1'b1;
      end else if (ctx_open[req_ctx]) begin
        if (stack_empty) begin
          empty_set[req_ctx] = 1'b1;
        end else if (!lp_grant && ctx_room[req_ctx] && pop_avail) begin
          pp_grant = 1'b1;
        end
      end
    end
  end

  assign pp_take    = pp_grant || pp_abort || pp_retry;
  assign preq_pop   = pp_take;
  assign pop_fire   = lp_grant || pp_grant;
  assign push_ready = stack_can_push || pop_fire;
  assign push_fire  = push_valid && push_ready;

  // A pop and a push in one clock hand the freed page straight to the
  // requester. A vertex grant always pushes when push_valid is high, so the
  // response page is chosen by push_valid, which settles before the grant.
  logic [PAGE_W-1:0] stack_top_page;
  logic [PAGE_W-1:0] rsp_page;

  assign stack_pop_page = (pop_fire && push_fire) ? push_page : stack_top_page;
  assign rsp_page       = push_valid ? push_page : stack_top_page;

  // Response address of both candidate pages
  // The sum is formed for the log page and for the stack page, and push_valid
  // only selects one. The page numbers arrive late from the log and the stack
  // cache, so each sum is split into halves whose carries are selected, and
  // the base above the page number is incremented ahead from the
  // configuration.
  localparam int unsigned PAGE_ADDR_W = ADDR_W - PAGE_SHIFT;
  localparam int unsigned LOW_W = PAGE_W / 2;
  localparam int unsigned HIGH_W = PAGE_W - LOW_W;
  localparam int unsigned TOP_W = PAGE_ADDR_W - PAGE_W;

  logic [PAGE_ADDR_W-1:0] base_page;
  logic [      TOP_W-1:0] base_top_next;
  logic [PAGE_ADDR_W-1:0] push_page_addr;
  logic [PAGE_ADDR_W-1:0] top_page_addr;

  assign base_page     = cfg_q.heap_base[ADDR_W-1:PAGE_SHIFT];
  assign base_top_next = base_page[PAGE_ADDR_W-1:PAGE_W] + 1'b1;

  function automatic logic [PAGE_ADDR_W-1:0] page_address(
      logic [PAGE_ADDR_W-1:0] base, logic [TOP_W-1:0] top_next, logic [PAGE_W-1:0] page);
    logic [ LOW_W:0] low;
    logic [HIGH_W:0] high_no_carry;
    logic [HIGH_W:0] high_carry;
    logic [HIGH_W:0] high;

    low = (LOW_W + 1)'(base[LOW_W-1:0]) + (LOW_W + 1)'(page[LOW_W-1:0]);
    high_no_carry = (HIGH_W + 1)'(base[PAGE_W-1:LOW_W]) + (HIGH_W + 1)'(page[PAGE_W-1:LOW_W]);
    high_carry = (HIGH_W + 1)'(base[PAGE_W-1:LOW_W]) + (HIGH_W + 1)'(page[PAGE_W-1:LOW_W]) + 1'b1;
    high = low[LOW_W] ? high_carry : high_no_carry;
    page_address = {
      high[HIGH_W] ? top_next : base[PAGE_ADDR_W-1:PAGE_W], high[HIGH_W-1:0], low[LOW_W-1:0]
    };
  endfunction

  assign push_page_addr = page_address(base_page, base_top_next, push_page);
  assign top_page_addr  = page_address(base_page, base_top_next, stack_top_page);

  // Log append
  assign append         = pop_fire;
  assign append_log     = lp_grant ? {lpage_ctx_i, 1'b0} : {req_ctx, 1'b1};

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_push
    assign window_push[ctx] = pp_grant && (req_ctx == CTX_W'(ctx));
  end

  // Responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_pending_q     <= 1'b0;
      lpage_gnt_o      <= 1'b0;
      lpage_fail_o     <= 1'b0;
      lpage_o          <= '0;
      page_rsp_valid_o <= 1'b0;
      page_rsp_o       <= '0;
    end else begin
      // The requester drops lpage_req one clock after the answer
      lp_pending_q <= lp_grant || lp_fail;
      lpage_gnt_o  <= lp_grant;
      lpage_fail_o <= lp_fail;
      if (lp_grant) begin
        lpage_o <= stack_pop_page;
      end
      if (pp_take) begin
        page_rsp_valid_o <= 1'b1;
        page_rsp_o.status <= pp_abort ? PAGE_ABORTED : pp_retry ? PAGE_RETRY : PAGE_OK;
        page_rsp_o.addr   <= !pp_grant ? '0 :
            {push_valid ? push_page_addr : top_page_addr, PAGE_SHIFT'(0)};
      end else if (page_rsp_ready_i) begin
        page_rsp_valid_o <= 1'b0;
      end
    end
  end

  // Accounting
  // Each page count keeps its value plus one and minus one in registers. The
  // grant and push decode settles late in the clock, so it only selects among
  // the three and no adder follows it.
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_count
    assign list_inc[ctx]   = lp_grant && (lpage_ctx_i == CTX_W'(ctx));
    assign list_dec[ctx]   = push_fire && (push_log == {CTX_W'(ctx), 1'b0});
    assign vertex_inc[ctx] = pp_grant && (req_ctx == CTX_W'(ctx));
    assign vertex_dec[ctx] = push_fire && (push_log == {CTX_W'(ctx), 1'b1});

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        list_pages_q[ctx]   <= '0;
        list_up_q[ctx]      <= (PAGE_W + 1)'(1);
        list_down_q[ctx]    <= '1;
        vertex_pages_q[ctx] <= '0;
        vertex_up_q[ctx]    <= (PAGE_W + 1)'(1);
        vertex_down_q[ctx]  <= '1;
      end else if (clear) begin
        list_pages_q[ctx]   <= '0;
        list_up_q[ctx]      <= (PAGE_W + 1)'(1);
        list_down_q[ctx]    <= '1;
        vertex_pages_q[ctx] <= '0;
        vertex_up_q[ctx]    <= (PAGE_W + 1)'(1);
        vertex_down_q[ctx]  <= '1;
      end else begin
        if (list_inc[ctx] && !list_dec[ctx]) begin
          list_pages_q[ctx] <= list_up_q[ctx];
          list_up_q[ctx]    <= list_up_q[ctx] + 1'b1;
          list_down_q[ctx]  <= list_pages_q[ctx];
        end else if (list_dec[ctx] && !list_inc[ctx]) begin
          list_pages_q[ctx] <= list_down_q[ctx];
          list_up_q[ctx]    <= list_pages_q[ctx];
          list_down_q[ctx]  <= list_down_q[ctx] - 1'b1;
        end
        if (vertex_inc[ctx] && !vertex_dec[ctx]) begin
          vertex_pages_q[ctx] <= vertex_up_q[ctx];
          vertex_up_q[ctx]    <= vertex_up_q[ctx] + 1'b1;
          vertex_down_q[ctx]  <= vertex_pages_q[ctx];
        end else if (vertex_dec[ctx] && !vertex_inc[ctx]) begin
          vertex_pages_q[ctx] <= vertex_down_q[ctx];
          vertex_up_q[ctx]    <= vertex_pages_q[ctx];
          vertex_down_q[ctx]  <= vertex_down_q[ctx] - 1'b1;
        end
      end
    end
  end

  // An empty stack is remembered until pages are next freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= '0;
    end else if (clear) begin
      empty_q <= '0;
    end else begin
      empty_q <= push_fire ? '0 : (empty_q | empty_set);
    end
  end

  assign list_pages_o   = list_pages_q;
  assign vertex_pages_o = vertex_pages_q;
  assign free_count_o   = free_count;

  // ---------------------------------------------------------------------------
  // Watermarks
  // ---------------------------------------------------------------------------
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_overflow
    assign overflow_o[ctx] = (!low_mark_off_i && (free_count < cfg_q.low_mark))
                          || empty_q[ctx];
  end
  assign resume_ok_o  = (free_count >= cfg_q.resume_mark);

  // ---------------------------------------------------------------------------
  // Freed-page slice
  // ---------------------------------------------------------------------------
  // Pages read back from a log wait here before the stack, the page counts
  // and the grant bypass take them, so the log's entry select ends at a
  // register. A page in the slice is still held and still counted in its
  // log's page count. Nothing leaves the slice while the heap is halted, and
  // the rebuild empties it with the rest of the heap.
  typedef struct packed {
    logic [LOG_W-1:0]  log;
    logic [PAGE_W-1:0] page;
  } freed_page_t;

  freed_page_t       slice_in;
  freed_page_t       slice_out;
  logic              slice_valid;
  logic        [1:0] slice_count;

  assign slice_in = '{log: log_push_log, page: log_push_page};

  tpz_fifo #(
      .WIDTH($bits(freed_page_t)),
      .DEPTH(2)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (log_push_valid),
      .in_ready_o (log_push_ready),
      .in_data_i  (slice_in),
      .out_valid_o(slice_valid),
      .out_ready_i(push_fire),
      .out_data_o (slice_out),
      .count_o    (slice_count)
  );

  assign push_valid = slice_valid && running;
  assign push_page  = slice_out.page;
  assign push_log   = slice_out.log;
  assign slice_idle = (slice_count == '0);

  // ---------------------------------------------------------------------------
  // Submodules
  // ---------------------------------------------------------------------------
  assign free_ready_o = running && !free_busy;

  tpz_heap_stack #(
      .LINE_PAGES (LINE_PAGES),
      .CACHE_LINES(CACHE_LINES),
      .SPILL_MAX  (SPILL_MAX),
      .FILL_BELOW (FILL_BELOW)
  ) u_stack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stack_base_i   (cfg_q.stack_base),
      .heap_pages_i   (cfg_q.heap_pages),
      .heap_pages_o   (heap_pages),
      .start_i        (stack_start),
      .adopt_i        (init_pend_q),
      .halt_i         (stack_halt),
      .init_busy_o    (stack_init_busy),
      .pop_i          (pop_fire),
      .can_pop_o      (stack_can_pop),
      .top_page_o     (stack_top_page),
      .push_i         (push_fire),
      .can_push_o     (stack_can_push),
      .push_page_i    (push_page),
      .free_count_o   (free_count),
      .wr_valid_o     (stack_wr_valid),
      .wr_ready_i     (wr_ready[0]),
      .wr_addr_o      (stack_wr_addr),
      .wr_data_o      (stack_wr_data),
      .wr_resp_valid_i(wr_resp_valid[0]),
      .wr_resp_ok_i   (wr_resp_ok),
      .rd_valid_o     (stack_rd_valid),
      .rd_ready_i     (rd_ready[0]),
      .rd_addr_o      (stack_rd_addr),
      .rd_beat_valid_i(rd_beat_valid[0]),
      .rd_beat_data_i (rd_beat_data),
      .rd_beat_last_i (rd_beat_last),
      .rd_beat_ok_i   (rd_beat_ok)
  );

  tpz_heap_log #(
      .LINE_PAGES(LINE_PAGES),
      .LOG_READS (LOG_READS)
  ) u_log (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctx_cfg_i        (ctx_cfg_i),
      .heap_pages_i     (heap_pages),
      .clear_i          (clear),
      .halt_i           (log_halt),
      .append_i         (append),
      .append_log_i     (append_log),
      .append_page_i    (stack_pop_page),
      .can_append_o     (can_append),
      .free_start_i     (free_valid_i && free_ready_o),
      .free_i           (free_i),
      .free_busy_o      (free_busy),
      .free_ctx_o       (free_ctx),
      .free_done_o      (free_done_o),
      .free_vertex_all_o(free_vertex_all),
      .push_valid_o     (log_push_valid),
      .push_ready_i     (log_push_ready),
      .push_page_o      (log_push_page),
      .push_log_o       (log_push_log),
      .push_idle_i      (slice_idle),
      .wr_valid_o       (log_wr_valid),
      .wr_ready_i       (wr_ready[1]),
      .wr_addr_o        (log_wr_addr),
      .wr_data_o        (log_wr_data),
      .wr_tag_o         (log_wr_tag),
      .wr_resp_valid_i  (wr_resp_valid[1]),
      .wr_resp_tag_i    (wr_resp_tag),
      .rd_valid_o       (log_rd_valid),
      .rd_ready_i       (rd_ready[1]),
      .rd_addr_o        (log_rd_addr),
      .rd_beat_valid_i  (rd_beat_valid[1]),
      .rd_beat_data_i   (rd_beat_data),
      .rd_beat_last_i   (rd_beat_last)
  );

  tpz_heap_axi #(
      .LINE_PAGES(LINE_PAGES),
      .WR_MAX    (SPILL_MAX + NUM_LOGS * 2),
      .RD_MAX    (LOG_READS + 1),
      .SRC_TAG_W (LOG_W + 1)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     ({log_wr_valid, stack_wr_valid}),
      .wr_ready_o     (wr_ready),
      .wr_addr_i      ('{stack_wr_addr, log_wr_addr}),
      .wr_data_i      ('{stack_wr_data, log_wr_data}),
      .wr_tag_i       (log_wr_tag),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_ok_o   (wr_resp_ok),
      .wr_resp_tag_o  (wr_resp_tag),
      .rd_valid_i     ({log_rd_valid, stack_rd_valid}),
      .rd_ready_o     (rd_ready),
      .rd_addr_i      ('{stack_rd_addr, log_rd_addr}),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_data_o (rd_beat_data),
      .rd_beat_last_o (rd_beat_last),
      .rd_beat_ok_o   (rd_beat_ok),
      .idle_o         (axi_idle),
      .error_o        (bus_error),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .err_o          (err_o)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_heap_one_pass_ctx, $onehot0(pass_match))
  `TPZ_ASSERT(a_heap_one_pop, !(lp_grant && pp_grant))
  `TPZ_ASSERT(a_heap_pop_avail, pop_fire |-> pop_avail)
  `TPZ_ASSERT(a_heap_page_range, pop_fire |-> (PAGE_W + 1)'(stack_pop_page) < heap_pages)
  `TPZ_ASSERT(a_heap_no_grant_held, pp_grant |-> !ctx_hold_i[req_ctx])
  `TPZ_ASSERT(a_heap_one_answer, $onehot0({pp_grant, pp_abort, pp_retry}))
  `TPZ_ASSERT(a_heap_unbound_retry, preq_valid && rsp_free && !req_found |-> pp_retry)
  `TPZ_ASSERT(a_heap_held_binning, preq_valid && rsp_free && !pp_take |->
              ctx_port_wait_i[req_ctx] || lp_grant || !ctx_room[req_ctx] || !pop_avail)
  `TPZ_ASSERT(a_heap_grant_open, pp_grant |-> ctx_port_open_i[req_ctx])
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_cap_checks
    `TPZ_ASSERT(a_heap_window_cap, $stable(cfg_q.vertex_cap) |->
                (WIN_W + 1)'(window_ahead[ctx]) <= (WIN_W + 1)'(cfg_q.vertex_cap) + 1'b1)
  end
  `TPZ_ASSERT(a_heap_rsp_page, pp_grant |-> rsp_page == stack_pop_page)
  `TPZ_ASSERT(a_heap_slice_at_rest, !free_busy |-> slice_idle)
  `TPZ_ASSERT(a_heap_slice_one_log,
              slice_valid && free_busy |-> slice_out.log[LOG_W-1:1] == free_ctx)
  `TPZ_ASSERT(a_heap_lpage_answer, lpage_gnt_o |-> !lpage_fail_o)
  `TPZ_ASSERT(a_heap_no_free_done_error, (state_q inside {HS_ERROR, HS_FAULT}) |-> !free_done_o)
  `TPZ_ASSERT(
      a_heap_count_total,
      running && axi_idle && !free_busy |-> free_count + list_pages_q[0] + list_pages_q[1] + vertex_pages_q[0] + vertex_pages_q[1] == heap_pages)
  `TPZ_ASSERT_HANDSHAKE(a_heap_rsp_hold, page_rsp_valid_o, page_rsp_ready_i, page_rsp_o)
  `TPZ_ASSERT(a_heap_rsp_addr, pp_grant |=> page_rsp_o.addr ==
              {cfg_q.heap_base[ADDR_W-1:PAGE_SHIFT] + PAGE_ADDR_W'($past(rsp_page)),
               PAGE_SHIFT'(0)})

`ifndef SYNTHESIS
  // Reference vertex cap of the request, as first written after the lookup
  logic [PAGE_W:0] req_ahead_ref;
  logic            req_holds_triangle_ref;
  logic            cap_ok_ref;

  assign req_ahead_ref = (req_ctx == bin_ctx_i) ? (PAGE_W + 1)'(window_ahead[req_ctx])
                                                : vertex_pages_o[req_ctx];
  assign req_holds_triangle_ref = (req_ctx == bin_ctx_i) && oldest_valid_i && !oldest_eop_i;
  assign cap_ok_ref = req_holds_triangle_ref
      ? (req_ahead_ref < (PAGE_W + 1)'(cfg_q.vertex_cap))
      : (req_ahead_ref <= (PAGE_W + 1)'(cfg_q.vertex_cap));

  `TPZ_ASSERT(a_heap_cap_ref, preq_valid && req_found |-> ctx_cap_ok[req_ctx] == cap_ok_ref)
  `TPZ_ASSERT(a_heap_grant_ref, preq_valid && req_found |->
              ctx_open[req_ctx] == (running && ctx_port_open_i[req_ctx] && !ctx_hold_i[req_ctx]
                                    && cap_ok_ref)
              && ctx_room[req_ctx] == (!(free_busy && free_ctx == req_ctx)
                                       && can_append[{req_ctx, 1'b1}] && !window_full[req_ctx]))

  // Reference page counts, one adder each, as the counts were first written
  logic [NUM_CTX-1:0][PAGE_W:0] list_pages_ref_q;
  logic [NUM_CTX-1:0][PAGE_W:0] vertex_pages_ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_pages_ref_q   <= '0;
      vertex_pages_ref_q <= '0;
    end else if (clear) begin
      list_pages_ref_q   <= '0;
      vertex_pages_ref_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        list_pages_ref_q[ctx] <= list_pages_ref_q[ctx]
            + (PAGE_W + 1)'(lp_grant && lpage_ctx_i == CTX_W'(ctx))
            - (PAGE_W + 1)'(push_fire && push_log == {CTX_W'(ctx), 1'b0});
        vertex_pages_ref_q[ctx] <= vertex_pages_ref_q[ctx]
            + (PAGE_W + 1)'(pp_grant && req_ctx == CTX_W'(ctx))
            - (PAGE_W + 1)'(push_fire && push_log == {CTX_W'(ctx), 1'b1});
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_count_checks
    `TPZ_ASSERT(a_heap_list_ref, list_pages_q[ctx] == list_pages_ref_q[ctx])
    `TPZ_ASSERT(a_heap_vertex_ref, vertex_pages_q[ctx] == vertex_pages_ref_q[ctx])
    `TPZ_ASSERT(a_heap_list_near, list_up_q[ctx] == list_pages_q[ctx] + 1'b1
                                  && list_down_q[ctx] == list_pages_q[ctx] - 1'b1)
    `TPZ_ASSERT(a_heap_vertex_near, vertex_up_q[ctx] == vertex_pages_q[ctx] + 1'b1
                                    && vertex_down_q[ctx] == vertex_pages_q[ctx] - 1'b1)
  end
`endif
  `TPZ_ASSERT_KNOWN(a_heap_rsp_known, page_rsp_o, page_rsp_valid_o)
  `TPZ_ASSERT_KNOWN(a_heap_ctrl_known, {ready_o, faulted_o, heap_error_o, free_done_o, lpage_gnt_o,
                                        lpage_fail_o, page_req_ready_o})

endmodule
