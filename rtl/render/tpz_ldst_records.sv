// =============================================================================
// tpz_ldst_records.sv : store records held until their write responses
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst_records
  import tpz_pkg::*;
  import tpz_ldst_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Store side
    input  logic                    burst_valid_i,
    input  logic [             2:0] burst_count_i,
    input  logic                    rec_valid_i,
    input  logic [       CTX_W-1:0] rec_ctx_i,
    input  logic [TILE_COORD_W-1:0] rec_x_i,
    input  logic [TILE_COORD_W-1:0] rec_y_i,
    output logic                    room_o,
    input  logic                    b_valid_i,
    // Load side
    input  logic                    ld_reload_i,
    input  logic [       CTX_W-1:0] ld_ctx_i,
    input  logic [TILE_COORD_W-1:0] ld_x_i,
    input  logic [TILE_COORD_W-1:0] ld_y_i,
    input  logic                    ld_reads_i,
    output logic                    ld_hold_o,
    output logic [     NUM_CTX-1:0] ctx_empty_o
);

  localparam int unsigned RECORD_W = $clog2(STORE_RECORDS);

  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [TILE_COORD_W-1:0] x;
    logic [TILE_COORD_W-1:0] y;
    logic [MARK_W-1:0]       mark;
  } record_t;

  logic    [       MARK_W-1:0] queued_q;
  logic    [       MARK_W-1:0] resp_q;
  record_t [STORE_RECORDS-1:0] rec_q;
  logic    [STORE_RECORDS-1:0] valid_q;
  logic    [     RECORD_W-1:0] head_q;
  logic    [     RECORD_W-1:0] tail_q;
  logic    [       RECORD_W:0] count_q;
  logic                        retire;
  logic                        push;

  // ---------------------------------------------------------------------------
  // Burst and response counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      resp_q   <= '0;
    end else begin
      if (burst_valid_i) begin
        queued_q <= queued_q + MARK_W'(burst_count_i);
      end
      if (b_valid_i) begin
        resp_q <= resp_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  // Responses return in burst order on the one write ID, so only the oldest
  // record can be complete. A job with no burst shares the mark of the job
  // before it, and the count can pass that mark before the record reaches
  // the head, so the head leaves once the count is at or past its mark.
  logic [MARK_W-1:0] past_mark;

  assign push      = rec_valid_i;
  assign past_mark = resp_q - rec_q[head_q].mark;
  assign retire    = valid_q[head_q] && !past_mark[MARK_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        valid_q[tail_q] <= 1'b1;
        tail_q          <= tail_q + 1'b1;
      end
      if (retire) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= head_q + 1'b1;
      end
      count_q <= count_q + (RECORD_W + 1)'(push) - (RECORD_W + 1)'(retire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      rec_q[tail_q].ctx  <= rec_ctx_i;
      rec_q[tail_q].x    <= rec_x_i;
      rec_q[tail_q].y    <= rec_y_i;
      rec_q[tail_q].mark <= queued_q;
    end
  end

  assign room_o = (count_q < (RECORD_W + 1)'(STORE_RECORDS));

  always_comb begin
    ctx_empty_o = '1;
    for (int r = 0; r < STORE_RECORDS; r++) begin
      if (valid_q[r]) begin
        ctx_empty_o[rec_q[r].ctx] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load conflicts
  // ---------------------------------------------------------------------------
  always_comb begin
    ld_hold_o = 1'b0;
    for (int r = 0; r < STORE_RECORDS; r++) begin
      if (valid_q[r]) begin
        if (ld_reload_i) begin
          ld_hold_o |= (rec_q[r].ctx == ld_ctx_i) && (rec_q[r].x == ld_x_i) && (rec_q[r].y == ld_y_i);
        end else if (ld_reads_i) begin
          ld_hold_o |= (rec_q[r].ctx != ld_ctx_i);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_rec_push_room, push |-> !(&valid_q))
  `TPZ_ASSERT(a_rec_count, 32'(count_q) == $countones(valid_q))
  `TPZ_ASSERT(a_rec_out_window, MARK_W'(queued_q - resp_q) < MARK_W'(512))
  `TPZ_ASSERT(a_rec_resp_expected, b_valid_i |-> queued_q != resp_q)
  `TPZ_ASSERT_KNOWN(a_rec_hold_known, ld_hold_o)

endmodule
