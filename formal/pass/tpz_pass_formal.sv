// =============================================================================
// tpz_pass_formal.sv : pass sequencer proof harness, 4 tiles
// =============================================================================
module tpz_pass_formal
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
#(
    parameter int unsigned TILES = 4,
    parameter int unsigned PRIMS = 8,
    parameter int unsigned PAGES = 6
) (
    input logic                                 clk,
    // Registers and job queue
    input logic        [   NUM_CTX-1:0]         any_bind,
    input logic        [           3:0]         any_count,
    input logic        [   PRIMS*TILES-1:0]     any_masks,
    input logic        [           2:0]         any_slots,
    // Setup, walker and list writer
    input logic                                 any_take,
    input logic                                 any_write,
    input logic                                 any_commit,
    input logic        [     TILES-1:0]         any_evict,
    input logic                                 any_flush_done,
    input logic                                 any_drained,
    input logic                                 any_lw_idle,
    input logic                                 any_first_ready,
    input logic        [           1:0]         any_look_wait,
    input logic                                 any_progress,
    input logic                                 any_group,
    input logic        [     TILES-1:0]         any_filled,
    // Heap
    input logic        [   NUM_CTX-1:0]         any_overflow,
    input logic                                 any_resume_ok,
    input logic                                 any_free_ready,
    input logic                                 any_free_done,
    input logic                                 any_heap_ready,
    input logic                                 any_heap_error,
    // Heap inputs of the second copy
    input logic        [   NUM_CTX-1:0]         alt_overflow,
    input logic                                 alt_resume_ok,
    input logic                                 alt_free_ready,
    input logic                                 alt_free_done,
    input logic                                 alt_heap_ready,
    // List reader, load and store, ordering buffer
    input logic                                 any_scan_ready,
    input logic                                 any_found,
    input logic                                 any_go_ready,
    input logic                                 any_lr_idle,
    input logic                                 any_ld_ready,
    input logic                                 any_ld_done,
    input logic        [    SLOT_W-1:0]         any_ld_slot,
    input logic                                 any_st_ready,
    input logic                                 any_st_done,
    input logic        [    SLOT_W-1:0]         any_st_slot,
    input logic                                 any_quads_done,
    input logic        [    SLOT_W-1:0]         any_quads_slot,
    input logic                                 any_ldst_idle,
    input logic                                 any_order_idle,
    // Memory and error reports
    input logic                                 any_aw_ready,
    input logic                                 any_w_ready,
    input logic                                 any_ar_ready,
    input logic                                 any_b_valid,
    input logic                                 any_r_valid,
    input logic        [ HP_DATA_W-1:0]         any_r_data,
    input logic                                 any_bus_err,
    input logic                                 any_err_valid,
    input logic                                 any_err_heap,
    input logic        [     CTX_W-1:0]         any_err_ctx
);

  localparam int unsigned REPLAY = 2;
  localparam int unsigned RECS_PER_PAGE = 2;
  localparam int unsigned AXQ = 4;
  // Table entries keep the low epoch bits only. An epoch advances at most
  // once in ten clocks, so no two live epochs alias within the proof depth.
  localparam int unsigned EPOCH_TAG = 4;

  typedef logic [PRIMS-1:0] prim_set_t;
  typedef logic [TILES-1:0] tile_set_t;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic [1:0] cycle_q = '0;
  logic       rst_n;

  always @(posedge clk) begin
    if (cycle_q != 2'd3) cycle_q <= cycle_q + 1'b1;
  end
  assign rst_n = (cycle_q != '0);

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  heap_cfg_t                          heap_cfg;
  ctx_cfg_t   [NUM_CTX-1:0]           ctx_cfg;
  partition_t [NUM_CTX-1:0]           ctx_part;
  logic       [           2:0]        num_slots_q;

  always_comb begin
    heap_cfg            = '0;
    heap_cfg.heap_base  = 40'h30_0000_0000;
    heap_cfg.heap_pages = (PAGE_W + 1)'(PAGES);
    ctx_cfg             = '0;
    ctx_part            = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c].table_base  = 40'h10_0000_0000 + 40'(c) * 40'h100_0000;
      ctx_cfg[c].bitmap_base = 40'h20_0000_0000 + 40'(c) * 40'h100_0000;
      ctx_part[c].tiles_x    = (TILE_COORD_W + 1)'(2);
      ctx_part[c].tiles_y    = (TILE_COORD_W + 1)'(2);
      ctx_part[c].num_slots  = num_slots_q;
    end
  end

  // Slot count fixed for the run, 1 to NUM_SLOTS
  always @(posedge clk) begin
    if (cycle_q == '0) num_slots_q <= any_slots;
  end

  always @(*) begin
    if (cycle_q != '0) assume (num_slots_q != '0 && num_slots_q <= 3'(NUM_SLOTS));
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic        [NUM_CTX-1:0]                ctx_bound_q;
  logic        [NUM_CTX-1:0][PASS_ID_W-1:0] ctx_pass_q;
  logic        [NUM_CTX-1:0]                ctx_release;
  logic        [NUM_CTX-1:0][          3:0] ctx_state;
  pass_done_t                               pass_done;
  logic        [NUM_CTX-1:0][  EPOCH_W-1:0] epoch;
  err_report_t [        0:0]                err_in;
  logic        [  CTX_W-1:0]                bin_ctx;
  logic                                     bin_enable;
  logic                                     bin_drop;
  logic                                     fence;
  logic                                     replay;
  logic                                     eop_accepted;
  logic                                     setup_drained;
  logic                                     oldest_valid;
  logic                                     oldest_eop;
  logic        [  SEQ_W-1:0]                oldest_seq;
  logic        [ ADDR_W-1:0]                oldest_attr;
  logic                                     last_commit_valid;
  logic        [  SEQ_W-1:0]                last_commit_seq;
  logic        [ ADDR_W-1:0]                last_commit_attr;
  logic                                     pipe_flush;
  logic                                     epoch_change;
  logic                                     tail_flush;
  logic                                     tail_flush_done;
  logic                                     eop_done;
  logic                                     lw_idle;
  logic                                     res_start;
  logic                                     res_valid;
  resident_tile_t                           res_show;
  logic                                     res_done;
  logic                                     evicted_resident;
  logic                                     alt_res_start;
  logic                                     alt_res_none = 1'b0;
  logic                                     first_line;
  logic                                     first_wait;
  logic                                     first_ready;
  logic                                     evicted_valid;
  logic        [TILE_IDX_W-1:0]             evicted_tile;
  logic                                     res_ready;
  logic        [NUM_CTX-1:0]                ctx_hold;
  logic        [NUM_CTX-1:0]                ctx_abort;
  logic                                     low_mark_off;
  logic                                     free_valid;
  free_req_t                                free_req;
  logic                                     free_done;
  logic                                     rebuild;
  logic                                     heap_ready;
  logic        [  CTX_W-1:0]                render_ctx;
  logic        [PASS_ID_W-1:0]              render_pass;
  logic                                     scan_valid;
  logic                                     scan_ready;
  scan_cmd_t                                scan;
  logic                                     scan_open;
  logic                                     scan_stop;
  logic                                     scan_done;
  logic                                     found_valid;
  logic                                     found_ready;
  tile_found_t                              found;
  logic                                     go_valid;
  logic                                     go_ready;
  logic        [ SLOT_W-1:0]                go_slot;
  logic                                     lr_idle;
  logic                                     ld_valid;
  logic                                     ld_ready;
  tile_job_t                                ld_job;
  logic                                     ld_done;
  logic                                     st_valid;
  logic                                     st_ready;
  tile_job_t                                st_job;
  logic                                     st_done;
  logic                                     quads_done;
  logic                                     ldst_idle;
  logic                                     order_idle;
  axi_hp_req_t                              axi_req;
  axi_hp_rsp_t                              axi_rsp;
  err_report_t                              err_out;
  logic                                     tile_done;
  logic                                     flush_event;
  logic                                     fence_event;
  logic        [PASS_ID_W-1:0]              fence_pass;
  logic        [  SEQ_W-1:0]                fence_log_seq;

  tpz_pass_seq #(
      .NUM_ERR(1)
  ) u_seq (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .heap_cfg_i         (heap_cfg),
      .ctx_cfg_i          (ctx_cfg),
      .ctx_bound_i        (ctx_bound_q),
      .ctx_pass_i         (ctx_pass_q),
      .ctx_desc_i         ('0),
      .ctx_part_i         (ctx_part),
      .ctx_release_o      (ctx_release),
      .ctx_state_o        (ctx_state),
      .pass_done_o        (pass_done),
      .epoch_wr_i         (1'b0),
      .epoch_wr_ctx_i     ('0),
      .epoch_wr_data_i    ('0),
      .epoch_o            (epoch),
      .err_i              (err_in),
      .bin_ctx_o          (bin_ctx),
      .bin_enable_o       (bin_enable),
      .bin_drop_o         (bin_drop),
      .fence_o            (fence),
      .replay_o           (replay),
      .eop_accepted_i     (eop_accepted),
      .setup_drained_i    (setup_drained),
      .oldest_valid_i     (oldest_valid),
      .oldest_eop_i       (oldest_eop),
      .oldest_seq_i       (oldest_seq),
      .oldest_attr_i      (oldest_attr),
      .last_commit_valid_i(last_commit_valid),
      .last_commit_seq_i  (last_commit_seq),
      .last_commit_attr_i (last_commit_attr),
      .pipe_flush_o       (pipe_flush),
      .epoch_change_o     (epoch_change),
      .tail_flush_o       (tail_flush),
      .tail_flush_done_i  (tail_flush_done),
      .eop_done_i         (eop_done),
      .lw_idle_i          (lw_idle),
      .res_start_o        (res_start),
      .res_valid_i        (res_valid),
      .res_ready_o        (res_ready),
      .res_i              (res_show),
      .res_done_i         (res_done),
      .first_line_o       (first_line),
      .first_wait_o       (first_wait),
      .resume_o           (),
      .first_ready_i      (first_ready),
      .evicted_valid_i    (evicted_valid),
      .evicted_tile_i     (evicted_tile),
      .evicted_resident_i (evicted_resident),
      .heap_ready_i       (heap_ready),
      .ctx_hold_o         (ctx_hold),
      .ctx_abort_o        (ctx_abort),
      .low_mark_off_o     (low_mark_off),
      .overflow_i         (any_overflow),
      .resume_ok_i        (any_resume_ok),
      .free_valid_o       (free_valid),
      .free_ready_i       (any_free_ready),
      .free_o             (free_req),
      .free_done_i        (free_done),
      .rebuild_o          (rebuild),
      .heap_error_i       (any_heap_error),
      .render_ctx_o       (render_ctx),
      .render_pass_o      (render_pass),
      .scan_valid_o       (scan_valid),
      .scan_ready_i       (scan_ready),
      .scan_o             (scan),
      .scan_open_o        (scan_open),
      .scan_stop_o        (scan_stop),
      .scan_done_i        (scan_done),
      .found_valid_i      (found_valid),
      .found_ready_o      (found_ready),
      .found_i            (found),
      .go_valid_o         (go_valid),
      .go_ready_i         (go_ready),
      .go_slot_o          (go_slot),
      .lr_idle_i          (lr_idle),
      .ld_valid_o         (ld_valid),
      .ld_ready_i         (ld_ready),
      .ld_job_o           (ld_job),
      .ld_done_i          (ld_done),
      .ld_done_slot_i     (any_ld_slot),
      .st_valid_o         (st_valid),
      .st_ready_i         (st_ready),
      .st_job_o           (st_job),
      .st_done_i          (st_done),
      .st_done_slot_i     (any_st_slot),
      .ldst_idle_i        (ldst_idle),
      .ldst_jobs_idle_i   (ldst_idle),
      .ldst_ctx_idle_i    ({NUM_CTX{ldst_idle}}),
      .drained_i          (quads_done),
      .drained_slot_i     (any_quads_slot),
      .order_idle_i       (order_idle),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .err_o              (err_out),
      .tile_done_o        (tile_done),
      .flush_o            (flush_event),
      .fence_event_o      (fence_event),
      .fence_pass_o       (fence_pass),
      .fence_seq_o        (fence_log_seq)
  );

  // ---------------------------------------------------------------------------
  // Job queue: passes bound in submission order, one per free context
  // ---------------------------------------------------------------------------
  logic [PASS_ID_W-1:0] next_pass_q;
  logic [  NUM_CTX-1:0] bind_now;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      bind_now[c] = !ctx_bound_q[c] && any_bind[c] && (ctx_state[c] == 4'(CS_IDLE));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_bound_q <= '0;
      ctx_pass_q  <= '0;
      next_pass_q <= 8'd1;
    end else begin
      if (bind_now[0]) begin
        ctx_bound_q[0] <= 1'b1;
        ctx_pass_q[0]  <= next_pass_q;
      end
      if (bind_now[1]) begin
        ctx_bound_q[1] <= 1'b1;
        ctx_pass_q[1]  <= next_pass_q + 8'(bind_now[0]);
      end
      next_pass_q <= next_pass_q + 8'(bind_now[0]) + 8'(bind_now[1]);
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_release[c]) ctx_bound_q[c] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Binned pairs of each bound pass
  // ---------------------------------------------------------------------------
  // Each pass has up to PRIMS triangles, and triangle p covers the tiles of
  // mask_q[c][p]. A triangle with no tile is culled or off screen.
  logic [NUM_CTX-1:0][           3:0] count_q;
  logic [NUM_CTX-1:0][PRIMS-1:0][TILES-1:0] mask_q;

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (bind_now[c]) begin
        count_q[c] <= any_count;
        mask_q[c]  <= any_masks;
      end
    end
  end

  always @(*) begin
    assume (any_count <= 4'(PRIMS));
  end

  // ---------------------------------------------------------------------------
  // Setup, walker and list writer
  // ---------------------------------------------------------------------------
  // Per context: triangles accepted into the replay buffer (next_q), those
  // committed (commit_q), the tiles of the oldest one already written
  // (written_q), and the marker. The list of each tile is split into entries
  // still in the tail cache and entries in memory, both tagged with the epoch
  // of the table entry they belong to.
  logic      [NUM_CTX-1:0][3:0]                    next_q;
  logic      [NUM_CTX-1:0][3:0]                    commit_q;
  tile_set_t [NUM_CTX-1:0]                         written_q;
  logic      [NUM_CTX-1:0]                         marker_in_q;
  logic      [NUM_CTX-1:0]                         marker_told_q;
  logic      [NUM_CTX-1:0]                         marker_gone_q;
  logic                                            eop_pulse_q;
  logic      [NUM_CTX-1:0]                         live_q;
  prim_set_t [NUM_CTX-1:0][TILES-1:0]              tail_q;
  prim_set_t [NUM_CTX-1:0][TILES-1:0]              mem_q;
  logic      [NUM_CTX-1:0][TILES-1:0][EPOCH_TAG-1:0] tepoch_q;
  logic                                            flush_pend_q;

  logic      [  CTX_W-1:0]                         bc;
  logic      [        3:0]                         entries;
  logic                                            room;
  logic                                            take_prim;
  logic                                            take_marker;
  tile_set_t                                       remaining;
  logic      [        1:0]                         write_tile;
  logic                                            write_now;
  logic                                            commit_now;
  tile_set_t                                       first_move;
  logic                                            first_pend_q;
  logic                                            first_has_line_q;
  logic      [        1:0]                         first_line_tile_q;
  tile_set_t                                       prog_pass;
  prim_set_t                                       committed;

  assign bc = bin_ctx;

  always_comb begin
    entries      = next_q[bc] - commit_q[bc] + 4'(marker_in_q[bc] && !marker_gone_q[bc]);
    room         = entries < 4'(REPLAY);
    take_prim    = bin_enable && any_take && room && ctx_bound_q[bc] && !marker_in_q[bc]
                && (next_q[bc] < count_q[bc]);
    take_marker  = bin_enable && any_take && room && ctx_bound_q[bc] && !marker_in_q[bc]
                && (next_q[bc] == count_q[bc]);

    oldest_valid = (commit_q[bc] != next_q[bc]) || (marker_in_q[bc] && !marker_gone_q[bc]);
    oldest_eop   = (commit_q[bc] == next_q[bc]) && marker_in_q[bc] && !marker_gone_q[bc];
    oldest_seq   = SEQ_W'(commit_q[bc]);
    oldest_attr  = heap_cfg.heap_base + ADDR_W'({commit_q[bc] / 4'(RECS_PER_PAGE), 12'd0});
    last_commit_valid = (commit_q[bc] != '0);
    last_commit_seq   = SEQ_W'(commit_q[bc] - 1'b1);
    last_commit_attr  = heap_cfg.heap_base
                      + ADDR_W'({(commit_q[bc] - 1'b1) / 4'(RECS_PER_PAGE), 12'd0});

    // Tile entries of the oldest triangle, lowest tile first
    remaining  = mask_q[bc][commit_q[bc][2:0]] & ~written_q[bc];
    write_tile = remaining[0] ? 2'd0 : remaining[1] ? 2'd1 : remaining[2] ? 2'd2 : 2'd3;
    write_now  = live_q[bc] && !fence && !bin_drop && (commit_q[bc] != next_q[bc])
              && (remaining != '0) && any_write;
    commit_now = live_q[bc] && !fence && !bin_drop && (commit_q[bc] != next_q[bc])
              && (remaining == '0) && any_commit;
    eop_done   = live_q[bc] && !fence && !bin_drop && oldest_eop && marker_told_q[bc]
              && any_commit && !flush_pend_q;
    tail_flush_done = flush_pend_q && any_flush_done && (!first_pend_q || first_ready);
  end

  assign eop_accepted = eop_pulse_q;
  assign lw_idle      = any_lw_idle && !flush_pend_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_q        <= '0;
      commit_q      <= '0;
      written_q     <= '0;
      marker_in_q   <= '0;
      marker_told_q <= '0;
      marker_gone_q <= '0;
      eop_pulse_q   <= 1'b0;
      live_q        <= '1;
      tail_q        <= '0;
      mem_q         <= '0;
      tepoch_q      <= '0;
      flush_pend_q  <= 1'b0;
    end else begin
      eop_pulse_q <= take_marker;

      if (take_prim) next_q[bc] <= next_q[bc] + 1'b1;
      if (take_marker) marker_in_q[bc] <= 1'b1;
      if (eop_pulse_q) marker_told_q[bc] <= 1'b1;

      // Entry into the tail cache, starting a new list in a new epoch
      if (write_now) begin
        written_q[bc][write_tile] <= 1'b1;
        if (tepoch_q[bc][write_tile] != epoch[bc][EPOCH_TAG-1:0]) begin
          tepoch_q[bc][write_tile] <= epoch[bc][EPOCH_TAG-1:0];
          mem_q[bc][write_tile]    <= '0;
          tail_q[bc][write_tile]   <= prim_set_t'(1) << commit_q[bc][2:0];
        end else begin
          tail_q[bc][write_tile][commit_q[bc][2:0]] <= 1'b1;
        end
      end

      if (commit_now) begin
        commit_q[bc]  <= commit_q[bc] + 1'b1;
        written_q[bc] <= '0;
      end

      // Evictions at any time, full write-back on a flush or the marker, and
      // each line as the flush progress passes it
      for (int t = 0; t < TILES; t++) begin
        if (any_evict[t] || tail_flush_done || eop_done || first_move[t] || prog_pass[t]) begin
          if (!(write_now && write_tile == 2'(t))) begin
            mem_q[bc][t]  <= mem_q[bc][t] | tail_q[bc][t];
            tail_q[bc][t] <= '0;
          end
        end
      end
      if (eop_done) marker_gone_q[bc] <= 1'b1;
      if (tail_flush) flush_pend_q <= 1'b1;
      else if (tail_flush_done) flush_pend_q <= 1'b0;

      // Fence: the pipeline is emptied without writing, and the partly
      // written triangle is written again from its first tile after replay
      if (fence) begin
        live_q[bc]    <= 1'b0;
        written_q[bc] <= '0;
      end
      if (replay) live_q[bc] <= 1'b1;

      // Abort: the replay buffer and tail cache are dropped
      if (bin_drop) begin
        commit_q[bc]  <= next_q[bc] + 4'(take_prim);
        written_q[bc] <= '0;
        tail_q[bc]    <= '0;
      end

      // A new pass starts with empty counters
      for (int c = 0; c < NUM_CTX; c++) begin
        if (bind_now[c]) begin
          next_q[c]        <= '0;
          commit_q[c]      <= '0;
          written_q[c]     <= '0;
          marker_in_q[c]   <= 1'b0;
          marker_told_q[c] <= 1'b0;
          marker_gone_q[c] <= 1'b0;
          live_q[c]        <= 1'b1;
          tail_q[c]        <= '0;
        end
      end
    end
  end

  assign setup_drained = any_drained;

  // ---------------------------------------------------------------------------
  // Flush progress and filled mask of a fence's tail flush
  // ---------------------------------------------------------------------------
  // The walk passes the store lines in tile order, one a clock at the
  // solver's choice, and writes each line back as it passes it. The one
  // group of 4 lines is reported at least two clocks after the request. Its
  // mask holds every line whose list starts below N, where N is the oldest
  // uncommitted triangle, and any other line the solver adds.
  logic [CTX_W-1:0] prog_ctx_q;
  logic [      2:0] prog_lines_q;
  logic [      1:0] group_age_q;
  logic             group_valid_q;
  tile_set_t        filled_q;
  tile_set_t        filled_need;
  logic             prog_step;

  always_comb begin
    for (int p = 0; p < PRIMS; p++) committed[p] = 4'(p) < commit_q[bc];
    for (int t = 0; t < TILES; t++) begin
      filled_need[t] = (tepoch_q[bc][t] == epoch[bc][EPOCH_TAG-1:0])
                    && ((mem_q[bc][t] | tail_q[bc][t]) & committed) != '0;
    end
    prog_step = flush_pend_q && !tail_flush && any_progress && (prog_lines_q != 3'(TILES));
    for (int t = 0; t < TILES; t++) begin
      prog_pass[t] = prog_step && (prog_lines_q == 3'(t));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prog_ctx_q    <= '0;
      prog_lines_q  <= '0;
      group_age_q   <= '0;
      group_valid_q <= 1'b0;
      filled_q      <= '0;
    end else if (tail_flush) begin
      prog_ctx_q    <= bc;
      prog_lines_q  <= '0;
      group_age_q   <= '0;
      group_valid_q <= 1'b0;
    end else begin
      if (prog_step) prog_lines_q <= prog_lines_q + 1'b1;
      if (flush_pend_q && group_age_q != 2'd2) group_age_q <= group_age_q + 1'b1;
      if (flush_pend_q && group_age_q == 2'd2 && !group_valid_q && any_group) begin
        group_valid_q <= 1'b1;
        filled_q      <= filled_need | any_filled;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Resident lookup, standby tile and first-tile barrier
  // ---------------------------------------------------------------------------
  // A tile is resident while the tail cache holds entries of its list in the
  // current epoch. The lookup shows one tile, the oldest of the epoch,
  // resident or not. The standby tile is the last tile evicted while binning
  // whose list starts at a committed triangle. After a tail flush with the
  // first-tile wait, the barrier pulse writes the chosen line back, if a line
  // holds the chosen tile, and the tail flush ends in the same clock or
  // later, as in the list writer.
`ifdef TPZ_TWIN
  // The twin proof keeps the lookup answered with no line, so no tile is
  // started ahead in either copy
  logic res_none_q;

  always @(posedge clk) begin
    res_none_q   <= rst_n && res_start;
    alt_res_none <= rst_n && alt_res_start;
  end

  assign res_valid     = 1'b0;
  assign res_show      = '0;
  assign res_done      = res_none_q;
  assign first_ready   = 1'b0;
  assign evicted_valid = 1'b0;
  assign evicted_tile  = '0;
  assign first_move        = '0;
  assign first_pend_q      = 1'b0;
  assign first_has_line_q  = 1'b0;
  assign first_line_tile_q = '0;
`else
  logic                       look_q;
  logic      [           1:0] look_wait_q;
  logic                       look_passed_q;
  logic                       ev_valid_q;
  logic      [     CTX_W-1:0] ev_ctx_q;
  logic      [           1:0] ev_tile_q;
  logic                       first_standby_q;
  tile_set_t                  resident;
  prim_set_t [     TILES-1:0] list_now;
  logic      [TILES-1:0][2:0] list_first;
  logic                       oldest_any;
  logic      [           1:0] oldest_tile;
  logic                       look_answer;
  logic                       chosen_is_shown;
  logic      [           1:0] chosen_tile;

  // Oldest tile of the epoch: the smallest first sequence number, and the
  // lowest tile among equals, because the walker writes a triangle's tiles
  // lowest first, so this is the first line written in the epoch
  always_comb begin
    oldest_any  = 1'b0;
    oldest_tile = '0;
    for (int t = 0; t < TILES; t++) begin
      list_now[t] = (tepoch_q[bc][t] == epoch[bc][EPOCH_TAG-1:0]) ? (mem_q[bc][t] | tail_q[bc][t])
                                                                  : '0;
      list_first[t] = '0;
      for (int p = PRIMS - 1; p >= 0; p--) begin
        if (list_now[t][p]) list_first[t] = 3'(p);
      end
      resident[t] = (tepoch_q[bc][t] == epoch[bc][EPOCH_TAG-1:0]) && (tail_q[bc][t] != '0);
    end
    for (int t = TILES - 1; t >= 0; t--) begin
      if (list_now[t] != '0 && (!oldest_any || list_first[t] <= list_first[oldest_tile])) begin
        oldest_any  = 1'b1;
        oldest_tile = 2'(t);
      end
    end

    // Lookup answer one to three clocks after res_start
    look_answer        = look_q && (look_wait_q == '0);
    res_valid          = look_answer && !look_passed_q && oldest_any;
    res_show           = '0;
    res_show.tile      = TILE_IDX_W'(oldest_tile);
    res_show.first_seq = SEQ_W'(list_first[oldest_tile]);
    res_done           = look_answer && (look_passed_q || !oldest_any);

    first_ready      = first_pend_q && any_first_ready;
    evicted_valid    = ev_valid_q && (ev_ctx_q == bc);
    evicted_tile     = TILE_IDX_W'(ev_tile_q);
    evicted_resident = resident[ev_tile_q];

    // Chosen tile of a tail flush: the tile shown in the request's clock,
    // otherwise the standby tile
    chosen_is_shown = res_valid;
    chosen_tile     = chosen_is_shown ? oldest_tile : ev_tile_q;
    for (int t = 0; t < TILES; t++) begin
      first_move[t] = first_ready && first_has_line_q && (first_line_tile_q == 2'(t));
    end
  end

  always @(*) begin
    if (rst_n) assume (any_look_wait <= 2'd2);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      look_q           <= 1'b0;
      look_wait_q      <= '0;
      look_passed_q    <= 1'b0;
      ev_valid_q       <= 1'b0;
      ev_ctx_q         <= '0;
      ev_tile_q        <= '0;
      first_pend_q     <= 1'b0;
      first_has_line_q <= 1'b0;
      first_standby_q  <= 1'b0;
    end else begin
      // Lookup
      if (res_start) begin
        look_q        <= 1'b1;
        look_wait_q   <= any_look_wait;
        look_passed_q <= 1'b0;
      end else if (tail_flush || res_done) begin
        look_q <= 1'b0;
      end else if (look_q && look_wait_q != '0) begin
        look_wait_q <= look_wait_q - 1'b1;
      end else if (res_valid && res_ready) begin
        look_passed_q <= 1'b1;
      end

      // Last eligible evicted tile of the binning context
      if (epoch_change || bind_now != '0) begin
        ev_valid_q <= 1'b0;
      end else begin
        for (int t = 0; t < TILES; t++) begin
          if (any_evict[t] && live_q[bc] && !fence && !bin_drop && resident[t]
              && !(write_now && write_tile == 2'(t)) && 4'(list_first[t]) < commit_q[bc]) begin
            ev_valid_q <= 1'b1;
            ev_ctx_q   <= bc;
            ev_tile_q  <= 2'(t);
          end
        end
      end

      // First-tile barrier. A chosen tile that no line holds has no line to
      // write, and the request then acts as first_wait alone.
      if (tail_flush && first_wait) begin
        first_pend_q      <= 1'b1;
        first_has_line_q  <= first_line && resident[chosen_tile]
                          && (chosen_is_shown || evicted_valid);
        first_line_tile_q <= chosen_tile;
        first_standby_q   <= !chosen_is_shown;
      end else if (first_ready) begin
        first_pend_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (rst_n && first_pend_q) assume (!(tail_flush && first_wait));
  end

  // A chosen tile whose committed entries are still in the tail cache is
  // asked for with first_line. The scoreboard alone sees the miss only when
  // the tile is started ahead, which lies beyond the proof depth.
  always @(posedge clk) begin
    if (rst_n && tail_flush && first_wait && (chosen_is_shown || evicted_valid)
        && resident[chosen_tile] && (tail_q[bc][chosen_tile] & committed) != '0) begin
      assert (first_line);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Heap manager: free handshake and rebuild
  // ---------------------------------------------------------------------------
  logic free_out_q;
  logic rebuilding_q;

  assign free_done  = free_out_q && any_free_done;
  assign heap_ready = any_heap_ready || !rebuilding_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_out_q   <= 1'b0;
      rebuilding_q <= 1'b0;
    end else begin
      if (free_valid && any_free_ready) free_out_q <= 1'b1;
      else if (free_done) free_out_q <= 1'b0;
      if (rebuild) rebuilding_q <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && free_out_q) assume (!any_free_ready);
  end

  // ---------------------------------------------------------------------------
  // List reader
  // ---------------------------------------------------------------------------
  logic                 scan_act_q;
  logic [  CTX_W-1:0]   scan_ctx_q;
  logic                 scan_partial_q;
  logic [  SEQ_W-1:0]   scan_fence_q;
  logic [EPOCH_TAG-1:0] scan_epoch_q;
  logic [        2:0]   scan_next_q;
  logic                 scan_first_q;
  logic [        1:0]   scan_first_tile_q;
  logic                 scan_skip_q;
  logic [        1:0]   scan_skip_tile_q;
  logic [TILES-1:0][1:0] go_fifo_q;
  logic [        2:0]   go_count_q;

  prim_set_t [TILES-1:0] listed;
  tile_set_t             visit;
  tile_set_t             ready;
  tile_set_t             mask_clear;
  logic                  later_known;
  logic                  found_any;
  logic      [      1:0] found_tile;
  logic                  later_any;
  logic                  found_take;
  logic                  go_take;

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      listed[t] = '0;
      if (tepoch_q[scan_ctx_q][t] == scan_epoch_q) begin
        for (int p = 0; p < PRIMS; p++) begin
          if (mem_q[scan_ctx_q][t][p] && (!scan_partial_q || SEQ_W'(p) < scan_fence_q)) begin
            listed[t][p] = 1'b1;
          end
        end
      end
      // A first command visits its one tile. The scan after it passes over
      // that tile and reads a tile once it is ready, at the end of the tail
      // flush or when the flush progress has passed it, and passes at once
      // a tile whose bit in the filled mask is clear.
      ready[t] = scan_open || !scan_partial_q || scan_first_q
              || (prog_ctx_q == scan_ctx_q && 3'(t) < prog_lines_q);
      mask_clear[t] = scan_partial_q && group_valid_q && (prog_ctx_q == scan_ctx_q)
                   && !filled_q[t];
      if (scan_first_q) begin
        visit[t] = (3'(t) >= scan_next_q) && (2'(t) == scan_first_tile_q);
      end else begin
        visit[t] = (3'(t) >= scan_next_q) && !mask_clear[t]
                && !(ready[t] && scan_partial_q && listed[t] == '0)
                && !(scan_skip_q && 2'(t) == scan_skip_tile_q);
      end
    end
    found_any  = visit != '0;
    found_tile = visit[0] ? 2'd0 : visit[1] ? 2'd1 : visit[2] ? 2'd2 : 2'd3;
    later_any  = (visit & ~(tile_set_t'(1) << found_tile)) != '0;
    // A found tile carries last, so it waits until every later tile is ready
    // or passed
    later_known = 1'b1;
    for (int t = 0; t < TILES; t++) begin
      if (2'(t) > found_tile && visit[t] && !ready[t]) later_known = 1'b0;
    end

    scan_ready           = !scan_act_q && any_scan_ready;
    // An aborted render's scan ends at the first tile that is not ready
    found_valid          = scan_act_q && found_any && any_found && ready[found_tile]
                        && later_known;
    found                = '0;
    found.tile           = TILE_IDX_W'(found_tile);
    found.tile_x         = TILE_COORD_W'(found_tile[0]);
    found.tile_y         = TILE_COORD_W'(found_tile[1]);
    found.has_list       = listed[found_tile] != '0;
    found.last           = !later_any;
    found_take           = found_valid && found_ready;
    scan_done            = scan_act_q && (!found_any
                                          || (!scan_first_q && !ready[found_tile] && scan_stop));
    go_ready             = (go_count_q != '0) && any_go_ready;
    go_take              = go_valid && go_ready;
    lr_idle              = any_lr_idle && !scan_act_q && !scan_valid && (go_count_q == '0);
  end

  // A found tile is held until taken
  logic       found_held_q;
  logic [1:0] found_held_tile_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      found_held_q <= 1'b0;
    end else begin
      found_held_q      <= found_valid && !found_ready;
      found_held_tile_q <= found_tile;
    end
  end

  always @(*) begin
    if (rst_n && found_held_q) assume (any_found);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_act_q <= 1'b0;
      go_count_q <= '0;
    end else begin
      if (scan_valid && scan_ready) begin
        scan_act_q     <= 1'b1;
        scan_ctx_q     <= scan.ctx;
        scan_partial_q <= scan.partial;
        scan_fence_q   <= scan.fence_seq;
        scan_epoch_q   <= scan.epoch[EPOCH_TAG-1:0];
        scan_next_q    <= '0;
        scan_first_q      <= scan.first_valid;
        scan_first_tile_q <= scan.first_tile[1:0];
        scan_skip_q       <= scan.skip_valid;
        scan_skip_tile_q  <= scan.skip_tile[1:0];
      end else if (scan_done) begin
        scan_act_q <= 1'b0;
      end
      if (found_take) begin
        scan_next_q <= 3'(found_tile) + 1'b1;
      end
      if (go_take) begin
        for (int k = 0; k < TILES - 1; k++) go_fifo_q[k] <= go_fifo_q[k+1];
      end
      if (found_take) begin
        go_fifo_q[go_count_q-3'(go_take)] <= found_tile;
      end
      go_count_q <= go_count_q + 3'(found_take) - 3'(go_take);
    end
  end

  // ---------------------------------------------------------------------------
  // Load, store and the ordering buffer
  // ---------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] loading_q;
  logic [NUM_SLOTS-1:0] shading_q;
  logic [NUM_SLOTS-1:0] storing_q;

  assign ld_ready   = any_ld_ready;
  assign st_ready   = any_st_ready;
  assign ld_done    = any_ld_done && loading_q[any_ld_slot];
  assign st_done    = any_st_done && storing_q[any_st_slot];
  assign quads_done = any_quads_done && shading_q[any_quads_slot];
  assign ldst_idle  = any_ldst_idle && (loading_q == '0) && (storing_q == '0) && !ld_valid
                   && !st_valid;
  assign order_idle = any_order_idle && (shading_q == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_q <= '0;
      shading_q <= '0;
      storing_q <= '0;
    end else begin
      if (ld_valid && ld_ready) loading_q[ld_job.slot] <= 1'b1;
      if (ld_done) loading_q[any_ld_slot] <= 1'b0;
      if (go_take) shading_q[go_slot] <= 1'b1;
      if (quads_done) shading_q[any_quads_slot] <= 1'b0;
      if (st_valid && st_ready) storing_q[st_job.slot] <= 1'b1;
      if (st_done) storing_q[any_st_slot] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: in-order write and read responses, at most one error per run
  // ---------------------------------------------------------------------------
  logic [AXQ-1:0][AXI_ID_W-1:0] wq_id_q;
  logic [    2:0]               wq_count_q;
  logic [    2:0]               wq_data_q;
  logic [AXQ-1:0][AXI_ID_W-1:0] rq_id_q;
  logic [AXQ-1:0][       7:0]   rq_len_q;
  logic [    2:0]               rq_count_q;
  logic [    7:0]               rq_beat_q;
  logic                         error_used_q;
  logic                         aw_take;
  logic                         w_last_take;
  logic                         b_take;
  logic                         ar_take;
  logic                         r_take;
  logic                         bus_err;

  assign bus_err = any_bus_err && !error_used_q;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = any_aw_ready && (wq_count_q != 3'(AXQ));
    axi_rsp.w_ready  = any_w_ready;
    axi_rsp.ar_ready = any_ar_ready && (rq_count_q != 3'(AXQ));
    axi_rsp.b_valid  = (wq_data_q != '0) && any_b_valid;
    axi_rsp.b.id     = wq_id_q[0];
    axi_rsp.b.resp   = bus_err ? RESP_SLVERR : RESP_OKAY;
    axi_rsp.r_valid  = (rq_count_q != '0) && any_r_valid;
    axi_rsp.r.id     = rq_id_q[0];
    axi_rsp.r.data   = any_r_data;
    axi_rsp.r.resp   = bus_err ? RESP_SLVERR : RESP_OKAY;
    axi_rsp.r.last   = (rq_beat_q == rq_len_q[0]);

    aw_take     = axi_req.aw_valid && axi_rsp.aw_ready;
    w_last_take = axi_req.w_valid && axi_rsp.w_ready && axi_req.w.last;
    b_take      = axi_rsp.b_valid && axi_req.b_ready;
    ar_take     = axi_req.ar_valid && axi_rsp.ar_ready;
    r_take      = axi_rsp.r_valid && axi_req.r_ready;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_count_q   <= '0;
      wq_data_q    <= '0;
      rq_count_q   <= '0;
      rq_beat_q    <= '0;
      error_used_q <= 1'b0;
    end else begin
      if (b_take) begin
        for (int k = 0; k < AXQ - 1; k++) wq_id_q[k] <= wq_id_q[k+1];
      end
      if (aw_take) wq_id_q[wq_count_q-3'(b_take)] <= axi_req.aw.id;
      wq_count_q <= wq_count_q + 3'(aw_take) - 3'(b_take);
      wq_data_q  <= wq_data_q + 3'(w_last_take) - 3'(b_take);

      if (r_take && axi_rsp.r.last) begin
        for (int k = 0; k < AXQ - 1; k++) begin
          rq_id_q[k]  <= rq_id_q[k+1];
          rq_len_q[k] <= rq_len_q[k+1];
        end
      end
      if (ar_take) begin
        rq_id_q[rq_count_q-3'(r_take && axi_rsp.r.last)]  <= axi_req.ar.id;
        rq_len_q[rq_count_q-3'(r_take && axi_rsp.r.last)] <= axi_req.ar.len;
      end
      rq_count_q <= rq_count_q + 3'(ar_take) - 3'(r_take && axi_rsp.r.last);
      if (r_take) rq_beat_q <= axi_rsp.r.last ? '0 : rq_beat_q + 1'b1;

      if ((b_take || r_take) && bus_err) error_used_q <= 1'b1;
      if (err_in[0].valid || any_heap_error) error_used_q <= 1'b1;
    end
  end

  // Write data follows its address, so the data count never passes it
  always @(*) begin
    if (rst_n) assume (!(w_last_take && (wq_data_q == wq_count_q) && !aw_take));
  end

  // Error reports of other units and heap bookkeeping errors share the budget
  always_comb begin
    err_in          = '0;
    err_in[0].valid = any_err_valid && !error_used_q;
    err_in[0].code  = ERR_BUS;
    err_in[0].cls   = any_err_heap ? CLS_HEAP : CLS_LIST_WRITE;
    err_in[0].resp  = RESP_SLVERR;
    err_in[0].ctx   = any_err_ctx;
  end

  always @(*) begin
    if (rst_n && error_used_q) assume (!any_heap_error);
    if (rst_n && !ctx_bound_q[any_err_ctx]) assume (!any_err_valid);
  end

  // ---------------------------------------------------------------------------
  // Scoreboard: each primitive-tile pair rendered exactly once
  // ---------------------------------------------------------------------------
  // A go hands the list reader one tile, and the list reader then renders the
  // triangles of that tile's list that pass the scan's fence filter.
  tile_set_t [NUM_CTX-1:0][PRIMS-1:0] rendered_q;
  logic      [  SEQ_W-1:0]            partial_fence_q;
  logic      [        1:0]            go_tile;
  logic      [NUM_CTX-1:0]            partial_q;
  logic      [NUM_CTX-1:0]            final_q;

  assign go_tile = go_fifo_q[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      rendered_q <= '0;
      partial_q  <= '0;
      final_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (bind_now[c]) rendered_q[c] <= '0;
        partial_q[c] <= ctx_state[c] == 4'(CS_PARTIAL);
        final_q[c]   <= ctx_state[c] == 4'(CS_FINAL);
      end
      if (go_take) begin
        for (int p = 0; p < PRIMS; p++) begin
          if (listed[go_tile][p]) rendered_q[scan_ctx_q][p][go_tile] <= 1'b1;
        end
      end
      if (scan_valid && scan_ready && scan.partial) partial_fence_q <= scan.fence_seq;
    end
  end

  // Pairs the tile handed over by a go must render: below N for a partial
  // render, and every pair not rendered yet for the final render
  prim_set_t due;

  always_comb begin
    due = '0;
    for (int p = 0; p < PRIMS; p++) begin
      if (4'(p) < count_q[scan_ctx_q] && mask_q[scan_ctx_q][p][go_tile]
          && !rendered_q[scan_ctx_q][p][go_tile]
          && (!scan_partial_q || SEQ_W'(p) < scan_fence_q)) begin
        due[p] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Never twice, and nothing due left out of the tile
      if (go_take) begin
        for (int p = 0; p < PRIMS; p++) begin
          assert (!(listed[go_tile][p] && rendered_q[scan_ctx_q][p][go_tile]));
        end
        if (!ctx_abort[scan_ctx_q]) begin
          assert (listed[go_tile] == due);
        end
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        // A partial render covers every binned pair below its fence
        if (partial_q[c] && ctx_state[c] == 4'(CS_FREEING)) begin
          for (int p = 0; p < PRIMS; p++) begin
            if (SEQ_W'(p) < partial_fence_q && 4'(p) < count_q[c]) begin
              assert (rendered_q[c][p] == mask_q[c][p]);
            end
          end
        end
        // The final render leaves no binned pair unrendered
        if (final_q[c] && ctx_state[c] == 4'(CS_RELEASE)) begin
          for (int p = 0; p < PRIMS; p++) begin
            if (4'(p) < count_q[c]) begin
              assert (rendered_q[c][p] == mask_q[c][p]);
            end
          end
        end
      end

      // The lists of the flushing context stay those of the binning context,
      // unless an abort drops them
      assert (!flush_pend_q || bc == prog_ctx_q || ctx_abort[prog_ctx_q]);

      // Harness queue limits
      assert (!(aw_take && wq_count_q == 3'(AXQ)));
      assert (!(ar_take && rq_count_q == 3'(AXQ)));
    end
  end

  // ---------------------------------------------------------------------------
  // Prompt and short environments
  // ---------------------------------------------------------------------------
  // The prompt environment answers memory, the heap, tile completion and
  // the units around the sequencer in the clock after each request, with no
  // error. The short one also binds one context with up to 3 triangles.
  // Both only narrow the traces of the harness above.
`ifdef TPZ_PROMPT
  always @(*) begin
    assume (!any_err_valid && !any_heap_error && !any_bus_err);
    assume (any_aw_ready && any_ar_ready && any_b_valid && any_r_valid);
    assume (any_scan_ready && any_found && any_go_ready && any_ld_ready && any_st_ready);
    assume (any_free_done && any_heap_ready && any_drained);

    // Ready at once wherever the rules above allow it. Forcing these two
    // against those rules would remove every free and every trace whose
    // write data comes ahead of its address.
    assume (any_free_ready || free_out_q);
    assume (any_w_ready || (axi_req.w_valid && axi_req.w.last && (wq_data_q == wq_count_q)
                            && !aw_take));
    assume (any_lr_idle && any_ldst_idle && any_order_idle && any_first_ready);
    assume (any_ld_done && any_st_done && any_quads_done && any_lw_idle);
    assume (loading_q == '0 || loading_q[any_ld_slot]);
    assume (storing_q == '0 || storing_q[any_st_slot]);
    assume (shading_q == '0 || shading_q[any_quads_slot]);
  end
`endif

`ifdef TPZ_SHORT
  always @(*) begin
    assume (!any_bind[1] && any_count <= 4'd3);
  end
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] flushed_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      flushed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (bind_now[c]) flushed_q[c] <= 1'b0;
        if (partial_q[c] && ctx_state[c] == 4'(CS_FREEING)) flushed_q[c] <= 1'b1;
      end
    end
  end

`ifndef TPZ_TWIN
  // A tile of a final render handed over, within the bounded depth
  always @(posedge clk) begin
    if (rst_n) begin
      cover (go_take && !scan_partial_q && listed[go_tile] != '0);

      // The oldest tile shown by the lookup, a tile chosen with its line,
      // and a standby tile chosen with no line
      cover (res_valid);
      cover (tail_flush && first_line);
      cover (tail_flush && first_wait && !first_line && evicted_valid);

      // An evicted oldest tile taken by the lookup with no chosen line, and a
      // resident standby tile whose line is written first
      cover (res_valid && tail_flush && first_line && !resident[oldest_tile]);
      cover (first_ready && first_has_line_q && first_standby_q);
    end
  end
`endif

`ifdef TPZ_DEEP
  // End of a partial render and of a final render, each with a binned pair
  // to check, a final render after a flush, a second flush of one pass, a
  // tile started ahead of the scan and a tile found on the flush progress.
  // The tail flush ends at a time of the solver's choice even in the prompt
  // environment, because a flush that ends at once always drops the choice
  // of a tile to start ahead.
  logic [NUM_CTX-1:0] second_fence_q;
  logic [NUM_CTX-1:0] replayed_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_fence_q <= '0;
      replayed_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (bind_now[c]) begin
          second_fence_q[c] <= 1'b0;
          replayed_q[c]     <= 1'b0;
        end
        if (fence && bc == CTX_W'(c) && flushed_q[c]) second_fence_q[c] <= 1'b1;
        if (replay && bc == CTX_W'(c) && flushed_q[c]) replayed_q[c] <= 1'b1;
      end
    end
  end


  always @(posedge clk) begin
    if (rst_n) begin
      // Ends of render, each with a pair to check
      cover (partial_q[0] && ctx_state[0] == 4'(CS_FREEING) && partial_fence_q != '0
             && count_q[0] != '0 && mask_q[0][0] != '0);
      cover (final_q[0] && ctx_state[0] == 4'(CS_RELEASE) && count_q[0] != '0
             && mask_q[0][0] != '0);

      // A flushed pass binning again
      cover (replayed_q[0]);

      // A partial-render tile handed over
      cover (go_take && scan_partial_q && listed[go_tile] != '0);

      // A tile started ahead of the scan: its own scan command, and the tile
      // found with entries below the fence
      cover (scan_valid && scan_ready && scan.first_valid);
      cover (found_take && scan_first_q && listed[found_tile] != '0);
    end
  end

`ifdef TPZ_BEYOND
  // Beyond the depth of the proofs
  always @(posedge clk) begin
    if (rst_n) begin
      // A flushed pass entering its final render, and ending it
      cover (flushed_q[0] && ctx_state[0] == 4'(CS_FINAL));
      cover (final_q[0] && ctx_state[0] == 4'(CS_RELEASE) && flushed_q[0]);

      // A second fence and a second partial render of one pass
      cover (second_fence_q[0]);
      cover (second_fence_q[0] && partial_q[0] && ctx_state[0] == 4'(CS_FREEING));

      // A tile found on the flush progress before the tail flush ends
      cover (found_take && scan_partial_q && !scan_first_q && !scan_open);
    end
  end
`endif
`endif

`ifdef TPZ_TWIN
  // ---------------------------------------------------------------------------
  // Second copy: a partial render never waits on the heap
  // ---------------------------------------------------------------------------
  // Both copies see the same inputs until a context of the first enters
  // PARTIAL. From then on the second copy gets heap inputs of its own, and
  // the context and every render output must stay equal in both copies up to
  // and including the clock in which PARTIAL is left. Heap errors stay shared
  // because they abort the pass, which is no wait.
  logic                          window_q;
  logic                          window_done_q;
  logic        [  CTX_W-1:0]     window_ctx_q;
  logic        [NUM_CTX-1:0]     partial_now;
  logic                          open_now;
  logic                          alt_free_out_q;
  logic                          alt_rebuilding_q;
  logic        [NUM_CTX-1:0]     alt_overflow_in;
  logic                          alt_resume_in;
  logic                          alt_free_ready_in;
  logic                          alt_free_done_in;
  logic                          alt_heap_ready_in;
  logic        [NUM_CTX-1:0][3:0] alt_state;
  logic                          alt_scan_valid;
  scan_cmd_t                     alt_scan;
  logic                          alt_found_ready;
  logic                          alt_go_valid;
  logic        [ SLOT_W-1:0]     alt_go_slot;
  logic                          alt_ld_valid;
  tile_job_t                     alt_ld_job;
  logic                          alt_st_valid;
  tile_job_t                     alt_st_job;
  logic        [  CTX_W-1:0]     alt_render_ctx;
  axi_hp_req_t                   alt_axi_req;
  logic                          alt_free_valid;
  logic                          alt_rebuild;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) partial_now[c] = ctx_state[c] == 4'(CS_PARTIAL);
    open_now = !window_done_q && (window_q || (partial_now != '0));
    alt_overflow_in   = open_now ? alt_overflow : any_overflow;
    alt_resume_in     = open_now ? alt_resume_ok : any_resume_ok;
    alt_free_ready_in = open_now ? alt_free_ready : any_free_ready;
    alt_free_done_in  = (open_now ? alt_free_done : any_free_done) && alt_free_out_q;
    alt_heap_ready_in = (open_now ? alt_heap_ready : any_heap_ready) || !alt_rebuilding_q;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_q         <= 1'b0;
      window_done_q    <= 1'b0;
      window_ctx_q     <= '0;
      alt_free_out_q   <= 1'b0;
      alt_rebuilding_q <= 1'b0;
    end else begin
      if (!window_q && !window_done_q && partial_now != '0) begin
        window_q     <= 1'b1;
        window_ctx_q <= partial_now[1] ? CTX_W'(1) : CTX_W'(0);
      end
      if (window_q && !partial_now[window_ctx_q]) begin
        window_q      <= 1'b0;
        window_done_q <= 1'b1;
      end
      if (alt_free_valid && alt_free_ready_in) alt_free_out_q <= 1'b1;
      else if (alt_free_done_in) alt_free_out_q <= 1'b0;
      if (alt_rebuild) alt_rebuilding_q <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && alt_free_out_q) assume (!alt_free_ready_in);
  end

  tpz_pass_seq #(
      .NUM_ERR(1)
  ) u_alt (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .heap_cfg_i         (heap_cfg),
      .ctx_cfg_i          (ctx_cfg),
      .ctx_bound_i        (ctx_bound_q),
      .ctx_pass_i         (ctx_pass_q),
      .ctx_desc_i         ('0),
      .ctx_part_i         (ctx_part),
      .ctx_release_o      (),
      .ctx_state_o        (alt_state),
      .pass_done_o        (),
      .epoch_wr_i         (1'b0),
      .epoch_wr_ctx_i     ('0),
      .epoch_wr_data_i    ('0),
      .epoch_o            (),
      .err_i              (err_in),
      .bin_ctx_o          (),
      .bin_enable_o       (),
      .bin_drop_o         (),
      .fence_o            (),
      .replay_o           (),
      .eop_accepted_i     (eop_accepted),
      .setup_drained_i    (setup_drained),
      .oldest_valid_i     (oldest_valid),
      .oldest_eop_i       (oldest_eop),
      .oldest_seq_i       (oldest_seq),
      .oldest_attr_i      (oldest_attr),
      .last_commit_valid_i(last_commit_valid),
      .last_commit_seq_i  (last_commit_seq),
      .last_commit_attr_i (last_commit_attr),
      .pipe_flush_o       (),
      .epoch_change_o     (),
      .tail_flush_o       (),
      .tail_flush_done_i  (tail_flush_done),
      .eop_done_i         (eop_done),
      .lw_idle_i          (lw_idle),
      .res_start_o        (alt_res_start),
      .res_valid_i        (1'b0),
      .res_ready_o        (),
      .res_i              ('0),
      .res_done_i         (alt_res_none),
      .first_line_o       (),
      .first_wait_o       (),
      .resume_o           (),
      .first_ready_i      (1'b0),
      .evicted_valid_i    (1'b0),
      .evicted_tile_i     ('0),
      .evicted_resident_i (1'b0),
      .heap_ready_i       (alt_heap_ready_in),
      .ctx_hold_o         (),
      .ctx_abort_o        (),
      .low_mark_off_o     (),
      .overflow_i         (alt_overflow_in),
      .resume_ok_i        (alt_resume_in),
      .free_valid_o       (alt_free_valid),
      .free_ready_i       (alt_free_ready_in),
      .free_o             (),
      .free_done_i        (alt_free_done_in),
      .rebuild_o          (alt_rebuild),
      .heap_error_i       (any_heap_error),
      .render_ctx_o       (alt_render_ctx),
      .render_pass_o      (),
      .scan_valid_o       (alt_scan_valid),
      .scan_ready_i       (scan_ready),
      .scan_o             (alt_scan),
      .scan_open_o        (),
      .scan_stop_o        (),
      .scan_done_i        (scan_done),
      .found_valid_i      (found_valid),
      .found_ready_o      (alt_found_ready),
      .found_i            (found),
      .go_valid_o         (alt_go_valid),
      .go_ready_i         (go_ready),
      .go_slot_o          (alt_go_slot),
      .lr_idle_i          (lr_idle),
      .ld_valid_o         (alt_ld_valid),
      .ld_ready_i         (ld_ready),
      .ld_job_o           (alt_ld_job),
      .ld_done_i          (ld_done),
      .ld_done_slot_i     (any_ld_slot),
      .st_valid_o         (alt_st_valid),
      .st_ready_i         (st_ready),
      .st_job_o           (alt_st_job),
      .st_done_i          (st_done),
      .st_done_slot_i     (any_st_slot),
      .ldst_idle_i        (ldst_idle),
      .ldst_jobs_idle_i   (ldst_idle),
      .ldst_ctx_idle_i    ({NUM_CTX{ldst_idle}}),
      .drained_i          (quads_done),
      .drained_slot_i     (any_quads_slot),
      .order_idle_i       (order_idle),
      .axi_req_o          (alt_axi_req),
      .axi_rsp_i          (axi_rsp),
      .err_o              (),
      .tile_done_o        (),
      .flush_o            (),
      .fence_event_o      (),
      .fence_pass_o       (),
      .fence_seq_o        ()
  );

  always @(posedge clk) begin
    if (rst_n && window_q) begin
      assert (alt_state[window_ctx_q] == ctx_state[window_ctx_q]);
      assert (alt_render_ctx == render_ctx);
      assert (alt_scan_valid == scan_valid);
      assert (!scan_valid || alt_scan == scan);
      assert (alt_found_ready == found_ready);
      assert (alt_go_valid == go_valid);
      assert (!go_valid || alt_go_slot == go_slot);
      assert (alt_ld_valid == ld_valid);
      assert (!ld_valid || alt_ld_job == ld_job);
      assert (alt_st_valid == st_valid);
      assert (!st_valid || alt_st_job == st_job);
      assert (alt_axi_req.ar_valid == axi_req.ar_valid);
      assert (alt_axi_req.aw_valid == axi_req.aw_valid);
      assert (alt_axi_req.w_valid == axi_req.w_valid);
    end
  end

  // The partial render issues its scan after the heap inputs of the two
  // copies have differed
  logic heap_split_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      heap_split_q <= 1'b0;
    end else if (open_now && (alt_overflow != any_overflow || alt_resume_ok != any_resume_ok
                              || alt_free_ready != any_free_ready
                              || alt_free_done != any_free_done
                              || alt_heap_ready != any_heap_ready)) begin
      heap_split_q <= 1'b1;
    end
  end

  // The second copy sees an overflow in both contexts, no resume, no free
  // handshake and no heap ready for the whole window, so a wait on the heap
  // would stall it
  logic starved_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      starved_q <= 1'b1;
    end else if (open_now && (alt_overflow != '1 || alt_resume_ok || alt_free_ready
                              || alt_free_done || alt_heap_ready)) begin
      starved_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (window_q && heap_split_q && scan_valid && scan_ready);
`ifdef TPZ_SHORT
      cover (window_q && starved_q && !partial_now[window_ctx_q]);
`endif
    end
  end
`endif

endmodule
