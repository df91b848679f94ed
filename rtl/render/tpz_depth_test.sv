// =============================================================================
// tpz_depth_test.sv : ordered depth and stencil test of quad beats
// =============================================================================
`include "tpz_assert.svh"

module tpz_depth_test
  import tpz_pkg::*;
  import tpz_depth_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 64
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  ds_desc_t                      ds_i,
    input  logic                          early_i,
    input  logic        [    FRAME_W-1:0] width_i,
    input  logic        [    FRAME_W-1:0] height_i,
    input  partition_t                    part_i,
    input  logic        [            1:0] samples_log2_i,
    input  sample_pos_t [            7:0] sample_pos_i,
    input  logic        [SLICE_CNT_W-1:0] slot_slices_i,
    input  logic        [SLICE_CNT_W-1:0] att_base_i,
    // Beats in order; a test beat carries its rows' data
    input  logic                          in_valid_i,
    // Ready for a beat without a test, and for one with a test
    output logic                          room_o,
    output logic                          test_room_o,
    input  logic        [  PAYLOAD_W-1:0] in_payload_i,
    input  logic                          in_test_i,
    input  logic        [     SLOT_W-1:0] in_slot_i,
    input  logic        [ DS_GROUP_W-1:0] in_group_i,
    input  ds_half_t    [  DS_HALVES-1:0] in_half_i,
    input  ds_cov_t                       in_cov_i,
    // Load jobs and their tile-buffer writes, for the depth bounds
    input  logic                          job_valid_i,
    input  tile_job_t                     job_i,
    input  logic                          load_wr_valid_i,
    input  tb_wr_t                        load_wr_i,
    output logic        [            1:0] rejects_o,
    output logic        [            1:0] kept_o,
    // Beats in the same order, with the coverage that passed
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output logic        [  PAYLOAD_W-1:0] out_payload_o,
    output logic                          out_test_o,
    output ds_cov_t                       out_cov_o,
    // Tile buffer
    output logic                          tb_rd_valid_o,
    output tb_rd_t                        tb_rd_o,
    input  logic        [    SLICE_W-1:0] tb_rd_data_i,
    output logic                          tb_wr_valid_o,
    output tb_wr_t                        tb_wr_o
);

  // Deep enough to keep one row per clock through the test latency
  localparam int unsigned PAYLOAD_DEPTH = 52;
  localparam int unsigned RESULT_DEPTH = 44;
  // The result queue holds a power-of-two number of entries, so that no read
  // index passes the end of its storage, while the credits keep RESULT_DEPTH
  localparam int unsigned RESULT_SLOTS = 64;
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_SLOTS + 1);
  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================
  logic                   payload_ready;
  logic                   seq_busy_q;
  logic [DS_SAMPLE_W-1:0] seq_sample_q;
  logic                   seq_last;
  logic                   seq_free;
  logic [   CREDIT_W-1:0] credits_q;
  logic                   in_ready;
  logic                   accept;
  logic                   accept_test;
  logic                   result_pop;

  // Last sample index, taken a clock late like the other descriptor fields,
  // to keep the descriptor port off the input ready
  logic [DS_SAMPLE_W-1:0] last_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sample_q <= '0;
    end else begin
      last_sample_q <= DS_SAMPLE_W'((1 << samples_log2_i) - 1);
    end
  end

  assign seq_last    = seq_busy_q && (seq_sample_q == last_sample_q);
  assign seq_free    = !seq_busy_q || seq_last;
  assign room_o      = active_q && payload_ready;
  assign test_room_o = room_o && seq_free && (credits_q != '0);
  assign in_ready    = in_test_i ? test_room_o : room_o;
  assign accept      = in_valid_i && in_ready;
  assign accept_test = accept && in_test_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(RESULT_DEPTH);
    end else begin
      credits_q <= credits_q - CREDIT_W'(accept_test) + CREDIT_W'(result_pop);
    end
  end

  // ===========================================================================
  // Payload queue
  // ===========================================================================
  logic               payload_valid;
  logic [PAYLOAD_W:0] payload_head;

  tpz_raster_fifo #(
      .WIDTH(PAYLOAD_W + 1),
      .DEPTH(PAYLOAD_DEPTH)
  ) u_payload (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (payload_ready),
      .in_data_i  ({in_test_i, in_payload_i}),
      .out_valid_o(payload_valid),
      .out_ready_i(out_valid_o && out_ready_i),
      .out_data_o (payload_head)
  );

  // ===========================================================================
  // Row sequencer, one tile-buffer row per sample
  // ===========================================================================
  logic     [    SLOT_W-1:0] seq_slot_q;
  logic     [DS_GROUP_W-1:0] seq_group_q;
  ds_half_t [ DS_HALVES-1:0] seq_half_q;
  ds_cov_t                   seq_cov_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_busy_q <= 1'b0;
    end else if (accept_test) begin
      seq_busy_q <= 1'b1;
    end else if (seq_last) begin
      seq_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_test) begin
      seq_sample_q <= '0;
      seq_slot_q   <= in_slot_i;
      seq_group_q  <= in_group_i;
      seq_half_q   <= in_half_i;
      seq_cov_q    <= in_cov_i;
    end else if (seq_busy_q) begin
      seq_sample_q <= seq_sample_q + 1'b1;
    end
  end

  // Row of the depth attachment: group * S + sample
  ds_row_t row_d, row_q;
  logic                   row_valid_q;
  logic [   DS_ROW_W-1:0] row_index;
  logic [SLICE_IDX_W-1:0] slot_base;

  always_comb begin
    row_index = (DS_ROW_W'(seq_group_q) << samples_log2_i) | DS_ROW_W'(seq_sample_q);
    slot_base = (seq_slot_q[0] ? SLICE_IDX_W'(SLICES_PER_BANK) : '0)
              + (seq_slot_q[1] ? SLICE_IDX_W'(slot_slices_i) : '0);

    row_d.half = seq_half_q;
    row_d.ctrl.last = seq_last;
    row_d.ctrl.sample = seq_sample_q;
    row_d.ctrl.slot = seq_slot_q;
    row_d.ctrl.group = seq_group_q;
    row_d.ctrl.slice     = slot_base + SLICE_IDX_W'(att_base_i)
                         + SLICE_IDX_W'(row_index >> SLICE_ADDR_W);
    row_d.ctrl.addr = row_index[SLICE_ADDR_W-1:0];
    for (int h = 0; h < DS_HALVES; h++) begin
      row_d.ctrl.back_face[h] = seq_half_q[h].back_face;
      for (int p = 0; p < 4; p++) begin
        row_d.ctrl.active[4*h+p] = seq_cov_q[h][p][seq_sample_q];
        row_d.ctrl.in_frame[4*h+p] = (seq_half_q[h].x + FRAME_W'(p % 2) < width_i)
                                  && (seq_half_q[h].y + FRAME_W'(p / 2) < height_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= seq_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    row_q <= row_d;
  end

  // ===========================================================================
  // Depth of every lane at the row's sample
  // ===========================================================================
  logic      [DS_HALVES-1:0]       value_valid;
  logic      [    LANES-1:0][31:0] value;
  logic      [    LANES-1:0][31:0] key;
  ds_range_t [DS_HALVES-1:0]       quad_range;
  logic      [DS_HALVES-1:0]       quad_nan;

  for (genvar h = 0; h < DS_HALVES; h++) begin : g_half
    tpz_depth_eval u_eval (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .fmt_i   (ds_i.fmt),
        .valid_i (row_valid_q),
        .plane_i (row_q.half[h].plane),
        .x_i     (row_q.half[h].x),
        .y_i     (row_q.half[h].y),
        .pos_i   (sample_pos_i[row_q.ctrl.sample]),
        .active_i(row_q.ctrl.active[4*h+:4]),
        .valid_o (value_valid[h]),
        .value_o (value[4*h+:4]),
        .key_o   (key[4*h+:4]),
        .range_o (quad_range[h]),
        .nan_o   (quad_nan[h])
    );
  end

  logic         ctrl_valid;
  ds_row_ctrl_t ctrl;

  tpz_raster_delay #(
      .WIDTH ($bits(ds_row_ctrl_t)),
      .STAGES(DS_EVAL_LAT)
  ) u_ctrl_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .valid_i(row_valid_q),
      .data_i (row_q.ctrl),
      .valid_o(ctrl_valid),
      .data_o (ctrl)
  );

  // ===========================================================================
  // Read, test and write
  // ===========================================================================
  logic                                 result_valid;
  logic                                 result_last;
  logic         [DS_SAMPLE_W-1:0]       result_sample;
  logic         [      LANES-1:0]       result_pass;

  // ===========================================================================
  // Per-tile depth bounds
  // ===========================================================================
  logic                                 checked_valid;
  ds_row_ctrl_t                         checked;
  logic         [      LANES-1:0][31:0] checked_value;
  logic                                 checked_skip;

  tpz_depth_bounds u_bounds (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ds_i           (ds_i),
      .early_i        (early_i),
      .width_i        (width_i),
      .height_i       (height_i),
      .part_i         (part_i),
      .job_valid_i    (job_valid_i),
      .job_i          (job_i),
      .load_wr_valid_i(load_wr_valid_i),
      .load_wr_i      (load_wr_i),
      .row_valid_i    (ctrl_valid),
      .row_i          (ctrl),
      .value_i        (value),
      .key_i          (key),
      .half_range_i   (quad_range),
      .row_nan_i      (|quad_nan),
      .row_valid_o    (checked_valid),
      .row_o          (checked),
      .value_o        (checked_value),
      .row_skip_o     (checked_skip),
      .rejects_o      (rejects_o),
      .kept_o         (kept_o)
  );

  tpz_depth_rmw u_rmw (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ds_i           (ds_i),
      .row_valid_i    (checked_valid),
      .row_i          (checked),
      .value_i        (checked_value),
      .row_skip_i     (checked_skip),
      .tb_rd_valid_o  (tb_rd_valid_o),
      .tb_rd_o        (tb_rd_o),
      .tb_rd_data_i   (tb_rd_data_i),
      .tb_wr_valid_o  (tb_wr_valid_o),
      .tb_wr_o        (tb_wr_o),
      .result_valid_o (result_valid),
      .result_last_o  (result_last),
      .result_sample_o(result_sample),
      .result_pass_o  (result_pass)
  );

  // ===========================================================================
  // Coverage per beat
  // ===========================================================================
  ds_cov_t gathered_q;
  ds_cov_t gathered;
  logic    result_ready;
  logic    cov_valid;
  ds_cov_t cov_head;
  logic [RESULT_COUNT_W-1:0] result_count;

  always_comb begin
    gathered = (result_sample == '0) ? '0 : gathered_q;
    for (int h = 0; h < DS_HALVES; h++) begin
      for (int p = 0; p < 4; p++) begin
        gathered[h][p][result_sample] = result_pass[4*h+p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid) begin
      gathered_q <= gathered;
    end
  end

  tpz_fifo #(
      .WIDTH($bits(ds_cov_t)),
      .DEPTH(RESULT_SLOTS)
  ) u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (result_valid && result_last),
      .in_ready_o (result_ready),
      .in_data_i  (gathered),
      .out_valid_o(cov_valid),
      .out_ready_i(result_pop),
      .out_data_o (cov_head),
      .count_o    (result_count)
  );

  // ===========================================================================
  // Output in arrival order
  // ===========================================================================
  assign out_test_o    = payload_head[PAYLOAD_W];
  assign out_payload_o = payload_head[PAYLOAD_W-1:0];
  assign out_cov_o     = cov_head;
  assign out_valid_o   = payload_valid && (!out_test_o || cov_valid);
  assign result_pop    = out_valid_o && out_ready_i && out_test_o;

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT(a_test_result_room, result_valid && result_last |-> result_ready)
  `TPZ_ASSERT(a_test_eval_aligned, value_valid == {DS_HALVES{ctrl_valid}})
  `TPZ_ASSERT(a_test_credit_range,
              RESULT_COUNT_W'(credits_q) + result_count <= RESULT_COUNT_W'(RESULT_DEPTH))
  `TPZ_ASSERT(a_test_ready_in_reset, !active_q |-> !room_o && !test_room_o)
  `TPZ_ASSERT(a_test_samples_steady,
              seq_busy_q |-> last_sample_q == DS_SAMPLE_W'((1 << samples_log2_i) - 1))
  `TPZ_ASSERT_KNOWN(a_test_in_known, in_test_i, in_valid_i)

endmodule
