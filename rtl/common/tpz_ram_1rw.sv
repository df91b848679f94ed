// =============================================================================
// tpz_ram_1rw.sv : single-port RAM, read or write per clock
// =============================================================================
`include "tpz_assert.svh"

module tpz_ram_1rw #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  output logic [WIDTH-1:0]  rd_data_o
);

  // A read returns data one clock after en_i with we_i low.
  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wr_data_i;
    end
    if (en_i && !we_i) begin
      rd_data_q <= mem_q[addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

  `TPZ_ASSERT(a_ram_addr_range, en_i |-> int'(addr_i) < DEPTH)

endmodule
