// =============================================================================
// tpz_ram_1r1w.sv : one-read one-write RAM with bit write mask
// =============================================================================
`include "tpz_assert.svh"

module tpz_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 128,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  input  logic [WIDTH-1:0]  wr_mask_i
);

  // Read data appears one clock after rd_en_i. A read of the address being
  // written in the same clock returns the old contents.
  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

  `TPZ_ASSERT(a_ram_rd_addr_range, rd_en_i |-> int'(rd_addr_i) < DEPTH)
  `TPZ_ASSERT(a_ram_wr_addr_range, wr_en_i |-> int'(wr_addr_i) < DEPTH)

endmodule
