// =============================================================================
// tpz_flush_monitor.sv : cycles from each fence to its tile starts
// =============================================================================
module tpz_flush_monitor
  import tpz_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                fence_i,
    input logic                ld_valid_i,
    input logic                ld_ready_i,
    input tile_job_t           ld_job_i,
    input logic                ls_wr_valid_i,
    input logic                rt_ar_valid_i,
    input logic                rt_ar_ready_i,
    input logic                prim_valid_i,
    input logic                prim_ready_i,
    input raster_prim_t        prim_i,
    input logic                backend_idle_i,
    input logic                first_line_i,
    input logic                first_wait_i,
    input logic                res_start_i,
    input logic                oldest_resident_i,
    input logic                free_valid_i,
    input free_req_t           free_i,
    input logic                render_busy_i,
    input logic                render_start_i,
    input logic                render_done_i
);

  // ---------------------------------------------------------------------------
  // Per-flush state
  // ---------------------------------------------------------------------------
  longint            cycle;
  int                flush_count;
  bit                open_flush;
  longint            fence_cycle;
  bit                have_job;
  logic [SLOT_W-1:0] job_slot;
  int                job_x;
  int                job_y;
  bit                job_reload;
  longint            job_cycle;
  longint            start_cycle;
  longint            quad_cycle;
  longint            idle_cycle;
  string             path;
  bit                looked_up;

  longint            done_cycle;

  // Partial-render end: list-page frees against the last tile stored. A
  // render can outlive the next fence, so each flush keeps its own figures.
  longint            fence_at    [int];
  longint            free_at     [int];
  int                running     [$];

  // Load-job acceptances of each partial render's tiles: count, second,
  // tenth and last
  int                tile_count  [int];
  longint            tile_second [int];
  longint            tile_tenth  [int];
  longint            tile_last   [int];

  function automatic string delta(longint at);
    return (at < 0) ? "none" : $sformatf("%0d", at - fence_cycle);
  endfunction

  // Reports a flush when its first tile has reached the rasterizer, when the
  // next fence comes, or at the end of the run
  function automatic void report();
    $display(
        "flush: %0d fence %0d tile %0d %0d job %s start %s kind %s quad %s done %s idle %s path %s",
        flush_count, fence_cycle, have_job ? job_x : -1, have_job ? job_y : -1, delta(job_cycle),
        delta(start_cycle), have_job ? (job_reload ? "reload" : "clear") : "none", delta(quad_cycle),
        delta(done_cycle), delta(idle_cycle), path);
    open_flush = 0;
  endfunction

  function automatic string since(int index, longint at[int]);
    return at.exists(index) ? $sformatf("%0d", at[index] - fence_at[index]) : "none";
  endfunction

  function automatic void report_end(int index, longint stored);
    $display("flush-end: %0d free %s stored %s", index, since(index, free_at),
             (stored < 0) ? "none" : $sformatf("%0d", stored - fence_at[index]));
    $display("flush-tiles: %0d tiles %0d second %s tenth %s last %s", index,
             tile_count.exists(index) ? tile_count[index] : 0, since(index, tile_second),
             since(index, tile_tenth), since(index, tile_last));
  endfunction

  // A partial job belongs to the oldest partial render still running, or to
  // the latest fence, whose render waits for the previous one to complete
  function automatic void count_tile();
    int index = (running.size() > 0) ? running[0] : flush_count;
    if (!tile_count.exists(index)) tile_count[index] = 0;
    tile_count[index]++;
    if (tile_count[index] == 2) tile_second[index] = cycle;
    if (tile_count[index] == 10) tile_tenth[index] = cycle;
    tile_last[index] = cycle;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle      <= 0;
      open_flush = 0;
      running.delete();
    end else begin
      cycle <= cycle + 1;

      // A fence opens a flush window
      if (fence_i) begin
        if (open_flush) begin
          report();
        end
        flush_count++;
        open_flush  = 1;
        fence_cycle = cycle;
        have_job    = 0;
        job_cycle   = -1;
        start_cycle = -1;
        quad_cycle  = -1;
        idle_cycle  = backend_idle_i ? cycle : -1;
        done_cycle  = render_busy_i ? -1 : cycle;
        path        = "none";
        looked_up   = 0;
        fence_at[flush_count] = cycle;
      end else if (open_flush) begin

        // The back end drains after a fence that found it busy: the previous
        // render completes, then its write responses return
        if (done_cycle < 0 && !render_busy_i) begin
          done_cycle = cycle;
        end
        if (idle_cycle < 0 && backend_idle_i) begin
          idle_cycle = cycle;
        end

        // Tile shown by the lookup, resident or evicted, or the standby
        // tile chosen at the fence, with or without its line
        if (res_start_i) begin
          looked_up = 1;
        end
        if (path == "none" && first_wait_i) begin
          if (looked_up) begin
            path = oldest_resident_i ? "resident" : "oldest";
          end else begin
            path = first_line_i ? "standby_line" : "standby";
          end
        end

        // First tile job of the partial render
        if (!have_job && ld_valid_i && ld_ready_i && ld_job_i.partial) begin
          have_job   = 1;
          job_slot   = ld_job_i.slot;
          job_reload = ld_job_i.reload;
          job_x      = ld_job_i.tile_x;
          job_y      = ld_job_i.tile_y;
          job_cycle  = cycle;
        end

        // Its first clear write or reload read. The load unit takes jobs in
        // order and the partial render waits for an idle back end, so the
        // first such access after the job belongs to it.
        if (have_job && (start_cycle < 0) && (cycle > job_cycle)
            && (ls_wr_valid_i || (rt_ar_valid_i && rt_ar_ready_i))) begin
          start_cycle = cycle;
        end

        // Its first primitive at the rasterizer
        if (have_job && (quad_cycle < 0) && prim_valid_i && prim_ready_i && !prim_i.tile_end
            && (prim_i.slot == job_slot)) begin
          quad_cycle = cycle;
          report();
        end
      end

      if (flush_count > 0 && ld_valid_i && ld_ready_i && ld_job_i.partial) begin
        count_tile();
      end

      // The list pages are freed at the end of PARTIAL, and the partial
      // render completes when its last tile is stored
      if (flush_count > 0 && free_valid_i && (free_i.kind == FREE_LIST_ALL)
          && !free_at.exists(flush_count)) begin
        free_at[flush_count] = cycle;
      end
      if (render_done_i && running.size() > 0) begin
        report_end(running.pop_front(), cycle);
      end
      if (render_start_i && flush_count > 0) begin
        running.push_back(flush_count);
      end
    end
  end

  final begin
    if (open_flush) begin
      report();
    end
    foreach (running[k]) begin
      report_end(running[k], -1);
    end
  end

endmodule

bind tpz_core tpz_flush_monitor u_flush_monitor (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fence_i      (fence),
    .ld_valid_i   (ld_valid),
    .ld_ready_i   (ld_ready),
    .ld_job_i     (ld_job),
    .ls_wr_valid_i(ls_wr_valid),
    .rt_ar_valid_i(rt_axi_req.ar_valid),
    .rt_ar_ready_i(rt_axi_rsp.ar_ready),
    .prim_valid_i (prim_valid),
    .prim_ready_i (prim_ready),
    .prim_i       (prim),
    .backend_idle_i(!u_pass_seq.render_busy && ldst_idle && lr_idle && order_idle),
    .first_line_i (first_line),
    .first_wait_i (first_wait),
    .res_start_i  (res_start),
    .oldest_resident_i(u_list_writer.oldest_valid_q),
    .free_valid_i (free_valid),
    .free_i       (free_req),
    .render_busy_i(u_pass_seq.render_busy),
    .render_start_i(u_pass_seq.render_start && u_pass_seq.render_partial),
    .render_done_i(u_pass_seq.render_done)
);
