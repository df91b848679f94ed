// =============================================================================
// tpz_heap_stack.sv : free-page stack with on-chip top cache
// =============================================================================
`include "tpz_assert.svh"

module tpz_heap_stack
  import tpz_pkg::*;
#(
    parameter  int unsigned LINE_PAGES  = 16,
    parameter  int unsigned CACHE_LINES = 8,
    parameter  int unsigned SPILL_MAX   = 4,
    parameter  int unsigned FILL_BELOW  = LINE_PAGES * CACHE_LINES / 4,
    localparam int unsigned LINE_W      = LINE_PAGES * 32
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [   ADDR_W-1:0] stack_base_i,
    input  logic [     PAGE_W:0] heap_pages_i,
    output logic [     PAGE_W:0] heap_pages_o,
    // Control
    input  logic                 start_i,
    input  logic                 adopt_i,
    input  logic                 halt_i,
    output logic                 init_busy_o,
    // Allocation and freeing
    input  logic                 pop_i,
    output logic                 can_pop_o,
    output logic [   PAGE_W-1:0] top_page_o,
    input  logic                 push_i,
    output logic                 can_push_o,
    input  logic [   PAGE_W-1:0] push_page_i,
    output logic [     PAGE_W:0] free_count_o,
    // Line writes
    output logic                 wr_valid_o,
    input  logic                 wr_ready_i,
    output logic [   ADDR_W-1:0] wr_addr_o,
    output logic [   LINE_W-1:0] wr_data_o,
    input  logic                 wr_resp_valid_i,
    input  logic                 wr_resp_ok_i,
    // Line reads
    output logic                 rd_valid_o,
    input  logic                 rd_ready_i,
    output logic [   ADDR_W-1:0] rd_addr_o,
    input  logic                 rd_beat_valid_i,
    input  logic [HP_DATA_W-1:0] rd_beat_data_i,
    input  logic                 rd_beat_last_i,
    input  logic                 rd_beat_ok_i
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned LINE_LOG = $clog2(LINE_PAGES);
  localparam int unsigned CACHE = LINE_PAGES * CACHE_LINES;
  localparam int unsigned CACHE_LOG = $clog2(CACHE);
  localparam int unsigned CLINE_LOG = (CACHE_LINES > 1) ? $clog2(CACHE_LINES) : 1;
  localparam int unsigned POS_W = PAGE_W + 1;
  localparam int unsigned LPOS_W = POS_W - LINE_LOG;
  localparam int unsigned BEAT_PAGES = HP_DATA_W / 32;
  localparam int unsigned BEATS = (LINE_W + HP_DATA_W - 1) / HP_DATA_W;
  localparam int unsigned BEAT_LOG = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned SPILL_W = $clog2(SPILL_MAX + 1);
  localparam int unsigned SPILL_ABOVE = FILL_BELOW + LINE_PAGES;
  localparam int unsigned INIT_MAX = 64;
  localparam int unsigned INIT_W = $clog2(INIT_MAX + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_INIT_LINES,
    ST_INIT_WAIT
  } state_e;

  state_e state_d, state_q;
  logic [ADDR_W-1:0] base_q;
  logic [POS_W-1:0] pages_q;
  logic [CACHE-1:0][PAGE_W-1:0] cache_q;
  logic [POS_W-1:0] free_count_d, free_count_q;
  logic [LPOS_W-1:0] mem_lines_d, mem_lines_q;
  logic [LPOS_W-1:0] spill_line_d, spill_line_q;
  logic [SPILL_W-1:0] spills_d, spills_q;
  logic [SPILL_W-1:0] clean_d, clean_q;
  logic fill_d, fill_q;
  logic [BEAT_LOG-1:0] fill_beat_d, fill_beat_q;
  logic fill_ok_d, fill_ok_q;
  logic [LPOS_W-1:0] init_line_d, init_line_q;
  logic [POS_W-1:0] init_top_d, init_top_q;
  logic [INIT_W-1:0] init_out_d, init_out_q;

  logic [ POS_W-1:0] mem_pos;
  logic [ POS_W-1:0] occupancy;
  logic [ POS_W-1:0] low_pos;
  logic [ POS_W-1:0] unspilled;
  logic [LPOS_W-1:0] init_lines;
  logic              do_pop;
  logic              do_push;
  logic              bypass;
  logic              spill_issue;
  logic              init_issue;
  logic              fill_issue;
  logic              cache_init;

  assign mem_pos    = POS_W'(mem_lines_q) << LINE_LOG;
  assign occupancy  = free_count_q - mem_pos;
  assign low_pos    = mem_pos - (fill_q ? POS_W'(LINE_PAGES) : '0);
  assign unspilled  = free_count_q - (POS_W'(spill_line_q) << LINE_LOG);
  assign init_lines = LPOS_W'(pages_q >> LINE_LOG);

  // Cache position of the first word of the line being filled
  logic [POS_W-1:0] fill_base;
  assign fill_base = POS_W'(CACHE_LOG'((POS_W'(mem_lines_q) - POS_W'(1)) << LINE_LOG));

  // ---------------------------------------------------------------------------
  // Size and base of the last initialization
  // ---------------------------------------------------------------------------
  // An initialization adopts HEAP_PAGES and STACK_BASE, and a rebuild keeps
  // them. The stack in memory stays where it was written when software
  // changes the registers ahead of its next initialization.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q  <= '0;
      pages_q <= '0;
    end else if (start_i && adopt_i) begin
      base_q  <= stack_base_i;
      pages_q <= heap_pages_i;
    end
  end

  assign heap_pages_o = pages_q;

  // ---------------------------------------------------------------------------
  // Pop and push
  // ---------------------------------------------------------------------------
  // A pop and a push in one clock leave the stack unchanged, and the heap
  // hands the freed page straight to the requester.
  assign bypass = pop_i && push_i;
  assign can_pop_o = (state_q == ST_IDLE) && (free_count_q != mem_pos);
  assign can_push_o = (state_q == ST_IDLE) && ((free_count_q - low_pos) < POS_W'(CACHE));
  assign top_page_o = cache_q[CACHE_LOG'(free_count_q-1'b1)];
  assign do_pop = pop_i && !bypass;
  assign do_push = push_i && !bypass;
  assign free_count_o = free_count_q;
  assign init_busy_o = (state_q != ST_IDLE);

  // ---------------------------------------------------------------------------
  // Memory transfers
  // ---------------------------------------------------------------------------
  assign init_issue  = (state_q == ST_INIT_LINES) && !halt_i && (init_line_q != init_lines)
                    && (init_out_q != INIT_W'(INIT_MAX));
  assign spill_issue = (state_q == ST_IDLE) && !halt_i && !fill_q
                    && (spills_q != SPILL_W'(SPILL_MAX)) && (clean_q == spills_q)
                    && (unspilled > POS_W'(SPILL_ABOVE));
  assign fill_issue  = (state_q == ST_IDLE) && !halt_i && !fill_q && (spills_q == '0)
                    && (mem_lines_q != '0) && (occupancy < POS_W'(FILL_BELOW));

  assign wr_valid_o = init_issue || spill_issue;
  assign rd_valid_o = fill_issue;
  assign rd_addr_o = base_q + (ADDR_W'(mem_lines_q - 1'b1) << (LINE_LOG + 2));

  always_comb begin
    wr_addr_o = base_q + (ADDR_W'(spill_line_q) << (LINE_LOG + 2));
    wr_data_o = '0;
    if (state_q == ST_INIT_LINES) begin
      wr_addr_o = base_q + (ADDR_W'(init_line_q) << (LINE_LOG + 2));
      for (int unsigned slot = 0; slot < LINE_PAGES; slot++) begin
        wr_data_o[slot*32+:PAGE_W] = PAGE_W'(init_top_q - POS_W'(slot));
      end
    end else begin
      for (int unsigned slot = 0; slot < LINE_PAGES; slot++) begin
        wr_data_o[slot*32+:PAGE_W] = cache_q[{CLINE_LOG'(spill_line_q), LINE_LOG'(slot)}];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dirty spills
  // ---------------------------------------------------------------------------
  // Touching a line whose spill is in flight makes that spill and every later
  // one stale, so they are dropped when their responses return. The clean
  // count after a pop and after a push is worked out from registers alone,
  // and the late pop and push inputs only pick one, because they arrive at
  // the end of the allocation logic.
  logic [LPOS_W-1:0] pop_line;
  logic [LPOS_W-1:0] push_line;
  logic [SPILL_W-1:0] pop_clean;
  logic [SPILL_W-1:0] push_clean;
  logic pop_stale;
  logic push_stale;
  logic [SPILL_W-1:0] touched_clean;

  assign pop_line = LPOS_W'((free_count_q - 1'b1) >> LINE_LOG);
  assign push_line = LPOS_W'(free_count_q >> LINE_LOG);
  assign pop_clean = SPILL_W'(pop_line - mem_lines_q);
  assign push_clean = SPILL_W'(push_line - mem_lines_q);
  assign pop_stale = (pop_line >= mem_lines_q) && (pop_line < spill_line_q) && (pop_clean < clean_q);
  assign push_stale = (push_line >= mem_lines_q) && (push_line < spill_line_q)
                   && (push_clean < clean_q);

  always_comb begin
    touched_clean = clean_q;
    if (do_pop && pop_stale) begin
      touched_clean = pop_clean;
    end else if (do_push && push_stale) begin
      touched_clean = push_clean;
    end
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  // Both counts' steps up and down are added from the registers alone, and
  // the late pop, push and clean count only select one. This keeps the
  // adders off the paths from the grant and the stale-line compares. The
  // line of the next spill, the line count plus the spills in flight, is
  // kept in a register of its own for the same reason.
  logic [LPOS_W-1:0] mem_lines_up;
  logic [LPOS_W-1:0] mem_lines_down;
  logic [LPOS_W-1:0] spill_line_up;
  logic [LPOS_W-1:0] spill_line_down;
  logic [LPOS_W-1:0] spill_line_down2;
  logic [ POS_W-1:0] free_count_up;
  logic [ POS_W-1:0] free_count_down;
  logic              line_kept;
  logic              line_filled;
  logic              spill_sent;
  logic              spill_dropped;

  assign mem_lines_up    = mem_lines_q + 1'b1;
  assign mem_lines_down  = mem_lines_q - 1'b1;
  assign free_count_up   = free_count_q + 1'b1;
  assign free_count_down = free_count_q - 1'b1;
  assign spill_line_up   = spill_line_q + 1'b1;
  assign spill_line_down = spill_line_q - 1'b1;
  assign spill_line_down2 = spill_line_q - LPOS_W'(2);

  always_comb begin
    state_d       = state_q;
    free_count_d  = free_count_q;
    mem_lines_d   = mem_lines_q;
    spills_d      = spills_q;
    clean_d       = touched_clean;
    fill_d        = fill_q;
    fill_beat_d   = fill_beat_q;
    fill_ok_d     = fill_ok_q;
    init_line_d   = init_line_q;
    init_top_d    = init_top_q;
    init_out_d    = init_out_q;
    cache_init    = 1'b0;
    spill_line_d  = spill_line_q;
    line_kept     = 1'b0;
    line_filled   = 1'b0;
    spill_sent    = 1'b0;
    spill_dropped = 1'b0;

    // Write responses
    if (wr_resp_valid_i) begin
      if (state_q == ST_INIT_WAIT || state_q == ST_INIT_LINES) begin
        init_out_d = init_out_d - 1'b1;
      end else begin
        spills_d = spills_d - 1'b1;
        if (wr_resp_ok_i && (clean_d != '0)) begin
          line_kept = 1'b1;
          clean_d   = clean_d - 1'b1;
        end else begin
          spill_dropped = 1'b1;
        end
        if (spills_d == '0) begin
          clean_d = '0;
        end
      end
    end

    // Spill issue
    if (spill_issue && wr_ready_i) begin
      if (clean_d == spills_d) begin
        clean_d = clean_d + 1'b1;
      end
      spills_d   = spills_d + 1'b1;
      spill_sent = 1'b1;
    end

    // Fill
    if (fill_issue && rd_ready_i) begin
      fill_d      = 1'b1;
      fill_beat_d = '0;
      fill_ok_d   = 1'b1;
    end
    if (rd_beat_valid_i && fill_q) begin
      fill_beat_d = fill_beat_q + 1'b1;
      fill_ok_d   = fill_ok_q && rd_beat_ok_i;
      if (rd_beat_last_i) begin
        fill_d = 1'b0;
        if (fill_ok_q && rd_beat_ok_i) begin
          line_filled = 1'b1;
        end
      end
    end

    if (line_kept && !line_filled) begin
      mem_lines_d = mem_lines_up;
    end else if (line_filled && !line_kept) begin
      mem_lines_d = mem_lines_down;
    end

    // A kept spill moves from the spills to the line count, and leaves the
    // next spill's line where it was
    case ({
      spill_sent, spill_dropped, line_filled
    })
      3'b100:                 spill_line_d = spill_line_up;
      3'b001, 3'b010, 3'b111: spill_line_d = spill_line_down;
      3'b011:                 spill_line_d = spill_line_down2;
      default:                ;
    endcase

    // Pop and push
    if (do_pop && !do_push) begin
      free_count_d = free_count_down;
    end else if (do_push && !do_pop) begin
      free_count_d = free_count_up;
    end

    // Initialization
    case (state_q)
      ST_INIT_LINES: begin
        if (init_issue && wr_ready_i) begin
          init_line_d = init_line_q + 1'b1;
          init_top_d  = init_top_q - POS_W'(LINE_PAGES);
          init_out_d  = init_out_d + 1'b1;
        end
        if (init_line_q == init_lines) begin
          cache_init = 1'b1;
          state_d    = ST_INIT_WAIT;
        end
      end
      ST_INIT_WAIT: begin
        if (init_out_d == '0) begin
          state_d      = ST_IDLE;
          free_count_d = pages_q;
          mem_lines_d  = init_lines;
          spill_line_d = init_lines + LPOS_W'(spills_q);
        end
      end
      default: ;
    endcase

    if (start_i) begin
      state_d      = ST_INIT_LINES;
      free_count_d = '0;
      mem_lines_d  = '0;
      spill_line_d = '0;
      spills_d     = '0;
      clean_d      = '0;
      fill_d       = 1'b0;
      init_line_d  = '0;
      init_top_d   = (adopt_i ? heap_pages_i : pages_q) - 1'b1;
      init_out_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      free_count_q <= '0;
      mem_lines_q  <= '0;
      spill_line_q <= '0;
      spills_q     <= '0;
      clean_q      <= '0;
      fill_q       <= 1'b0;
      fill_beat_q  <= '0;
      fill_ok_q    <= 1'b0;
      init_line_q  <= '0;
      init_top_q   <= '0;
      init_out_q   <= '0;
    end else begin
      state_q      <= state_d;
      free_count_q <= free_count_d;
      mem_lines_q  <= mem_lines_d;
      spill_line_q <= spill_line_d;
      spills_q     <= spills_d;
      clean_q      <= clean_d;
      fill_q       <= fill_d;
      fill_beat_q  <= fill_beat_d;
      fill_ok_q    <= fill_ok_d;
      init_line_q  <= init_line_d;
      init_top_q   <= init_top_d;
      init_out_q   <= init_out_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Cache storage
  // ---------------------------------------------------------------------------
  // The pages above the last whole line stay on chip after initialization,
  // with page 0 on top.
  always_ff @(posedge clk_i) begin
    if (cache_init) begin
      for (int unsigned slot = 0; slot < LINE_PAGES; slot++) begin
        if (POS_W'(slot) < POS_W'(pages_q[LINE_LOG-1:0])) begin
          cache_q[{
            CLINE_LOG'(init_lines), LINE_LOG'(slot)
          }] <= PAGE_W'(POS_W'(pages_q[LINE_LOG-1:0]) - POS_W'(slot) - 1'b1);
        end
      end
    end
    if (rd_beat_valid_i && fill_q) begin
      for (int unsigned word = 0; word < BEAT_PAGES; word++) begin
        cache_q[CACHE_LOG'(fill_base + POS_W'(fill_beat_q) * POS_W'(BEAT_PAGES) + POS_W'(word))]
            <= rd_beat_data_i[word*32+:PAGE_W];
      end
    end
    if (do_push) begin
      cache_q[CACHE_LOG'(free_count_q)] <= push_page_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_stack_pop_ok, (pop_i && !push_i) |-> can_pop_o)
  `TPZ_ASSERT(a_stack_push_ok, (push_i && !pop_i) |-> can_push_o)
  `TPZ_ASSERT(a_stack_cache_span,
              (state_q == ST_IDLE) |-> (free_count_q - low_pos) <= POS_W'(CACHE))
  `TPZ_ASSERT(a_stack_mem_below_top, mem_pos <= free_count_q || state_q != ST_IDLE)
  `TPZ_ASSERT(a_stack_count_range, free_count_q <= pages_q || state_q != ST_IDLE)
  `TPZ_ASSERT(a_stack_one_kind, !(fill_q && spills_q != '0))
  `TPZ_ASSERT(a_stack_spill_line, spill_line_q == mem_lines_q + LPOS_W'(spills_q))

endmodule
