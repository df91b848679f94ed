// =============================================================================
// tpz_core.sv : unit instances and their connections
// =============================================================================
`include "tpz_assert.svh"

module tpz_core
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // APB4
  input  logic                  apb_psel_i,
  input  logic                  apb_penable_i,
  input  logic                  apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0] apb_paddr_i,
  input  logic [31:0]           apb_pwdata_i,
  input  logic [3:0]            apb_pstrb_i,
  input  logic [2:0]            apb_pprot_i,
  output logic                  apb_pready_o,
  output logic [31:0]           apb_prdata_o,
  output logic                  apb_pslverr_o,
  output logic                  irq_o,
  // Triangle input
  input  logic                  tri_valid_i,
  output logic                  tri_ready_o,
  input  tri_beat_t             tri_i,
  // Page port
  input  logic                  page_req_valid_i,
  output logic                  page_req_ready_o,
  input  page_req_t             page_req_i,
  output logic                  page_rsp_valid_o,
  input  logic                  page_rsp_ready_i,
  output page_rsp_t             page_rsp_o,
  // Shader cores
  output logic                  quad_valid_o,
  input  logic                  quad_ready_i,
  output shader_issue_t         quad_o,
  input  logic                  result_valid_i,
  output logic                  result_ready_o,
  input  shader_return_t        result_i,
  // AXI managers
  output axi_hp_req_t           hp_req_o,
  input  axi_hp_rsp_t           hp_rsp_i,
  output axi_rt_req_t           rt_req_o,
  input  axi_rt_rsp_t           rt_rsp_i
);

  localparam int unsigned NUM_ERR = 5;

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  logic rst_n;

  tpz_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ---------------------------------------------------------------------------
  // Nets
  // ---------------------------------------------------------------------------
  // Configuration
  heap_cfg_t                          heap_cfg;
  logic                               heap_init;
  logic                               heap_ready;
  logic                               heap_faulted;
  logic [PAGE_W:0]                    heap_free;
  logic [NUM_CTX-1:0][PAGE_W:0]       ctx_list_pages;
  logic [NUM_CTX-1:0][PAGE_W:0]       ctx_vertex_pages;
  ctx_cfg_t [NUM_CTX-1:0]             ctx_cfg;
  logic [NUM_CTX-1:0]                 ctx_bound;
  logic [NUM_CTX-1:0][PASS_ID_W-1:0]  ctx_pass;
  pass_desc_t [NUM_CTX-1:0]           ctx_desc;
  partition_t [NUM_CTX-1:0]           ctx_part;
  logic [NUM_CTX-1:0]                 ctx_release;
  logic [NUM_CTX-1:0][3:0]            ctx_state;
  pass_done_t                         pass_done;
  logic                               epoch_wr;
  logic [CTX_W-1:0]                   epoch_wr_ctx;
  logic [EPOCH_W-1:0]                 epoch_wr_data;
  logic [NUM_CTX-1:0][EPOCH_W-1:0]    epoch;
  err_report_t [NUM_ERR-1:0]          err;
  perf_event_t                        perf;

  // Binning path
  logic [CTX_W-1:0]                   bin_ctx;
  logic                               bin_enable;
  logic                               bin_drop;
  logic                               fence;
  logic                               replay;
  logic                               eop_accepted;
  logic                               setup_drained;
  logic                               oldest_valid;
  logic                               oldest_eop;
  logic [SEQ_W-1:0]                   oldest_seq;
  logic [ADDR_W-1:0]                  oldest_attr;
  logic                               last_commit_valid;
  logic [SEQ_W-1:0]                   last_commit_seq;
  logic [ADDR_W-1:0]                  last_commit_attr;
  logic                               commit;
  logic                               tri_accepted;
  logic                               setup_valid;
  logic                               setup_ready;
  setup_prim_t                        setup_prim;
  logic                               entry_valid;
  logic                               entry_ready;
  bin_entry_t                         entry;
  logic                               pipe_flush;
  logic                               epoch_change;
  logic                               tail_flush;
  logic                               tail_flush_done;
  logic                               first_line;
  logic                               first_wait;
  logic [NUM_CTX-1:0]                 bin_resume;
  logic                               first_ready;
  logic                               evicted_valid;
  logic [TILE_IDX_W-1:0]              evicted_tile;
  logic                               evicted_resident;
  logic                               eop_done;
  logic                               lw_idle;
  logic                               res_start;
  logic                               res_valid;
  logic                               res_ready;
  resident_tile_t                     res;
  logic                               res_done;
  logic                               lpage_req;
  logic [CTX_W-1:0]                   lpage_ctx;
  logic                               lpage_gnt;
  logic                               lpage_fail;
  logic [PAGE_W-1:0]                  lpage;

  // Heap control
  logic [NUM_CTX-1:0]                 ctx_hold;
  logic [NUM_CTX-1:0]                 ctx_abort;
  logic [NUM_CTX-1:0]                 ctx_port_open;
  logic [NUM_CTX-1:0]                 ctx_port_wait;
  logic                               low_mark_off;
  logic [NUM_CTX-1:0]                 overflow;
  logic                               resume_ok;
  logic                               free_valid;
  logic                               free_ready;
  free_req_t                          free_req;
  logic                               free_done;
  logic                               rebuild;
  logic                               heap_error;

  // Render path
  logic [CTX_W-1:0]                   render_ctx;
  logic [PASS_ID_W-1:0]               render_pass;
  logic                               scan_valid;
  logic                               scan_ready;
  logic                               scan_done;
  scan_cmd_t                          scan;
  logic                               scan_open;
  logic                               scan_stop;
  lw_flush_group_t                    flush_group;
  lw_flush_prog_t                     flush_prog;
  logic                               found_valid;
  logic                               found_ready;
  tile_found_t                        found;
  logic                               go_valid;
  logic                               go_ready;
  logic [SLOT_W-1:0]                  go_slot;
  logic                               lr_idle;
  logic                               prim_valid;
  logic                               prim_ready;
  raster_prim_t                       prim;
  logic                               rq_valid;
  logic                               rq_ready;
  quad_beat_t                         rq;
  logic                               issue_valid;
  logic                               issue_ready;
  quad_beat_t                         issue;
  logic                               retire_valid;
  logic                               retire_ready;
  retire_beat_t                       retire;
  logic                               blend_valid;
  logic                               blend_ready;
  retire_beat_t                       blend_in;
  logic                               depth_quad_valid;
  logic                               depth_quad_ready;
  quad_beat_t                         depth_quad;
  logic                               blend_beat_valid;
  logic                               blend_beat_ready;
  retire_beat_t                       blend_beat;
  logic [QUADS_PER_CLK-1:0]           wb_done;
  logic [QUADS_PER_CLK-1:0][TAG_W-1:0] wb_done_tag;
  logic                               drained;
  logic [SLOT_W-1:0]                  drained_slot;
  logic                               order_idle;
  logic                               ld_valid;
  logic                               ld_ready;
  tile_job_t                          ld_job;
  logic                               ld_done;
  logic [SLOT_W-1:0]                  ld_done_slot;
  logic                               st_valid;
  logic                               st_ready;
  tile_job_t                          st_job;
  logic                               st_done;
  logic [SLOT_W-1:0]                  st_done_slot;
  logic                               ldst_idle;
  logic                               ldst_jobs_idle;
  logic [NUM_CTX-1:0]                 ldst_ctx_idle;
  logic [6:0]                         rt_rd_bytes;
  logic [6:0]                         rt_wr_bytes;

  // Tile buffer
  logic                               ds_rd_valid;
  tb_rd_t                             ds_rd;
  logic [SLICE_W-1:0]                 ds_rd_data;
  logic                               ds_wr_valid;
  tb_wr_t                             ds_wr;
  logic                               bl_rd_valid;
  tb_rd_t                             bl_rd;
  logic [SLICE_W-1:0]                 bl_rd_data;
  logic                               bl_wr_valid;
  tb_wr_t                             bl_wr;
  logic                               ls_rd_valid;
  tb_rd_t                             ls_rd;
  logic [SLICE_W-1:0]                 ls_rd_data;
  logic                               ls_wr_valid;
  tb_wr_t                             ls_wr;

  // Memory clients
  axi_hp_req_t                        lw_axi_req;
  axi_hp_rsp_t                        lw_axi_rsp;
  axi_hp_req_t                        heap_axi_req;
  axi_hp_rsp_t                        heap_axi_rsp;
  axi_hp_req_t                        lr_axi_req;
  axi_hp_rsp_t                        lr_axi_rsp;
  axi_hp_req_t                        vtx_axi_req;
  axi_hp_rsp_t                        vtx_axi_rsp;
  axi_hp_req_t                        bm_axi_req;
  axi_hp_rsp_t                        bm_axi_rsp;
  axi_rt_req_t                        rt_axi_req;
  axi_rt_rsp_t                        rt_axi_rsp;

  // Port handshakes ahead of the reset gate
  logic                               port_pready;
  logic                               port_tri_ready;
  logic                               port_page_req_ready;
  logic                               port_page_rsp_valid;
  logic                               port_quad_valid;
  logic                               port_result_ready;
  axi_hp_req_t                        port_hp_req;
  axi_rt_req_t                        port_rt_req;

  // Counter events
  logic                               tile_done;
  logic [1:0]                         depth_rejects;
  logic [1:0]                         depth_kept;
  logic                               flush_event;
  logic                               fence_event;
  logic [PASS_ID_W-1:0]               fence_pass;
  logic [SEQ_W-1:0]                   fence_seq;

  // Quads kept on the depth bounds are seen by the test-plan cover points only
  logic unused_depth_kept;
  assign unused_depth_kept = ^depth_kept;

  always_comb begin
    perf                = '0;
    perf.triangle       = tri_accepted;
    perf.tile           = tile_done;
    perf.quads          = 2'(quad_valid_o && quad_ready_i ? $countones(quad_o.valid) : 0);
    perf.depth_rejects  = depth_rejects;
    perf.rt_read_bytes  = rt_rd_bytes;
    perf.rt_write_bytes = rt_wr_bytes;
    perf.flush          = flush_event;
    perf.fence          = fence_event;
    perf.fence_pass     = fence_pass;
    perf.fence_seq      = fence_seq;
  end

  // ---------------------------------------------------------------------------
  // Registers and job queue
  // ---------------------------------------------------------------------------
  tpz_regs #(
    .NUM_ERR (NUM_ERR)
  ) u_regs (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .apb_psel_i         (apb_psel_i),
    .apb_penable_i      (apb_penable_i),
    .apb_pwrite_i       (apb_pwrite_i),
    .apb_paddr_i        (apb_paddr_i),
    .apb_pwdata_i       (apb_pwdata_i),
    .apb_pstrb_i        (apb_pstrb_i),
    .apb_pprot_i        (apb_pprot_i),
    .apb_pready_o       (port_pready),
    .apb_prdata_o       (apb_prdata_o),
    .apb_pslverr_o      (apb_pslverr_o),
    .irq_o              (irq_o),
    .heap_cfg_o         (heap_cfg),
    .heap_init_o        (heap_init),
    .heap_ready_i       (heap_ready),
    .heap_faulted_i     (heap_faulted),
    .heap_free_i        (heap_free),
    .ctx_list_pages_i   (ctx_list_pages),
    .ctx_vertex_pages_i (ctx_vertex_pages),
    .ctx_cfg_o          (ctx_cfg),
    .ctx_bound_o        (ctx_bound),
    .ctx_pass_o         (ctx_pass),
    .ctx_desc_o         (ctx_desc),
    .ctx_part_o         (ctx_part),
    .ctx_release_i      (ctx_release),
    .ctx_state_i        (ctx_state),
    .pass_done_i        (pass_done),
    .epoch_wr_o         (epoch_wr),
    .epoch_wr_ctx_o     (epoch_wr_ctx),
    .epoch_wr_data_o    (epoch_wr_data),
    .epoch_i            (epoch),
    .err_i              (err),
    .perf_i             (perf)
  );

  // ---------------------------------------------------------------------------
  // Binning path
  // ---------------------------------------------------------------------------
  tpz_setup u_setup (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .tri_valid_i         (tri_valid_i),
    .tri_ready_o         (port_tri_ready),
    .tri_i               (tri_i),
    .ctx_desc_i          (ctx_desc),
    .ctx_part_i          (ctx_part),
    .bin_ctx_i           (bin_ctx),
    .bin_enable_i        (bin_enable),
    .fence_i             (fence),
    .replay_i            (replay),
    .bin_drop_i          (bin_drop),
    .eop_accepted_o      (eop_accepted),
    .drained_o           (setup_drained),
    .oldest_valid_o      (oldest_valid),
    .oldest_eop_o        (oldest_eop),
    .oldest_seq_o        (oldest_seq),
    .oldest_attr_o       (oldest_attr),
    .last_commit_valid_o (last_commit_valid),
    .last_commit_seq_o   (last_commit_seq),
    .last_commit_attr_o  (last_commit_attr),
    .commit_i            (commit),
    .prim_valid_o        (setup_valid),
    .prim_ready_i        (setup_ready),
    .prim_o              (setup_prim),
    .tri_accepted_o      (tri_accepted)
  );

  tpz_walker u_walker (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .ctx_part_i    (ctx_part),
    .flush_i       (pipe_flush),
    .prim_valid_i  (setup_valid),
    .prim_ready_o  (setup_ready),
    .prim_i        (setup_prim),
    .entry_valid_o (entry_valid),
    .entry_ready_i (entry_ready),
    .entry_o       (entry)
  );

  tpz_list_writer u_list_writer (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .heap_cfg_i        (heap_cfg),
    .ctx_cfg_i         (ctx_cfg),
    .ctx_part_i        (ctx_part),
    .epoch_i           (epoch),
    .entry_valid_i     (entry_valid),
    .entry_ready_o     (entry_ready),
    .entry_i           (entry),
    .commit_o          (commit),
    .eop_done_o        (eop_done),
    .flush_i           (pipe_flush),
    .epoch_change_i    (epoch_change),
    .tail_flush_i      (tail_flush),
    .first_line_i      (first_line),
    .first_wait_i      (first_wait),
    .resume_i          (bin_resume),
    .tail_flush_done_o (tail_flush_done),
    .first_ready_o     (first_ready),
    .evicted_valid_o   (evicted_valid),
    .evicted_tile_o    (evicted_tile),
    .evicted_resident_o(evicted_resident),
    .idle_o            (lw_idle),
    .flush_group_o     (flush_group),
    .flush_progress_o  (flush_prog),
    .res_start_i       (res_start),
    .res_valid_o       (res_valid),
    .res_ready_i       (res_ready),
    .res_o             (res),
    .res_done_o        (res_done),
    .lpage_req_o       (lpage_req),
    .lpage_ctx_o       (lpage_ctx),
    .lpage_gnt_i       (lpage_gnt),
    .lpage_fail_i      (lpage_fail),
    .lpage_i           (lpage),
    .pages_freed_i     (free_done),
    .axi_req_o         (lw_axi_req),
    .axi_rsp_i         (lw_axi_rsp),
    .err_o             (err[0])
  );

  tpz_heap u_heap (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .heap_cfg_i       (heap_cfg),
    .ctx_cfg_i        (ctx_cfg),
    .init_i           (heap_init),
    .ready_o          (heap_ready),
    .faulted_o        (heap_faulted),
    .free_count_o     (heap_free),
    .list_pages_o     (ctx_list_pages),
    .vertex_pages_o   (ctx_vertex_pages),
    .page_req_valid_i (page_req_valid_i),
    .page_req_ready_o (port_page_req_ready),
    .page_req_i       (page_req_i),
    .page_rsp_valid_o (port_page_rsp_valid),
    .page_rsp_ready_i (page_rsp_ready_i),
    .page_rsp_o       (page_rsp_o),
    .ctx_bound_i      (ctx_bound),
    .ctx_pass_i       (ctx_pass),
    .ctx_hold_i       (ctx_hold),
    .ctx_abort_i      (ctx_abort),
    .ctx_port_open_i  (ctx_port_open),
    .ctx_port_wait_i  (ctx_port_wait),
    .bin_ctx_i        (bin_ctx),
    .oldest_valid_i   (oldest_valid),
    .oldest_eop_i     (oldest_eop),
    .oldest_attr_i    (oldest_attr),
    .low_mark_off_i   (low_mark_off),
    .overflow_o       (overflow),
    .resume_ok_o      (resume_ok),
    .lpage_req_i      (lpage_req),
    .lpage_ctx_i      (lpage_ctx),
    .lpage_gnt_o      (lpage_gnt),
    .lpage_fail_o     (lpage_fail),
    .lpage_o          (lpage),
    .free_valid_i     (free_valid),
    .free_ready_o     (free_ready),
    .free_i           (free_req),
    .free_done_o      (free_done),
    .rebuild_i        (rebuild),
    .heap_error_o     (heap_error),
    .axi_req_o        (heap_axi_req),
    .axi_rsp_i        (heap_axi_rsp),
    .err_o            (err[1])
  );

  // ---------------------------------------------------------------------------
  // Pass sequencer
  // ---------------------------------------------------------------------------
  tpz_pass_seq #(
    .NUM_ERR (NUM_ERR)
  ) u_pass_seq (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .heap_cfg_i          (heap_cfg),
    .ctx_cfg_i           (ctx_cfg),
    .ctx_bound_i         (ctx_bound),
    .ctx_pass_i          (ctx_pass),
    .ctx_desc_i          (ctx_desc),
    .ctx_part_i          (ctx_part),
    .ctx_release_o       (ctx_release),
    .ctx_state_o         (ctx_state),
    .pass_done_o         (pass_done),
    .epoch_wr_i          (epoch_wr),
    .epoch_wr_ctx_i      (epoch_wr_ctx),
    .epoch_wr_data_i     (epoch_wr_data),
    .epoch_o             (epoch),
    .err_i               (err),
    .bin_ctx_o           (bin_ctx),
    .bin_enable_o        (bin_enable),
    .bin_drop_o          (bin_drop),
    .fence_o             (fence),
    .replay_o            (replay),
    .eop_accepted_i      (eop_accepted),
    .setup_drained_i     (setup_drained),
    .oldest_valid_i      (oldest_valid),
    .oldest_eop_i        (oldest_eop),
    .oldest_seq_i        (oldest_seq),
    .oldest_attr_i       (oldest_attr),
    .last_commit_valid_i (last_commit_valid),
    .last_commit_seq_i   (last_commit_seq),
    .last_commit_attr_i  (last_commit_attr),
    .pipe_flush_o        (pipe_flush),
    .epoch_change_o      (epoch_change),
    .tail_flush_o        (tail_flush),
    .first_line_o        (first_line),
    .first_wait_o        (first_wait),
    .resume_o            (bin_resume),
    .tail_flush_done_i   (tail_flush_done),
    .first_ready_i       (first_ready),
    .evicted_valid_i     (evicted_valid),
    .evicted_tile_i      (evicted_tile),
    .evicted_resident_i  (evicted_resident),
    .eop_done_i          (eop_done),
    .lw_idle_i           (lw_idle),
    .res_start_o         (res_start),
    .res_valid_i         (res_valid),
    .res_ready_o         (res_ready),
    .res_i               (res),
    .res_done_i          (res_done),
    .heap_ready_i        (heap_ready),
    .ctx_hold_o          (ctx_hold),
    .ctx_abort_o         (ctx_abort),
    .ctx_port_open_o     (ctx_port_open),
    .ctx_port_wait_o     (ctx_port_wait),
    .low_mark_off_o      (low_mark_off),
    .overflow_i          (overflow),
    .resume_ok_i         (resume_ok),
    .free_valid_o        (free_valid),
    .free_ready_i        (free_ready),
    .free_o              (free_req),
    .free_done_i         (free_done),
    .rebuild_o           (rebuild),
    .heap_error_i        (heap_error),
    .render_ctx_o        (render_ctx),
    .render_pass_o       (render_pass),
    .scan_valid_o        (scan_valid),
    .scan_ready_i        (scan_ready),
    .scan_o              (scan),
    .scan_open_o         (scan_open),
    .scan_stop_o         (scan_stop),
    .scan_done_i         (scan_done),
    .found_valid_i       (found_valid),
    .found_ready_o       (found_ready),
    .found_i             (found),
    .go_valid_o          (go_valid),
    .go_ready_i          (go_ready),
    .go_slot_o           (go_slot),
    .lr_idle_i           (lr_idle),
    .ld_valid_o          (ld_valid),
    .ld_ready_i          (ld_ready),
    .ld_job_o            (ld_job),
    .ld_done_i           (ld_done),
    .ld_done_slot_i      (ld_done_slot),
    .st_valid_o          (st_valid),
    .st_ready_i          (st_ready),
    .st_job_o            (st_job),
    .st_done_i           (st_done),
    .st_done_slot_i      (st_done_slot),
    .ldst_idle_i         (ldst_idle),
    .ldst_jobs_idle_i    (ldst_jobs_idle),
    .ldst_ctx_idle_i     (ldst_ctx_idle),
    .drained_i           (drained),
    .drained_slot_i      (drained_slot),
    .order_idle_i        (order_idle),
    .axi_req_o           (bm_axi_req),
    .axi_rsp_i           (bm_axi_rsp),
    .err_o               (err[2]),
    .tile_done_o         (tile_done),
    .flush_o             (flush_event),
    .fence_event_o       (fence_event),
    .fence_pass_o        (fence_pass),
    .fence_seq_o         (fence_seq)
  );

  // ---------------------------------------------------------------------------
  // Render path
  // ---------------------------------------------------------------------------
  pass_desc_t render_desc;
  partition_t render_part;

  assign render_desc = ctx_desc[render_ctx];
  assign render_part = ctx_part[render_ctx];

  tpz_list_reader u_list_reader (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .heap_cfg_i    (heap_cfg),
    .ctx_cfg_i     (ctx_cfg),
    .ctx_part_i    (ctx_part),
    .render_ctx_i  (render_ctx),
    .scan_valid_i  (scan_valid),
    .scan_ready_o  (scan_ready),
    .scan_i        (scan),
    .scan_open_i   (scan_open),
    .scan_stop_i   (scan_stop),
    .scan_done_o   (scan_done),
    .flush_start_i (tail_flush),
    .flush_group_i (flush_group),
    .flush_prog_i  (flush_prog),
    .found_valid_o (found_valid),
    .found_ready_i (found_ready),
    .found_o       (found),
    .go_valid_i    (go_valid),
    .go_ready_o    (go_ready),
    .go_slot_i     (go_slot),
    .idle_o        (lr_idle),
    .prim_valid_o  (prim_valid),
    .prim_ready_i  (prim_ready),
    .prim_o        (prim),
    .list_req_o    (lr_axi_req),
    .list_rsp_i    (lr_axi_rsp),
    .vtx_req_o     (vtx_axi_req),
    .vtx_rsp_i     (vtx_axi_rsp),
    .err_o         (err[3])
  );

  tpz_raster u_raster (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .desc_i       (render_desc),
    .part_i       (render_part),
    .prim_valid_i (prim_valid),
    .prim_ready_o (prim_ready),
    .prim_i       (prim),
    .quad_valid_o (rq_valid),
    .quad_ready_i (rq_ready),
    .quad_o       (rq)
  );

  // Register slices of the render stream. Each unit's ready stops at the
  // slice in front of it, so no ready crosses more than one unit. A slice
  // adds one clock of latency and still passes one beat per clock.
  tpz_skid #(
    .WIDTH($bits(quad_beat_t))
  ) u_depth_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .in_valid_i  (rq_valid),
    .in_ready_o  (rq_ready),
    .in_data_i   (rq),
    .out_valid_o (depth_quad_valid),
    .out_ready_i (depth_quad_ready),
    .out_data_o  (depth_quad)
  );

  tpz_skid #(
    .WIDTH($bits(retire_beat_t))
  ) u_blend_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .in_valid_i  (blend_valid),
    .in_ready_o  (blend_ready),
    .in_data_i   (blend_in),
    .out_valid_o (blend_beat_valid),
    .out_ready_i (blend_beat_ready),
    .out_data_o  (blend_beat)
  );

  tpz_depth u_depth (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .desc_i         (render_desc),
    .part_i         (render_part),
    .quad_valid_i   (depth_quad_valid),
    .quad_ready_o   (depth_quad_ready),
    .quad_i         (depth_quad),
    .issue_valid_o  (issue_valid),
    .issue_ready_i  (issue_ready),
    .issue_o        (issue),
    .retire_valid_i (retire_valid),
    .retire_ready_o (retire_ready),
    .retire_i       (retire),
    .blend_valid_o  (blend_valid),
    .blend_ready_i  (blend_ready),
    .blend_o        (blend_in),
    .job_valid_i    (ld_valid && ld_ready),
    .job_i          (ld_job),
    .load_wr_valid_i(ls_wr_valid),
    .load_wr_i      (ls_wr),
    .rejects_o      (depth_rejects),
    .kept_o         (depth_kept),
    .tb_rd_valid_o  (ds_rd_valid),
    .tb_rd_o        (ds_rd),
    .tb_rd_data_i   (ds_rd_data),
    .tb_wr_valid_o  (ds_wr_valid),
    .tb_wr_o        (ds_wr)
  );

  tpz_order u_order (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .desc_i         (render_desc),
    .part_i         (render_part),
    .render_pass_i  (render_pass),
    .issue_valid_i  (issue_valid),
    .issue_ready_o  (issue_ready),
    .issue_i        (issue),
    .quad_valid_o   (port_quad_valid),
    .quad_ready_i   (quad_ready_i),
    .quad_o         (quad_o),
    .result_valid_i (result_valid_i),
    .result_ready_o (port_result_ready),
    .result_i       (result_i),
    .retire_valid_o (retire_valid),
    .retire_ready_i (retire_ready),
    .retire_o       (retire),
    .wb_done_i      (wb_done),
    .wb_done_tag_i  (wb_done_tag),
    .drained_o      (drained),
    .drained_slot_o (drained_slot),
    .idle_o         (order_idle)
  );

  tpz_blend u_blend (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .desc_i        (render_desc),
    .part_i        (render_part),
    .in_valid_i    (blend_beat_valid),
    .in_ready_o    (blend_beat_ready),
    .in_i          (blend_beat),
    .wb_done_o     (wb_done),
    .wb_done_tag_o (wb_done_tag),
    .tb_rd_valid_o (bl_rd_valid),
    .tb_rd_o       (bl_rd),
    .tb_rd_data_i  (bl_rd_data),
    .tb_wr_valid_o (bl_wr_valid),
    .tb_wr_o       (bl_wr)
  );

  tpz_tile_buffer u_tile_buffer (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .ds_rd_valid_i (ds_rd_valid),
    .ds_rd_i       (ds_rd),
    .ds_rd_data_o  (ds_rd_data),
    .ds_wr_valid_i (ds_wr_valid),
    .ds_wr_i       (ds_wr),
    .bl_rd_valid_i (bl_rd_valid),
    .bl_rd_i       (bl_rd),
    .bl_rd_data_o  (bl_rd_data),
    .bl_wr_valid_i (bl_wr_valid),
    .bl_wr_i       (bl_wr),
    .ls_rd_valid_i (ls_rd_valid),
    .ls_rd_i       (ls_rd),
    .ls_rd_data_o  (ls_rd_data),
    .ls_wr_valid_i (ls_wr_valid),
    .ls_wr_i       (ls_wr)
  );

  tpz_ldst u_ldst (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .desc_i         (render_desc),
    .part_i         (render_part),
    .ld_valid_i     (ld_valid),
    .ld_ready_o     (ld_ready),
    .ld_job_i       (ld_job),
    .ld_done_o      (ld_done),
    .ld_done_slot_o (ld_done_slot),
    .st_valid_i     (st_valid),
    .st_ready_o     (st_ready),
    .st_job_i       (st_job),
    .st_done_o      (st_done),
    .st_done_slot_o (st_done_slot),
    .idle_o         (ldst_idle),
    .jobs_idle_o    (ldst_jobs_idle),
    .ctx_idle_o     (ldst_ctx_idle),
    .tb_rd_valid_o  (ls_rd_valid),
    .tb_rd_o        (ls_rd),
    .tb_rd_data_i   (ls_rd_data),
    .tb_wr_valid_o  (ls_wr_valid),
    .tb_wr_o        (ls_wr),
    .axi_req_o      (rt_axi_req),
    .axi_rsp_i      (rt_axi_rsp),
    .err_o          (err[4]),
    .rd_bytes_o     (rt_rd_bytes),
    .wr_bytes_o     (rt_wr_bytes)
  );

  // ---------------------------------------------------------------------------
  // Memory fabric
  // ---------------------------------------------------------------------------
  tpz_axi_fabric u_axi_fabric (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .lw_req_i   (lw_axi_req),
    .lw_rsp_o   (lw_axi_rsp),
    .heap_req_i (heap_axi_req),
    .heap_rsp_o (heap_axi_rsp),
    .lr_req_i   (lr_axi_req),
    .lr_rsp_o   (lr_axi_rsp),
    .vtx_req_i  (vtx_axi_req),
    .vtx_rsp_o  (vtx_axi_rsp),
    .bm_req_i   (bm_axi_req),
    .bm_rsp_o   (bm_axi_rsp),
    .rt_req_i   (rt_axi_req),
    .rt_rsp_o   (rt_axi_rsp),
    .hp_req_o   (port_hp_req),
    .hp_rsp_i   (hp_rsp_i),
    .rtp_req_o  (port_rt_req),
    .rtp_rsp_i  (rt_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Port handshakes in reset
  // ---------------------------------------------------------------------------
  // Every port valid and ready is gated with the synchronized reset. When the
  // synchronizer starts low, its output has no falling edge, so in simulation
  // the unit flops keep their start state until the first clock.
  assign apb_pready_o     = port_pready && rst_n;
  assign tri_ready_o      = port_tri_ready && rst_n;
  assign page_req_ready_o = port_page_req_ready && rst_n;
  assign page_rsp_valid_o = port_page_rsp_valid && rst_n;
  assign quad_valid_o     = port_quad_valid && rst_n;
  assign result_ready_o   = port_result_ready && rst_n;

  always_comb begin
    hp_req_o          = port_hp_req;
    hp_req_o.aw_valid = port_hp_req.aw_valid && rst_n;
    hp_req_o.w_valid  = port_hp_req.w_valid && rst_n;
    hp_req_o.b_ready  = port_hp_req.b_ready && rst_n;
    hp_req_o.ar_valid = port_hp_req.ar_valid && rst_n;
    hp_req_o.r_ready  = port_hp_req.r_ready && rst_n;
    rt_req_o          = port_rt_req;
    rt_req_o.aw_valid = port_rt_req.aw_valid && rst_n;
    rt_req_o.w_valid  = port_rt_req.w_valid && rst_n;
    rt_req_o.b_ready  = port_rt_req.b_ready && rst_n;
    rt_req_o.ar_valid = port_rt_req.ar_valid && rst_n;
    rt_req_o.r_ready  = port_rt_req.r_ready && rst_n;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Render stream: valid held and beat stable until taken
  `TPZ_ASSERT_HANDSHAKE(a_core_prim_hold, prim_valid, prim_ready, prim, clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_raster_quad_hold, rq_valid, rq_ready, rq, clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_depth_quad_hold, depth_quad_valid, depth_quad_ready, depth_quad,
                        clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_issue_hold, issue_valid, issue_ready, issue, clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_retire_hold, retire_valid, retire_ready, retire, clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_blend_hold, blend_valid, blend_ready, blend_in, clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_blend_beat_hold, blend_beat_valid, blend_beat_ready, blend_beat,
                        clk_i, rst_n)

  // Tile jobs and the outbound port streams
  `TPZ_ASSERT_HANDSHAKE(a_core_load_job_hold, ld_valid, ld_ready, ld_job, clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_store_job_hold, st_valid, st_ready, st_job, clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_quad_out_hold, quad_valid_o, quad_ready_i, quad_o, clk_i, rst_n)
  `TPZ_ASSERT_HANDSHAKE(a_core_page_rsp_hold, page_rsp_valid_o, page_rsp_ready_i, page_rsp_o,
                        clk_i, rst_n)

  // A beat taken by a slice is offered on in the next clock
  `TPZ_ASSERT(a_core_depth_slice_flow, rq_valid && rq_ready |=> depth_quad_valid, clk_i, rst_n)
  `TPZ_ASSERT(a_core_blend_slice_flow, blend_valid && blend_ready |=> blend_beat_valid, clk_i,
              rst_n)

  // Unit errors and stream valids known out of reset
  `TPZ_ASSERT_KNOWN(a_core_err_known, err, 1'b1, clk_i, rst_n)
  `TPZ_ASSERT_KNOWN(a_core_stream_valid_known,
                    {prim_valid, rq_valid, depth_quad_valid, issue_valid, retire_valid,
                     blend_valid, blend_beat_valid, ld_valid, st_valid}, 1'b1, clk_i, rst_n)


endmodule
