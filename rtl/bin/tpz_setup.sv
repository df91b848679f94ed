// =============================================================================
// tpz_setup.sv : triangle input, replay buffer and setup
// =============================================================================
`include "tpz_assert.svh"

module tpz_setup
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH = 256
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Triangle input
    input  logic                      tri_valid_i,
    output logic                      tri_ready_o,
    input  tri_beat_t                 tri_i,
    // Pass configuration
    input  pass_desc_t  [NUM_CTX-1:0] ctx_desc_i,
    input  partition_t  [NUM_CTX-1:0] ctx_part_i,
    // Sequencer control
    input  logic        [  CTX_W-1:0] bin_ctx_i,
    input  logic                      bin_enable_i,
    input  logic                      fence_i,
    input  logic                      replay_i,
    input  logic                      bin_drop_i,
    output logic                      eop_accepted_o,
    output logic                      drained_o,
    // Oldest uncommitted beat and last committed triangle
    output logic                      oldest_valid_o,
    output logic                      oldest_eop_o,
    output logic        [  SEQ_W-1:0] oldest_seq_o,
    output logic        [ ADDR_W-1:0] oldest_attr_o,
    output logic                      last_commit_valid_o,
    output logic        [  SEQ_W-1:0] last_commit_seq_o,
    output logic        [ ADDR_W-1:0] last_commit_attr_o,
    // Commit from the list writer, one beat per pulse
    input  logic                      commit_i,
    // To the walker
    output logic                      prim_valid_o,
    input  logic                      prim_ready_i,
    output setup_prim_t               prim_o,
    output logic                      tri_accepted_o
);

  // ===========================================================================
  // Input control
  // ===========================================================================
  logic                  live_q;
  logic                  fenced_q;
  logic                  marker_seen_q;
  logic                  geom_en;
  logic                  geom_empty;
  logic                  full;
  logic                  marker_held;
  logic                  replay_busy;
  logic                  rd_valid;
  logic                  rd_take;
  tri_beat_t             rd_beat;
  logic      [CTX_W-1:0] rd_ctx;
  logic                  ready_run;
  logic                  ready_drop;
  logic                  accept;
  logic                  take_input;

  // After a marker no beat is taken until bin_enable has been low, and none
  // while the marker is still uncommitted, so the next pass never joins it.
  // During an abort the beats of the pass are taken and dropped up to and
  // including its marker. When the abort follows a fence, dropping waits one
  // clock for fenced_q to clear.
  assign ready_run   = live_q && !fenced_q && !fence_i && !replay_busy && bin_enable_i
                       && !marker_seen_q && !marker_held && !full && geom_en;
  assign ready_drop = live_q && !fenced_q && bin_enable_i && !marker_seen_q;
  assign tri_ready_o = bin_drop_i ? ready_drop : ready_run;
  assign accept = tri_valid_i && tri_ready_o;
  assign take_input = accept && !bin_drop_i;
  assign rd_take = rd_valid && geom_en && !fence_i && !bin_drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= 1'b0;
      fenced_q       <= 1'b0;
      marker_seen_q  <= 1'b0;
      eop_accepted_o <= 1'b0;
      tri_accepted_o <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (fence_i) begin
        fenced_q <= 1'b1;
      end else if (replay_i || bin_drop_i) begin
        fenced_q <= 1'b0;
      end
      if (accept && tri_i.eop) begin
        marker_seen_q <= 1'b1;
      end else if (!bin_enable_i) begin
        marker_seen_q <= 1'b0;
      end
      eop_accepted_o <= accept && tri_i.eop;
      tri_accepted_o <= accept && !tri_i.eop;
    end
  end

  // ===========================================================================
  // Replay buffer
  // ===========================================================================
  tpz_setup_replay #(
      .DEPTH(REPLAY_DEPTH)
  ) u_replay (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_i             (take_input),
      .push_beat_i        (tri_i),
      .push_ctx_i         (bin_ctx_i),
      .full_o             (full),
      .marker_held_o      (marker_held),
      .commit_i           (commit_i),
      .clear_i            (bin_drop_i),
      .replay_i           (replay_i),
      .cancel_i           (fence_i),
      .replay_busy_o      (replay_busy),
      .rd_valid_o         (rd_valid),
      .rd_take_i          (rd_take),
      .rd_beat_o          (rd_beat),
      .rd_ctx_o           (rd_ctx),
      .oldest_valid_o     (oldest_valid_o),
      .oldest_eop_o       (oldest_eop_o),
      .oldest_seq_o       (oldest_seq_o),
      .oldest_attr_o      (oldest_attr_o),
      .last_commit_valid_o(last_commit_valid_o),
      .last_commit_seq_o  (last_commit_seq_o),
      .last_commit_attr_o (last_commit_attr_o)
  );

  // ===========================================================================
  // Geometry pipeline
  // ===========================================================================
  tpz_setup_geom u_geom (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (fence_i || bin_drop_i),
      .ctx_desc_i  (ctx_desc_i),
      .ctx_part_i  (ctx_part_i),
      .en_o        (geom_en),
      .in_valid_i  (take_input || rd_take),
      .in_beat_i   (rd_take ? rd_beat : tri_i),
      .in_ctx_i    (rd_take ? rd_ctx : bin_ctx_i),
      .prim_valid_o(prim_valid_o),
      .prim_ready_i(prim_ready_i),
      .prim_o      (prim_o),
      .empty_o     (geom_empty)
  );

  assign drained_o = geom_empty && !replay_busy;

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT(a_setup_fence_replay, !(fence_i && replay_i))
  `TPZ_ASSERT(a_setup_one_source, !(take_input && rd_take))
  `TPZ_ASSERT(a_setup_abort_no_replay, bin_drop_i |-> !replay_i)
  `TPZ_ASSERT(a_setup_no_input_fenced, fenced_q |-> !tri_ready_o)
  `TPZ_ASSERT(a_setup_marker_blocks, eop_accepted_o |-> !tri_ready_o)
  `TPZ_ASSERT(a_setup_prim_handshake,
              prim_valid_o && !prim_ready_i && !fence_i && !bin_drop_i |=> prim_valid_o && $stable
              (prim_o))
  `TPZ_ASSERT_KNOWN(a_setup_ready_known, tri_ready_o)
  `TPZ_ASSERT_KNOWN(a_setup_prim_valid_known, prim_valid_o)
  `TPZ_ASSERT_KNOWN(a_setup_oldest_valid_known, oldest_valid_o)

endmodule
