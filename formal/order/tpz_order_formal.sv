// =============================================================================
// tpz_order_formal.sv : retire order harness, 4 tags, 2 positions
// =============================================================================
module tpz_order_formal
  import tpz_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       issue_valid_i,
    input logic       issue_pos_i,
    input logic       quad_ready_i,
    input logic       result_valid_i,
    input logic [1:0] result_tag_i,
    input logic       retire_ready_i,
    input logic       wb_valid_i,
    input logic [1:0] wb_tag_i
);

  localparam int unsigned TAGS = 4;
  localparam int unsigned POSITIONS = 2;
  localparam int unsigned COUNT_W = 4;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                                        issue_ready;
  quad_beat_t                                  issue;
  logic                                        quad_valid;
  shader_issue_t                               quad;
  logic                                        result_ready;
  shader_return_t                              result;
  logic                                        retire_valid;
  retire_beat_t                                retire;
  logic                                        drained;
  logic           [   SLOT_W-1:0]              drained_slot;
  logic                                        idle;

  // Per position, quads issued and quads written back, modulo 16
  logic           [POSITIONS-1:0][COUNT_W-1:0] issued_q;
  logic           [POSITIONS-1:0][COUNT_W-1:0] done_q;

  always_comb begin
    issue                = '0;
    issue.valid[0]       = 1'b1;
    issue.quad[0].pos    = QUAD_POS_W'(issue_pos_i);
    issue.quad[0].seq    = SEQ_W'(issued_q[issue_pos_i]);
    issue.quad[0].attr   = ADDR_W'(issue_pos_i);
    issue.quad[0].cov[0] = '1;
    result               = '0;
    result.valid[0]      = 1'b1;
    result.res[0].tag    = TAG_W'(result_tag_i);
    result.res[0].last   = 1'b1;
  end

  tpz_order #(
      .TAGS     (TAGS),
      .POSITIONS(POSITIONS)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_i        ('0),
      .part_i        ('0),
      .render_pass_i ('0),
      .issue_valid_i (issue_valid_i),
      .issue_ready_o (issue_ready),
      .issue_i       (issue),
      .quad_valid_o  (quad_valid),
      .quad_ready_i  (quad_ready_i),
      .quad_o        (quad),
      .result_valid_i(result_valid_i),
      .result_ready_o(result_ready),
      .result_i      (result),
      .retire_valid_o(retire_valid),
      .retire_ready_i(retire_ready_i),
      .retire_o      (retire),
      .wb_done_i     (wb_valid_i),
      .wb_done_tag_i (TAG_W'(wb_tag_i)),
      .drained_o     (drained),
      .drained_slot_o(drained_slot),
      .idle_o        (idle)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic                         init_q = 1'b1;
  logic                         held_valid_q;
  logic                         held_pos_q;
  logic [TAGS-1:0]              awaiting_q;  // issued to the shader, no result yet
  logic [TAGS-1:0]              retired_q;  // retired, no write-back yet
  logic [TAGS-1:0][COUNT_W-1:0] ticket_q;
  logic [TAGS-1:0]              tag_pos_q;

  logic                         issue_fire;
  logic                         quad_fire;
  logic                         result_fire;
  logic                         retire_fire;
  logic [     1:0]              quad_tag;
  logic [     1:0]              retire_tag;

  assign issue_fire  = issue_valid_i && issue_ready;
  assign quad_fire   = quad_valid && quad_ready_i && quad.valid[0];
  assign result_fire = result_valid_i && result_ready;
  assign retire_fire = retire_valid && retire_ready_i && retire.valid[0];
  assign quad_tag    = quad.quad[0].tag[1:0];
  assign retire_tag  = retire.quad[0].tag[1:0];

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      awaiting_q   <= '0;
      retired_q    <= '0;
      issued_q     <= '0;
      done_q       <= '0;
    end else begin
      held_valid_q <= issue_valid_i && !issue_ready;
      held_pos_q   <= issue_pos_i;
      if (issue_fire) begin
        issued_q[issue_pos_i] <= issued_q[issue_pos_i] + 1'b1;
      end
      if (quad_fire) begin
        awaiting_q[quad_tag] <= 1'b1;
        ticket_q[quad_tag]   <= COUNT_W'(quad.quad[0].seq);
        tag_pos_q[quad_tag]  <= quad.quad[0].attr[0];
      end
      if (result_fire) begin
        awaiting_q[result_tag_i] <= 1'b0;
      end
      if (retire_fire && retire.quad[0].last) begin
        retired_q[retire_tag] <= 1'b1;
      end
      if (wb_valid_i) begin
        retired_q[wb_tag_i]         <= 1'b0;
        done_q[tag_pos_q[wb_tag_i]] <= done_q[tag_pos_q[wb_tag_i]] + 1'b1;
      end
    end
  end

  // Reset first, then never again
  always_comb begin
    assume (rst_ni == !init_q);
    // A beat stays up, unchanged, until taken
    if (held_valid_q) begin
      assume (issue_valid_i && issue_pos_i == held_pos_q);
    end
    // Results only for quads the shader holds, write-back only after retire
    if (result_valid_i) begin
      assume (awaiting_q[result_tag_i]);
    end
    if (wb_valid_i) begin
      assume (retired_q[wb_tag_i] && !(retire_fire && retire_tag == wb_tag_i));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A quad retires only as the oldest quad at its position that has not
  // written back, so retire order at each position follows issue order.
  always_comb begin
    if (rst_ni && retire_fire) begin
      assert (ticket_q[retire_tag] == done_q[tag_pos_q[retire_tag]]);
      assert (!awaiting_q[retire_tag] && !retired_q[retire_tag]);
      assert (retire.quad[0].pos[0] == tag_pos_q[retire_tag]);
    end
  end

  // Cover: a younger quad's result is in before the older quad at its
  // position has written back
  logic [TAGS-1:0] early_q;

  always_ff @(posedge clk_i) begin
    if (result_fire) begin
      early_q[result_tag_i] <= ticket_q[result_tag_i] != done_q[tag_pos_q[result_tag_i]];
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (retire_fire && early_q[retire_tag] && ticket_q[retire_tag] == COUNT_W'(1));
    end
  end

endmodule
