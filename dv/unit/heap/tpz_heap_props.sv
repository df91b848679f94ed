// =============================================================================
// tpz_heap_props.sv : page ownership properties bound into tpz_heap
// =============================================================================
module tpz_heap_props
  import tpz_pkg::*;
#(
    parameter int unsigned MAX_PAGES = 1024
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              running_i,
    input logic              grant_i,
    input logic [PAGE_W-1:0] grant_page_i,
    input logic              push_i,
    input logic [PAGE_W-1:0] push_page_i,
    input logic [  PAGE_W:0] free_count_i,
    input logic [  PAGE_W:0] heap_pages_i
);

  localparam int unsigned CNT_W = PAGE_W + 1;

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
    grant_i |-> (CNT_W'(grant_page_i) < heap_pages_i))
  else $error("%m: page %0d out of range", grant_page_i);

  p_none_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_i |-> (free_count_i + held_count_q == heap_pages_i))
  else $error("%m: %0d free and %0d held of %0d pages", free_count_i, held_count_q, heap_pages_i);

endmodule
