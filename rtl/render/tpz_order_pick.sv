// =============================================================================
// tpz_order_pick.sv : rotating-priority find-first over a request vector
// =============================================================================
`include "tpz_assert.svh"

module tpz_order_pick #(
    parameter  int unsigned WIDTH = 256,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] request_i,
    input  logic [IDX_W-1:0] start_i,
    output logic             found_o,
    output logic [IDX_W-1:0] index_o
);

  // Requests at or above start_i win, then the lowest of the rest
  logic [WIDTH-1:0] upper;
  logic             upper_found;
  logic [IDX_W-1:0] upper_index;
  logic             any_found;
  logic [IDX_W-1:0] any_index;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      upper[i] = request_i[i] && (IDX_W'(i) >= start_i);
    end
  end

  always_comb begin
    upper_found = 1'b0;
    upper_index = '0;
    any_found   = 1'b0;
    any_index   = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (upper[i]) begin
        upper_found = 1'b1;
        upper_index = IDX_W'(i);
      end
      if (request_i[i]) begin
        any_found = 1'b1;
        any_index = IDX_W'(i);
      end
    end
  end

  assign found_o = any_found;
  assign index_o = upper_found ? upper_index : any_index;

`ifndef SYNTHESIS
  always_comb begin
    if (found_o === 1'b1) begin
      `TPZ_CHECK(a_pick_requested, request_i[index_o])
    end
  end
`endif

endmodule
