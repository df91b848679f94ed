// =============================================================================
// tpz_pass_free.sv : page free requests and heap rebuild
// =============================================================================
`include "tpz_assert.svh"

module tpz_pass_free
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Requests from the contexts, the older pass first
    input  logic       [NUM_CTX-1:0]             want_i,
    input  free_kind_e [NUM_CTX-1:0]             kind_i,
    input  logic       [NUM_CTX-1:0][PAGE_W-1:0] keep_page_i,
    input  logic       [  CTX_W-1:0]             head_ctx_i,
    input  logic       [  CTX_W-1:0]             second_ctx_i,
    output logic       [NUM_CTX-1:0]             grant_o,
    output logic       [NUM_CTX-1:0]             finished_o,
    // Heap manager
    output logic                                 free_valid_o,
    input  logic                                 free_ready_i,
    output free_req_t                            free_o,
    input  logic                                 free_done_i,
    // Rebuild after a heap fault
    input  logic                                 rebuild_want_i,
    input  logic                                 heap_fault_i,
    input  logic                                 heap_ready_i,
    output logic                                 rebuild_o,
    output logic                                 rebuild_done_o
);

  // ---------------------------------------------------------------------------
  // Free requests, one at a time
  // ---------------------------------------------------------------------------
  // A heap fault halts the free engine, so a request it has taken never
  // finishes. The request counts as ended when the rebuild completes, because
  // the rebuild returns every page, and one not yet taken is withdrawn.
  rebuild_e rebuild_d, rebuild_q;
  logic rebuild_end;

  logic                  free_valid_q;
  free_req_t             free_q;
  logic                  busy_q;
  logic      [CTX_W-1:0] owner_q;

  always_comb begin
    grant_o = '0;
    if (!busy_q && !heap_fault_i) begin
      if (want_i[head_ctx_i]) begin
        grant_o[head_ctx_i] = 1'b1;
      end else if (want_i[second_ctx_i]) begin
        grant_o[second_ctx_i] = 1'b1;
      end
    end
    finished_o = '0;
    if (free_done_i) begin
      finished_o[owner_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_q       <= '0;
      busy_q       <= 1'b0;
      owner_q      <= '0;
    end else begin
      if (|grant_o) begin
        free_valid_q <= 1'b1;
        busy_q       <= 1'b1;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (grant_o[c]) begin
            owner_q          <= CTX_W'(c);
            free_q.ctx       <= CTX_W'(c);
            free_q.kind      <= kind_i[c];
            free_q.keep_page <= keep_page_i[c];
          end
        end
      end else if (free_ready_i || heap_fault_i) begin
        free_valid_q <= 1'b0;
      end
      if (free_done_i || rebuild_end) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_o       = free_q;

  // ---------------------------------------------------------------------------
  // Rebuild
  // ---------------------------------------------------------------------------
  // The heap manager drops ready while it rebuilds, so the request waits for
  // ready to fall and rise again.
  always_comb begin
    rebuild_d = rebuild_q;
    rebuild_o = 1'b0;
    case (rebuild_q)
      RB_IDLE: begin
        if (rebuild_want_i) begin
          rebuild_o = 1'b1;
          rebuild_d = RB_WAIT_LOW;
        end
      end
      RB_WAIT_LOW:  if (!heap_ready_i) rebuild_d = RB_WAIT_HIGH;
      RB_WAIT_HIGH: if (heap_ready_i) rebuild_d = RB_DONE;
      default:      if (!heap_fault_i) rebuild_d = RB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_q <= RB_IDLE;
    end else begin
      rebuild_q <= rebuild_d;
    end
  end

  assign rebuild_done_o = (rebuild_q == RB_DONE);
  assign rebuild_end    = (rebuild_q == RB_WAIT_HIGH) && (rebuild_d == RB_DONE);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_free_single, free_done_i |-> busy_q)
  `TPZ_ASSERT(a_free_one_grant, $onehot0(grant_o))
  `TPZ_ASSERT(a_free_hs, free_valid_o && !free_ready_i && !heap_fault_i
                        |=> free_valid_o && $stable(free_o))
  `TPZ_ASSERT(a_free_rebuild_withdrawn, rebuild_o |-> !free_valid_o)
  `TPZ_ASSERT_KNOWN(a_free_ctrl_known, {free_valid_o, rebuild_o, busy_q})

endmodule
