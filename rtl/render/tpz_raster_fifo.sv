// =============================================================================
// tpz_raster_fifo.sv : RAM-backed valid/ready FIFO
// =============================================================================
`include "tpz_assert.svh"

module tpz_raster_fifo #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned CNT_W = $clog2(DEPTH + 4)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned PREFETCH = 2;
  localparam int unsigned PF_CNT_W = $clog2(PREFETCH + 1);

  logic [PTR_W-1:0] wr_ptr_q, rd_ptr_q;
  logic [CNT_W-1:0] ram_count_q, total_q;
  logic                read_pending_q;
  logic                active_q;

  logic                push;
  logic                pop;
  logic                read_issue;
  logic [   WIDTH-1:0] ram_data;
  logic                pf_ready;
  logic [PF_CNT_W-1:0] pf_count;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  tpz_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (read_issue),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_data),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_data_i),
      .wr_mask_i({WIDTH{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Prefetch into a two-entry output queue
  // ---------------------------------------------------------------------------
  // A read is issued only for an entry written in an earlier clock, because
  // the RAM returns old data when one address is read and written together.
  assign read_issue = (ram_count_q != '0)
                   && (CNT_W'(pf_count) + CNT_W'(read_pending_q) - CNT_W'(pop) < CNT_W'(PREFETCH));

  tpz_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (pf_ready),
      .in_data_i  (ram_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (pf_count)
  );

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------
  assign in_ready_o = active_q && (total_q < CNT_W'(DEPTH));
  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    next_ptr = (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      total_q        <= '0;
      read_pending_q <= 1'b0;
    end else begin
      active_q       <= 1'b1;
      read_pending_q <= read_issue;
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (read_issue) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q <= ram_count_q + CNT_W'(push) - CNT_W'(read_issue);
      total_q     <= total_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_rfifo_prefetch_room, read_pending_q |-> pf_ready)
  `TPZ_ASSERT(a_rfifo_count_range, total_q <= CNT_W'(DEPTH))
  `TPZ_ASSERT(a_rfifo_ram_count, ram_count_q <= total_q)
  `TPZ_ASSERT_HANDSHAKE(a_rfifo_out_hold, out_valid_o, out_ready_i, out_data_o)

endmodule
