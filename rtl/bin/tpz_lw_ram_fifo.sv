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
  localparam int unsigned HELD = 3;

  // Three output registers keep a word per clock with the read issued
  // without looking at this clock's pop, so the consumer's ready never
  // reaches the RAM address or the counters.
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] stored_q;
  logic [CNT_W-1:0] stored_d;
  logic [CNT_W-1:0] total_q;
  logic [CNT_W-1:0] total_d;
  logic             inflight_q;
  logic [      1:0] held_q;
  logic [      1:0] fill_index;
  logic [WIDTH-1:0] held_data_q[HELD];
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
  assign issue       = (stored_q != '0) && ((3'(held_q) + 3'(inflight_q)) < 3'(HELD));
  assign fill_index  = held_q - 2'(pop);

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

  // Counts, with the late push and pop only selecting among sums of registers
  always_comb begin
    case ({
      push, issue
    })
      2'b10:   stored_d = stored_q + 1'b1;
      2'b01:   stored_d = stored_q - 1'b1;
      default: stored_d = stored_q;
    endcase
    case ({
      push, pop
    })
      2'b10:   total_d = total_q + 1'b1;
      2'b01:   total_d = total_q - 1'b1;
      default: total_d = total_q;
    endcase
  end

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
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q   <= stored_d;
      total_q    <= total_d;
      inflight_q <= issue;
      held_q     <= fill_index + 2'(inflight_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < HELD; index++) begin
      if (inflight_q && fill_index == 2'(index)) begin
        held_data_q[index] <= rd_data;
      end else if (pop && index < HELD - 1) begin
        held_data_q[index] <= held_data_q[index+1];
      end
    end
  end

  `TPZ_ASSERT(a_ram_fifo_held, (3'(held_q) + 3'(inflight_q)) <= 3'(HELD))
  `TPZ_ASSERT(a_ram_fifo_count, total_q == stored_q + CNT_W'(held_q) + CNT_W'(inflight_q))
  `TPZ_ASSERT_KNOWN(a_ram_fifo_out_known, out_data_o, out_valid_o)

endmodule
