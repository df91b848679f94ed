// =============================================================================
// tpz_heap_fprops.sv : heap page ownership properties
// =============================================================================
module tpz_heap_fprops
  import tpz_pkg::*;
#(
    parameter int unsigned PAGES = 6
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          init_i,
    input logic                          clear_i,
    input logic                          running_i,
    input logic                          grant_i,
    input logic       [    PAGE_W-1:0]   grant_page_i,
    input logic       [       CTX_W:0]   grant_log_i,
    input logic                          push_i,
    input logic       [    PAGE_W-1:0]   push_page_i,
    input logic       [       CTX_W:0]   push_log_i,
    input logic       [      PAGE_W:0]   free_count_i,
    input logic       [      PAGE_W:0]   heap_pages_i,
    input logic       [   NUM_CTX-1:0]   abort_i,
    input logic                          free_take_i,
    input free_req_t                     free_req_i,
    input logic                          free_done_i
);

  localparam int unsigned CNT_W = PAGE_W + 1;
  localparam int unsigned LOG_W = CTX_W + 1;

  // ---------------------------------------------------------------------------
  // Heap size of the last initialization
  // ---------------------------------------------------------------------------
  // A start of the heap adopts HEAP_PAGES only when CTRL[0] came before it,
  // and a rebuild keeps the size.
  logic             init_seen_q;
  logic [CNT_W-1:0] heap_pages_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q  <= 1'b0;
      heap_pages_q <= '0;
    end else if (clear_i) begin
      init_seen_q <= 1'b0;
      if (init_seen_q) heap_pages_q <= heap_pages_i;
    end else if (init_i) begin
      init_seen_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow owner of every page
  // ---------------------------------------------------------------------------
  // A page pushed and taken again in the same clock goes straight to its new
  // owner without passing through the free set.
  logic [PAGES-1:0]                held_q;
  logic [PAGES-1:0][LOG_W-1:0]     log_q;
  logic [CNT_W-1:0]                held_count_q;
  logic                            bypass;

  assign bypass = grant_i && push_i && (grant_page_i == push_page_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      log_q        <= '0;
      held_count_q <= '0;
    end else if (clear_i) begin
      held_q       <= '0;
      held_count_q <= '0;
    end else begin
      if (push_i && !bypass && push_page_i < PAGES) held_q[push_page_i] <= 1'b0;
      if (grant_i && grant_page_i < PAGES) begin
        held_q[grant_page_i] <= 1'b1;
        log_q[grant_page_i]  <= grant_log_i;
      end
      held_count_q <= held_count_q + CNT_W'(grant_i && !bypass) - CNT_W'(push_i && !bypass);
    end
  end

  // ---------------------------------------------------------------------------
  // Free request in progress
  // ---------------------------------------------------------------------------
  logic       free_busy_q;
  free_req_t  free_q;
  logic       free_aborted_q;
  logic       free_had_pages_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_busy_q      <= 1'b0;
      free_q           <= '0;
      free_aborted_q   <= 1'b0;
      free_had_pages_q <= 1'b0;
    end else begin
      if (free_take_i) begin
        free_busy_q      <= 1'b1;
        free_q           <= free_req_i;
        free_aborted_q   <= abort_i[free_req_i.ctx];
        free_had_pages_q <= 1'b0;
        for (int p = 0; p < PAGES; p++) begin
          if (held_q[p] && log_q[p][LOG_W-1:1] == free_req_i.ctx) free_had_pages_q <= 1'b1;
        end
      end else if (free_done_i) begin
        free_busy_q <= 1'b0;
      end
      if (clear_i) begin
        free_busy_q <= 1'b0;
      end
    end
  end

  // Pages the finished request must have returned
  logic [PAGES-1:0] left_behind;

  always_comb begin
    for (int p = 0; p < PAGES; p++) begin
      left_behind[p] = held_q[p] && (log_q[p][LOG_W-1:1] == free_q.ctx);
      case (free_q.kind)
        FREE_LIST_ALL:   left_behind[p] = left_behind[p] && !log_q[p][0];
        FREE_VERTEX_ALL: left_behind[p] = left_behind[p] && log_q[p][0];
        FREE_CONTEXT:    left_behind[p] = left_behind[p];
        default:         left_behind[p] = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability state
  // ---------------------------------------------------------------------------
  logic context_freed_q;
  logic freed_aborted;

  assign freed_aborted = free_done_i && free_busy_q && free_aborted_q && free_had_pages_q
                      && free_q.kind == FREE_CONTEXT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_freed_q <= 1'b0;
    end else if (freed_aborted) begin
      context_freed_q <= 1'b1;
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Properties, immediate form for the proof
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // No page held twice, none freed twice or by another log, none lost
      if (grant_i) begin
        assert (CNT_W'(grant_page_i) < heap_pages_q);
      end
      if (grant_i && !bypass && grant_page_i < PAGES) begin
        assert (!held_q[grant_page_i]);
      end
      if (push_i && push_page_i < PAGES) begin
        assert (held_q[push_page_i]);
      end
      if (push_i && push_page_i < PAGES) begin
        assert (log_q[push_page_i] == push_log_i);
      end
      if (push_i) begin
        assert (CNT_W'(push_page_i) < heap_pages_q);
      end
      if (running_i) begin
        assert (heap_pages_q <= CNT_W'(PAGES));
      end
      if (running_i) begin
        assert (free_count_i + held_count_q == heap_pages_q);
      end

      // A finished free, after an abort too, has returned every page it names
      if (free_done_i && free_busy_q && !clear_i) begin
        assert (left_behind == '0);
      end

      cover (freed_aborted);
      cover (context_freed_q && clear_i);
    end
  end
`else
  // ---------------------------------------------------------------------------
  // Properties, concurrent form for simulation
  // ---------------------------------------------------------------------------
  a_grant_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i |-> CNT_W'(grant_page_i) < heap_pages_q)
    else $error("%m: page %0d granted out of range", grant_page_i);

  a_grant_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i && !bypass && grant_page_i < PAGES |-> !held_q[grant_page_i])
    else $error("%m: page %0d granted while held", grant_page_i);

  a_push_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && push_page_i < PAGES |-> held_q[push_page_i])
    else $error("%m: page %0d freed while not held", push_page_i);

  a_push_owner : assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && push_page_i < PAGES |-> log_q[push_page_i] == push_log_i)
    else $error("%m: page %0d freed by log %0d, held by log %0d", push_page_i, push_log_i,
                log_q[push_page_i]);

  a_push_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i |-> CNT_W'(push_page_i) < heap_pages_q)
    else $error("%m: page %0d freed out of range", push_page_i);

  a_shadow_size : assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_i |-> heap_pages_q <= CNT_W'(PAGES))
    else $error("%m: %0d heap pages, shadow holds %0d", heap_pages_q, PAGES);

  a_none_lost : assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_i |-> free_count_i + held_count_q == heap_pages_q)
    else $error("%m: %0d free and %0d held of %0d pages", free_count_i, held_count_q,
                heap_pages_q);

  a_free_complete : assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_done_i && free_busy_q && !clear_i |-> left_behind == '0)
    else $error("%m: free of context %0d kind %0d left pages behind", free_q.ctx, free_q.kind);

  c_freed_aborted : cover property (@(posedge clk_i) disable iff (!rst_ni) freed_aborted);

  // Checks made, printed so that a run in which none fired is caught. The
  // counts survive a reset of the heap.
  int unsigned grants = 0;
  int unsigned pushes = 0;
  int unsigned frees = 0;
  int unsigned aborted = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      grants  <= grants + 32'(grant_i);
      pushes  <= pushes + 32'(push_i);
      frees   <= frees + 32'(free_done_i && free_busy_q && !clear_i);
      aborted <= aborted + 32'(freed_aborted);
    end
  end

  final begin
    $display("tpz_heap_fprops: checked %0d grants %0d returns %0d free requests", grants, pushes,
             frees);
    $display("tpz_heap_fprops: reached %0d frees of an aborted context holding pages", aborted);
  end
`endif

endmodule
