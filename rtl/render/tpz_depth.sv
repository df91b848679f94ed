// =============================================================================
// tpz_depth.sv : early and late depth and stencil
// =============================================================================
`include "tpz_assert.svh"

module tpz_depth
  import tpz_pkg::*;
  import tpz_depth_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  pass_desc_t                 desc_i,
    input  partition_t                 part_i,
    // Early path, raster to ordering buffer
    input  logic                       quad_valid_i,
    output logic                       quad_ready_o,
    input  quad_beat_t                 quad_i,
    output logic                       issue_valid_o,
    input  logic                       issue_ready_i,
    output quad_beat_t                 issue_o,
    // Late path, ordering buffer to blend
    input  logic                       retire_valid_i,
    output logic                       retire_ready_o,
    input  retire_beat_t               retire_i,
    output logic                       blend_valid_o,
    input  logic                       blend_ready_i,
    output retire_beat_t               blend_o,
    // Load jobs and their tile-buffer writes, for the per-tile depth bounds
    input  logic                       job_valid_i,
    input  tile_job_t                  job_i,
    input  logic                       load_wr_valid_i,
    input  tb_wr_t                     load_wr_i,
    output logic         [        1:0] rejects_o,
    output logic         [        1:0] kept_o,
    // Tile buffer
    output logic                       tb_rd_valid_o,
    output tb_rd_t                     tb_rd_o,
    input  logic         [SLICE_W-1:0] tb_rd_data_i,
    output logic                       tb_wr_valid_o,
    output tb_wr_t                     tb_wr_o
);

  localparam int unsigned QUAD_BEAT_W = $bits(quad_beat_t);
  localparam int unsigned RETIRE_BEAT_W = $bits(retire_beat_t);
  localparam int unsigned PAYLOAD_W = (QUAD_BEAT_W > RETIRE_BEAT_W) ? QUAD_BEAT_W : RETIRE_BEAT_W;

  logic active_q;
  logic late_mode_q;
  logic tests_on_q;

  // Only the path of the pass's mode is tested, and the other one forwards.
  // The mode is taken a clock late, which the descriptor allows because it
  // holds still for a whole render, to keep the descriptor port off the
  // ready outputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      late_mode_q <= 1'b0;
      tests_on_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      late_mode_q <= (desc_i.ds.mode == DEPTH_LATE);
      tests_on_q <= (desc_i.ds.depth_test && ds_has_depth(
          desc_i.ds.fmt
      )) || (desc_i.ds.stencil_test && ds_has_stencil(
          desc_i.ds.fmt
      ));
    end
  end

  function automatic logic [3:0][MAX_SAMPLES-1:0] drop_discarded(logic [3:0][MAX_SAMPLES-1:0] cov,
                                                                 logic [3:0] discard);
    logic [3:0][MAX_SAMPLES-1:0] result;
    for (int p = 0; p < 4; p++) begin
      result[p] = discard[p] ? '0 : cov[p];
    end
    drop_discarded = result;
  endfunction

  // ===========================================================================
  // Test input from the path of the mode
  // ===========================================================================
  logic                      test_in_valid;
  logic     [ PAYLOAD_W-1:0] test_in_payload;
  logic                      test_in_test;
  logic     [    SLOT_W-1:0] test_in_slot;
  logic     [DS_GROUP_W-1:0] test_in_group;
  ds_half_t [ DS_HALVES-1:0] test_in_half;
  ds_cov_t                   test_in_cov;
  logic     [ DS_HALVES-1:0] late_first;
  logic     [QUAD_POS_W-1:0] in_pos;
  logic                      quad_test;
  logic                      retire_test;
  logic                      test_room;
  logic                      test_free_room;

  // Test flags of each input alone, so that each ready output depends on its
  // own input beat and not on the other path's
  always_comb begin
    for (int h = 0; h < DS_HALVES; h++) begin
      late_first[h] = retire_i.valid[h] && !retire_i.quad[h].tile_end
                   && (retire_i.quad[h].target == '0);
    end
    quad_test   = tests_on_q && !quad_i.quad[0].tile_end;
    retire_test = tests_on_q && (|late_first);
  end

  always_comb begin
    test_in_half = '0;
    test_in_cov  = '0;
    if (late_mode_q) begin
      test_in_valid   = retire_valid_i;
      test_in_payload = PAYLOAD_W'(retire_i);
      test_in_slot    = retire_i.valid[0] ? retire_i.quad[0].slot : retire_i.quad[DS_HALVES-1].slot;
      in_pos          = retire_i.valid[0] ? retire_i.quad[0].pos : retire_i.quad[DS_HALVES-1].pos;
      for (int h = 0; h < DS_HALVES; h++) begin
        test_in_half[h].plane = retire_i.quad[h].plane;
        test_in_half[h].back_face = retire_i.quad[h].back_face;
        test_in_half[h].x = retire_i.quad[h].x;
        test_in_half[h].y = retire_i.quad[h].y;
        if (late_first[h]) begin
          test_in_cov[h] = drop_discarded(retire_i.quad[h].cov, retire_i.quad[h].discard);
        end
      end
      test_in_test = retire_test;
    end else begin
      test_in_valid   = quad_valid_i;
      test_in_payload = PAYLOAD_W'(quad_i);
      test_in_slot    = quad_i.valid[0] ? quad_i.quad[0].slot : quad_i.quad[DS_HALVES-1].slot;
      in_pos          = quad_i.valid[0] ? quad_i.quad[0].pos : quad_i.quad[DS_HALVES-1].pos;
      for (int h = 0; h < DS_HALVES; h++) begin
        test_in_half[h].plane     = quad_i.quad[h].plane;
        test_in_half[h].back_face = quad_i.quad[h].back_face;
        test_in_half[h].x         = quad_i.quad[h].x;
        test_in_half[h].y         = quad_i.quad[h].y;
        if (quad_i.valid[h]) begin
          test_in_cov[h] = quad_i.quad[h].cov;
        end
      end
      test_in_test = quad_test;
    end
    // A quad group is one quad in Base and an aligned 4x2 block in Wide
    test_in_group = DS_GROUP_W'(in_pos >> (DS_HALVES - 1));

    // An empty half takes the position of its pair, for the frame check
    if (DS_HALVES == 2) begin
      if (late_mode_q ? !retire_i.valid[0] : !quad_i.valid[0]) begin
        test_in_half[0].x = test_in_half[DS_HALVES-1].x - FRAME_W'(2);
        test_in_half[0].y = test_in_half[DS_HALVES-1].y;
      end else if (late_mode_q ? !retire_i.valid[DS_HALVES-1] : !quad_i.valid[DS_HALVES-1]) begin
        test_in_half[DS_HALVES-1].x = test_in_half[0].x + FRAME_W'(2);
        test_in_half[DS_HALVES-1].y = test_in_half[0].y;
      end
    end
  end

  // ===========================================================================
  // Ordered test
  // ===========================================================================
  logic                    test_out_valid;
  logic                    test_out_ready;
  logic    [PAYLOAD_W-1:0] test_out_payload;
  logic                    test_out_test;
  ds_cov_t                 test_out_cov;

  tpz_depth_test #(
      .PAYLOAD_W(PAYLOAD_W)
  ) u_test (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ds_i           (desc_i.ds),
      .early_i        (!late_mode_q),
      .width_i        (desc_i.width),
      .height_i       (desc_i.height),
      .part_i         (part_i),
      .samples_log2_i (desc_i.samples_log2),
      .sample_pos_i   (desc_i.sample_pos),
      .slot_slices_i  (part_i.slot_slices),
      .att_base_i     (part_i.att_base[MAX_TARGETS]),
      .in_valid_i     (test_in_valid),
      .room_o         (test_free_room),
      .test_room_o    (test_room),
      .in_payload_i   (test_in_payload),
      .in_test_i      (test_in_test),
      .in_slot_i      (test_in_slot),
      .in_group_i     (test_in_group),
      .in_half_i      (test_in_half),
      .in_cov_i       (test_in_cov),
      .job_valid_i    (job_valid_i),
      .job_i          (job_i),
      .load_wr_valid_i(load_wr_valid_i),
      .load_wr_i      (load_wr_i),
      .rejects_o      (rejects_o),
      .kept_o         (kept_o),
      .out_valid_o    (test_out_valid),
      .out_ready_i    (test_out_ready),
      .out_payload_o  (test_out_payload),
      .out_test_o     (test_out_test),
      .out_cov_o      (test_out_cov),
      .tb_rd_valid_o  (tb_rd_valid_o),
      .tb_rd_o        (tb_rd_o),
      .tb_rd_data_i   (tb_rd_data_i),
      .tb_wr_valid_o  (tb_wr_valid_o),
      .tb_wr_o        (tb_wr_o)
  );

  // ===========================================================================
  // Issue side: tested early quads, or forwarded ones in late mode
  // ===========================================================================
  logic       issue_take;
  logic       issue_src_valid;
  logic       issue_src_drop;
  quad_beat_t issue_src;
  quad_beat_t tested_quad;
  quad_beat_t issue_q;
  logic       issue_valid_q;

  always_comb begin
    tested_quad = quad_beat_t'(test_out_payload[QUAD_BEAT_W-1:0]);
    if (test_out_test) begin
      for (int h = 0; h < DS_HALVES; h++) begin
        tested_quad.quad[h].cov = test_out_cov[h];
        tested_quad.valid[h]    = tested_quad.valid[h] && (test_out_cov[h] != '0);
      end
    end
    if (late_mode_q) begin
      issue_src_valid = quad_valid_i;
      issue_src       = quad_i;
      issue_src_drop  = 1'b0;
    end else begin
      issue_src_valid = test_out_valid;
      issue_src       = tested_quad;
      // A quad that lost every sample is not shaded
      issue_src_drop  = (tested_quad.valid == '0);
    end
  end

  assign issue_take = !issue_valid_q || issue_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else if (issue_take) begin
      issue_valid_q <= issue_src_valid && !issue_src_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_take) begin
      issue_q <= issue_src;
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_o       = issue_q;

  // ===========================================================================
  // Blend side: tested late quads, or discards cleared in early mode
  // ===========================================================================
  logic         blend_take;
  logic         blend_src_valid;
  retire_beat_t blend_src;
  retire_beat_t tested_retire;
  retire_beat_t blend_q;
  logic         blend_valid_q;
  logic [DS_HALVES-1:0][3:0][MAX_SAMPLES-1:0] quad_cov_d, quad_cov_q;
  logic [DS_HALVES-1:0] out_first;

  always_comb begin
    tested_retire = retire_beat_t'(test_out_payload[RETIRE_BEAT_W-1:0]);
    quad_cov_d    = quad_cov_q;
    for (int h = 0; h < DS_HALVES; h++) begin
      out_first[h] = tested_retire.valid[h] && !tested_retire.quad[h].tile_end
                  && (tested_retire.quad[h].target == '0);
      // Later beats of a quad take the coverage its first beat ended with
      if (out_first[h]) begin
        quad_cov_d[h] = test_out_test ? test_out_cov[h] :
            drop_discarded(tested_retire.quad[h].cov, tested_retire.quad[h].discard);
      end
      if (tested_retire.valid[h] && !tested_retire.quad[h].tile_end) begin
        tested_retire.quad[h].cov = quad_cov_d[h];
      end
    end
    if (late_mode_q) begin
      blend_src_valid = test_out_valid;
      blend_src       = tested_retire;
    end else begin
      blend_src_valid = retire_valid_i;
      blend_src       = retire_i;
      for (int h = 0; h < DS_HALVES; h++) begin
        blend_src.quad[h].cov = drop_discarded(retire_i.quad[h].cov, retire_i.quad[h].discard);
      end
    end
  end

  assign blend_take = !blend_valid_q || blend_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blend_valid_q <= 1'b0;
      quad_cov_q    <= '0;
    end else begin
      if (blend_take) begin
        blend_valid_q <= blend_src_valid;
      end
      if (late_mode_q && test_out_valid && test_out_ready) begin
        quad_cov_q <= quad_cov_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (blend_take) begin
      blend_q <= blend_src;
    end
  end

  assign blend_valid_o = blend_valid_q;
  assign blend_o = blend_q;

  // ===========================================================================
  // Input and test-output handshakes
  // ===========================================================================
  assign test_out_ready = late_mode_q ? blend_take : (issue_take || issue_src_drop);
  assign quad_ready_o = active_q && (late_mode_q ? issue_take
                                               : (quad_test ? test_room : test_free_room));
  assign retire_ready_o = active_q && (late_mode_q ? (retire_test ? test_room : test_free_room)
                                                   : blend_take);

  logic unused_desc;
  assign unused_desc = ^{desc_i, part_i};

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT_HANDSHAKE(a_depth_quad_hold, quad_valid_i, quad_ready_o, quad_i)
  `TPZ_ASSERT_HANDSHAKE(a_depth_retire_hold, retire_valid_i, retire_ready_o, retire_i)
  `TPZ_ASSERT_HANDSHAKE(a_depth_issue_hold, issue_valid_o, issue_ready_i, issue_o)
  `TPZ_ASSERT_HANDSHAKE(a_depth_blend_hold, blend_valid_o, blend_ready_i, blend_o)
  `TPZ_ASSERT(a_depth_ready_in_reset, !active_q |-> !quad_ready_o && !retire_ready_o)

`ifndef SYNTHESIS
  // The mode and test flags taken a clock late equal the descriptor whenever
  // a beat is offered, because the descriptor holds still under traffic
  logic late_mode_now;
  logic tests_on_now;
  logic mode_steady;
  assign late_mode_now = (desc_i.ds.mode == DEPTH_LATE);
  assign tests_on_now = (desc_i.ds.depth_test && ds_has_depth(
      desc_i.ds.fmt
  )) || (desc_i.ds.stencil_test && ds_has_stencil(
      desc_i.ds.fmt
  ));
  assign mode_steady = (late_mode_q == late_mode_now) && (tests_on_q == tests_on_now);
`endif
  `TPZ_ASSERT(a_depth_mode_steady, active_q && (quad_valid_i || retire_valid_i) |-> mode_steady)
  if (DS_HALVES == 2) begin : g_block_check
    // Both quads of a tested beat must share one tile-buffer row group
    `TPZ_ASSERT(a_depth_early_block,
                quad_valid_i && (&quad_i.valid) && !quad_i.quad[0].tile_end
                                     |-> quad_i.quad[0].pos[QUAD_POS_W-1:1]
                                         == quad_i.quad[1].pos[QUAD_POS_W-1:1])
    `TPZ_ASSERT(a_depth_late_block,
                retire_valid_i && (&retire_i.valid) && !retire_i.quad[0].tile_end
                                    |-> retire_i.quad[0].pos[QUAD_POS_W-1:1]
                                        == retire_i.quad[1].pos[QUAD_POS_W-1:1])
  end

endmodule
