// =============================================================================
// tpz_heap_log.sv : per-context page logs and the free engine
// =============================================================================
`include "tpz_assert.svh"

module tpz_heap_log
  import tpz_pkg::*;
#(
    parameter  int unsigned LINE_PAGES = 16,
    parameter  int unsigned LOG_READS  = 4,
    localparam int unsigned LINE_W     = LINE_PAGES * 32,
    localparam int unsigned NUM_LOGS   = NUM_CTX * 2,
    localparam int unsigned LOG_W      = $clog2(NUM_LOGS)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  ctx_cfg_t  [  NUM_CTX-1:0] ctx_cfg_i,
    input  logic      [     PAGE_W:0] heap_pages_i,
    input  logic                      clear_i,
    input  logic                      halt_i,
    // Appending grants, log index {ctx, vertex}
    input  logic                      append_i,
    input  logic      [    LOG_W-1:0] append_log_i,
    input  logic      [   PAGE_W-1:0] append_page_i,
    output logic      [ NUM_LOGS-1:0] can_append_o,
    // Free requests
    input  logic                      free_start_i,
    input  free_req_t                 free_i,
    output logic                      free_busy_o,
    output logic      [    CTX_W-1:0] free_ctx_o,
    output logic                      free_done_o,
    output logic                      free_vertex_all_o,
    output logic                      push_valid_o,
    input  logic                      push_ready_i,
    output logic      [   PAGE_W-1:0] push_page_o,
    output logic      [    LOG_W-1:0] push_log_o,
    input  logic                      push_idle_i,
    // Line writes
    output logic                      wr_valid_o,
    input  logic                      wr_ready_i,
    output logic      [   ADDR_W-1:0] wr_addr_o,
    output logic      [   LINE_W-1:0] wr_data_o,
    output logic      [      LOG_W:0] wr_tag_o,
    input  logic                      wr_resp_valid_i,
    input  logic      [      LOG_W:0] wr_resp_tag_i,
    // Line reads
    output logic                      rd_valid_o,
    input  logic                      rd_ready_i,
    output logic      [   ADDR_W-1:0] rd_addr_o,
    input  logic                      rd_beat_valid_i,
    input  logic      [HP_DATA_W-1:0] rd_beat_data_i,
    input  logic                      rd_beat_last_i
);

  localparam int unsigned LINE_LOG = $clog2(LINE_PAGES);
  localparam int unsigned LPOS_W = PAGE_W + 1 - LINE_LOG;
  localparam int unsigned BEAT_PAGES = HP_DATA_W / 32;
  localparam int unsigned BEAT_LOG = $clog2(BEAT_PAGES);
  localparam int unsigned BEATS = (LINE_W + HP_DATA_W - 1) / HP_DATA_W;
  localparam int unsigned FIFO_DEPTH = LOG_READS * BEATS;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned READ_W = $clog2(LOG_READS + 1);

  typedef enum logic [1:0] {
    FS_IDLE,
    FS_WAIT,
    FS_RUN,
    FS_DRAIN
  } free_state_e;

  // ---------------------------------------------------------------------------
  // Log state
  // ---------------------------------------------------------------------------
  // Line buffers are indexed flat as {log, half, slot}
  localparam int unsigned BUF_W = LOG_W + 1 + LINE_LOG;

  logic [NUM_LOGS*2*LINE_PAGES-1:0][PAGE_W-1:0] buf_q;
  logic [NUM_LOGS-1:0][1:0] busy_d, busy_q;
  logic [NUM_LOGS-1:0][1:0] wreq_d, wreq_q;
  logic [NUM_LOGS*2-1:0][LPOS_W-1:0] wline_q;
  logic [NUM_LOGS-1:0][LPOS_W-1:0] head_line_d, head_line_q;
  logic [NUM_LOGS-1:0][LINE_LOG-1:0] head_off_d, head_off_q;
  logic [NUM_LOGS-1:0] head_lap_d, head_lap_q;
  logic [NUM_LOGS-1:0][LPOS_W-1:0] base_line_d, base_line_q;
  logic [NUM_LOGS-1:0][LINE_LOG-1:0] base_off_d, base_off_q;
  logic [NUM_LOGS-1:0] base_lap_d, base_lap_q;

  // Ring of whole lines in the log region
  // A lap bit beside each line position tells a ring whose head has come
  // round to its base line from an empty one. A log never holds more live
  // entries than the heap has pages, so the head never writes over a live
  // entry of its base line.
  logic [LPOS_W-1:0] log_lines;
  assign log_lines = LPOS_W'((heap_pages_i + PAGE_W'(LINE_PAGES - 1)) >> LINE_LOG);

  function automatic logic last_line(logic [LPOS_W-1:0] line, logic [LPOS_W-1:0] lines);
    last_line = (line + 1'b1 == lines);
  endfunction

  function automatic logic [LPOS_W-1:0] next_line(logic [LPOS_W-1:0] line,
                                                  logic [LPOS_W-1:0] lines);
    next_line = last_line(line, lines) ? '0 : line + 1'b1;
  endfunction

  function automatic logic [ADDR_W-1:0] log_base(ctx_cfg_t [NUM_CTX-1:0] cfg,
                                                 logic [LOG_W-1:0] log);
    log_base = log[0] ? cfg[log[LOG_W-1:1]].vertex_log_base : cfg[log[LOG_W-1:1]].list_log_base;
  endfunction

  // Log bases, one register each. The context registers arrive late in the
  // clock, and the log addresses add a line offset to them, so the bases are
  // taken from a copy one clock old. Software writes a context only while it
  // is unbound, long before its logs are next written or read.
  logic [NUM_LOGS-1:0][ADDR_W-1:0] base_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_addr_q <= '0;
    end else begin
      for (int unsigned log = 0; log < NUM_LOGS; log++) begin
        base_addr_q[log] <= log_base(ctx_cfg_i, LOG_W'(log));
      end
    end
  end

  // Next head line of every log, formed from registers ahead of the append
  // select, because the log index of an append settles late in the grant
  logic [NUM_LOGS-1:0][LPOS_W-1:0] head_next;
  logic [NUM_LOGS-1:0]             head_wraps;

  for (genvar log = 0; log < NUM_LOGS; log++) begin : g_can_append
    assign can_append_o[log] = !busy_q[log][head_line_q[log][0]];
    assign head_next[log]    = next_line(head_line_q[log], log_lines);
    assign head_wraps[log]   = last_line(head_line_q[log], log_lines);
  end

  // ---------------------------------------------------------------------------
  // Line writes
  // ---------------------------------------------------------------------------
  logic             wr_found;
  logic [LOG_W-1:0] wr_log;
  logic             wr_buf;

  always_comb begin
    wr_found = 1'b0;
    wr_log   = '0;
    wr_buf   = 1'b0;
    for (int log = NUM_LOGS - 1; log >= 0; log--) begin
      for (int half = 1; half >= 0; half--) begin
        if (wreq_q[log][half]) begin
          wr_found = 1'b1;
          wr_log   = LOG_W'(log);
          wr_buf   = half[0];
        end
      end
    end
  end

  assign wr_valid_o = wr_found && !halt_i;
  assign wr_addr_o = base_addr_q[wr_log]
                   + (ADDR_W'(wline_q[{wr_log, wr_buf}]) << (LINE_LOG + 2));
  assign wr_tag_o = {wr_log, wr_buf};

  always_comb begin
    wr_data_o = '0;
    for (int unsigned slot = 0; slot < LINE_PAGES; slot++) begin
      wr_data_o[slot*32+:PAGE_W] = buf_q[BUF_W'({wr_log, wr_buf, LINE_LOG'(slot)})];
    end
  end

  // ---------------------------------------------------------------------------
  // Free engine
  // ---------------------------------------------------------------------------
  free_state_e fs_d, fs_q;
  free_req_t req_d, req_q;
  logic second_d, second_q;
  logic [LOG_W-1:0] flog;
  logic [LPOS_W-1:0] mem_total_d, mem_total_q;
  logic [LPOS_W-1:0] issued_d, issued_q;
  logic [LPOS_W-1:0] rd_line_d, rd_line_q;
  logic [LPOS_W-1:0] cons_cnt_d, cons_cnt_q;
  logic [LPOS_W-1:0] cons_line_d, cons_line_q;
  logic [LINE_LOG-1:0] cons_off_d, cons_off_q;
  logic cons_lap_d, cons_lap_q;
  logic [LPOS_W-1:0] stop_line_d, stop_line_q;
  logic [LINE_LOG-1:0] stop_off_d, stop_off_q;
  logic stop_lap_d, stop_lap_q;
  logic [READ_W-1:0] inflight_d, inflight_q;

  logic                  fifo_in_ready;
  logic                  fifo_out_valid;
  logic                  fifo_pop;
  logic [ HP_DATA_W-1:0] fifo_out_data;
  logic [FIFO_CNT_W-1:0] fifo_count;

  logic                  entry_valid;
  logic [    PAGE_W-1:0] entry_page;
  logic                  entry_skip;
  logic                  entry_mem;
  logic                  entry_advance;
  logic                  log_finished;
  logic                  keep_hit;
  logic                  vertex_to;
  logic                  rd_issue;
  logic                  finish_log;

  assign vertex_to = (req_q.kind == FREE_VERTEX_TO);
  // The list log goes first when a request frees both
  assign flog = {
    req_q.ctx, (req_q.kind != FREE_LIST_ALL) && !(req_q.kind == FREE_CONTEXT && !second_q)
  };

  assign free_busy_o = (fs_q != FS_IDLE);
  assign free_ctx_o = req_q.ctx;

  // Current entry
  always_comb begin
    entry_mem   = (cons_cnt_q != mem_total_q);
    entry_valid = 1'b0;
    entry_page  = '0;
    entry_skip  = 1'b0;
    if (entry_mem) begin
      entry_valid = fifo_out_valid;
      entry_page  = fifo_out_data[32*BEAT_LOG'(cons_off_q)+:PAGE_W];
      entry_skip  = (cons_cnt_q == '0) && (cons_off_q < base_off_q[flog]);
    end else if (cons_off_q != head_off_q[flog]) begin
      entry_valid = 1'b1;
      entry_page  = buf_q[{flog, head_line_q[flog][0], cons_off_q}];
      entry_skip  = (mem_total_q == '0) && (cons_off_q < base_off_q[flog]);
    end
  end

  assign log_finished = !entry_mem && (cons_off_q == head_off_q[flog]);
  assign keep_hit = vertex_to && !entry_skip && (entry_page == req_q.keep_page);
  assign push_valid_o = (fs_q == FS_RUN) && !halt_i && entry_valid && !entry_skip && !keep_hit;
  assign push_page_o = entry_page;
  assign push_log_o = flog;
  assign entry_advance = (fs_q == FS_RUN) && !halt_i && entry_valid && !keep_hit
                      && (entry_skip || push_ready_i);
  assign fifo_pop      = ((fs_q == FS_DRAIN) && fifo_out_valid)
                      || (entry_advance && entry_mem
                          && ((cons_off_q[BEAT_LOG-1:0] == BEAT_LOG'(BEAT_PAGES - 1))
                              || (cons_off_q == LINE_LOG'(LINE_PAGES - 1))));

  // The read address is kept in a register beside its line, so that no
  // adder follows the read arbitration
  logic [ADDR_W-1:0] rd_addr_d, rd_addr_q;

  assign rd_issue   = (fs_q == FS_RUN) && !halt_i && (issued_q != mem_total_q)
                   && (32'(fifo_count) + (32'(inflight_q) + 1) * BEATS <= FIFO_DEPTH);
  assign rd_valid_o = rd_issue;
  assign rd_addr_o = rd_addr_q;

  // A halted engine never finishes, so a free cut short by a heap error is
  // never reported done. A log is also finished only once the freed-page
  // slice after it is empty, so that free_done follows the last push onto the
  // stack and the slice never holds pages of two logs.
  assign finish_log = ((fs_q == FS_RUN) && !halt_i && push_idle_i && log_finished)
                   || ((fs_q == FS_DRAIN) && !halt_i && push_idle_i && (inflight_q == '0)
                       && !fifo_out_valid);

  tpz_fifo #(
      .WIDTH(HP_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (rd_beat_valid_i),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (rd_beat_data_i),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out_data),
      .count_o    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [LPOS_W-1:0] span;

    busy_d            = busy_q;
    wreq_d            = wreq_q;
    head_line_d       = head_line_q;
    head_off_d        = head_off_q;
    head_lap_d        = head_lap_q;
    base_line_d       = base_line_q;
    base_off_d        = base_off_q;
    base_lap_d        = base_lap_q;
    fs_d              = fs_q;
    req_d             = req_q;
    second_d          = second_q;
    mem_total_d       = mem_total_q;
    issued_d          = issued_q;
    rd_line_d         = rd_line_q;
    cons_cnt_d        = cons_cnt_q;
    cons_line_d       = cons_line_q;
    cons_off_d        = cons_off_q;
    cons_lap_d        = cons_lap_q;
    stop_line_d       = stop_line_q;
    stop_off_d        = stop_off_q;
    stop_lap_d        = stop_lap_q;
    inflight_d        = inflight_q;
    rd_addr_d         = rd_addr_q;
    free_done_o       = 1'b0;
    free_vertex_all_o = 1'b0;
    span              = '0;

    // Appends
    if (append_i) begin
      if (head_off_q[append_log_i] == LINE_LOG'(LINE_PAGES - 1)) begin
        busy_d[append_log_i][head_line_q[append_log_i][0]] = 1'b1;
        wreq_d[append_log_i][head_line_q[append_log_i][0]] = 1'b1;
        head_line_d[append_log_i] = head_next[append_log_i];
        head_off_d[append_log_i] = '0;
        head_lap_d[append_log_i] = head_lap_q[append_log_i] ^ head_wraps[append_log_i];
      end else begin
        head_off_d[append_log_i] = head_off_q[append_log_i] + 1'b1;
      end
    end

    // Line writes
    if (wr_valid_o && wr_ready_i) begin
      wreq_d[wr_log][wr_buf] = 1'b0;
    end
    if (wr_resp_valid_i) begin
      busy_d[wr_resp_tag_i[LOG_W:1]][wr_resp_tag_i[0]] = 1'b0;
    end

    // Reads
    if (rd_issue && rd_ready_i) begin
      issued_d   = issued_q + 1'b1;
      rd_line_d  = next_line(rd_line_q, log_lines);
      inflight_d = inflight_d + 1'b1;
      rd_addr_d  = (rd_line_q + 1'b1 == log_lines) ? base_addr_q[flog]
                                                    : rd_addr_q + ADDR_W'(LINE_PAGES * 4);
    end
    if (rd_beat_valid_i && rd_beat_last_i) begin
      inflight_d = inflight_d - 1'b1;
    end

    // Consumption
    if (entry_advance) begin
      if (entry_mem && cons_off_q == LINE_LOG'(LINE_PAGES - 1)) begin
        cons_cnt_d  = cons_cnt_q + 1'b1;
        cons_line_d = next_line(cons_line_q, log_lines);
        cons_off_d  = '0;
        cons_lap_d  = cons_lap_q ^ last_line(cons_line_q, log_lines);
      end else begin
        cons_off_d = cons_off_q + 1'b1;
      end
    end

    case (fs_q)
      FS_IDLE: begin
        if (free_start_i) begin
          req_d    = free_i;
          second_d = 1'b0;
          fs_d     = FS_WAIT;
        end
      end
      FS_WAIT: begin
        // Log lines still being written are read back only once acknowledged
        if (busy_q[flog] == 2'b00 && wreq_q[flog] == 2'b00) begin
          span = head_line_q[flog] - base_line_q[flog];
          if (head_line_q[flog] < base_line_q[flog]
              || (head_line_q[flog] == base_line_q[flog]
                  && head_lap_q[flog] != base_lap_q[flog])) begin
            span = span + log_lines;
          end
          mem_total_d = span;
          issued_d    = '0;
          rd_line_d   = base_line_q[flog];
          rd_addr_d   = base_addr_q[flog] + (ADDR_W'(base_line_q[flog]) << (LINE_LOG + 2));
          cons_cnt_d  = '0;
          cons_line_d = base_line_q[flog];
          cons_off_d  = '0;
          cons_lap_d  = base_lap_q[flog];
          fs_d        = FS_RUN;
        end
      end
      FS_RUN: begin
        if (!halt_i && entry_valid && keep_hit) begin
          stop_line_d = cons_line_q;
          stop_off_d  = cons_off_q;
          stop_lap_d  = cons_lap_q;
          fs_d        = FS_DRAIN;
        end
      end
      default: ;
    endcase

    if (finish_log) begin
      if (fs_q == FS_DRAIN) begin
        base_line_d[flog] = stop_line_q;
        base_off_d[flog]  = stop_off_q;
        base_lap_d[flog]  = stop_lap_q;
      end else if (vertex_to) begin
        base_line_d[flog] = head_line_q[flog];
        base_off_d[flog]  = head_off_q[flog];
        base_lap_d[flog]  = head_lap_q[flog];
      end else begin
        head_line_d[flog] = '0;
        head_off_d[flog]  = '0;
        head_lap_d[flog]  = 1'b0;
        base_line_d[flog] = '0;
        base_off_d[flog]  = '0;
        base_lap_d[flog]  = 1'b0;
        free_vertex_all_o = flog[0];
      end
      if (req_q.kind == FREE_CONTEXT && !second_q) begin
        second_d = 1'b1;
        fs_d     = FS_WAIT;
      end else begin
        fs_d        = FS_IDLE;
        free_done_o = 1'b1;
      end
    end

    if (clear_i) begin
      busy_d      = '0;
      wreq_d      = '0;
      fs_d        = FS_IDLE;
      inflight_d  = '0;
      head_line_d = '0;
      head_off_d  = '0;
      head_lap_d  = '0;
      base_line_d = '0;
      base_off_d  = '0;
      base_lap_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      wreq_q      <= '0;
      fs_q        <= FS_IDLE;
      req_q       <= '0;
      second_q    <= 1'b0;
      mem_total_q <= '0;
      issued_q    <= '0;
      rd_line_q   <= '0;
      rd_addr_q   <= '0;
      cons_cnt_q  <= '0;
      cons_line_q <= '0;
      cons_off_q  <= '0;
      cons_lap_q  <= 1'b0;
      stop_line_q <= '0;
      stop_off_q  <= '0;
      stop_lap_q  <= 1'b0;
      inflight_q  <= '0;
      head_line_q <= '0;
      head_off_q  <= '0;
      head_lap_q  <= '0;
      base_line_q <= '0;
      base_off_q  <= '0;
      base_lap_q  <= '0;
    end else begin
      busy_q      <= busy_d;
      wreq_q      <= wreq_d;
      fs_q        <= fs_d;
      req_q       <= req_d;
      second_q    <= second_d;
      mem_total_q <= mem_total_d;
      issued_q    <= issued_d;
      rd_line_q   <= rd_line_d;
      rd_addr_q   <= rd_addr_d;
      cons_cnt_q  <= cons_cnt_d;
      cons_line_q <= cons_line_d;
      cons_off_q  <= cons_off_d;
      cons_lap_q  <= cons_lap_d;
      stop_line_q <= stop_line_d;
      stop_off_q  <= stop_off_d;
      stop_lap_q  <= stop_lap_d;
      inflight_q  <= inflight_d;
      head_line_q <= head_line_d;
      head_off_q  <= head_off_d;
      head_lap_q  <= head_lap_d;
      base_line_q <= base_line_d;
      base_off_q  <= base_off_d;
      base_lap_q  <= base_lap_d;
    end
  end

  // Line buffers and the line each one holds
  logic [BUF_W-1:0] append_slot;
  assign append_slot = {append_log_i, head_line_q[append_log_i][0], head_off_q[append_log_i]};

  always_ff @(posedge clk_i) begin
    if (append_i) begin
      buf_q[append_slot] <= append_page_i;
      if (head_off_q[append_log_i] == '0) begin
        wline_q[{append_log_i, head_line_q[append_log_i][0]}] <= head_line_q[append_log_i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_log_append_room, append_i |-> can_append_o[append_log_i])
  `TPZ_ASSERT(a_log_beat_room, rd_beat_valid_i |-> fifo_in_ready)
  `TPZ_ASSERT(a_log_start_idle, free_start_i |-> fs_q == FS_IDLE)
  `TPZ_ASSERT(a_log_rd_addr, rd_valid_o |-> rd_addr_q == log_base(ctx_cfg_i, flog)
                                            + (ADDR_W'(rd_line_q) << (LINE_LOG + 2)))
  `TPZ_ASSERT(a_log_no_append_while_freed,
              append_i && (fs_q != FS_IDLE) |-> append_log_i[LOG_W-1:1] != req_q.ctx)
  `TPZ_ASSERT(a_log_wr_region, wr_valid_o |-> wline_q[{wr_log, wr_buf}] < log_lines)
  `TPZ_ASSERT(a_log_rd_region, rd_valid_o |-> rd_line_q < log_lines)

`ifndef SYNTHESIS
  // Live entries of a log, from its base to its head
  function automatic longint live_entries(int unsigned log);
    longint lines;
    lines = longint'(head_line_q[log]) - longint'(base_line_q[log]);
    if (lines < 0 || (lines == 0 && head_lap_q[log] != base_lap_q[log])) begin
      lines += longint'(log_lines);
    end
    return lines * LINE_PAGES + longint'(head_off_q[log]) - longint'(base_off_q[log]);
  endfunction

  for (genvar log = 0; log < NUM_LOGS; log++) begin : g_live_checks
    `TPZ_ASSERT(a_log_live_pages, live_entries(log) >= 0
                                  && live_entries(log) <= longint'(heap_pages_i))
  end
`endif

endmodule
