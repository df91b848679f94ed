// =============================================================================
// tpz_pass_ctx.sv : context state machines, fence and pass order
// =============================================================================
`include "tpz_assert.svh"

module tpz_pass_ctx
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
#(
    parameter int unsigned NUM_ERR = 5
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Registers
    input  heap_cfg_t                                    heap_cfg_i,
    input  ctx_cfg_t    [   NUM_CTX-1:0]                 ctx_cfg_i,
    input  logic        [   NUM_CTX-1:0]                 ctx_bound_i,
    input  logic        [   NUM_CTX-1:0][ PASS_ID_W-1:0] ctx_pass_i,
    input  partition_t  [   NUM_CTX-1:0]                 ctx_part_i,
    output logic        [   NUM_CTX-1:0]                 ctx_release_o,
    output logic        [   NUM_CTX-1:0][           3:0] ctx_state_o,
    output pass_done_t                                   pass_done_o,
    input  logic                                         epoch_wr_i,
    input  logic        [     CTX_W-1:0]                 epoch_wr_ctx_i,
    input  logic        [   EPOCH_W-1:0]                 epoch_wr_data_i,
    output logic        [   NUM_CTX-1:0][   EPOCH_W-1:0] epoch_o,
    input  err_report_t [   NUM_ERR-1:0]                 err_i,
    // Setup
    output logic        [     CTX_W-1:0]                 bin_ctx_o,
    output logic                                         bin_enable_o,
    output logic                                         bin_drop_o,
    output logic                                         fence_o,
    output logic                                         replay_o,
    input  logic                                         eop_accepted_i,
    input  logic                                         setup_drained_i,
    input  logic                                         oldest_valid_i,
    input  logic                                         oldest_eop_i,
    input  logic        [     SEQ_W-1:0]                 oldest_seq_i,
    input  logic        [    ADDR_W-1:0]                 oldest_attr_i,
    input  logic                                         last_commit_valid_i,
    input  logic        [     SEQ_W-1:0]                 last_commit_seq_i,
    input  logic        [    ADDR_W-1:0]                 last_commit_attr_i,
    // Walker and list writer
    output logic                                         pipe_flush_o,
    output logic                                         epoch_change_o,
    output logic                                         tail_flush_o,
    output logic        [   NUM_CTX-1:0]                 resume_o,
    input  logic                                         tail_flush_done_i,
    input  logic                                         eop_done_i,
    input  logic                                         lw_idle_i,
    // Heap
    output logic        [   NUM_CTX-1:0]                 ctx_hold_o,
    output logic        [   NUM_CTX-1:0]                 ctx_abort_o,
    output logic        [   NUM_CTX-1:0]                 ctx_port_open_o,
    output logic        [   NUM_CTX-1:0]                 ctx_port_wait_o,
    output logic                                         low_mark_off_o,
    input  logic        [   NUM_CTX-1:0]                 overflow_i,
    input  logic                                         resume_ok_i,
    input  logic                                         heap_error_i,
    output logic        [   NUM_CTX-1:0]                 free_want_o,
    output free_kind_e  [   NUM_CTX-1:0]                 free_kind_o,
    output logic        [   NUM_CTX-1:0][    PAGE_W-1:0] keep_page_o,
    output logic        [     CTX_W-1:0]                 head_ctx_o,
    output logic        [     CTX_W-1:0]                 second_ctx_o,
    input  logic        [   NUM_CTX-1:0]                 free_grant_i,
    input  logic        [   NUM_CTX-1:0]                 free_finished_i,
    output logic                                         rebuild_want_o,
    output logic                                         heap_fault_o,
    input  logic                                         rebuild_done_i,
    // Render control
    input  logic                                         backend_idle_i,
    input  logic                                         barrier_idle_i,
    input  logic        [   NUM_CTX-1:0]                 stores_idle_i,
    input  logic                                         render_busy_i,
    input  logic                                         render_done_i,
    input  logic                                         render_reads_done_i,
    input  logic        [     CTX_W-1:0]                 render_ctx_i,
    input  logic                                         tile_start_i,
    output logic                                         render_start_o,
    output logic        [     CTX_W-1:0]                 render_ctx_o,
    output logic                                         render_partial_o,
    output logic                                         render_first_o,
    input  logic                                         first_go_i,
    input  logic                                         first_lookup_i,
    output logic        [   NUM_CTX-1:0][     SEQ_W-1:0] fence_seq_o,
    output logic        [   NUM_CTX-1:0]                 flushed_o,
    output logic        [   NUM_CTX-1:0]                 aborted_o,
    output logic        [   NUM_CTX-1:0][ PASS_ID_W-1:0] pass_o,
    output logic        [   NUM_CTX-1:0][TILE_CNT_W-1:0] tiles_o,
    // Table clear engine
    output logic                                         clear_start_o,
    output logic        [     CTX_W-1:0]                 clear_ctx_o,
    output logic        [TILE_CNT_W-1:0]                 clear_first_o,
    output logic        [TILE_CNT_W-1:0]                 clear_end_o,
    input  logic                                         clear_busy_i,
    input  logic                                         clear_done_i,
    input  logic                                         clear_err_i,
    // Events
    output logic                                         too_small_o,
    output logic                                         flush_o,
    output logic                                         fence_event_o,
    output logic        [ PASS_ID_W-1:0]                 fence_pass_o,
    output logic        [     SEQ_W-1:0]                 fence_log_seq_o
);

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------
  ctx_state_e [NUM_CTX-1:0] state_d, state_q;
  logic [NUM_CTX-1:0][PASS_ID_W-1:0] pass_q;
  logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_d, epoch_q;
  logic [NUM_CTX-1:0][TILE_CNT_W-1:0] clean_d, clean_q;
  logic [NUM_CTX-1:0][TILE_CNT_W-1:0] tiles_q;
  logic [NUM_CTX-1:0][    ADDR_W-1:0] base_q;
  logic [NUM_CTX-1:0] aborted_d, aborted_q;
  logic [NUM_CTX-1:0] flushed_d, flushed_q;
  logic [NUM_CTX-1:0] marker_d, marker_q;
  logic [NUM_CTX-1:0] drain_lw_d, drain_lw_q;
  logic [NUM_CTX-1:0] early_d, early_q;
  logic [NUM_CTX-1:0] ahead_read_d, ahead_read_q;
  logic [NUM_CTX-1:0] blocked_q;
  logic [NUM_CTX-1:0][SEQ_W-1:0] fence_seq_d, fence_seq_q;
  logic [NUM_CTX-1:0][ADDR_W-1:0] keep_attr_d, keep_attr_q;
  logic [NUM_CTX-1:0][PAGE_W-1:0] keep_page_q;
  logic [NUM_CTX-1:0] keep_all_d, keep_all_q;
  logic [NUM_CTX-1:0][2:0] step_d, step_q;
  logic heap_fault_d, heap_fault_q;
  logic low_mark_off_d, low_mark_off_q;

  // Tile count of each bound pass, one clock behind the partition
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tiles_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        tiles_q[c] <= TILE_CNT_W'(ctx_part_i[c].tiles_x * ctx_part_i[c].tiles_y);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Submission order
  // ---------------------------------------------------------------------------
  // order_q[0] holds the context of the oldest bound pass. Binning, rendering
  // and release all follow this order.
  logic [NUM_CTX-1:0][CTX_W-1:0] order_d, order_q;
  logic [1:0] order_count_d, order_count_q;
  logic [NUM_CTX-1:0] bind_now;
  logic [NUM_CTX-1:0] release_now;
  logic [  CTX_W-1:0] head_ctx;
  logic [  CTX_W-1:0] second_ctx;

  assign head_ctx   = order_q[0];
  assign second_ctx = order_q[1];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_bind
    assign bind_now[c] = (state_q[c] == CS_IDLE) && ctx_bound_i[c] && !blocked_q[c]
                      && !heap_fault_q;
  end

  always_comb begin
    logic [PASS_ID_W-1:0] age;
    order_d       = order_q;
    order_count_d = order_count_q;

    // Release pops the head
    if (|release_now) begin
      order_d[0]    = order_q[1];
      order_count_d = order_count_d - 1'b1;
    end

    // Binds append, the older pass first when both arrive together
    age = ctx_pass_i[1] - ctx_pass_i[0];
    if (bind_now[0] && bind_now[1]) begin
      order_d[order_count_d]      = age[PASS_ID_W-1] ? CTX_W'(1) : CTX_W'(0);
      order_d[order_count_d+1'b1] = age[PASS_ID_W-1] ? CTX_W'(0) : CTX_W'(1);
      order_count_d               = order_count_d + 2'd2;
    end else if (bind_now[0] || bind_now[1]) begin
      order_d[order_count_d] = bind_now[1] ? CTX_W'(1) : CTX_W'(0);
      order_count_d          = order_count_d + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] abort_event;
  logic               heap_event;
  logic               too_small;

  always_comb begin
    abort_event = '0;
    heap_event  = heap_error_i;
    for (int k = 0; k < NUM_ERR; k++) begin
      if (err_i[k].valid) begin
        abort_event[err_i[k].ctx] = 1'b1;
        // A pass too large for the heap aborts alone and frees its own
        // pages, because the heap itself is sound and does not rebuild
        if ((err_i[k].cls == CLS_HEAP) && (err_i[k].code != ERR_HEAP_TOO_SMALL)) begin
          heap_event = 1'b1;
        end
      end
    end
    if (heap_event) begin
      abort_event = '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Context state machines
  // ---------------------------------------------------------------------------
  logic [     CTX_W-1:0] clear_ctx_q;
  logic [TILE_CNT_W-1:0] clear_end_q;
  logic                  clear_err_q;
  logic                  clear_wrap_q;
  logic [   NUM_CTX-1:0] bin_role;
  logic [   NUM_CTX-1:0] done_binning;
  logic                  bin_busy;
  logic [   NUM_CTX-1:0] bin_turn;
  logic                  barrier_ok;
  logic [   NUM_CTX-1:0] need_clear;
  logic [   NUM_CTX-1:0] wrap_clear;
  logic [   NUM_CTX-1:0] fence_now;
  logic [   NUM_CTX-1:0] fence_log_now;
  logic [   NUM_CTX-1:0] replay_now;
  logic [   NUM_CTX-1:0] tail_flush_now;
  logic [   NUM_CTX-1:0] resume_now;
  logic [   NUM_CTX-1:0] epoch_step;
  logic [   NUM_CTX-1:0] overflow_fence;
  logic [   NUM_CTX-1:0] first_committed;
  logic [   NUM_CTX-1:0] marker_in;
  logic                  any_rebuild;
  logic                  partial_start;
  logic                  seq_top_done;

  // The last sequence number has committed and no triangle waits, so only
  // the marker can follow. N would wrap to 0 and filter out the whole pass.
  assign seq_top_done = !(oldest_valid_i && !oldest_eop_i) && last_commit_valid_i
                     && (last_commit_seq_i == '1);

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      bin_role[c] = (state_q[c] inside {CS_BIN, CS_ENDING, CS_WAIT_OLDER, CS_FENCE, CS_PARTIAL,
                                        CS_FREEING, CS_ABORT_DROP});
      done_binning[c] = (state_q[c] inside {CS_QUEUED, CS_FINAL, CS_RELEASE, CS_ABORT_DRAIN,
                                            CS_REBUILD, CS_DONE});
      wrap_clear[c] = (epoch_q[c] == '1);
      need_clear[c] = (clean_q[c] < tiles_q[c]) || wrap_clear[c];
      // The low watermark counts again once the first primitive after the
      // flush has committed
      first_committed[c] = last_commit_valid_i && (last_commit_seq_i >= fence_seq_q[c]);
      // No fence while the marker is the oldest entry, because it needs no
      // page and its final render frees the whole pass
      overflow_fence[c] = overflow_i[c] && !(oldest_valid_i && oldest_eop_i) && !seq_top_done;
      // Setup reports the marker a clock after taking it. A wait that ends in
      // that clock must still count it, or the context returns to BIN after
      // its last beat and never sees eop_done.
      marker_in[c] = marker_q[c] || (eop_accepted_i && bin_role[c]);
    end
    bin_busy    = |bin_role;
    any_rebuild = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      any_rebuild |= (state_q[c] == CS_REBUILD);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      bin_turn[c] = !bin_busy && (order_count_q != '0)
                 && ((head_ctx == CTX_W'(c))
                     || ((order_count_q == 2'd2) && (second_ctx == CTX_W'(c))
                         && done_binning[head_ctx]));
    end
  end

  // The previous render is complete and its stores have left the jobs. Their
  // write responses are awaited by the store records of the loads.
  assign barrier_ok = !render_busy_i && barrier_idle_i;

  always_comb begin
    state_d          = state_q;
    epoch_d          = epoch_q;
    clean_d          = clean_q;
    aborted_d        = aborted_q | abort_event;
    flushed_d        = flushed_q;
    marker_d         = marker_q;
    drain_lw_d       = drain_lw_q;
    early_d          = early_q;
    ahead_read_d     = ahead_read_q;
    fence_seq_d      = fence_seq_q;
    keep_attr_d      = keep_attr_q;
    keep_all_d       = keep_all_q;
    step_d           = step_q;
    heap_fault_d     = heap_fault_q || heap_event;
    low_mark_off_d   = low_mark_off_q;
    clear_start_o    = 1'b0;
    clear_ctx_o      = clear_ctx_q;
    clear_first_o    = '0;
    clear_end_o      = clear_end_q;
    render_start_o   = 1'b0;
    render_ctx_o     = render_ctx_i;
    render_partial_o = 1'b0;
    render_first_o   = 1'b0;
    partial_start    = 1'b0;
    free_want_o      = '0;
    free_kind_o      = {NUM_CTX{FREE_CONTEXT}};
    release_now      = '0;
    fence_now        = '0;
    fence_log_now    = '0;
    replay_now       = '0;
    tail_flush_now   = '0;
    resume_now       = '0;
    epoch_step       = '0;
    too_small        = 1'b0;

    for (int c = 0; c < NUM_CTX; c++) begin
      if (state_q[c] == CS_IDLE) begin
        aborted_d[c] = 1'b0;
      end

      case (state_q[c])
        // Bind
        CS_IDLE: begin
          if (bind_now[c]) begin
            state_d[c]    = CS_BOUND;
            flushed_d[c]  = 1'b0;
            marker_d[c]   = 1'b0;
            drain_lw_d[c] = 1'b0;
            if (ctx_cfg_i[c].table_base != base_q[c]) begin
              clean_d[c] = '0;
            end
          end
        end

        // Clear the table when it may hold stale entries, then wait for the
        // binning turn
        CS_BOUND: begin
          if (need_clear[c] && !clear_busy_i && !clear_start_o && !aborted_q[c]) begin
            clear_start_o = 1'b1;
            clear_ctx_o   = CTX_W'(c);
            clear_first_o = wrap_clear[c] ? '0 : clean_q[c];
            clear_end_o   = (wrap_clear[c] && (clean_q[c] > tiles_q[c])) ? clean_q[c] : tiles_q[c];
            state_d[c]    = CS_CLEAR;
          end else if (bin_turn[c] && (!need_clear[c] || aborted_q[c])) begin
            if (aborted_q[c]) begin
              state_d[c] = CS_ABORT_DROP;
            end else begin
              epoch_d[c]     = epoch_q[c] + 1'b1;
              epoch_step[c]  = 1'b1;
              fence_seq_d[c] = '0;
              state_d[c]     = CS_BIN;
            end
          end
        end

        CS_CLEAR: begin
          if (clear_done_i && (clear_ctx_q == CTX_W'(c))) begin
            clean_d[c] = clear_err_q ? '0 : clear_end_q;
            if (clear_wrap_q) begin
              epoch_d[c] = '0;
            end
            state_d[c] = (step_q[c] == 3'd4) ? CS_FREEING : CS_BOUND;
          end
        end

        // Binning
        CS_BIN: begin
          if (aborted_q[c]) begin
            fence_now[c]  = 1'b1;
            drain_lw_d[c] = 1'b1;
            state_d[c]    = CS_ABORT_DROP;
          end else if (eop_accepted_i) begin
            marker_d[c] = 1'b1;
            state_d[c]  = CS_ENDING;
          end else if (overflow_i[c] && low_mark_off_q) begin
            // The first primitive after a flush does not fit the heap
            too_small    = 1'b1;
            aborted_d[c] = 1'b1;
          end else if (overflow_fence[c]) begin
            state_d[c] = (head_ctx != CTX_W'(c)) ? CS_WAIT_OLDER : CS_FENCE;
            step_d[c]  = '0;
          end
        end

        // The marker is in, and a triangle ahead of it can still overflow
        CS_ENDING: begin
          if (eop_done_i) begin
            drain_lw_d[c] = 1'b1;
            state_d[c]    = aborted_q[c] ? CS_ABORT_DRAIN : CS_QUEUED;
          end else if (aborted_q[c]) begin
            // Fence, because a triangle ahead of the marker can be waiting for
            // a page that an aborted pass never gets. A marker flush under way
            // still completes with no pulse, and the drain waits for it.
            fence_now[c]  = 1'b1;
            drain_lw_d[c] = 1'b1;
            state_d[c]    = CS_ABORT_DROP;
          end else if (overflow_i[c] && low_mark_off_q) begin
            too_small    = 1'b1;
            aborted_d[c] = 1'b1;
          end else if (overflow_fence[c]) begin
            state_d[c] = (head_ctx != CTX_W'(c)) ? CS_WAIT_OLDER : CS_FENCE;
            step_d[c]  = '0;
          end
        end

        // Final render in submission order, behind the render barrier
        CS_QUEUED: begin
          if (aborted_q[c]) begin
            state_d[c] = CS_ABORT_DRAIN;
          end else if ((head_ctx == CTX_W'(c)) && barrier_ok && !render_start_o) begin
            render_start_o   = 1'b1;
            render_ctx_o     = CTX_W'(c);
            render_partial_o = 1'b0;
            state_d[c]       = CS_FINAL;
          end
        end

        CS_FINAL: begin
          if (render_done_i && (render_ctx_i == CTX_W'(c))) begin
            state_d[c] = aborted_q[c] ? CS_ABORT_DRAIN : CS_RELEASE;
            step_d[c]  = '0;
          end
        end

        // Return every page of the pass
        CS_RELEASE: begin
          if (step_q[c] == 3'd0) begin
            free_want_o[c] = 1'b1;
            free_kind_o[c] = FREE_CONTEXT;
            if (free_grant_i[c]) begin
              step_d[c] = 3'd1;
            end
          end else if (free_finished_i[c]) begin
            state_d[c] = CS_DONE;
          end
        end

        // A pass is done only when every store of its final render has
        // been acknowledged, so the counters and memory are final. While the
        // other context renders, only this context's store records are
        // awaited, because that render started after every job of this one.
        CS_DONE: begin
          if ((head_ctx == CTX_W'(c)) && !(|release_now)
              && (backend_idle_i
                  || (stores_idle_i[c] && render_busy_i && (render_ctx_i != CTX_W'(c))))) begin
            release_now[c] = 1'b1;
            state_d[c]     = CS_IDLE;
          end
        end

        // Overflow: wait for the older pass, which may free enough pages.
        // The walker and list writer run on, so the marker can reach the list
        // writer and commit during the wait.
        CS_WAIT_OLDER: begin
          if (aborted_q[c]) begin
            fence_now[c]  = 1'b1;
            drain_lw_d[c] = 1'b1;
            state_d[c]    = CS_ABORT_DROP;
          end else if (eop_done_i) begin
            // Binning went on while waiting, and the marker has been flushed
            drain_lw_d[c] = 1'b1;
            state_d[c]    = CS_QUEUED;
          end else if (marker_in[c] && oldest_valid_i && oldest_eop_i) begin
            state_d[c] = CS_ENDING;
          end else if (head_ctx == CTX_W'(c)) begin
            if (resume_ok_i) begin
              resume_now[c] = 1'b1;
              state_d[c]    = marker_in[c] ? CS_ENDING : CS_BIN;
            end else begin
              state_d[c] = CS_FENCE;
            end
            step_d[c] = '0;
          end
        end

        // Fence at N, empty the pipeline and flush the tail cache. N is taken
        // two clocks after the fence pulse, once the list writer can no longer
        // commit, because an entry committed after N was read would be neither
        // rendered nor replayed.
        CS_FENCE: begin
          // An abort leaves once the lookup has asked for the tail flush, so
          // the list writer drains it. A render started with the tile ahead
          // ends on its own, and the drain waits for it.
          if (aborted_q[c] && ((step_q[c] < 3'd3) || !first_lookup_i)) begin
            fence_now[c]  = (step_q[c] == 3'd0);
            drain_lw_d[c] = 1'b1;
            early_d[c]    = 1'b0;
            state_d[c]    = CS_ABORT_DROP;
            step_d[c]     = '0;
          end else if (aborted_q[c]) begin
            // wait for the lookup
          end else if ((step_q[c] < 3'd3) && eop_done_i) begin
            // The marker's flush can end in the two clocks before the list
            // writer sees the fence. The marker then has committed and the
            // pass is queued, and a replay clears the fence in setup.
            replay_now[c] = (step_q[c] != 3'd0);
            drain_lw_d[c] = 1'b1;
            state_d[c]    = CS_QUEUED;
            step_d[c]     = '0;
          end else begin
            case (step_q[c])
              3'd0: begin
                fence_now[c] = 1'b1;
                step_d[c]    = 3'd1;
              end
              3'd1: begin
                step_d[c] = 3'd2;
              end
              3'd2: begin
                if (setup_drained_i && seq_top_done) begin
                  // The last triangle committed before N was taken. The fence
                  // is dropped as at eop_done, and the replay clears it in
                  // setup and sends the marker again if it was cut.
                  replay_now[c] = 1'b1;
                  state_d[c]    = marker_in[c] ? CS_ENDING : CS_BIN;
                  step_d[c]     = '0;
                end else if (setup_drained_i) begin
                  // With no triangle in the replay buffer, N follows the last
                  // committed triangle, whose page is kept because the next
                  // record may be written there
                  fence_log_now[c]  = 1'b1;
                  tail_flush_now[c] = 1'b1;
                  keep_all_d[c]     = 1'b0;
                  if (oldest_valid_i && !oldest_eop_i) begin
                    fence_seq_d[c] = oldest_seq_i;
                    keep_attr_d[c] = oldest_attr_i;
                  end else if (last_commit_valid_i) begin
                    fence_seq_d[c] = last_commit_seq_i + 1'b1;
                    keep_attr_d[c] = last_commit_attr_i;
                  end else begin
                    fence_seq_d[c] = '0;
                    keep_all_d[c]  = 1'b1;
                  end
                  step_d[c] = 3'd3;
                end
              end
              // The first tile starts ahead of the scan when the back end is
              // idle, and the partial render is then under way
              default: begin
                if (tail_flush_done_i) begin
                  state_d[c] = CS_PARTIAL;
                  step_d[c]  = early_q[c] ? 3'd1 : 3'd0;
                  early_d[c] = 1'b0;
                end else if (first_go_i && !early_q[c] && !render_start_o) begin
                  render_start_o   = 1'b1;
                  render_ctx_o     = CTX_W'(c);
                  render_partial_o = 1'b1;
                  render_first_o   = 1'b1;
                  partial_start    = 1'b1;
                  early_d[c]       = 1'b1;
                end
              end
            endcase
          end
        end

        // Partial render of every tile with entries below N
        CS_PARTIAL: begin
          if (step_q[c] == 3'd0) begin
            if (barrier_ok && !render_start_o) begin
              render_start_o   = 1'b1;
              render_ctx_o     = CTX_W'(c);
              render_partial_o = 1'b1;
              partial_start    = 1'b1;
              step_d[c]        = 3'd1;
            end
          end else if (((render_reads_done_i || render_done_i) && (render_ctx_i == CTX_W'(c)))
                       || ahead_read_q[c]) begin
            // The rest of the render runs on in the back end
            flushed_d[c]  = 1'b1;
            drain_lw_d[c] = aborted_q[c];
            state_d[c]    = aborted_q[c] ? CS_ABORT_DROP : CS_FREEING;
            step_d[c]     = '0;
          end
        end

        // Free list pages and old vertex pages, advance the epoch, replay
        CS_FREEING: begin
          case (step_q[c])
            3'd0, 3'd2: begin
              if (aborted_q[c]) begin
                drain_lw_d[c] = 1'b1;
                state_d[c]    = CS_ABORT_DROP;
              end else begin
                free_want_o[c] = 1'b1;
                free_kind_o[c] = (step_q[c] == 3'd0) ? FREE_LIST_ALL : FREE_VERTEX_TO;
                if (free_grant_i[c]) begin
                  step_d[c] = step_q[c] + 1'b1;
                end
              end
            end
            3'd1, 3'd3: begin
              if (free_finished_i[c]) begin
                step_d[c] = (step_q[c] == 3'd1 && keep_all_q[c]) ? 3'd4 : step_q[c] + 1'b1;
              end
            end
            3'd4: begin
              if (wrap_clear[c] && !clear_busy_i && !clear_start_o) begin
                clear_start_o = 1'b1;
                clear_ctx_o   = CTX_W'(c);
                clear_first_o = '0;
                clear_end_o   = (clean_q[c] > tiles_q[c]) ? clean_q[c] : tiles_q[c];
                state_d[c]    = CS_CLEAR;
              end else if (!wrap_clear[c]) begin
                epoch_d[c]    = epoch_q[c] + 1'b1;
                epoch_step[c] = 1'b1;
                step_d[c]     = 3'd5;
              end
            end
            default: begin
              // An aborted pass is not replayed, because setup drops its
              // replay buffer
              if (aborted_q[c]) begin
                drain_lw_d[c] = 1'b1;
                state_d[c]    = CS_ABORT_DROP;
              end else begin
                replay_now[c]  = 1'b1;
                low_mark_off_d = 1'b1;
                state_d[c]     = marker_q[c] ? CS_ENDING : CS_BIN;
              end
              step_d[c] = '0;
            end
          endcase
        end

        // Abort: drop input up to the end marker, then drain and free. With
        // the marker already in, one clock of drop clears the replay buffer.
        CS_ABORT_DROP: begin
          // Setup stays fenced when the drop ends in the clock of the fence
          // pulse, so the drop lasts one clock past the pulse
          if (fence_o) begin
            marker_d[c] = marker_q[c] || eop_accepted_i;
          end else if (eop_accepted_i || marker_q[c]) begin
            state_d[c] = CS_ABORT_DRAIN;
          end
        end

        CS_ABORT_DRAIN: begin
          if (!(render_busy_i && (render_ctx_i == CTX_W'(c))) && (!drain_lw_q[c] || lw_idle_i)
              && !(clear_busy_i && (clear_ctx_q == CTX_W'(c)))) begin
            state_d[c] = heap_fault_q ? CS_REBUILD : CS_RELEASE;
            step_d[c]  = '0;
          end
        end

        CS_REBUILD: begin
          if (rebuild_done_i) begin
            state_d[c] = CS_DONE;
          end
        end

        default: state_d[c] = CS_IDLE;
      endcase

      // A render started ahead can read its last list before the tail flush
      // ends, because its scan follows the flush progress. The point is kept
      // until PARTIAL, which would otherwise wait for it forever.
      if (early_q[c] && (render_reads_done_i || render_done_i) && (render_ctx_i == CTX_W'(c))) begin
        ahead_read_d[c] = 1'b1;
      end
      if (!(state_d[c] inside {CS_FENCE, CS_PARTIAL})) begin
        ahead_read_d[c] = 1'b0;
      end

      // Setup reports the marker a clock after taking it, when the context may
      // already have left BIN for an overflow
      if (eop_accepted_i && bin_role[c] && (state_q[c] != CS_ABORT_DROP)) begin
        marker_d[c] = 1'b1;
      end

      // Watermark back on after the first primitive, or when binning ends
      if (low_mark_off_q && (bin_ctx_o == CTX_W'(c))
          && (((state_q[c] inside {CS_BIN, CS_ENDING}) && first_committed[c])
              || ((state_q[c] == CS_BIN) && (state_d[c] inside {CS_ENDING, CS_ABORT_DROP}))
              || (state_d[c] inside {CS_QUEUED, CS_ABORT_DROP, CS_ABORT_DRAIN}))) begin
        low_mark_off_d = 1'b0;
      end

      // A heap fault ends in a rebuild instead of a free. A free already
      // granted is dropped by the heap, so its finish never arrives.
      if (heap_fault_q && (state_q[c] == CS_RELEASE)) begin
        state_d[c]     = CS_REBUILD;
        free_want_o[c] = 1'b0;
      end
      if (heap_fault_q && (state_q[c] == CS_FREEING) && (step_q[c] inside {3'd1, 3'd3})) begin
        drain_lw_d[c] = 1'b1;
        state_d[c]    = CS_ABORT_DROP;
        step_d[c]     = '0;
      end

      // Epoch written by software. A value at or below the current epoch may
      // match stale entries, so the table is cleared before its next use.
      if (epoch_wr_i && (epoch_wr_ctx_i == CTX_W'(c))) begin
        epoch_d[c] = (epoch_wr_data_i == '0) ? EPOCH_W'(1) : epoch_wr_data_i;
        if (epoch_wr_data_i <= epoch_q[c]) begin
          clean_d[c] = '0;
        end
      end
    end

    if (rebuild_done_i && !any_rebuild) begin
      heap_fault_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {NUM_CTX{CS_IDLE}};
      pass_q         <= '0;
      epoch_q        <= '0;
      clean_q        <= '0;
      base_q         <= '0;
      aborted_q      <= '0;
      flushed_q      <= '0;
      marker_q       <= '0;
      drain_lw_q     <= '0;
      early_q        <= '0;
      ahead_read_q   <= '0;
      blocked_q      <= '0;
      fence_seq_q    <= '0;
      keep_attr_q    <= '0;
      keep_all_q     <= '0;
      step_q         <= '0;
      heap_fault_q   <= 1'b0;
      low_mark_off_q <= 1'b0;
      order_q        <= '0;
      order_count_q  <= '0;
    end else begin
      state_q        <= state_d;
      epoch_q        <= epoch_d;
      clean_q        <= clean_d;
      aborted_q      <= aborted_d;
      flushed_q      <= flushed_d;
      marker_q       <= marker_d;
      drain_lw_q     <= drain_lw_d;
      early_q        <= early_d;
      ahead_read_q   <= ahead_read_d;
      fence_seq_q    <= fence_seq_d;
      keep_attr_q    <= keep_attr_d;
      keep_all_q     <= keep_all_d;
      step_q         <= step_d;
      heap_fault_q   <= heap_fault_d;
      low_mark_off_q <= low_mark_off_d;
      order_q        <= order_d;
      order_count_q  <= order_count_d;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (bind_now[c]) begin
          pass_q[c] <= ctx_pass_i[c];
          base_q[c] <= ctx_cfg_i[c].table_base;
        end
        if (release_now[c]) begin
          blocked_q[c] <= 1'b1;
        end else if (!ctx_bound_i[c]) begin
          blocked_q[c] <= 1'b0;
        end
      end
    end
  end

  // Page kept by the vertex free
  // The page is taken from the registered record address a clock after the
  // fence step that picks it, so the address subtract does not follow the
  // oldest-entry select. The first free of the flush comes several clocks
  // later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_page_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        keep_page_q[c] <= PAGE_W'((keep_attr_q[c] - heap_cfg_i.heap_base) >> 12);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table clear bookkeeping
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_ctx_q  <= '0;
      clear_end_q  <= '0;
      clear_err_q  <= 1'b0;
      clear_wrap_q <= 1'b0;
    end else begin
      if (clear_start_o) begin
        clear_wrap_q <= wrap_clear[clear_ctx_o];
        clear_ctx_q  <= clear_ctx_o;
        clear_end_q  <= clear_end_o;
        clear_err_q  <= 1'b0;
      end else if (clear_err_i) begin
        clear_err_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Binning outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    bin_ctx_o    = '0;
    bin_enable_o = 1'b0;
    bin_drop_o   = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (bin_role[c]) begin
        bin_ctx_o = CTX_W'(c);
      end
      if (state_q[c] == CS_BIN && !aborted_q[c]) begin
        bin_enable_o = 1'b1;
      end
      if (state_q[c] == CS_ABORT_DROP) begin
        bin_enable_o = !marker_q[c];
        bin_drop_o   = 1'b1;
      end
    end
  end

  // Pulses, registered
  // The fence goes out twice, from two registers. The setup unit's copy
  // feeds its input ready, and keeping the flush of the walker and list
  // writer apart leaves that copy a light load.
  logic               fence_q;
  logic               pipe_flush_q;
  logic               replay_q;
  logic               tail_flush_q;
  logic               epoch_change_q;
  logic [NUM_CTX-1:0] resume_q;
  logic               flush_wait_q;
  logic               flush_q;
  logic               fence_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q         <= 1'b0;
      pipe_flush_q    <= 1'b0;
      replay_q        <= 1'b0;
      tail_flush_q    <= 1'b0;
      epoch_change_q  <= 1'b0;
      resume_q        <= '0;
      flush_wait_q    <= 1'b0;
      flush_q         <= 1'b0;
      fence_event_q   <= 1'b0;
      fence_pass_o    <= '0;
      fence_log_seq_o <= '0;
    end else begin
      fence_q        <= |fence_now;
      pipe_flush_q   <= |fence_now;
      replay_q       <= |replay_now;
      tail_flush_q   <= |tail_flush_now;
      epoch_change_q <= |epoch_step;
      resume_q       <= resume_now;
      fence_event_q  <= 1'b0;

      // A partial render is counted at its first tile, and not at all when
      // no tile has entries below N
      flush_q <= flush_wait_q && tile_start_i;
      if (render_start_o) begin
        flush_wait_q <= partial_start;
      end else if (tile_start_i) begin
        flush_wait_q <= 1'b0;
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        if (fence_log_now[c]) begin
          fence_event_q   <= 1'b1;
          fence_pass_o    <= pass_q[c];
          fence_log_seq_o <= fence_seq_d[c];
        end
      end
    end
  end

  assign fence_o        = fence_q;
  assign pipe_flush_o   = pipe_flush_q;
  assign replay_o       = replay_q;
  assign tail_flush_o   = tail_flush_q;
  assign resume_o       = resume_q;
  assign epoch_change_o = epoch_change_q;
  assign flush_o        = flush_q;
  assign fence_event_o  = fence_event_q;
  assign low_mark_off_o = low_mark_off_q;
  assign epoch_o        = epoch_q;
  assign too_small_o    = too_small;

  // ---------------------------------------------------------------------------
  // Heap controls and status
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_hold_o[c]  = state_q[c] inside {CS_WAIT_OLDER, CS_FENCE, CS_PARTIAL, CS_FREEING};
      ctx_abort_o[c] = aborted_q[c] && (state_q[c] != CS_IDLE);
      ctx_state_o[c] = state_q[c];

      // Page port: grant, wait, or else retry. A table clear inside a flush
      // (step 4 of FREEING) waits like the flush around it.
      ctx_port_open_o[c] = (state_q[c] inside {CS_BOUND, CS_BIN})
                        || ((state_q[c] == CS_CLEAR) && (step_q[c] != 3'd4));
      ctx_port_wait_o[c] = (state_q[c] inside {CS_BIN, CS_WAIT_OLDER, CS_FENCE, CS_PARTIAL,
                                               CS_FREEING})
                        || ((state_q[c] == CS_CLEAR) && (step_q[c] == 3'd4));
    end
  end

  // Rebuild once every affected pass has drained
  always_comb begin
    rebuild_want_o = heap_fault_q;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!(state_q[c] inside {CS_IDLE, CS_REBUILD})) begin
        rebuild_want_o = 1'b0;
      end
    end
  end

  assign heap_fault_o = heap_fault_q;
  assign keep_page_o  = keep_page_q;
  assign head_ctx_o   = head_ctx;
  assign second_ctx_o = second_ctx;
  assign fence_seq_o  = fence_seq_q;
  assign flushed_o    = flushed_q;
  assign aborted_o    = aborted_q;
  assign pass_o       = pass_q;
  assign tiles_o      = tiles_q;

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_release_o <= '0;
      pass_done_o   <= '0;
    end else begin
      ctx_release_o <= release_now;
      pass_done_o   <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (release_now[c]) begin
          pass_done_o.valid   <= 1'b1;
          pass_done_o.pass    <= pass_q[c];
          pass_done_o.aborted <= aborted_q[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic unused_cfg;
  assign unused_cfg = ^{heap_cfg_i};

  `TPZ_ASSERT(a_ctx_one_binner, $onehot0(bin_role))
  `TPZ_ASSERT(a_ctx_flush_copy, pipe_flush_q == fence_q)
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_checks
    `TPZ_ASSERT(a_ctx_epoch_nonzero, (state_q[c] == CS_BIN) |-> (epoch_q[c] != '0))
    `TPZ_ASSERT(a_ctx_epoch_wr_idle,
                epoch_wr_i && (epoch_wr_ctx_i == CTX_W'(c)) |-> (state_q[c] == CS_IDLE))
    `TPZ_ASSERT(a_ctx_partial_head, (state_q[c] == CS_PARTIAL) |-> (head_ctx == CTX_W'(c)))
    `TPZ_ASSERT(a_ctx_early_fence, early_q[c] |-> (state_q[c] == CS_FENCE))
    `TPZ_ASSERT(a_ctx_resume_binning, resume_q[c] |-> (state_q[c] inside {CS_BIN, CS_ENDING}))
    `TPZ_ASSERT(a_ctx_bin_no_marker, (state_q[c] == CS_BIN) |-> !marker_q[c])
    `TPZ_ASSERT(a_ctx_bin_no_eop_done, (state_q[c] == CS_BIN) |-> !eop_done_i)
    `TPZ_ASSERT(a_ctx_abort_leaves_binning,
                (state_q[c] inside {CS_BIN, CS_ENDING}) && aborted_q[c]
                |=> (state_q[c] inside {CS_ABORT_DROP, CS_ABORT_DRAIN}))
    `TPZ_ASSERT(a_ctx_fault_no_free_wait,
                heap_fault_q && $past(heap_fault_q) |-> (state_q[c] != CS_RELEASE)
                && !((state_q[c] == CS_FREEING) && (step_q[c] inside {3'd1, 3'd3})))
  end
  `TPZ_ASSERT(a_ctx_first_partial, render_first_o |-> render_start_o && render_partial_o)
  `TPZ_ASSERT(a_ctx_order_count, order_count_q <= 2'(NUM_CTX))
  `TPZ_ASSERT(a_ctx_render_in_order, render_start_o |-> render_ctx_o == head_ctx)
  `TPZ_ASSERT(a_ctx_no_render_busy, render_start_o |-> !render_busy_i)
  `TPZ_ASSERT(a_ctx_fence_replay, !(fence_o && replay_o))
  `TPZ_ASSERT(a_ctx_replay_no_drop, replay_o |-> !bin_drop_o)
  `TPZ_ASSERT_KNOWN(a_ctx_state_known, state_q)

endmodule
