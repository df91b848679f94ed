// =============================================================================
// tpz_ldst.sv : tile load, store and resolve burst engine
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst
  import tpz_pkg::*;
  import tpz_ldst_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  pass_desc_t                desc_i,
    input  partition_t                part_i,
    // Jobs from the sequencer
    input  logic                      ld_valid_i,
    output logic                      ld_ready_o,
    input  tile_job_t                 ld_job_i,
    output logic                      ld_done_o,
    output logic        [ SLOT_W-1:0] ld_done_slot_o,
    input  logic                      st_valid_i,
    output logic                      st_ready_o,
    input  tile_job_t                 st_job_i,
    output logic                      st_done_o,
    output logic        [ SLOT_W-1:0] st_done_slot_o,
    output logic                      idle_o,
    output logic                      jobs_idle_o,
    output logic        [NUM_CTX-1:0] ctx_idle_o,
    // Tile buffer
    output logic                      tb_rd_valid_o,
    output tb_rd_t                    tb_rd_o,
    input  logic        [SLICE_W-1:0] tb_rd_data_i,
    output logic                      tb_wr_valid_o,
    output tb_wr_t                    tb_wr_o,
    // Memory
    output axi_rt_req_t               axi_req_o,
    input  axi_rt_rsp_t               axi_rsp_i,
    output err_report_t               err_o,
    output logic        [        6:0] rd_bytes_o,
    output logic        [        6:0] wr_bytes_o
);

  // Ready outputs stay low until the first clock after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Frame clip, a clock ahead of the jobs. The tile adds then start from
  // registers, because an input that fed them used most of the clock.
  tile_clip_t clip_q;

  always_ff @(posedge clk_i) begin
    clip_q <= tile_clip(desc_i, part_i);
  end

  // ---------------------------------------------------------------------------
  // Load and clear
  // ---------------------------------------------------------------------------
  logic                              ld_job_ready;
  logic                              ld_cmd_valid;
  logic                              ld_cmd_ready;
  ld_cmd_t                           ld_cmd;
  logic                              ld_clr_valid;
  logic                              ld_clr_ready;
  logic        [          1:0][31:0] ld_clr;
  logic                              ld_strip_ready;
  logic                              ld_strip_done;
  logic        [  SB_ADDR_W:0]       ld_strip_beats;
  logic                              ld_sb_rd_en;
  logic        [SB_ADDR_W-1:0]       ld_sb_rd_addr;
  logic        [RT_DATA_W-1:0]       ld_sb_rd_data;
  logic                              ld_r_ready;
  err_report_t                       ld_err;
  logic                              ld_busy;
  logic                              tbwr_busy;

  logic                              ld_hold;

  assign ld_ready_o = ld_job_ready && active_q && !ld_hold;

  tpz_ldst_load u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_i       (desc_i),
      .part_i       (part_i),
      .clip_i       (clip_q),
      .job_valid_i  (ld_valid_i && active_q && !ld_hold),
      .job_ready_o  (ld_job_ready),
      .job_i        (ld_job_i),
      .cmd_valid_o  (ld_cmd_valid),
      .cmd_ready_i  (ld_cmd_ready),
      .cmd_o        (ld_cmd),
      .clr_valid_o  (ld_clr_valid),
      .clr_ready_i  (ld_clr_ready),
      .clr_o        (ld_clr),
      .strip_ready_o(ld_strip_ready),
      .strip_done_i (ld_strip_done),
      .strip_beats_i(ld_strip_beats),
      .sb_rd_en_i   (ld_sb_rd_en),
      .sb_rd_addr_i (ld_sb_rd_addr),
      .sb_rd_data_o (ld_sb_rd_data),
      .ar_valid_o   (axi_req_o.ar_valid),
      .ar_ready_i   (axi_rsp_i.ar_ready),
      .ar_o         (axi_req_o.ar),
      .r_valid_i    (axi_rsp_i.r_valid),
      .r_ready_o    (ld_r_ready),
      .r_i          (axi_rsp_i.r),
      .err_o        (ld_err),
      .rd_bytes_o   (rd_bytes_o),
      .busy_o       (ld_busy)
  );

  assign axi_req_o.r_ready = ld_r_ready;

  tpz_ldst_tbwr u_tbwr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (ld_cmd_valid),
      .cmd_ready_o  (ld_cmd_ready),
      .cmd_i        (ld_cmd),
      .clr_valid_i  (ld_clr_valid),
      .clr_ready_o  (ld_clr_ready),
      .clr_i        (ld_clr),
      .strip_ready_i(ld_strip_ready),
      .strip_done_o (ld_strip_done),
      .strip_beats_o(ld_strip_beats),
      .sb_rd_en_o   (ld_sb_rd_en),
      .sb_rd_addr_o (ld_sb_rd_addr),
      .sb_rd_data_i (ld_sb_rd_data),
      .tb_wr_valid_o(tb_wr_valid_o),
      .tb_wr_o      (tb_wr_o),
      .done_o       (ld_done_o),
      .done_slot_o  (ld_done_slot_o),
      .busy_o       (tbwr_busy)
  );

  // ---------------------------------------------------------------------------
  // Store and resolve
  // ---------------------------------------------------------------------------
  logic                           st_job_ready;
  logic                           res_start;
  logic                           res_valid;
  row_t                           res_row;
  color_fmt_e                     res_fmt;
  logic        [             1:0] res_s_log2;
  logic                           res_e_log2;
  logic        [             2:0] res_block_log2;
  logic        [             2:0] res_group;
  logic                           res_ready;
  logic                           res_idle;
  logic                           res_claim_ok;
  logic                           res_claim;
  logic                           res_out_valid;
  row_t                           res_out_row;
  logic        [      L_LOG2-1:0] res_out_index;
  logic                           res_out_last;
  logic                           wo_valid;
  logic                           wo_ready;
  wo_cmd_t                        wo_cmd;
  logic                           st_strip_ready;
  logic                           st_strip_done;
  logic        [     SB_ADDR_W:0] st_strip_beats;
  logic                           st_sb_rd_en;
  logic        [   SB_ADDR_W-1:0] st_sb_rd_addr;
  logic        [   RT_DATA_W-1:0] st_sb_rd_data;
  logic                           b_ready;
  err_report_t                    st_err;
  logic                           st_busy;
  logic                           wo_busy;

  logic                           rec_room;
  logic                           burst_valid;
  logic        [             2:0] burst_count;
  logic                           rec_valid;
  logic        [       CTX_W-1:0] rec_ctx;
  logic        [TILE_COORD_W-1:0] rec_x;
  logic        [TILE_COORD_W-1:0] rec_y;

  assign st_ready_o = st_job_ready && active_q && rec_room;

  tpz_ldst_store u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_i          (desc_i),
      .part_i          (part_i),
      .clip_i          (clip_q),
      .job_valid_i     (st_valid_i && active_q && rec_room),
      .job_ready_o     (st_job_ready),
      .job_i           (st_job_i),
      .done_o          (st_done_o),
      .done_slot_o     (st_done_slot_o),
      .tb_rd_valid_o   (tb_rd_valid_o),
      .tb_rd_o         (tb_rd_o),
      .tb_rd_data_i    (tb_rd_data_i),
      .res_start_o     (res_start),
      .res_valid_o     (res_valid),
      .res_row_o       (res_row),
      .res_fmt_o       (res_fmt),
      .res_s_log2_o    (res_s_log2),
      .res_e_log2_o    (res_e_log2),
      .res_block_log2_o(res_block_log2),
      .res_group_o     (res_group),
      .res_ready_i     (res_ready),
      .res_idle_i      (res_idle),
      .res_claim_ok_o  (res_claim_ok),
      .res_claim_i     (res_claim),
      .res_out_valid_i (res_out_valid),
      .res_out_row_i   (res_out_row),
      .res_out_index_i (res_out_index),
      .res_out_last_i  (res_out_last),
      .wo_valid_o      (wo_valid),
      .wo_ready_i      (wo_ready),
      .wo_o            (wo_cmd),
      .strip_ready_o   (st_strip_ready),
      .strip_done_i    (st_strip_done),
      .strip_beats_i   (st_strip_beats),
      .sb_rd_en_i      (st_sb_rd_en),
      .sb_rd_addr_i    (st_sb_rd_addr),
      .sb_rd_data_o    (st_sb_rd_data),
      .burst_valid_o   (burst_valid),
      .burst_count_o   (burst_count),
      .rec_valid_o     (rec_valid),
      .rec_ctx_o       (rec_ctx),
      .rec_x_o         (rec_x),
      .rec_y_o         (rec_y),
      .busy_o          (st_busy)
  );

  tpz_ldst_resolve_set #(
      .UNITS(RES_UNITS)
  ) u_resolve (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_start_i     (res_start),
      .in_valid_i     (res_valid),
      .in_row_i       (res_row),
      .in_fmt_i       (res_fmt),
      .in_s_log2_i    (res_s_log2),
      .in_e_log2_i    (res_e_log2),
      .in_block_log2_i(res_block_log2),
      .in_group_i     (res_group),
      .in_ready_o     (res_ready),
      .claim_ok_i     (res_claim_ok),
      .claim_o        (res_claim),
      .out_valid_o    (res_out_valid),
      .out_row_o      (res_out_row),
      .out_index_o    (res_out_index),
      .out_last_o     (res_out_last),
      .idle_o         (res_idle)
  );

  tpz_ldst_wout u_wout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (wo_valid),
      .cmd_ready_o  (wo_ready),
      .cmd_i        (wo_cmd),
      .strip_ready_i(st_strip_ready),
      .strip_done_o (st_strip_done),
      .strip_beats_o(st_strip_beats),
      .sb_rd_en_o   (st_sb_rd_en),
      .sb_rd_addr_o (st_sb_rd_addr),
      .sb_rd_data_i (st_sb_rd_data),
      .aw_valid_o   (axi_req_o.aw_valid),
      .aw_ready_i   (axi_rsp_i.aw_ready),
      .aw_o         (axi_req_o.aw),
      .w_valid_o    (axi_req_o.w_valid),
      .w_ready_i    (axi_rsp_i.w_ready),
      .w_o          (axi_req_o.w),
      .b_valid_i    (axi_rsp_i.b_valid && active_q),
      .b_ready_o    (b_ready),
      .b_i          (axi_rsp_i.b),
      .err_o        (st_err),
      .wr_bytes_o   (wr_bytes_o),
      .busy_o       (wo_busy)
  );

  assign axi_req_o.b_ready = b_ready && active_q;

  // ---------------------------------------------------------------------------
  // Store records
  // ---------------------------------------------------------------------------
  // A load that is not a reload reads memory when any attachment of its pass
  // has the load action
  logic ld_reads;

  always_comb begin
    ld_reads = (desc_i.ds.depth_load == LOAD_LOAD) || (desc_i.ds.stencil_load == LOAD_LOAD);
    for (int t = 0; t < MAX_TARGETS; t++) begin
      if (4'(t) < desc_i.num_targets && desc_i.rt[t].load == LOAD_LOAD) begin
        ld_reads = 1'b1;
      end
    end
  end

  tpz_ldst_records u_records (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(burst_valid),
      .burst_count_i(burst_count),
      .rec_valid_i  (rec_valid),
      .rec_ctx_i    (rec_ctx),
      .rec_x_i      (rec_x),
      .rec_y_i      (rec_y),
      .room_o       (rec_room),
      .b_valid_i    (axi_rsp_i.b_valid && active_q),
      .ld_reload_i  (ld_job_i.reload),
      .ld_ctx_i     (ld_job_i.ctx),
      .ld_x_i       (ld_job_i.tile_x),
      .ld_y_i       (ld_job_i.tile_y),
      .ld_reads_i   (ld_reads),
      .ld_hold_o    (ld_hold),
      .ctx_empty_o  (ctx_idle_o)
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  // A store error that meets a load error is reported one clock later. The
  // registers keep only the first error of a pass, so a further store error
  // in that clock is not reported.
  err_report_t st_err_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_err_hold_q <= '0;
    end else if (ld_err.valid && st_err.valid) begin
      st_err_hold_q <= st_err;
    end else begin
      st_err_hold_q <= '0;
    end
  end

  always_comb begin
    if (ld_err.valid) begin
      err_o = ld_err;
    end else if (st_err_hold_q.valid) begin
      err_o = st_err_hold_q;
    end else begin
      err_o = st_err;
    end
  end

  assign jobs_idle_o = !ld_busy && !tbwr_busy && !st_busy && res_idle;
  // A record leaves within a few clocks of its last response, so idle does
  // not wait for the record queue and keeps the timing of the responses
  assign idle_o      = jobs_idle_o && !wo_busy;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT_HANDSHAKE(a_ldst_ld_job, ld_valid_i, ld_ready_o, ld_job_i)
  `TPZ_ASSERT_HANDSHAKE(a_ldst_st_job, st_valid_i, st_ready_o, st_job_i)
  `TPZ_ASSERT_HANDSHAKE(a_ldst_aw, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `TPZ_ASSERT_HANDSHAKE(a_ldst_w, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `TPZ_ASSERT_HANDSHAKE(a_ldst_ar, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `TPZ_ASSERT_KNOWN(a_ldst_idle_known, {idle_o, jobs_idle_o})
  `TPZ_ASSERT(a_ldst_idle_levels, idle_o |-> jobs_idle_o)
  `TPZ_ASSERT_KNOWN(a_ldst_ready_known, {ld_ready_o, st_ready_o})
  `TPZ_ASSERT_KNOWN(a_ldst_done_known, {ld_done_o, st_done_o})

endmodule
