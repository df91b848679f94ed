// =============================================================================
// tpz_heap_window.sv : vertex pages granted past the oldest primitive
// =============================================================================
`include "tpz_assert.svh"

module tpz_heap_window
  import tpz_pkg::*;
#(
    parameter  int unsigned DEPTH   = 256,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    // Vertex grants of this context
    input  logic               push_i,
    input  logic [ PAGE_W-1:0] push_page_i,
    output logic               full_o,
    // Page of the oldest uncommitted primitive
    input  logic               target_valid_i,
    input  logic [ PAGE_W-1:0] target_page_i,
    output logic [COUNT_W-1:0] ahead_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_d, rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               cur_valid_q;
  logic [ PAGE_W-1:0] cur_page_q;
  logic               target_valid_q;
  logic [ PAGE_W-1:0] target_page_q;
  logic               head_fresh_q;
  logic [ PAGE_W-1:0] head_page;
  logic               head_valid;
  logic               pop;

  // The window holds the pages granted after the oldest primitive's page.
  // Pages leave it one per clock until its head is that page.
  assign head_valid = (count_q != '0) && head_fresh_q;
  assign pop = head_valid && target_valid_q && !(cur_valid_q && (cur_page_q == target_page_q));
  assign rd_ptr_d = pop ? rd_ptr_q + 1'b1 : rd_ptr_q;
  assign ahead_o = count_q;
  assign full_o = (count_q == COUNT_W'(DEPTH));

  tpz_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(DEPTH)
  ) u_pages (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (1'b1),
      .rd_addr_i(rd_ptr_d),
      .rd_data_o(head_page),
      .wr_en_i  (push_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_page_i),
      .wr_mask_i({PAGE_W{1'b1}})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      count_q        <= '0;
      cur_valid_q    <= 1'b0;
      cur_page_q     <= '0;
      target_valid_q <= 1'b0;
      target_page_q  <= '0;
      head_fresh_q   <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      count_q        <= '0;
      cur_valid_q    <= 1'b0;
      target_valid_q <= 1'b0;
      head_fresh_q   <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_q + COUNT_W'(push_i) - COUNT_W'(pop);
      if (pop) begin
        cur_valid_q <= 1'b1;
        cur_page_q  <= head_page;
      end
      if (target_valid_i) begin
        target_valid_q <= 1'b1;
        target_page_q  <= target_page_i;
      end
      // A read of the slot written in the same clock returns stale data
      head_fresh_q <= !(push_i && (wr_ptr_q == rd_ptr_d));
    end
  end

  `TPZ_ASSERT(a_window_no_overflow, push_i |-> !full_o)

endmodule
