// =============================================================================
// tpz_lw_ram_fifo.sv : valid/ready FIFO stored in a RAM
// =============================================================================
`include "tpz_assert.svh"

module tpz_lw_ram_fifo #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 256,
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

  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Two output registers and one read in flight keep a word per clock
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] stored_q;
  logic [CNT_W-1:0] total_q;
  logic             inflight_q;
  logic [      1:0] held_q;
  logic [WIDTH-1:0] held_data_q[2];
  logic [WIDTH-1:0] rd_data;
  logic             push;
  logic             pop;
  logic             issue;

  assign in_ready_o  = (total_q != CNT_W'(DEPTH));
  assign out_valid_o = (held_q != '0);
  assign out_data_o  = held_data_q[0];
  assign count_o     = total_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign issue       = (stored_q != '0) && ((2'(held_q) - 2'(pop) + 2'(inflight_q)) < 2'd2);

  tpz_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (issue),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_data),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_data_i),
      .wr_mask_i({WIDTH{1'b1}})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      stored_q   <= '0;
      total_q    <= '0;
      inflight_q <= 1'b0;
      held_q     <= '0;
    end else if (flush_i) begin
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      stored_q   <= '0;
      total_q    <= '0;
      inflight_q <= 1'b0;
      held_q     <= '0;
    end else begin
      logic [1:0] held;
      held = held_q - 2'(pop);
      if (inflight_q) begin
        held = held + 1'b1;
      end
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q   <= stored_q + CNT_W'(push) - CNT_W'(issue);
      total_q    <= total_q + CNT_W'(push) - CNT_W'(pop);
      inflight_q <= issue;
      held_q     <= held;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      held_data_q[0] <= held_data_q[1];
    end
    if (inflight_q) begin
      held_data_q[(held_q==2'd2||(held_q==2'd1&&!pop))?1 : 0] <= rd_data;
    end
  end

  `TPZ_ASSERT(a_ram_fifo_held, held_q <= 2'd2)
  `TPZ_ASSERT(a_ram_fifo_count, total_q == stored_q + CNT_W'(held_q) + CNT_W'(inflight_q))
  `TPZ_ASSERT_KNOWN(a_ram_fifo_out_known, out_data_o, out_valid_o)

endmodule
