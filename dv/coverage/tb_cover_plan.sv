// =============================================================================
// tb_cover_plan.sv : test plan cover points bound into tpz_core
// =============================================================================
module tb_cover_plan
  import tpz_pkg::*;
#(
  parameter int unsigned NUM_ERR = 5
) (
  input logic                              clk_i,
  input logic                              rst_ni,

  // Binning
  input logic [CTX_W-1:0]                  bin_ctx,
  input logic                              bin_enable,
  input logic                              fence,
  input logic                              replay,
  input logic                              eop_accepted,
  input logic                              oldest_valid,
  input logic                              oldest_eop,
  input logic                              tri_accepted,
  input logic                              entry_valid,
  input logic                              entry_ready,
  input bin_entry_t                        entry,

  // Heap
  input logic [NUM_CTX-1:0]                overflow,
  input logic                              lpage_fail,
  input logic [PAGE_W:0]                   heap_free,
  input logic                              free_valid,
  input logic                              free_ready,
  input free_req_t                         free_req,
  input logic                              rebuild,
  input logic                              page_req_valid,
  input logic                              page_req_ready,
  input page_req_t                         page_req,
  input logic                              page_rsp_valid,
  input logic                              page_rsp_ready,
  input page_rsp_t                         page_rsp,

  // Contexts
  input logic [NUM_CTX-1:0]                ctx_bound,
  input logic [NUM_CTX-1:0][PASS_ID_W-1:0] ctx_pass,
  input pass_desc_t [NUM_CTX-1:0]          ctx_desc,
  input partition_t [NUM_CTX-1:0]          ctx_part,
  input pass_done_t                        pass_done,

  // Render
  input logic [CTX_W-1:0]                  render_ctx,
  input logic                              scan_valid,
  input logic                              scan_ready,
  input scan_cmd_t                         scan,
  input logic                              scan_done,
  input logic                              lr_idle,
  input logic                              ld_valid,
  input logic                              ld_ready,
  input tile_job_t                         ld_job,
  input logic                              st_valid,
  input logic                              st_ready,
  input tile_job_t                         st_job,
  input logic [1:0]                        depth_rejects,
  input logic [1:0]                        depth_kept,

  // Shader port
  input logic                              quad_valid,
  input logic                              quad_ready,
  input shader_issue_t                     quad,
  input logic                              result_valid,
  input logic                              result_ready,
  input shader_return_t                    result,

  // Errors
  input err_report_t [NUM_ERR-1:0]         err
);

  localparam int unsigned NUM_CLASSES = 7;

  // ---------------------------------------------------------------------------
  // Tracked state
  // ---------------------------------------------------------------------------
  logic                        prim_open_q;
  logic [NUM_CTX-1:0]          flushed_q;
  logic [NUM_CTX-1:0]          fenced_q;
  logic                        partial_q;
  logic [NUM_CTX-1:0]          bound_q;
  logic                        out_of_order;
  logic                        in_flight  [NUM_TAGS];
  longint unsigned             issue_no   [NUM_TAGS];
  longint unsigned             issue_count;

  wire entry_taken = entry_valid && entry_ready;
  wire scan_taken  = scan_valid && scan_ready;
  wire ld_taken    = ld_valid && ld_ready;
  wire st_taken    = st_valid && st_ready;
  wire render_busy = partial_q || !lr_idle;

  // Primitive with some of its tile entries accepted by the list writer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prim_open_q <= 1'b0;
    end else if (fence) begin
      prim_open_q <= 1'b0;
    end else if (entry_taken) begin
      prim_open_q <= !entry.last;
    end
  end

  // Fences of the pass now binning in each context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q  <= '0;
      flushed_q <= '0;
      bound_q   <= '0;
    end else begin
      bound_q <= ctx_bound;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!ctx_bound[c]) begin
          fenced_q[c]  <= 1'b0;
          flushed_q[c] <= 1'b0;
        end else if (fence && bin_ctx == CTX_W'(c)) begin
          fenced_q[c]  <= 1'b1;
          flushed_q[c] <= 1'b1;
        end else if (eop_accepted && bin_ctx == CTX_W'(c)) begin
          fenced_q[c] <= 1'b0;
        end
      end
    end
  end

  // Partial render in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= 1'b0;
    end else if (scan_taken) begin
      partial_q <= scan.partial;
    end else if (scan_done) begin
      partial_q <= 1'b0;
    end
  end

  // Results returned ahead of an older quad still in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count  <= 0;
      out_of_order <= 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        in_flight[t] <= 1'b0;
        issue_no[t]  <= 0;
      end
    end else begin
      out_of_order <= 1'b0;
      if (result_valid && result_ready) begin
        for (int q = 0; q < QUADS_PER_CLK; q++) begin
          if (result.valid[q] && result.res[q].last) begin
            for (int t = 0; t < NUM_TAGS; t++) begin
              if (in_flight[t] && issue_no[t] < issue_no[result.res[q].tag]) begin
                out_of_order <= 1'b1;
              end
            end
            in_flight[result.res[q].tag] <= 1'b0;
          end
        end
      end
      if (quad_valid && quad_ready) begin
        for (int q = 0; q < QUADS_PER_CLK; q++) begin
          if (quad.valid[q]) begin
            in_flight[quad.quad[q].tag] <= 1'b1;
            issue_no[quad.quad[q].tag]  <= issue_count + longint'(q);
          end
        end
        issue_count <= issue_count + QUADS_PER_CLK;
      end
    end
  end

  // Descriptor of a context as it is bound, context 0 first
  logic       bind_now;
  pass_desc_t bind_desc;
  partition_t bind_part;
  always_comb begin
    bind_now  = 1'b0;
    bind_desc = ctx_desc[0];
    bind_part = ctx_part[0];
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (ctx_bound[c] && !bound_q[c]) begin
        bind_now  = 1'b1;
        bind_desc = ctx_desc[c];
        bind_part = ctx_part[c];
      end
    end
  end

  // Formats and actions of the colour targets in use
  logic [7:0] fmt_used;
  logic [3:0] load_used;
  logic [3:0] store_used;
  always_comb begin
    fmt_used   = '0;
    load_used  = '0;
    store_used = '0;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      if (t < int'(bind_desc.num_targets)) begin
        fmt_used[bind_desc.rt[t].fmt]     = 1'b1;
        load_used[bind_desc.rt[t].load]   = 1'b1;
        store_used[bind_desc.rt[t].store] = 1'b1;
      end
    end
  end

  // Bus errors by class
  logic [NUM_CLASSES-1:0] bus_error;
  always_comb begin
    bus_error = '0;
    for (int e = 0; e < NUM_ERR; e++) begin
      if (err[e].valid && err[e].code == ERR_BUS && int'(err[e].cls) < NUM_CLASSES) begin
        bus_error[err[e].cls] = 1'b1;
      end
    end
  end

  logic heap_too_small;
  always_comb begin
    heap_too_small = 1'b0;
    for (int e = 0; e < NUM_ERR; e++) begin
      heap_too_small |= err[e].valid && err[e].code == ERR_HEAP_TOO_SMALL;
    end
  end

  wire [CTX_W-1:0] ld_ctx = ld_job.ctx;
  wire [CTX_W-1:0] st_ctx = st_job.ctx;
  wire pass_desc_t ld_desc = ctx_desc[ld_ctx];
  wire pass_desc_t st_desc = ctx_desc[st_ctx];
  wire pass_desc_t bin_desc = ctx_desc[bin_ctx];

  // ---------------------------------------------------------------------------
  // Heap overflow and flush
  // ---------------------------------------------------------------------------
  `define COVER_PLAN(name, prop) \
    name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `COVER_PLAN(cp_fence, fence)
  `COVER_PLAN(cp_fence_mid_triangle, fence && prim_open_q)
  `COVER_PLAN(cp_fence_empty_replay, fence && !oldest_valid)
  `COVER_PLAN(cp_fence_marker_oldest, fence && oldest_valid && oldest_eop)
  `COVER_PLAN(cp_fence_second_in_pass, fence && fenced_q[bin_ctx])
  `COVER_PLAN(cp_fence_full_width, fence && bin_desc.width == FRAME_W'(16384))
  `COVER_PLAN(cp_replay, replay)
  `COVER_PLAN(cp_list_page_fail, lpage_fail)
  `COVER_PLAN(cp_partial_render, scan_taken && scan.partial)
  `COVER_PLAN(cp_partial_render_heap_empty, partial_q && heap_free == '0)
  `COVER_PLAN(cp_partial_store, st_taken && st_job.partial)
  `COVER_PLAN(cp_reload, ld_taken && ld_job.reload)
  `COVER_PLAN(cp_clear_after_flush, ld_taken && !ld_job.reload && flushed_q[ld_ctx]
                                    && ld_desc.rt[0].load == LOAD_CLEAR)
  `COVER_PLAN(cp_reload_stencil_only, ld_taken && ld_job.reload && ld_desc.ds.fmt == DS_D24S8
                                      && ld_desc.ds.stencil_test && !ld_desc.ds.depth_test)
  `COVER_PLAN(cp_resolve_after_flush, st_taken && !st_job.partial && flushed_q[st_ctx]
                                      && st_desc.samples_log2 == 2'(MAX_SAMPLES_LOG)
                                      && st_desc.rt[0].store == STORE_RESOLVE)
  `COVER_PLAN(cp_free_vertex_to, free_valid && free_ready && free_req.kind == FREE_VERTEX_TO)
  `COVER_PLAN(cp_free_list_all, free_valid && free_ready && free_req.kind == FREE_LIST_ALL)
  `COVER_PLAN(cp_rebuild, rebuild)
  `COVER_PLAN(cp_page_aborted, page_rsp_valid && page_rsp_ready && page_rsp.status == PAGE_ABORTED)
  `COVER_PLAN(cp_heap_too_small, heap_too_small)

  // ---------------------------------------------------------------------------
  // Overlapped contexts
  // ---------------------------------------------------------------------------
  `COVER_PLAN(cp_bin_during_render, tri_accepted && bin_enable && render_busy
                                    && render_ctx != bin_ctx)
  `COVER_PLAN(cp_overflow_waits_render, overflow[bin_ctx] && render_busy
                                        && render_ctx != bin_ctx)
  `COVER_PLAN(cp_bin_context_1, tri_accepted && bin_ctx == CTX_W'(1))
  `COVER_PLAN(cp_page_next_pass, page_req_valid && page_req_ready
                                 && ctx_bound[bin_ctx] && page_req.pass != ctx_pass[bin_ctx])
  `COVER_PLAN(cp_pass_aborted, pass_done.valid && pass_done.aborted)

  // ---------------------------------------------------------------------------
  // Ordered shading
  // ---------------------------------------------------------------------------
  `COVER_PLAN(cp_result_out_of_order, out_of_order)

  // ---------------------------------------------------------------------------
  // Parameter range, sampled when a context is bound
  // ---------------------------------------------------------------------------
  // A range point must be hit in every build that declares it. Each value has
  // a property of its own, because the cover properties of a generate loop
  // share one counter in Verilator. Sample and target counts above the Base
  // limits exist only in Wide, and so does the 8x8 tile, because the largest
  // Base pass still fits a 16x8 tile in one bank.
  `define COVER_RANGE(name, prop) \
    name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  localparam int unsigned MAX_PIXEL_BYTES = 4 * (2 * MAX_TARGETS + 1) * (1 << MAX_SAMPLES_LOG);
  localparam bit          SMALLEST_TILE   = 16 * 8 * MAX_PIXEL_BYTES > BANK_BYTES;

  `COVER_RANGE(cp_frame_1x1, bind_now && bind_desc.width == FRAME_W'(1)
                             && bind_desc.height == FRAME_W'(1))
  `COVER_RANGE(cp_frame_16384, bind_now && bind_desc.width == FRAME_W'(16384)
                               && bind_desc.height == FRAME_W'(16384))
  `COVER_RANGE(cp_frame_partial_tile, bind_now
                                      && bind_part.tile_w != 0
                                      && (bind_desc.width % FRAME_W'(bind_part.tile_w) != 0))

  `COVER_RANGE(cp_samples_1, bind_now && bind_desc.samples_log2 == 2'd0)
  `COVER_RANGE(cp_samples_2, bind_now && bind_desc.samples_log2 == 2'd1)
  `COVER_RANGE(cp_samples_4, bind_now && bind_desc.samples_log2 == 2'd2)
  if (MAX_SAMPLES_LOG >= 3) begin : g_samples_8
    `COVER_RANGE(cp_samples_8, bind_now && bind_desc.samples_log2 == 2'd3)
  end

  `COVER_RANGE(cp_targets_1, bind_now && bind_desc.num_targets == 4'd1)
  `COVER_RANGE(cp_targets_2, bind_now && bind_desc.num_targets == 4'd2)
  `COVER_RANGE(cp_targets_3, bind_now && bind_desc.num_targets == 4'd3)
  `COVER_RANGE(cp_targets_4, bind_now && bind_desc.num_targets == 4'd4)
  if (MAX_TARGETS >= 8) begin : g_targets_8
    `COVER_RANGE(cp_targets_5, bind_now && bind_desc.num_targets == 4'd5)
    `COVER_RANGE(cp_targets_6, bind_now && bind_desc.num_targets == 4'd6)
    `COVER_RANGE(cp_targets_7, bind_now && bind_desc.num_targets == 4'd7)
    `COVER_RANGE(cp_targets_8, bind_now && bind_desc.num_targets == 4'd8)
  end

  `COVER_RANGE(cp_shape_32x32, bind_now && bind_part.shape == TILE_32X32)
  `COVER_RANGE(cp_shape_32x16, bind_now && bind_part.shape == TILE_32X16)
  `COVER_RANGE(cp_shape_16x16, bind_now && bind_part.shape == TILE_16X16)
  `COVER_RANGE(cp_shape_16x8,  bind_now && bind_part.shape == TILE_16X8)
  if (SMALLEST_TILE) begin : g_shape_8x8
    `COVER_RANGE(cp_shape_8x8, bind_now && bind_part.shape == TILE_8X8)
  end

  `COVER_RANGE(cp_color_rgba8,   bind_now && fmt_used[FMT_RGBA8])
  `COVER_RANGE(cp_color_rgb10a2, bind_now && fmt_used[FMT_RGB10A2])
  `COVER_RANGE(cp_color_rgba16f, bind_now && fmt_used[FMT_RGBA16F])
  `COVER_RANGE(cp_color_r32f,    bind_now && fmt_used[FMT_R32F])

  `COVER_RANGE(cp_ds_d16,   bind_now && bind_desc.ds.fmt == DS_D16)
  `COVER_RANGE(cp_ds_d24s8, bind_now && bind_desc.ds.fmt == DS_D24S8)
  `COVER_RANGE(cp_ds_d32f,  bind_now && bind_desc.ds.fmt == DS_D32F)
  `COVER_RANGE(cp_ds_s8,    bind_now && bind_desc.ds.fmt == DS_S8)

  `COVER_RANGE(cp_load_clear,    bind_now && load_used[LOAD_CLEAR])
  `COVER_RANGE(cp_load_load,     bind_now && load_used[LOAD_LOAD])
  `COVER_RANGE(cp_load_dontcare, bind_now && load_used[LOAD_DONTCARE])

  `COVER_RANGE(cp_store_store,    bind_now && store_used[STORE_STORE])
  `COVER_RANGE(cp_store_resolve,  bind_now && store_used[STORE_RESOLVE])
  `COVER_RANGE(cp_store_dontcare, bind_now && store_used[STORE_DONTCARE])

  `COVER_RANGE(cp_depth_early, bind_now && bind_desc.ds.fmt != DS_NONE
                               && bind_desc.ds.mode == DEPTH_EARLY)
  `COVER_RANGE(cp_depth_late,  bind_now && bind_desc.ds.fmt != DS_NONE
                               && bind_desc.ds.mode == DEPTH_LATE)

  `COVER_PLAN(cp_depth_bounds_reject, depth_rejects != '0)
  `COVER_PLAN(cp_depth_bounds_kept,   depth_kept != '0)

  `undef COVER_RANGE

  // ---------------------------------------------------------------------------
  // Bus errors, one per traffic class
  // ---------------------------------------------------------------------------
  `COVER_PLAN(cp_bus_error_list_write, bus_error[CLS_LIST_WRITE])
  `COVER_PLAN(cp_bus_error_heap,       bus_error[CLS_HEAP])
  `COVER_PLAN(cp_bus_error_list_read,  bus_error[CLS_LIST_READ])
  `COVER_PLAN(cp_bus_error_vertex,     bus_error[CLS_VERTEX])
  `COVER_PLAN(cp_bus_error_bitmap,     bus_error[CLS_BITMAP])
  `COVER_PLAN(cp_bus_error_rt_load,    bus_error[CLS_RT_LOAD])
  `COVER_PLAN(cp_bus_error_rt_store,   bus_error[CLS_RT_STORE])

  `undef COVER_PLAN

endmodule

bind tpz_core tb_cover_plan #(
  .NUM_ERR (NUM_ERR)
) u_cover_plan (
  .clk_i          (clk_i),
  .rst_ni         (rst_n),
  .bin_ctx        (bin_ctx),
  .bin_enable     (bin_enable),
  .fence          (fence),
  .replay         (replay),
  .eop_accepted   (eop_accepted),
  .oldest_valid   (oldest_valid),
  .oldest_eop     (oldest_eop),
  .tri_accepted   (tri_accepted),
  .entry_valid    (entry_valid),
  .entry_ready    (entry_ready),
  .entry          (entry),
  .overflow       (overflow),
  .lpage_fail     (lpage_fail),
  .heap_free      (heap_free),
  .free_valid     (free_valid),
  .free_ready     (free_ready),
  .free_req       (free_req),
  .rebuild        (rebuild),
  .page_req_valid (page_req_valid_i),
  .page_req_ready (page_req_ready_o),
  .page_req       (page_req_i),
  .page_rsp_valid (page_rsp_valid_o),
  .page_rsp_ready (page_rsp_ready_i),
  .page_rsp       (page_rsp_o),
  .ctx_bound      (ctx_bound),
  .ctx_pass       (ctx_pass),
  .ctx_desc       (ctx_desc),
  .ctx_part       (ctx_part),
  .pass_done      (pass_done),
  .render_ctx     (render_ctx),
  .scan_valid     (scan_valid),
  .scan_ready     (scan_ready),
  .scan           (scan),
  .scan_done      (scan_done),
  .lr_idle        (lr_idle),
  .ld_valid       (ld_valid),
  .ld_ready       (ld_ready),
  .ld_job         (ld_job),
  .st_valid       (st_valid),
  .st_ready       (st_ready),
  .st_job         (st_job),
  .depth_rejects  (depth_rejects),
  .depth_kept     (depth_kept),
  .quad_valid     (quad_valid_o),
  .quad_ready     (quad_ready_i),
  .quad           (quad_o),
  .result_valid   (result_valid_i),
  .result_ready   (result_ready_o),
  .result         (result_i),
  .err            (err)
);
