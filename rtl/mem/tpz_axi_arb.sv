// =============================================================================
// tpz_axi_arb.sv : round-robin arbiter with an urgent class share
// =============================================================================
`include "tpz_assert.svh"

module tpz_axi_arb #(
  parameter int unsigned N         = 4,
  parameter int unsigned SHARE_LOG = 2,
  localparam int unsigned IDX_W    = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [N-1:0]     req_i,
  input  logic [N-1:0]     urgent_i,
  input  logic             advance_i,
  output logic             valid_o,
  output logic [IDX_W-1:0] grant_o
);

  // Urgent requests win, except that after 2**SHARE_LOG - 1 urgent grants in
  // a row a waiting ordinary request is served. That leaves the ordinary
  // clients a guaranteed share of the port.
  logic [IDX_W-1:0]     last_q;
  logic [SHARE_LOG-1:0] streak_q;
  logic [N-1:0]         pool;
  logic [2**IDX_W-1:0]  pool_sel;
  logic [2**IDX_W-1:0]  urgent_sel;
  logic                 any_urgent;
  logic                 any_normal;
  logic                 share_due;

  assign any_urgent = |(req_i & urgent_i);
  assign any_normal = |(req_i & ~urgent_i);
  assign share_due  = (&streak_q) && any_normal;

  always_comb begin
    if (any_urgent && !share_due) begin
      pool = req_i & urgent_i;
    end else if (any_normal) begin
      pool = req_i & ~urgent_i;
    end else begin
      pool = req_i;
    end
  end

  // Indexed reads take copies padded to a power of two, so an index past the
  // last client reads zero rather than a value past the end
  assign pool_sel   = (2**IDX_W)'(pool);
  assign urgent_sel = (2**IDX_W)'(urgent_i);

  // Round robin from the client after the last grant
  always_comb begin
    valid_o = |pool;
    grant_o = last_q;
    for (int step = N; step >= 1; step--) begin
      int unsigned idx;
      idx = int'(last_q) + step;
      if (idx >= N) begin
        idx = idx - N;
      end
      if (pool_sel[IDX_W'(idx)]) begin
        grant_o = IDX_W'(idx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= '0;
      streak_q <= '0;
    end else if (advance_i && valid_o) begin
      last_q <= grant_o;
      if (urgent_sel[grant_o]) begin
        streak_q <= (&streak_q) ? streak_q : streak_q + 1'b1;
      end else begin
        streak_q <= '0;
      end
    end
  end

  `TPZ_ASSERT(a_arb_grant_requested, valid_o |-> req_i[grant_o])

endmodule
