// =============================================================================
// tpz_pass_seq.sv : pass sequencer top, memory client and errors
// =============================================================================
`include "tpz_assert.svh"

module tpz_pass_seq
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
#(
    parameter int unsigned NUM_ERR = 5
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Registers
    input  heap_cfg_t                                     heap_cfg_i,
    input  ctx_cfg_t       [  NUM_CTX-1:0]                ctx_cfg_i,
    input  logic           [  NUM_CTX-1:0]                ctx_bound_i,
    input  logic           [  NUM_CTX-1:0][PASS_ID_W-1:0] ctx_pass_i,
    input  pass_desc_t     [  NUM_CTX-1:0]                ctx_desc_i,
    input  partition_t     [  NUM_CTX-1:0]                ctx_part_i,
    output logic           [  NUM_CTX-1:0]                ctx_release_o,
    output logic           [  NUM_CTX-1:0][          3:0] ctx_state_o,
    output pass_done_t                                    pass_done_o,
    input  logic                                          epoch_wr_i,
    input  logic           [    CTX_W-1:0]                epoch_wr_ctx_i,
    input  logic           [  EPOCH_W-1:0]                epoch_wr_data_i,
    output logic           [  NUM_CTX-1:0][  EPOCH_W-1:0] epoch_o,
    input  err_report_t    [  NUM_ERR-1:0]                err_i,
    // Setup
    output logic           [    CTX_W-1:0]                bin_ctx_o,
    output logic                                          bin_enable_o,
    output logic                                          bin_drop_o,
    output logic                                          fence_o,
    output logic                                          replay_o,
    input  logic                                          eop_accepted_i,
    input  logic                                          setup_drained_i,
    input  logic                                          oldest_valid_i,
    input  logic                                          oldest_eop_i,
    input  logic           [    SEQ_W-1:0]                oldest_seq_i,
    input  logic           [   ADDR_W-1:0]                oldest_attr_i,
    input  logic                                          last_commit_valid_i,
    input  logic           [    SEQ_W-1:0]                last_commit_seq_i,
    input  logic           [   ADDR_W-1:0]                last_commit_attr_i,
    // Walker and list writer
    output logic                                          pipe_flush_o,
    output logic                                          epoch_change_o,
    output logic                                          tail_flush_o,
    output logic                                          first_line_o,
    output logic                                          first_wait_o,
    output logic           [  NUM_CTX-1:0]                resume_o,
    input  logic                                          tail_flush_done_i,
    input  logic                                          first_ready_i,
    input  logic                                          evicted_valid_i,
    input  logic           [TILE_IDX_W-1:0]               evicted_tile_i,
    input  logic                                          evicted_resident_i,
    input  logic                                          eop_done_i,
    input  logic                                          lw_idle_i,
    output logic                                          res_start_o,
    input  logic                                          res_valid_i,
    output logic                                          res_ready_o,
    input  resident_tile_t                                res_i,
    input  logic                                          res_done_i,
    // Heap
    input  logic                                          heap_ready_i,
    output logic           [  NUM_CTX-1:0]                ctx_hold_o,
    output logic           [  NUM_CTX-1:0]                ctx_abort_o,
    output logic           [  NUM_CTX-1:0]                ctx_port_open_o,
    output logic           [  NUM_CTX-1:0]                ctx_port_wait_o,
    output logic                                          low_mark_off_o,
    input  logic           [  NUM_CTX-1:0]                overflow_i,
    input  logic                                          resume_ok_i,
    output logic                                          free_valid_o,
    input  logic                                          free_ready_i,
    output free_req_t                                     free_o,
    input  logic                                          free_done_i,
    output logic                                          rebuild_o,
    input  logic                                          heap_error_i,
    // List reader
    output logic           [    CTX_W-1:0]                render_ctx_o,
    output logic           [PASS_ID_W-1:0]                render_pass_o,
    output logic                                          scan_valid_o,
    input  logic                                          scan_ready_i,
    output scan_cmd_t                                     scan_o,
    output logic                                          scan_open_o,
    output logic                                          scan_stop_o,
    input  logic                                          scan_done_i,
    input  logic                                          found_valid_i,
    output logic                                          found_ready_o,
    input  tile_found_t                                   found_i,
    output logic                                          go_valid_o,
    input  logic                                          go_ready_i,
    output logic           [   SLOT_W-1:0]                go_slot_o,
    input  logic                                          lr_idle_i,
    // Load and store
    output logic                                          ld_valid_o,
    input  logic                                          ld_ready_i,
    output tile_job_t                                     ld_job_o,
    input  logic                                          ld_done_i,
    input  logic           [   SLOT_W-1:0]                ld_done_slot_i,
    output logic                                          st_valid_o,
    input  logic                                          st_ready_i,
    output tile_job_t                                     st_job_o,
    input  logic                                          st_done_i,
    input  logic           [   SLOT_W-1:0]                st_done_slot_i,
    input  logic                                          ldst_idle_i,
    input  logic                                          ldst_jobs_idle_i,
    input  logic           [  NUM_CTX-1:0]                ldst_ctx_idle_i,
    // Ordering buffer
    input  logic                                          drained_i,
    input  logic           [   SLOT_W-1:0]                drained_slot_i,
    input  logic                                          order_idle_i,
    // Memory
    output axi_hp_req_t                                   axi_req_o,
    input  axi_hp_rsp_t                                   axi_rsp_i,
    output err_report_t                                   err_o,
    output logic                                          tile_done_o,
    output logic                                          flush_o,
    output logic                                          fence_event_o,
    output logic           [PASS_ID_W-1:0]                fence_pass_o,
    output logic           [    SEQ_W-1:0]                fence_seq_o
);

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Context state machines
  // ---------------------------------------------------------------------------
  logic                                         render_start;
  logic        [     CTX_W-1:0]                 render_start_ctx;
  logic                                         render_partial;
  logic        [     CTX_W-1:0]                 render_ctx;
  logic                                         render_busy;
  logic                                         render_done;
  logic        [   NUM_CTX-1:0][     SEQ_W-1:0] fence_seq;
  logic        [   NUM_CTX-1:0]                 flushed;
  logic        [   NUM_CTX-1:0]                 aborted;
  logic        [   NUM_CTX-1:0][ PASS_ID_W-1:0] pass;
  logic        [   NUM_CTX-1:0][TILE_CNT_W-1:0] tiles;
  logic        [   NUM_CTX-1:0]                 free_want;
  free_kind_e  [   NUM_CTX-1:0]                 free_kind;
  logic        [   NUM_CTX-1:0][    PAGE_W-1:0] keep_page;
  logic        [     CTX_W-1:0]                 head_ctx;
  logic        [     CTX_W-1:0]                 second_ctx;
  logic        [   NUM_CTX-1:0]                 free_grant;
  logic        [   NUM_CTX-1:0]                 free_finished;
  logic                                         rebuild_want;
  logic                                         heap_fault;
  logic                                         rebuild_done;
  logic                                         clear_start;
  logic        [     CTX_W-1:0]                 clear_ctx;
  logic        [TILE_CNT_W-1:0]                 clear_first;
  logic        [TILE_CNT_W-1:0]                 clear_end;
  logic                                         clear_busy;
  logic                                         clear_done;
  err_report_t                                  clear_err;
  err_report_t                                  bitmap_err;
  logic                                         too_small;

  logic                    fence_flush;
  logic                    render_first;
  logic                    render_reads_done;
  logic                    first_chosen;
  logic                    first_go;
  logic                    first_bit;
  logic                    first_lookup;
  logic                    pre_idle;
  logic [  TILE_IDX_W-1:0] first_tile;
  logic [TILE_COORD_W-1:0] first_x;
  logic [TILE_COORD_W-1:0] first_y;
  logic                    first_ready;
  logic                    flush_done;

  tpz_pass_ctx #(
      .NUM_ERR(NUM_ERR)
  ) u_ctx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .heap_cfg_i         (heap_cfg_i),
      .ctx_cfg_i          (ctx_cfg_i),
      .ctx_bound_i        (ctx_bound_i),
      .ctx_pass_i         (ctx_pass_i),
      .ctx_part_i         (ctx_part_i),
      .ctx_release_o      (ctx_release_o),
      .ctx_state_o        (ctx_state_o),
      .pass_done_o        (pass_done_o),
      .epoch_wr_i         (epoch_wr_i),
      .epoch_wr_ctx_i     (epoch_wr_ctx_i),
      .epoch_wr_data_i    (epoch_wr_data_i),
      .epoch_o            (epoch_o),
      .err_i              (err_i),
      .bin_ctx_o          (bin_ctx_o),
      .bin_enable_o       (bin_enable_o),
      .bin_drop_o         (bin_drop_o),
      .fence_o            (fence_o),
      .replay_o           (replay_o),
      .eop_accepted_i     (eop_accepted_i),
      .setup_drained_i    (setup_drained_i),
      .oldest_valid_i     (oldest_valid_i),
      .oldest_eop_i       (oldest_eop_i),
      .oldest_seq_i       (oldest_seq_i),
      .oldest_attr_i      (oldest_attr_i),
      .last_commit_valid_i(last_commit_valid_i),
      .last_commit_seq_i  (last_commit_seq_i),
      .last_commit_attr_i (last_commit_attr_i),
      .pipe_flush_o       (pipe_flush_o),
      .epoch_change_o     (epoch_change_o),
      .tail_flush_o       (fence_flush),
      .resume_o           (resume_o),
      .tail_flush_done_i  (tail_flush_done_i),
      .eop_done_i         (eop_done_i),
      .lw_idle_i          (lw_idle_i),
      .ctx_hold_o         (ctx_hold_o),
      .ctx_abort_o        (ctx_abort_o),
      .ctx_port_open_o    (ctx_port_open_o),
      .ctx_port_wait_o    (ctx_port_wait_o),
      .low_mark_off_o     (low_mark_off_o),
      .overflow_i         (overflow_i),
      .resume_ok_i        (resume_ok_i),
      .heap_error_i       (heap_error_i),
      .free_want_o        (free_want),
      .free_kind_o        (free_kind),
      .keep_page_o        (keep_page),
      .head_ctx_o         (head_ctx),
      .second_ctx_o       (second_ctx),
      .free_grant_i       (free_grant),
      .free_finished_i    (free_finished),
      .rebuild_want_o     (rebuild_want),
      .heap_fault_o       (heap_fault),
      .rebuild_done_i     (rebuild_done),
      .backend_idle_i     (ldst_idle_i && lr_idle_i && order_idle_i && pre_idle),
      .barrier_idle_i     (ldst_jobs_idle_i && lr_idle_i && order_idle_i && pre_idle),
      .stores_idle_i      (ldst_ctx_idle_i),
      .render_busy_i      (render_busy),
      .render_done_i      (render_done),
      .render_reads_done_i(render_reads_done),
      .render_ctx_i       (render_ctx),
      .tile_start_i       (ld_valid_o && ld_ready_i),
      .render_start_o     (render_start),
      .render_ctx_o       (render_start_ctx),
      .render_partial_o   (render_partial),
      .render_first_o     (render_first),
      .first_go_i         (first_go),
      .first_lookup_i     (first_lookup),
      .fence_seq_o        (fence_seq),
      .flushed_o          (flushed),
      .aborted_o          (aborted),
      .pass_o             (pass),
      .tiles_o            (tiles),
      .clear_start_o      (clear_start),
      .clear_ctx_o        (clear_ctx),
      .clear_first_o      (clear_first),
      .clear_end_o        (clear_end),
      .clear_busy_i       (clear_busy),
      .clear_done_i       (clear_done),
      .clear_err_i        (clear_err.valid),
      .too_small_o        (too_small),
      .flush_o            (flush_o),
      .fence_event_o      (fence_event_o),
      .fence_pass_o       (fence_pass_o),
      .fence_log_seq_o    (fence_seq_o)
  );

  // ---------------------------------------------------------------------------
  // First tile of a partial render
  // ---------------------------------------------------------------------------
  logic        first_known;
  logic        pre_ar_valid;
  axi_ax_t     pre_ar;
  logic        pre_track_valid;
  err_report_t pre_err;

  tpz_pass_first u_first (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctx_cfg_i        (ctx_cfg_i),
      .ctx_part_i       (ctx_part_i),
      .bin_ctx_i        (bin_ctx_o),
      .fence_flush_i    (fence_flush),
      .fence_seq_i      (fence_seq),
      .flushed_i        (flushed),
      .aborted_i        (aborted),
      .render_start_i   (render_start),
      .render_busy_i    (render_busy),
      .lr_idle_i        (lr_idle_i),
      .order_idle_i     (order_idle_i),
      .ldst_idle_i      (ldst_jobs_idle_i),
      .tail_flush_o     (tail_flush_o),
      .first_line_o     (first_line_o),
      .first_wait_o     (first_wait_o),
      .tail_flush_done_i(tail_flush_done_i),
      .first_ready_i    (first_ready_i),
      .evicted_valid_i  (evicted_valid_i),
      .evicted_tile_i   (evicted_tile_i),
      .evicted_resident_i(evicted_resident_i),
      .res_start_o      (res_start_o),
      .res_valid_i      (res_valid_i),
      .res_ready_o      (res_ready_o),
      .res_i            (res_i),
      .res_done_i       (res_done_i),
      .chosen_o         (first_chosen),
      .known_o          (first_known),
      .go_o             (first_go),
      .lookup_o         (first_lookup),
      .bit_o            (first_bit),
      .tile_o           (first_tile),
      .x_o              (first_x),
      .y_o              (first_y),
      .ready_o          (first_ready),
      .flush_done_o     (flush_done),
      .idle_o           (pre_idle),
      .ar_valid_o       (pre_ar_valid),
      .ar_ready_i       (axi_rsp_i.ar_ready),
      .ar_o             (pre_ar),
      .track_valid_o    (pre_track_valid),
      .r_valid_i        (axi_rsp_i.r_valid),
      .r_i              (axi_rsp_i.r),
      .err_o            (pre_err)
  );

  // ---------------------------------------------------------------------------
  // Page frees and rebuild
  // ---------------------------------------------------------------------------
  tpz_pass_free u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .want_i        (free_want),
      .kind_i        (free_kind),
      .keep_page_i   (keep_page),
      .head_ctx_i    (head_ctx),
      .second_ctx_i  (second_ctx),
      .grant_o       (free_grant),
      .finished_o    (free_finished),
      .free_valid_o  (free_valid_o),
      .free_ready_i  (free_ready_i),
      .free_o        (free_o),
      .free_done_i   (free_done_i),
      .rebuild_want_i(rebuild_want),
      .heap_fault_i  (heap_fault),
      .heap_ready_i  (heap_ready_i),
      .rebuild_o     (rebuild_o),
      .rebuild_done_o(rebuild_done)
  );

  // ---------------------------------------------------------------------------
  // Render control
  // ---------------------------------------------------------------------------
  logic      bm_ar_valid;
  axi_ax_t   bm_ar;
  logic      bm_aw_valid;
  logic      bm_aw_ready;
  axi_ax_t   bm_aw;
  logic      bm_w_valid;
  logic      bm_w_ready;
  axi_hp_w_t bm_w;
  logic      bm_b_valid;

  tpz_pass_render u_render (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (render_start),
      .ctx_i         (render_start_ctx),
      .partial_i     (render_partial),
      .reload_i      (flushed[render_start_ctx]),
      .first_i       (render_first),
      .first_tile_i  (first_tile),
      .first_reload_i(first_bit),
      .first_x_i     (first_x),
      .first_y_i     (first_y),
      .first_ready_i (first_ready),
      .flush_done_i  (flush_done),
      .fence_seq_i   (fence_seq[render_start_ctx]),
      .epoch_i       (epoch_o[render_start_ctx]),
      .tiles_i       (tiles[render_start_ctx]),
      .num_slots_i   (ctx_part_i[render_start_ctx].num_slots),
      .bitmap_base_i (ctx_cfg_i[render_start_ctx].bitmap_base),
      .abort_i       (aborted[render_ctx]),
      .ctx_o         (render_ctx),
      .busy_o        (render_busy),
      .done_o        (render_done),
      .reads_done_o  (render_reads_done),
      .lr_idle_i     (lr_idle_i),
      .scan_valid_o  (scan_valid_o),
      .scan_ready_i  (scan_ready_i),
      .scan_o        (scan_o),
      .scan_open_o   (scan_open_o),
      .scan_stop_o   (scan_stop_o),
      .scan_done_i   (scan_done_i),
      .found_valid_i (found_valid_i),
      .found_ready_o (found_ready_o),
      .found_i       (found_i),
      .go_valid_o    (go_valid_o),
      .go_ready_i    (go_ready_i),
      .go_slot_o     (go_slot_o),
      .ld_valid_o    (ld_valid_o),
      .ld_ready_i    (ld_ready_i),
      .ld_job_o      (ld_job_o),
      .ld_done_i     (ld_done_i),
      .ld_done_slot_i(ld_done_slot_i),
      .st_valid_o    (st_valid_o),
      .st_ready_i    (st_ready_i),
      .st_job_o      (st_job_o),
      .st_done_i     (st_done_i),
      .st_done_slot_i(st_done_slot_i),
      .drained_i     (drained_i),
      .drained_slot_i(drained_slot_i),
      .tile_done_o   (tile_done_o),
      .ar_valid_o    (bm_ar_valid),
      .ar_ready_i    (axi_rsp_i.ar_ready),
      .ar_o          (bm_ar),
      .r_valid_i     (axi_rsp_i.r_valid && !pre_track_valid),
      .r_i           (axi_rsp_i.r),
      .aw_valid_o    (bm_aw_valid),
      .aw_ready_i    (bm_aw_ready),
      .aw_o          (bm_aw),
      .w_valid_o     (bm_w_valid),
      .w_ready_i     (bm_w_ready),
      .w_o           (bm_w),
      .b_valid_i     (bm_b_valid),
      .b_i           (axi_rsp_i.b),
      .err_o         (bitmap_err)
  );

  assign render_ctx_o  = render_ctx;
  assign render_pass_o = pass[render_ctx];

  // ---------------------------------------------------------------------------
  // Table clear engine
  // ---------------------------------------------------------------------------
  logic      clear_aw_valid;
  logic      clear_aw_ready;
  axi_ax_t   clear_aw;
  logic      clear_w_valid;
  logic      clear_w_ready;
  axi_hp_w_t clear_w;
  logic      clear_b_valid;

  tpz_pass_clear u_clear (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (clear_start),
      .ctx_i       (clear_ctx),
      .base_i      (ctx_cfg_i[clear_ctx].table_base),
      .first_tile_i(clear_first),
      .end_tile_i  (clear_end),
      .busy_o      (clear_busy),
      .done_o      (clear_done),
      .aw_valid_o  (clear_aw_valid),
      .aw_ready_i  (clear_aw_ready),
      .aw_o        (clear_aw),
      .w_valid_o   (clear_w_valid),
      .w_ready_i   (clear_w_ready),
      .w_o         (clear_w),
      .b_valid_i   (clear_b_valid),
      .b_i         (axi_rsp_i.b),
      .err_o       (clear_err)
  );

  // ---------------------------------------------------------------------------
  // Write channel merge
  // ---------------------------------------------------------------------------
  // Bursts of the clear engine and the bitmap engine share the write channel.
  // The address grant is held until accepted, and write data follows the
  // granted addresses in order. Responses are told apart by sub-ID.
  localparam int unsigned WR_ORDER_DEPTH = CLEAR_BURSTS;

  logic                                aw_sel_bitmap;
  logic                                aw_lock_q;
  logic                                aw_lock_bitmap_q;
  logic                                aw_last_bitmap_q;
  logic                                aw_valid;
  logic                                order_ready;
  logic                                order_valid;
  logic                                order_bitmap;
  logic [$clog2(WR_ORDER_DEPTH+1)-1:0] order_count;
  logic                                w_take;

  always_comb begin
    if (aw_lock_q) begin
      aw_sel_bitmap = aw_lock_bitmap_q;
    end else if (clear_aw_valid && bm_aw_valid) begin
      aw_sel_bitmap = !aw_last_bitmap_q;
    end else begin
      aw_sel_bitmap = bm_aw_valid;
    end
  end

  assign aw_valid       = order_ready && (aw_sel_bitmap ? bm_aw_valid : clear_aw_valid);
  assign bm_aw_ready    = aw_sel_bitmap && order_ready && axi_rsp_i.aw_ready;
  assign clear_aw_ready = !aw_sel_bitmap && order_ready && axi_rsp_i.aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lock_q        <= 1'b0;
      aw_lock_bitmap_q <= 1'b0;
      aw_last_bitmap_q <= 1'b0;
    end else begin
      aw_lock_q        <= aw_valid && !axi_rsp_i.aw_ready;
      aw_lock_bitmap_q <= aw_sel_bitmap;
      if (aw_valid && axi_rsp_i.aw_ready) begin
        aw_last_bitmap_q <= aw_sel_bitmap;
      end
    end
  end

  tpz_fifo #(
      .WIDTH(1),
      .DEPTH(WR_ORDER_DEPTH)
  ) u_wr_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_valid && axi_rsp_i.aw_ready),
      .in_ready_o (order_ready),
      .in_data_i  (aw_sel_bitmap),
      .out_valid_o(order_valid),
      .out_ready_i(w_take && axi_req_o.w.last),
      .out_data_o (order_bitmap),
      .count_o    (order_count)
  );

  assign w_take        = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign bm_w_ready    = order_valid && order_bitmap && axi_rsp_i.w_ready;
  assign clear_w_ready = order_valid && !order_bitmap && axi_rsp_i.w_ready;
  assign bm_b_valid    = axi_rsp_i.b_valid && (axi_rsp_i.b.id[AXI_SUB_W-1:0] == SUB_BITMAP);
  assign clear_b_valid = axi_rsp_i.b_valid && (axi_rsp_i.b.id[AXI_SUB_W-1:0] == SUB_CLEAR);

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw       = aw_sel_bitmap ? bm_aw : clear_aw;
    axi_req_o.w_valid  = order_valid && (order_bitmap ? bm_w_valid : clear_w_valid);
    axi_req_o.w        = order_bitmap ? bm_w : clear_w;
    axi_req_o.b_ready  = live_q;
    axi_req_o.ar_valid = bm_ar_valid || pre_ar_valid;
    axi_req_o.ar       = pre_ar_valid ? pre_ar : bm_ar;
    axi_req_o.r_ready  = live_q;
  end

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------
  // One report leaves per clock. A report that loses is held and sent next,
  // and a second report of the same source while one is held names the same
  // context, so dropping it loses no abort.
  localparam int unsigned NUM_SRC = 4;

  err_report_t [NUM_SRC-1:0] src_err;
  err_report_t [NUM_SRC-1:0] held_d, held_q;
  logic sent;

  always_comb begin
    src_err[0]       = clear_err;
    src_err[1]       = bitmap_err;
    src_err[2]       = '0;
    src_err[2].valid = too_small;
    src_err[2].code  = ERR_HEAP_TOO_SMALL;
    src_err[2].cls   = CLS_HEAP;
    src_err[2].ctx   = bin_ctx_o;
    src_err[3]       = pre_err;

    held_d           = held_q;
    for (int k = 0; k < NUM_SRC; k++) begin
      if (!held_q[k].valid && src_err[k].valid) begin
        held_d[k] = src_err[k];
      end
    end

    err_o = '0;
    sent  = 1'b0;
    for (int k = 0; k < NUM_SRC; k++) begin
      if (held_d[k].valid && !sent) begin
        err_o     = held_d[k];
        held_d[k] = '0;
        sent      = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{ctx_desc_i, order_count};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_seq_pre_alone, !(pre_ar_valid && bm_ar_valid))
  `TPZ_ASSERT(a_seq_first_known, render_start && render_first |-> first_known)
  // The tail flush ending in the clock a tile could start ahead wins, and the
  // render then starts with one plain scan that visits the tile once
  `TPZ_ASSERT(a_seq_first_not_at_flush_end, render_start && render_first |-> !tail_flush_done_i)
  `TPZ_ASSERT(a_seq_w_order, axi_req_o.w_valid |-> order_valid)
  `TPZ_ASSERT(a_seq_first_start, render_start && render_first |-> first_chosen)
  // Bitmap reads follow the render barrier. Render-target write responses
  // are covered by the store records of the load and store unit.
  `TPZ_ASSERT(a_seq_start_barrier,
              render_start |-> !render_busy && lr_idle_i && order_idle_i && ldst_jobs_idle_i)
  `TPZ_ASSERT(a_seq_b_sub, axi_rsp_i.b_valid |-> bm_b_valid || clear_b_valid)
  `TPZ_ASSERT_HANDSHAKE(a_seq_aw_hs, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `TPZ_ASSERT_HANDSHAKE(a_seq_w_hs, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `TPZ_ASSERT_HANDSHAKE(a_seq_ar_hs, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `TPZ_ASSERT_KNOWN(a_seq_axi_known, {axi_req_o.aw_valid, axi_req_o.w_valid, axi_req_o.ar_valid})

endmodule
