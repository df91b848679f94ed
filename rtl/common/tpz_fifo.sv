// =============================================================================
// tpz_fifo.sv : synchronous valid/ready FIFO
// =============================================================================
`include "tpz_assert.svh"

module tpz_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             flush_i,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o,
  output logic [CNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] head_q;
  logic [PTR_W-1:0] rd_ptr_d, rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_d, wr_ptr_q;
  logic [CNT_W-1:0] count_d, count_q;
  logic             push;
  logic             pop;

  assign in_ready_o  = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = head_q;
  assign count_o     = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Pointers
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    next_ptr = (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    rd_ptr_d = pop ? next_ptr(rd_ptr_q) : rd_ptr_q;
    wr_ptr_d = push ? next_ptr(wr_ptr_q) : wr_ptr_q;
    count_d  = count_q + CNT_W'(push) - CNT_W'(pop);
    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Read view padded to a power of two. A depth that is not a power of two
  // would otherwise leave a read past the end of the storage, which the
  // equivalence check can only treat as any value.
  logic [WIDTH-1:0] mem_view[2**PTR_W];

  for (genvar entry = 0; entry < 2 ** PTR_W; entry++) begin : g_view
    if (entry < DEPTH) begin : g_used
      assign mem_view[entry] = mem_q[entry];
    end else begin : g_pad
      assign mem_view[entry] = '0;
    end
  end

  // Head copy. The output leaves a register, so the read pointer and its
  // select fan-out stay out of the reader's paths.
  always_ff @(posedge clk_i) begin
    if (push && (count_q == '0 || (count_q == CNT_W'(1) && pop))) begin
      head_q <= in_data_i;
    end else if (pop) begin
      head_q <= mem_view[next_ptr(rd_ptr_q)];
    end
  end

  // Checks
  `TPZ_ASSERT(a_fifo_no_overflow, in_valid_i && !in_ready_o |-> !push)
  `TPZ_ASSERT(a_fifo_count_range, count_q <= CNT_W'(DEPTH))
  `TPZ_ASSERT_KNOWN(a_fifo_out_known, out_data_o, out_valid_o)
  `TPZ_ASSERT(a_fifo_head_copy, out_valid_o |-> out_data_o === mem_q[rd_ptr_q])

endmodule
