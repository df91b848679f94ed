// =============================================================================
// tpz_order_retire.sv : retire pick, beat sequencing and output queue
// =============================================================================
`include "tpz_assert.svh"

module tpz_order_retire
  import tpz_pkg::*;
  import tpz_order_pkg::*;
#(
    parameter int unsigned TAGS = NUM_TAGS,
    localparam int unsigned GROUPS = TAGS / ORD_LANES,
    localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic          [ ORD_BEATS_W-1:0] beats_i,
    input  logic          [        TAGS-1:0] ready_i,
    input  logic          [        TAGS-1:0] busy_i,
    // Picked tags, marked in the tag state
    output logic                             pick_o,
    output logic          [        TAGS-1:0] pick_tags_o,
    // Reads of the per-tag stores, data one clock later
    output logic          [   ORD_LANES-1:0] rd_en_o,
    output logic          [     GROUP_W-1:0] rd_group_o,
    output logic          [ORD_TARGET_W-1:0] rd_target_o,
    input  order_meta_t   [   ORD_LANES-1:0] meta_i,
    input  order_result_t [   ORD_LANES-1:0] result_i,
    // Retire stream
    output logic                             retire_valid_o,
    input  logic                             retire_ready_i,
    output retire_beat_t                     retire_o,
    output logic                             empty_o
);

  localparam int unsigned ENTRY_W = 1 + $bits(retire_t);
  localparam int unsigned COUNT_W = $clog2(ORD_RETIRE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Group readiness
  // ---------------------------------------------------------------------------
  // A group is preferred when every quad issued in it is ready, so the two
  // halves of a Wide block leave together and blend writes them as one row.
  logic [GROUPS-1:0] group_full;
  logic [GROUPS-1:0] group_any;

  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      group_full[k] = 1'b1;
      group_any[k]  = 1'b0;
      for (int l = 0; l < ORD_LANES; l++) begin
        group_any[k]  = group_any[k] | ready_i[k*ORD_LANES+l];
        group_full[k] = group_full[k] & (ready_i[k*ORD_LANES+l] | !busy_i[k*ORD_LANES+l]);
      end
      group_full[k] = group_full[k] & group_any[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Pick register
  // ---------------------------------------------------------------------------
  logic                 pick_valid_q;
  logic [  GROUP_W-1:0] pick_group_q;
  logic [ORD_LANES-1:0] pick_mask_q;

  localparam int unsigned CLASSES = (ORD_LANES > 1) ? 2 : 1;

  logic [  CLASSES-1:0][GROUPS-1:0] pick_request;
  logic                             pick_found;
  logic [   GROUPS-1:0]             pick_grant;
  logic [  GROUP_W-1:0]             pick_group;
  logic [ORD_LANES-1:0]             pick_mask;
  logic [     TAGS-1:0]             pick_tags;
  logic [ORD_LANES-1:0][GROUPS-1:0] lane_tags;
  logic                             pick_load;
  logic                             seq_load;

  if (ORD_LANES > 1) begin : g_classes
    assign pick_request = {group_any, group_full};
  end else begin : g_single_class
    assign pick_request = group_full;
  end

  tpz_order_pick #(
      .WIDTH  (GROUPS),
      .CLASSES(CLASSES),
      .ROTATE (1'b1)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pick_request),
      .take_i   (pick_load),
      .found_o  (pick_found),
      .grant_o  (pick_grant),
      .index_o  (pick_group)
  );

  // The picked tags come from the one-hot grant, so no index decode sits on
  // the loop through picked_q
  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      for (int l = 0; l < ORD_LANES; l++) begin
        pick_tags[k*ORD_LANES+l] = pick_grant[k] && ready_i[k*ORD_LANES+l];
        lane_tags[l][k]          = pick_tags[k*ORD_LANES+l];
      end
    end
    for (int l = 0; l < ORD_LANES; l++) begin
      pick_mask[l] = |lane_tags[l];
    end
  end

  assign pick_load   = pick_found && (!pick_valid_q || seq_load);
  assign pick_o      = pick_load;
  assign pick_tags_o = pick_tags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_group_q <= '0;
      pick_mask_q  <= '0;
    end else begin
      if (pick_load) begin
        pick_valid_q <= 1'b1;
        pick_group_q <= pick_group;
        pick_mask_q  <= pick_mask;
      end else if (seq_load) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sequencer
  // ---------------------------------------------------------------------------
  logic                    seq_active_q;
  logic [     GROUP_W-1:0] seq_group_q;
  logic [   ORD_LANES-1:0] seq_mask_q;
  logic [ORD_TARGET_W-1:0] seq_target_q;
  logic                    seq_issue;
  logic                    seq_last;
  logic                    credit;
  logic [     COUNT_W-1:0] queue_count;

  logic                    rd_valid_q;
  logic [     GROUP_W-1:0] rd_group_q;
  logic [   ORD_LANES-1:0] rd_mask_q;
  logic [ORD_TARGET_W-1:0] rd_target_q;
  logic                    rd_last_q;

  // A beat is read only when the queue can take it on arrival
  assign credit    = (32'(queue_count) + 32'(rd_valid_q)) < ORD_RETIRE_DEPTH;
  assign seq_issue = seq_active_q && credit;
  assign seq_last  = (ORD_BEATS_W'(seq_target_q) + 1'b1) >= beats_i;
  assign seq_load  = pick_valid_q && (!seq_active_q || (seq_issue && seq_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_active_q <= 1'b0;
      seq_group_q  <= '0;
      seq_mask_q   <= '0;
      seq_target_q <= '0;
    end else begin
      if (seq_load) begin
        seq_active_q <= 1'b1;
        seq_group_q  <= pick_group_q;
        seq_mask_q   <= pick_mask_q;
        seq_target_q <= '0;
      end else if (seq_issue && seq_last) begin
        seq_active_q <= 1'b0;
      end else if (seq_issue) begin
        seq_target_q <= seq_target_q + 1'b1;
      end
    end
  end

  assign rd_en_o     = seq_issue ? seq_mask_q : '0;
  assign rd_group_o  = seq_group_q;
  assign rd_target_o = seq_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= seq_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_issue) begin
      rd_group_q  <= seq_group_q;
      rd_mask_q   <= seq_mask_q;
      rd_target_q <= seq_target_q;
      rd_last_q   <= seq_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue, one FIFO per lane moving in step
  // ---------------------------------------------------------------------------
  logic [ORD_LANES-1:0]              lane_out_valid;
  logic [ORD_LANES-1:0]              lane_in_ready;
  logic [ORD_LANES-1:0][ENTRY_W-1:0] lane_in;
  logic [ORD_LANES-1:0][ENTRY_W-1:0] lane_out;
  logic [ORD_LANES-1:0][COUNT_W-1:0] lane_count;
  logic                              queue_pop;

  assign queue_pop = retire_valid_o && retire_ready_i;

  for (genvar l = 0; l < ORD_LANES; l++) begin : g_lane
    retire_t beat;

    always_comb begin
      beat           = '0;
      beat.slot      = meta_i[l].slot;
      beat.pos       = meta_i[l].pos;
      beat.tag       = TAG_W'(int'(rd_group_q) * ORD_LANES + l);
      beat.target    = TARGET_W'(rd_target_q);
      beat.last      = rd_last_q;
      beat.cov       = meta_i[l].cov;
      beat.discard   = result_i[l].discard;
      beat.back_face = meta_i[l].back_face;
      beat.plane     = meta_i[l].plane;
      beat.x         = meta_i[l].x;
      beat.y         = meta_i[l].y;
      beat.color     = result_i[l].color;
    end

    // Lanes outside the picked mask carry no stored data
    assign lane_in[l] = rd_mask_q[l] ? {1'b1, beat} : '0;

    tpz_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(ORD_RETIRE_DEPTH)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (rd_valid_q),
        .in_ready_o (lane_in_ready[l]),
        .in_data_i  (lane_in[l]),
        .out_valid_o(lane_out_valid[l]),
        .out_ready_i(queue_pop),
        .out_data_o (lane_out[l]),
        .count_o    (lane_count[l])
    );

    assign retire_o.valid[l] = lane_out[l][ENTRY_W-1];
    assign retire_o.quad[l]  = lane_out[l][ENTRY_W-2:0];
  end

  assign queue_count    = lane_count[0];
  assign retire_valid_o = lane_out_valid[0];
  assign empty_o        = !pick_valid_q && !seq_active_q && !rd_valid_q && !lane_out_valid[0];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_retire_queue_room, rd_valid_q |-> &lane_in_ready)
  `TPZ_ASSERT(a_retire_lanes_in_step, lane_count == {ORD_LANES{lane_count[0]}})
  `TPZ_ASSERT(a_retire_valid_in_step, lane_out_valid == {ORD_LANES{lane_out_valid[0]}})
  `TPZ_ASSERT(a_retire_mask_nonzero, pick_load |-> pick_mask != '0)
  `TPZ_ASSERT(a_retire_beat_lane, retire_valid_o |-> retire_o.valid != '0)
  `TPZ_ASSERT_HANDSHAKE(a_retire_stable, retire_valid_o, retire_ready_i, retire_o)
  `TPZ_ASSERT_KNOWN(a_retire_valid_known, retire_valid_o)

endmodule
