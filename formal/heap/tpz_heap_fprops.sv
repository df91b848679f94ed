// =============================================================================
// tpz_heap_fprops.sv : page ownership properties for the heap proof
// =============================================================================
module tpz_heap_fprops
  import tpz_pkg::*;
#(
    parameter int unsigned PAGES = 6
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

  logic [PAGES-1:0] held_q;
  logic [CNT_W-1:0] held_count_q;
  logic             bypass;

  assign bypass = grant_i && push_i && (grant_page_i == push_page_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_count_q <= '0;
    end else if (clear_i) begin
      held_q       <= '0;
      held_count_q <= '0;
    end else begin
      if (push_i && !bypass && push_page_i < PAGES) held_q[push_page_i] <= 1'b0;
      if (grant_i && !bypass && grant_page_i < PAGES) held_q[grant_page_i] <= 1'b1;
      held_count_q <= held_count_q + CNT_W'(grant_i && !bypass) - CNT_W'(push_i && !bypass);
    end
  end

  // No page held twice, none freed twice, none lost
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (grant_i) begin
        assert (CNT_W'(grant_page_i) < heap_pages_i);
      end
      if (grant_i && !bypass && grant_page_i < PAGES) begin
        assert (!held_q[grant_page_i]);
      end
      if (push_i && push_page_i < PAGES) begin
        assert (held_q[push_page_i]);
      end
      if (push_i) begin
        assert (CNT_W'(push_page_i) < heap_pages_i);
      end
      if (running_i) begin
        assert (free_count_i + held_count_q == heap_pages_i);
      end
    end
  end

endmodule
