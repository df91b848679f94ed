// =============================================================================
// tpz_pass_seq.sv : pass life cycle, fence, flush and tile scheduling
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
    input  logic                                          tail_flush_done_i,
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
  logic [NUM_CTX-1:0] drain_lw_d, drain_lw_q;
  logic [NUM_CTX-1:0] blocked_q;
  logic [NUM_CTX-1:0][SEQ_W-1:0] fence_seq_d, fence_seq_q;
  logic [NUM_CTX-1:0][PAGE_W-1:0] keep_page_d, keep_page_q;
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
    assign bind_now[c] = (state_q[c] == CS_IDLE) && ctx_bound_i[c] && !blocked_q[c];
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
        if (err_i[k].cls == CLS_HEAP) begin
          heap_event = 1'b1;
        end
      end
    end
    if (heap_event) begin
      abort_event = '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared engines
  // ---------------------------------------------------------------------------
  // Table clear
  logic clear_start;
  logic [CTX_W-1:0] clear_ctx_d, clear_ctx_q;
  logic [TILE_CNT_W-1:0] clear_first;
  logic [TILE_CNT_W-1:0] clear_end_d, clear_end_q;
  logic        clear_busy;
  logic        clear_done;
  logic        clear_err_q;
  logic        clear_full_q;
  err_report_t clear_err;

  // Render
  logic        render_start;
  logic [CTX_W-1:0] render_ctx_d, render_ctx_q;
  logic render_partial_d, render_partial_q;
  logic                     scan_valid_q;
  scan_cmd_t                scan_q;
  logic                     slots_active;
  logic                     slots_done;
  logic                     render_idle;
  logic       [        2:0] in_flight;

  // Page frees, one request at a time
  logic       [NUM_CTX-1:0] free_want;
  free_kind_e [NUM_CTX-1:0] free_kind;
  logic                     free_valid_q;
  free_req_t                free_q;
  logic                     free_busy_q;
  logic       [  CTX_W-1:0] free_owner_q;
  logic       [NUM_CTX-1:0] free_grant;
  logic       [NUM_CTX-1:0] free_finished;

  // Heap rebuild
  typedef enum logic [1:0] {
    RB_IDLE,
    RB_WAIT_LOW,
    RB_WAIT_HIGH,
    RB_DONE
  } rebuild_e;
  rebuild_e rebuild_d, rebuild_q;

  // ---------------------------------------------------------------------------
  // Context state machines
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] bin_role;
  logic [NUM_CTX-1:0] done_binning;
  logic               bin_busy;
  logic [NUM_CTX-1:0] bin_turn;
  logic               barrier_ok;
  logic [NUM_CTX-1:0] need_clear;
  logic [NUM_CTX-1:0] wrap_clear;
  logic [NUM_CTX-1:0] fence_now;
  logic [NUM_CTX-1:0] replay_now;
  logic [NUM_CTX-1:0] tail_flush_now;
  logic [NUM_CTX-1:0] epoch_step;
  logic               any_rebuild;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      bin_role[c] = (state_q[c] inside {CS_BIN, CS_ENDING, CS_WAIT_OLDER, CS_FENCE, CS_PARTIAL,
                                        CS_FREEING, CS_ABORT_DROP});
      done_binning[c] = (state_q[c] inside {CS_QUEUED, CS_FINAL, CS_RELEASE, CS_ABORT_DRAIN,
                                            CS_REBUILD, CS_DONE});
      wrap_clear[c] = (epoch_q[c] == '1);
      need_clear[c] = (clean_q[c] < tiles_q[c]) || wrap_clear[c];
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

  // The previous render's stores and stored bits are acknowledged
  assign barrier_ok = render_idle && ldst_idle_i && lr_idle_i && order_idle_i;

  always_comb begin
    state_d          = state_q;
    epoch_d          = epoch_q;
    clean_d          = clean_q;
    aborted_d        = aborted_q | abort_event;
    flushed_d        = flushed_q;
    drain_lw_d       = drain_lw_q;
    fence_seq_d      = fence_seq_q;
    keep_page_d      = keep_page_q;
    keep_all_d       = keep_all_q;
    step_d           = step_q;
    heap_fault_d     = heap_fault_q || heap_event;
    low_mark_off_d   = low_mark_off_q;
    clear_start      = 1'b0;
    clear_ctx_d      = clear_ctx_q;
    clear_first      = '0;
    clear_end_d      = clear_end_q;
    render_start     = 1'b0;
    render_ctx_d     = render_ctx_q;
    render_partial_d = render_partial_q;
    free_want        = '0;
    free_kind        = {NUM_CTX{FREE_CONTEXT}};
    release_now      = '0;
    fence_now        = '0;
    replay_now       = '0;
    tail_flush_now   = '0;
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
            state_d[c] = CS_BOUND;
            flushed_d[c] = 1'b0;
            drain_lw_d[c] = 1'b0;
            if (ctx_cfg_i[c].table_base != base_q[c]) begin
              clean_d[c] = '0;
            end
          end
        end

        // Clear the table when it may hold stale entries, then wait for the
        // binning turn
        CS_BOUND: begin
          if (need_clear[c] && !clear_busy && !clear_start && !aborted_q[c]) begin
            clear_start = 1'b1;
            clear_ctx_d = CTX_W'(c);
            clear_first = wrap_clear[c] ? '0 : clean_q[c];
            clear_end_d = (wrap_clear[c] && (clean_q[c] > tiles_q[c])) ? clean_q[c] : tiles_q[c];
            state_d[c]  = CS_CLEAR;
          end else if (bin_turn[c] && (!need_clear[c] || aborted_q[c])) begin
            if (aborted_q[c]) begin
              state_d[c] = CS_ABORT_DROP;
            end else begin
              epoch_d[c]    = epoch_q[c] + 1'b1;
              epoch_step[c] = 1'b1;
              state_d[c]    = CS_BIN;
            end
          end
        end

        CS_CLEAR: begin
          if (clear_done && (clear_ctx_q == CTX_W'(c))) begin
            clean_d[c] = clear_err_q ? '0 : clear_end_q;
            if (clear_full_q) begin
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
            state_d[c] = CS_ENDING;
          end else if (overflow_i[c] && low_mark_off_q) begin
            // The first primitive after a flush does not fit the heap
            too_small    = 1'b1;
            aborted_d[c] = 1'b1;
          end else if (overflow_i[c] && !(oldest_valid_i && oldest_eop_i)) begin
            state_d[c] = (head_ctx != CTX_W'(c)) ? CS_WAIT_OLDER : CS_FENCE;
            step_d[c]  = '0;
          end
          if (low_mark_off_q && last_commit_valid_i && (last_commit_seq_i >= fence_seq_q[c])) begin
            low_mark_off_d = 1'b0;
          end
        end

        CS_ENDING: begin
          if (eop_done_i) begin
            drain_lw_d[c] = 1'b1;
            state_d[c]    = aborted_q[c] ? CS_ABORT_DRAIN : CS_QUEUED;
          end
        end

        // Final render in submission order, behind the render barrier
        CS_QUEUED: begin
          if (aborted_q[c]) begin
            state_d[c] = CS_ABORT_DRAIN;
          end else if ((head_ctx == CTX_W'(c)) && barrier_ok && !render_start) begin
            render_start     = 1'b1;
            render_ctx_d     = CTX_W'(c);
            render_partial_d = 1'b0;
            state_d[c]       = CS_FINAL;
          end
        end

        CS_FINAL: begin
          if (slots_done && (render_ctx_q == CTX_W'(c))) begin
            state_d[c] = aborted_q[c] ? CS_ABORT_DRAIN : CS_RELEASE;
            step_d[c]  = '0;
          end
        end

        // Return every page of the pass
        CS_RELEASE: begin
          if (step_q[c] == 3'd0) begin
            free_want[c] = 1'b1;
            free_kind[c] = FREE_CONTEXT;
            if (free_grant[c]) begin
              step_d[c] = 3'd1;
            end
          end else if (free_finished[c]) begin
            state_d[c] = CS_DONE;
          end
        end

        CS_DONE: begin
          if ((head_ctx == CTX_W'(c)) && !(|release_now)) begin
            release_now[c] = 1'b1;
            state_d[c]     = CS_IDLE;
          end
        end

        // Overflow: wait for the older pass, which may free enough pages
        CS_WAIT_OLDER: begin
          if (aborted_q[c]) begin
            fence_now[c]  = 1'b1;
            drain_lw_d[c] = 1'b1;
            state_d[c]    = CS_ABORT_DROP;
          end else if (head_ctx == CTX_W'(c)) begin
            state_d[c] = resume_ok_i ? CS_BIN : CS_FENCE;
            step_d[c]  = '0;
          end
        end

        // Fence at N, empty the pipeline and flush the tail cache
        CS_FENCE: begin
          case (step_q[c])
            3'd0: begin
              fence_now[c]  = 1'b1;
              // With no triangle in the replay buffer, N follows the last
              // committed triangle, whose page is kept because the next
              // record may be written there
              keep_all_d[c] = 1'b0;
              if (oldest_valid_i && !oldest_eop_i) begin
                fence_seq_d[c] = oldest_seq_i;
                keep_page_d[c] = PAGE_W'((oldest_attr_i - heap_cfg_i.heap_base) >> 12);
              end else if (last_commit_valid_i) begin
                fence_seq_d[c] = last_commit_seq_i + 1'b1;
                keep_page_d[c] = PAGE_W'((last_commit_attr_i - heap_cfg_i.heap_base) >> 12);
              end else begin
                fence_seq_d[c] = '0;
                keep_all_d[c]  = 1'b1;
              end
              step_d[c] = 3'd1;
            end
            3'd1: begin
              if (setup_drained_i) begin
                tail_flush_now[c] = 1'b1;
                step_d[c]         = 3'd2;
              end
            end
            default: begin
              if (tail_flush_done_i) begin
                state_d[c] = CS_PARTIAL;
                step_d[c]  = '0;
              end
            end
          endcase
        end

        // Partial render of every tile with entries below N
        CS_PARTIAL: begin
          if (step_q[c] == 3'd0) begin
            if (barrier_ok && !render_start) begin
              render_start     = 1'b1;
              render_ctx_d     = CTX_W'(c);
              render_partial_d = 1'b1;
              step_d[c]        = 3'd1;
            end
          end else if (slots_done && (render_ctx_q == CTX_W'(c))) begin
            flushed_d[c] = 1'b1;
            state_d[c]   = aborted_q[c] ? CS_ABORT_DROP : CS_FREEING;
            step_d[c]    = '0;
          end
        end

        // Free list pages and old vertex pages, advance the epoch, replay
        CS_FREEING: begin
          case (step_q[c])
            3'd0, 3'd2: begin
              free_want[c] = 1'b1;
              free_kind[c] = (step_q[c] == 3'd0) ? FREE_LIST_ALL : FREE_VERTEX_TO;
              if (free_grant[c]) begin
                step_d[c] = step_q[c] + 1'b1;
              end
            end
            3'd1, 3'd3: begin
              if (free_finished[c]) begin
                step_d[c] = (step_q[c] == 3'd1 && keep_all_q[c]) ? 3'd4 : step_q[c] + 1'b1;
              end
            end
            3'd4: begin
              if (wrap_clear[c] && !clear_busy && !clear_start) begin
                clear_start = 1'b1;
                clear_ctx_d = CTX_W'(c);
                clear_first = '0;
                clear_end_d = (clean_q[c] > tiles_q[c]) ? clean_q[c] : tiles_q[c];
                state_d[c]  = CS_CLEAR;
              end else if (!wrap_clear[c]) begin
                epoch_d[c]    = epoch_q[c] + 1'b1;
                epoch_step[c] = 1'b1;
                step_d[c]     = 3'd5;
              end
            end
            default: begin
              replay_now[c]  = 1'b1;
              low_mark_off_d = 1'b1;
              state_d[c]     = aborted_q[c] ? CS_ABORT_DROP : CS_BIN;
              step_d[c]      = '0;
            end
          endcase
        end

        // Abort: drop input up to the end marker, then drain and free
        CS_ABORT_DROP: begin
          if (eop_accepted_i) begin
            state_d[c] = CS_ABORT_DRAIN;
          end
        end

        CS_ABORT_DRAIN: begin
          if (!(slots_active && (render_ctx_q == CTX_W'(c))) && (!drain_lw_q[c] || lw_idle_i)
              && !(clear_busy && (clear_ctx_q == CTX_W'(c)))) begin
            state_d[c] = heap_fault_q ? CS_REBUILD : CS_RELEASE;
            step_d[c]  = '0;
          end
        end

        CS_REBUILD: begin
          if (rebuild_q == RB_DONE) begin
            state_d[c] = CS_DONE;
          end
        end

        default: state_d[c] = CS_IDLE;
      endcase

      // A heap fault ends in a rebuild instead of a free
      if (heap_fault_q && (state_q[c] == CS_RELEASE) && (step_q[c] == 3'd0)) begin
        state_d[c]   = CS_REBUILD;
        free_want[c] = 1'b0;
      end

      // Epoch written by software. A step backwards may meet stale entries,
      // so the table is cleared before its next use.
      if (epoch_wr_i && (epoch_wr_ctx_i == CTX_W'(c))) begin
        epoch_d[c] = epoch_wr_data_i;
        if (epoch_wr_data_i <= epoch_q[c]) begin
          clean_d[c] = '0;
        end
      end
    end

    if ((rebuild_q == RB_DONE) && !any_rebuild) begin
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
      drain_lw_q     <= '0;
      blocked_q      <= '0;
      fence_seq_q    <= '0;
      keep_page_q    <= '0;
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
      drain_lw_q     <= drain_lw_d;
      fence_seq_q    <= fence_seq_d;
      keep_page_q    <= keep_page_d;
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
        bin_enable_o = 1'b1;
        bin_drop_o   = 1'b1;
      end
    end
  end

  // Pulses, registered
  logic fence_q;
  logic replay_q;
  logic tail_flush_q;
  logic epoch_change_q;
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q        <= 1'b0;
      replay_q       <= 1'b0;
      tail_flush_q   <= 1'b0;
      epoch_change_q <= 1'b0;
      flush_q        <= 1'b0;
      fence_pass_o   <= '0;
      fence_seq_o    <= '0;
    end else begin
      fence_q        <= |fence_now;
      replay_q       <= |replay_now;
      tail_flush_q   <= |tail_flush_now;
      epoch_change_q <= |epoch_step;
      flush_q        <= |replay_now;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (fence_now[c] && state_q[c] == CS_FENCE) begin
          fence_pass_o <= pass_q[c];
          fence_seq_o  <= fence_seq_d[c];
        end
      end
    end
  end

  logic fence_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_event_q <= 1'b0;
    end else begin
      fence_event_q <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (fence_now[c] && state_q[c] == CS_FENCE) begin
          fence_event_q <= 1'b1;
        end
      end
    end
  end

  assign fence_o        = fence_q;
  assign pipe_flush_o   = fence_q;
  assign replay_o       = replay_q;
  assign tail_flush_o   = tail_flush_q;
  assign epoch_change_o = epoch_change_q;
  assign flush_o        = flush_q;
  assign fence_event_o  = fence_event_q;
  assign low_mark_off_o = low_mark_off_q;
  assign epoch_o        = epoch_q;

  // ---------------------------------------------------------------------------
  // Heap controls
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_hold_o[c]  = state_q[c] inside {CS_WAIT_OLDER, CS_FENCE, CS_PARTIAL, CS_FREEING};
      ctx_abort_o[c] = aborted_q[c] && (state_q[c] != CS_IDLE);
      ctx_state_o[c] = state_q[c];
    end
  end

  // Free requests
  always_comb begin
    free_grant = '0;
    if (!free_busy_q) begin
      if (free_want[head_ctx]) begin
        free_grant[head_ctx] = 1'b1;
      end else if (free_want[second_ctx]) begin
        free_grant[second_ctx] = 1'b1;
      end
    end
    free_finished = '0;
    if (free_done_i) begin
      free_finished[free_owner_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_q       <= '0;
      free_busy_q  <= 1'b0;
      free_owner_q <= '0;
    end else begin
      if (|free_grant) begin
        free_valid_q <= 1'b1;
        free_busy_q  <= 1'b1;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (free_grant[c]) begin
            free_owner_q     <= CTX_W'(c);
            free_q.ctx       <= CTX_W'(c);
            free_q.kind      <= free_kind[c];
            free_q.keep_page <= keep_page_q[c];
          end
        end
      end else if (free_ready_i) begin
        free_valid_q <= 1'b0;
      end
      if (free_done_i) begin
        free_busy_q <= 1'b0;
      end
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_o       = free_q;

  // Rebuild after a heap fault, once every affected pass has drained
  logic all_rebuild;

  always_comb begin
    all_rebuild = heap_fault_q;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!(state_q[c] inside {CS_IDLE, CS_REBUILD})) begin
        all_rebuild = 1'b0;
      end
    end
    rebuild_d = rebuild_q;
    rebuild_o = 1'b0;
    case (rebuild_q)
      RB_IDLE: begin
        if (all_rebuild && !free_busy_q) begin
          rebuild_o = 1'b1;
          rebuild_d = RB_WAIT_LOW;
        end
      end
      RB_WAIT_LOW:  if (!heap_ready_i) rebuild_d = RB_WAIT_HIGH;
      RB_WAIT_HIGH: if (heap_ready_i) rebuild_d = RB_DONE;
      default:      if (!heap_fault_q) rebuild_d = RB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_q <= RB_IDLE;
    end else begin
      rebuild_q <= rebuild_d;
    end
  end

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
  // Table clear engine
  // ---------------------------------------------------------------------------
  logic      clear_aw_valid;
  axi_ax_t   clear_aw;
  logic      clear_w_valid;
  axi_hp_w_t clear_w;

  tpz_pass_clear u_clear (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (clear_start),
      .ctx_i       (clear_ctx_d),
      .base_i      (ctx_cfg_i[clear_ctx_d].table_base),
      .first_tile_i(clear_first),
      .end_tile_i  (clear_end_d),
      .busy_o      (clear_busy),
      .done_o      (clear_done),
      .aw_valid_o  (clear_aw_valid),
      .aw_ready_i  (axi_rsp_i.aw_ready),
      .aw_o        (clear_aw),
      .w_valid_o   (clear_w_valid),
      .w_ready_i   (axi_rsp_i.w_ready),
      .w_o         (clear_w),
      .b_valid_i   (axi_rsp_i.b_valid),
      .b_i         (axi_rsp_i.b),
      .err_o       (clear_err)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_ctx_q  <= '0;
      clear_end_q  <= '0;
      clear_err_q  <= 1'b0;
      clear_full_q <= 1'b0;
    end else begin
      if (clear_start) begin
        clear_full_q <= (clear_first == '0);
        clear_ctx_q  <= clear_ctx_d;
        clear_end_q  <= clear_end_d;
        clear_err_q  <= 1'b0;
      end else if (clear_err.valid) begin
        clear_err_q <= 1'b1;
      end
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = clear_aw_valid;
    axi_req_o.aw       = clear_aw;
    axi_req_o.w_valid  = clear_w_valid;
    axi_req_o.w        = clear_w;
    axi_req_o.b_ready  = live_q;
    axi_req_o.r_ready  = live_q;
  end

  // The heap-too-small report goes out on this unit's error port
  always_comb begin
    err_o = clear_err;
    if (!clear_err.valid && too_small) begin
      err_o       = '0;
      err_o.valid = 1'b1;
      err_o.code  = ERR_HEAP_TOO_SMALL;
      err_o.cls   = CLS_HEAP;
      err_o.ctx   = bin_ctx_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Render
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      render_ctx_q     <= '0;
      render_partial_q <= 1'b0;
      scan_valid_q     <= 1'b0;
      scan_q           <= '0;
    end else begin
      render_ctx_q     <= render_ctx_d;
      render_partial_q <= render_partial_d;
      if (render_start) begin
        scan_valid_q     <= 1'b1;
        scan_q.ctx       <= render_ctx_d;
        scan_q.partial   <= render_partial_d;
        scan_q.fence_seq <= render_partial_d ? fence_seq_q[render_ctx_d] : '0;
        scan_q.epoch     <= epoch_q[render_ctx_d];
      end else if (scan_ready_i) begin
        scan_valid_q <= 1'b0;
      end
    end
  end

  assign scan_valid_o  = scan_valid_q;
  assign scan_o        = scan_q;
  assign render_ctx_o  = render_ctx_q;
  assign render_pass_o = pass_q[render_ctx_q];
  assign render_idle   = !slots_active && !scan_valid_q;

  // Stored bits are not read yet, so every load takes the pass's own action
  tpz_pass_slots u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (render_start),
      .ctx_i         (render_ctx_d),
      .partial_i     (render_partial_d),
      .num_slots_i   (ctx_part_i[render_ctx_d].num_slots),
      .abort_i       (aborted_q[render_ctx_q]),
      .scan_done_i   (scan_done_i),
      .active_o      (slots_active),
      .done_o        (slots_done),
      .found_valid_i (found_valid_i),
      .found_ready_o (found_ready_o),
      .found_i       (found_i),
      .reload_i      (1'b0),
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
      .in_flight_o   (in_flight)
  );

  // ---------------------------------------------------------------------------
  // Resident tiles (not used yet)
  // ---------------------------------------------------------------------------
  assign res_start_o = 1'b0;
  assign res_ready_o = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{ctx_desc_i, heap_cfg_i, res_valid_i, res_i, res_done_i, axi_rsp_i.ar_ready,
                           axi_rsp_i.r_valid, axi_rsp_i.r, in_flight, flushed_q};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_seq_one_binner, $onehot0(bin_role))
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_checks
    `TPZ_ASSERT(a_seq_epoch_nonzero, (state_q[c] == CS_BIN) |-> (epoch_q[c] != '0))
    `TPZ_ASSERT(a_seq_epoch_wr_idle,
                epoch_wr_i && (epoch_wr_ctx_i == CTX_W'(c)) |-> (state_q[c] == CS_IDLE))
  end
  `TPZ_ASSERT(a_seq_order_count, order_count_q <= 2'(NUM_CTX))
  `TPZ_ASSERT(a_seq_render_in_order, render_start && !render_partial_d |-> render_ctx_d == head_ctx)
  `TPZ_ASSERT(a_seq_free_single, free_done_i |-> free_busy_q)
  `TPZ_ASSERT(a_seq_no_scan_busy, render_start |-> !slots_active && !scan_valid_q)
  `TPZ_ASSERT_HANDSHAKE(a_seq_scan_hs, scan_valid_o, scan_ready_i, scan_o)
  `TPZ_ASSERT_HANDSHAKE(a_seq_free_hs, free_valid_o, free_ready_i, free_o)
  `TPZ_ASSERT_KNOWN(a_seq_state_known, state_q)

endmodule
