// =============================================================================
// tpz_ldst_resolve_set.sv : resolve units taking quad groups in turn
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst_resolve_set
  import tpz_pkg::*;
  import tpz_ldst_pkg::*;
#(
    parameter int unsigned UNITS = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Sample rows of one group, reserved by in_start_i
    input  logic                    in_start_i,
    input  logic                    in_valid_i,
    input  row_t                    in_row_i,
    input  color_fmt_e              in_fmt_i,
    input  logic       [       1:0] in_s_log2_i,
    input  logic                    in_e_log2_i,
    input  logic       [       2:0] in_block_log2_i,
    input  logic       [       2:0] in_group_i,
    output logic                    in_ready_o,
    // Resolved rows, in group order
    input  logic                    claim_ok_i,
    output logic                    claim_o,
    output logic                    out_valid_o,
    output row_t                    out_row_o,
    output logic       [L_LOG2-1:0] out_index_o,
    output logic                    out_last_o,
    output logic                    idle_o
);

  localparam int unsigned PTR_W = (UNITS > 1) ? $clog2(UNITS) : 1;

  logic [PTR_W-1:0]             start_ptr_q;
  logic [PTR_W-1:0]             row_ptr_q;
  logic [PTR_W-1:0]             out_ptr_q;
  logic [      3:0]             row_count_q;
  logic [      3:0]             rows_last;

  logic [UNITS-1:0]             unit_in_ready;
  logic [UNITS-1:0]             unit_claim;
  logic [UNITS-1:0]             unit_out_valid;
  row_t [UNITS-1:0]             unit_out_row;
  logic [UNITS-1:0][L_LOG2-1:0] unit_out_index;
  logic [UNITS-1:0]             unit_out_last;
  logic [UNITS-1:0]             unit_out_end;
  logic [UNITS-1:0]             unit_idle;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    next_ptr = (32'(ptr) == UNITS - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    tpz_ldst_resolve u_resolve (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_start_i     (in_start_i && (start_ptr_q == PTR_W'(u))),
        .in_valid_i     (in_valid_i && (row_ptr_q == PTR_W'(u))),
        .in_row_i       (in_row_i),
        .in_fmt_i       (in_fmt_i),
        .in_s_log2_i    (in_s_log2_i),
        .in_e_log2_i    (in_e_log2_i),
        .in_block_log2_i(in_block_log2_i),
        .in_group_i     (in_group_i),
        .in_ready_o     (unit_in_ready[u]),
        .out_ready_i    (out_ptr_q == PTR_W'(u)),
        .claim_ok_i     (claim_ok_i && (out_ptr_q == PTR_W'(u))),
        .claim_o        (unit_claim[u]),
        .out_valid_o    (unit_out_valid[u]),
        .out_row_o      (unit_out_row[u]),
        .out_index_o    (unit_out_index[u]),
        .out_last_o     (unit_out_last[u]),
        .out_end_o      (unit_out_end[u]),
        .idle_o         (unit_idle[u])
    );
  end

  // ---------------------------------------------------------------------------
  // Turn pointers
  // ---------------------------------------------------------------------------
  // Rows of one group arrive back to back, samples times words of them
  assign rows_last = 4'((1 << (3'(in_s_log2_i) + 3'(in_e_log2_i))) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ptr_q <= '0;
      row_ptr_q   <= '0;
      row_count_q <= '0;
      out_ptr_q   <= '0;
    end else begin
      if (in_start_i) begin
        start_ptr_q <= next_ptr(start_ptr_q);
      end
      if (in_valid_i) begin
        if (row_count_q == rows_last) begin
          row_count_q <= '0;
          row_ptr_q   <= next_ptr(row_ptr_q);
        end else begin
          row_count_q <= row_count_q + 1'b1;
        end
      end
      if (unit_out_valid[out_ptr_q] && unit_out_end[out_ptr_q]) begin
        out_ptr_q <= next_ptr(out_ptr_q);
      end
    end
  end

  assign in_ready_o  = unit_in_ready[start_ptr_q];
  assign claim_o     = |unit_claim;
  assign out_valid_o = unit_out_valid[out_ptr_q];
  assign out_row_o   = unit_out_row[out_ptr_q];
  assign out_index_o = unit_out_index[out_ptr_q];
  assign out_last_o  = unit_out_last[out_ptr_q];
  assign idle_o      = &unit_idle;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_rs_start_ready, in_start_i |-> in_ready_o)
  `TPZ_ASSERT(a_rs_one_out, $onehot0(unit_out_valid))
  `TPZ_ASSERT(a_rs_claim_turn, $onehot0(unit_claim))
  `TPZ_ASSERT_KNOWN(a_rs_out_known, out_valid_o)

endmodule
