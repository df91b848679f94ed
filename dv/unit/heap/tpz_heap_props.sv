// =============================================================================
// tpz_heap_props.sv : page ownership and region properties bound into tpz_heap
// =============================================================================
module tpz_heap_props
  import tpz_pkg::*;
#(
    parameter int unsigned MAX_PAGES = 1024
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      init_i,
    input logic                      clear_i,
    input logic                      running_i,
    input logic                      grant_i,
    input logic        [ PAGE_W-1:0] grant_page_i,
    input logic                      push_i,
    input logic        [ PAGE_W-1:0] push_page_i,
    input logic        [   PAGE_W:0] free_count_i,
    input heap_cfg_t                 heap_cfg_i,
    input ctx_cfg_t    [NUM_CTX-1:0] ctx_cfg_i,
    input axi_hp_req_t               axi_req_i
);

  localparam int unsigned CNT_W = PAGE_W + 1;
  localparam int unsigned BEAT_BYTES = HP_DATA_W / 8;

  // ---------------------------------------------------------------------------
  // Heap of the last initialization
  // ---------------------------------------------------------------------------
  // A start of the stack adopts the heap registers only when an
  // initialization was asked for before it. A rebuild keeps the old heap.
  logic              init_seen_q;
  logic [ CNT_W-1:0] heap_pages_q;
  logic [ADDR_W-1:0] stack_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q  <= 1'b0;
      heap_pages_q <= '0;
      stack_base_q <= '0;
    end else if (clear_i) begin
      init_seen_q <= 1'b0;
      if (init_seen_q) begin
        heap_pages_q <= heap_cfg_i.heap_pages;
        stack_base_q <= heap_cfg_i.stack_base;
      end
    end else if (init_i) begin
      init_seen_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Page ownership
  // ---------------------------------------------------------------------------
  logic [MAX_PAGES-1:0] held_q;
  logic [    CNT_W-1:0] held_count_q;
  logic                 bypass;

  // A page freed and granted in one clock changes owner without touching the stack
  assign bypass = grant_i && push_i && (grant_page_i == push_page_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_count_q <= '0;
    end else if (clear_i) begin
      held_q       <= '0;
      held_count_q <= '0;
    end else begin
      if (push_i && !bypass) held_q[push_page_i] <= 1'b0;
      if (grant_i && !bypass) held_q[grant_page_i] <= 1'b1;
      held_count_q <= held_count_q + CNT_W'(grant_i && !bypass) - CNT_W'(push_i && !bypass);
    end
  end

  p_grant_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i && !bypass |-> !held_q[grant_page_i])
  else $error("%m: page %0d granted while held", grant_page_i);

  p_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> held_q[push_page_i])
  else $error("%m: page %0d freed while not held", push_page_i);

  p_grant_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i |-> (CNT_W'(grant_page_i) < heap_pages_q))
  else $error("%m: page %0d out of range", grant_page_i);

  p_none_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_i |-> (free_count_i + held_count_q == heap_pages_q))
  else $error("%m: %0d free and %0d held of %0d pages", free_count_i, held_count_q, heap_pages_q);

  // ---------------------------------------------------------------------------
  // Memory regions
  // ---------------------------------------------------------------------------
  // The free stack and each page log own 4 bytes per heap page, rounded up
  // to a whole 64-byte line, from their own base. A burst must lie inside
  // one of these five regions.
  localparam int unsigned REGIONS = 1 + NUM_CTX * 2;

  logic   [REGIONS-1:0][ADDR_W-1:0] region_base;
  longint                           region_bytes;

  assign region_base[0] = stack_base_q;
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_region
    assign region_base[1+ctx*2]   = ctx_cfg_i[ctx].list_log_base;
    assign region_base[1+ctx*2+1] = ctx_cfg_i[ctx].vertex_log_base;
  end
  assign region_bytes = ((longint'(heap_pages_q) * 4 + 63) / 64) * 64;

  function automatic bit in_region(axi_ax_t ax, int unsigned region);
    longint first;
    longint last;
    first = longint'(ax.addr);
    last  = first + (longint'(ax.len) + 1) * BEAT_BYTES;
    return first >= longint'(region_base[region])
        && last <= longint'(region_base[region]) + region_bytes;
  endfunction

  function automatic bit in_any_region(axi_ax_t ax);
    bit found = 1'b0;
    for (int unsigned region = 0; region < REGIONS; region++) begin
      if (in_region(ax, region)) found = 1'b1;
    end
    return found;
  endfunction

  logic aw_inside;
  logic ar_inside;

  // Evaluated in always_comb, which follows the region bases read inside the
  // function, where a continuous assignment would not
  always_comb begin
    aw_inside = in_any_region(axi_req_i.aw);
    ar_inside = in_any_region(axi_req_i.ar);
  end

  p_aw_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.aw_valid |-> aw_inside)
  else $error("%m: write burst at %h outside every region", axi_req_i.aw.addr);

  p_ar_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.ar_valid |-> ar_inside)
  else $error("%m: read burst at %h outside every region", axi_req_i.ar.addr);

endmodule
