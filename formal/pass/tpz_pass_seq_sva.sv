// =============================================================================
// tpz_pass_seq_sva.sv : pass sequencer flush properties for simulation
// =============================================================================
module tpz_pass_seq_sva
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic        [NUM_CTX-1:0][     3:0] ctx_state_o,
    input logic        [NUM_CTX-1:0][EPOCH_W-1:0] epoch_o,
    input logic        [  CTX_W-1:0]           bin_ctx_o,
    input logic                                replay_o,
    input logic                                epoch_change_o,
    input logic                                oldest_valid_i,
    input logic                                oldest_eop_i,
    input logic        [  SEQ_W-1:0]           oldest_seq_i,
    input logic                                last_commit_valid_i,
    input logic        [  SEQ_W-1:0]           last_commit_seq_i,
    input logic                                fence_event_o,
    input logic        [  SEQ_W-1:0]           fence_seq_o,
    input logic                                scan_valid_o,
    input logic                                scan_ready_i,
    input scan_cmd_t                           scan_o,
    input logic                                scan_done_i,
    input logic                                found_valid_i,
    input logic                                found_ready_o,
    input logic                                go_valid_o,
    input logic                                go_ready_i,
    input logic                                tile_done_o,
    input logic                                lr_idle_i,
    input logic                                ldst_idle_i,
    input logic                                order_idle_i,
    input logic                                free_valid_o,
    input free_req_t                           free_o,
    input logic        [NUM_CTX-1:0]           ctx_hold_o,
    input axi_hp_req_t                         axi_req_o,
    input axi_hp_rsp_t                         axi_rsp_i,
    input logic                                render_start,
    input logic        [  CTX_W-1:0]           render_start_ctx,
    input logic                                render_first
);

  localparam int unsigned CNT_W = 16;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0][SEQ_W-1:0] fence_n_q;
  logic [NUM_CTX-1:0]            stale_q;
  logic [NUM_CTX-1:0][3:0]       state_q;
  logic [  CTX_W-1:0]            scan_ctx_q;
  logic                          scan_ended_q;
  logic [  CNT_W-1:0]            found_count_q;
  logic [  CNT_W-1:0]            go_count_q;
  logic [  CNT_W-1:0]            done_count_q;
  logic [  CNT_W-1:0]            axi_out_q;
  logic                          scan_take;
  logic                          found_take;
  logic                          go_take;
  logic                          early_open;
  logic                          render_open;
  logic                          absorb_q;
  logic [NUM_CTX-1:0]            partial_scanned_q;
  logic                          quiet;

  // Back end idle, and no memory transfer of the sequencer requested or open
  assign quiet = lr_idle_i && ldst_idle_i && order_idle_i && (axi_out_q == '0)
              && !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.ar_valid;

  assign scan_take  = scan_valid_o && scan_ready_i;
  assign found_take = found_valid_i && found_ready_o;
  assign go_take    = go_valid_o && go_ready_i;

  // A render opens with its scan, or with its first tile when that starts
  // ahead. The first tile then counts as found at once, and the found tile
  // that its own scan returns is not counted again. The skip scan that
  // follows continues the same render.
  assign early_open  = render_start && render_first;
  assign render_open = early_open || (scan_take && !scan_o.first_valid && !scan_o.skip_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_n_q         <= '0;
      stale_q           <= '0;
      state_q           <= '0;
      partial_scanned_q <= '0;
      scan_ctx_q        <= '0;
      scan_ended_q      <= 1'b0;
      absorb_q          <= 1'b0;
      found_count_q     <= '0;
      go_count_q        <= '0;
      done_count_q      <= '0;
      axi_out_q         <= '0;
    end else begin
      state_q <= ctx_state_o;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_state_o[c] != 4'(CS_PARTIAL)) begin
          partial_scanned_q[c] <= 1'b0;
        end else if (scan_valid_o && scan_o.partial && scan_o.ctx == CTX_W'(c)) begin
          partial_scanned_q[c] <= 1'b1;
        end
      end
      if (fence_event_o) fence_n_q[bin_ctx_o] <= fence_seq_o;
      if (scan_take && scan_o.partial) stale_q[scan_o.ctx] <= 1'b1;
      if (epoch_change_o) stale_q[bin_ctx_o] <= 1'b0;
      if (scan_take && scan_o.first_valid) begin
        absorb_q <= 1'b1;
      end else if (found_take) begin
        absorb_q <= 1'b0;
      end
      if (render_open) begin
        scan_ctx_q    <= early_open ? render_start_ctx : scan_o.ctx;
        scan_ended_q  <= 1'b0;
        found_count_q <= CNT_W'(early_open);
        go_count_q    <= '0;
        done_count_q  <= '0;
      end else begin
        found_count_q <= found_count_q + CNT_W'(found_take && !absorb_q);
        go_count_q    <= go_count_q + CNT_W'(go_take);
        done_count_q  <= done_count_q + CNT_W'(tile_done_o);
        if (scan_done_i) scan_ended_q <= 1'b1;
      end
      axi_out_q <= axi_out_q
          + CNT_W'(axi_req_o.aw_valid && axi_rsp_i.aw_ready)
          + CNT_W'(axi_req_o.ar_valid && axi_rsp_i.ar_ready)
          - CNT_W'(axi_rsp_i.b_valid && axi_req_o.b_ready)
          - CNT_W'(axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.last);
    end
  end

  // ---------------------------------------------------------------------------
  // Each primitive-tile pair rendered exactly once
  // ---------------------------------------------------------------------------
  // Every committed triangle lies below N and the oldest uncommitted one does
  // not, so the partial render and the replay split the pass exactly.
  a_once_fence_above_committed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_event_o && $past(last_commit_valid_i) |-> fence_seq_o > $past(last_commit_seq_i))
    else $error("%m: fence at or below a committed triangle");

  a_once_fence_at_oldest : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_event_o && $past(oldest_valid_i && !oldest_eop_i)
      |-> fence_seq_o == $past(oldest_seq_i))
    else $error("%m: fence not at the oldest uncommitted triangle");

  a_once_partial_filter : assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_o && scan_o.partial |-> scan_o.fence_seq == fence_n_q[scan_o.ctx])
    else $error("%m: partial scan filter differs from the fence");

  // The two commands of a render started ahead are sent from FENCE, and the
  // second may still wait for the list reader when the context has moved on
  // to PARTIAL or, after an abort, to its drain
  a_once_scan_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_o |-> scan_o.partial == ((ctx_state_o[scan_o.ctx] == 4'(CS_PARTIAL))
                                        || ((scan_o.first_valid || scan_o.skip_valid)
                                            && (ctx_state_o[scan_o.ctx] inside {
                                                4'(CS_FENCE), 4'(CS_ABORT_DROP),
                                                4'(CS_ABORT_DRAIN), 4'(CS_REBUILD)}))))
    else $error("%m: scan kind differs from the context state");

  a_once_scan_epoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_o |-> scan_o.epoch == epoch_o[scan_o.ctx])
    else $error("%m: scan epoch differs from the context epoch");

  // Entries below N are dropped by an epoch advance before the replay
  a_once_epoch_before_replay : assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_o |-> !stale_q[bin_ctx_o])
    else $error("%m: replay before the epoch advance");

  a_once_go_per_found : assert property (@(posedge clk_i) disable iff (!rst_ni)
      go_count_q <= found_count_q)
    else $error("%m: more go than found tiles");

  // PARTIAL ends at the list reader's last read, so its stores may still run
  a_once_partial_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q[scan_ctx_q] == 4'(CS_PARTIAL)) && (ctx_state_o[scan_ctx_q] == 4'(CS_FREEING))
      |-> (go_count_q == found_count_q))
    else $error("%m: partial render ended with a found tile not handed over");

  a_once_render_complete : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q[scan_ctx_q] == 4'(CS_FINAL)) && (ctx_state_o[scan_ctx_q] == 4'(CS_RELEASE))
      |-> (go_count_q == found_count_q) && (done_count_q == found_count_q))
    else $error("%m: render ended with a found tile not rendered or stored");

  // ---------------------------------------------------------------------------
  // A partial render never waits on the heap
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_nowait
    a_nowait_no_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_state_o[c] == 4'(CS_PARTIAL) |-> !(free_valid_o && free_o.ctx == CTX_W'(c)))
      else $error("%m: free request from a partial render");

    a_nowait_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_state_o[c] == 4'(CS_PARTIAL) |-> ctx_hold_o[c])
      else $error("%m: page port open during a partial render");

    // With the back end idle and the sequencer's memory traffic done, a
    // context in PARTIAL issues its scan within five clocks, and leaves
    // PARTIAL within five clocks of its last stored tile, whatever the heap
    // inputs are doing. The five clocks cover the last stored-bit burst,
    // which is queued a few clocks before its address goes out.
    a_nowait_start : assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((ctx_state_o[c] == 4'(CS_PARTIAL)) && !partial_scanned_q[c] && !scan_valid_o
         && quiet) [*5]
        |=> scan_valid_o || (ctx_state_o[c] != 4'(CS_PARTIAL)))
      else $error("%m: partial render waiting to start");

    a_nowait_exit : assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((ctx_state_o[c] == 4'(CS_PARTIAL)) && partial_scanned_q[c] && (scan_ctx_q == CTX_W'(c))
         && scan_ended_q && !scan_valid_o && (done_count_q == found_count_q) && quiet) [*5]
        |=> (ctx_state_o[c] != 4'(CS_PARTIAL)))
      else $error("%m: partial render waiting after its last tile");
  end

  // ---------------------------------------------------------------------------
  // Checks made
  // ---------------------------------------------------------------------------
  // Printed so that a run in which no fence or partial render happened is
  // caught. The counts survive a reset of the sequencer.
  int unsigned fences = 0;
  int unsigned partial_scans = 0;
  int unsigned partial_ends = 0;
  int unsigned first_scans = 0;
  int unsigned flushed_ends = 0;
  int unsigned second_fences = 0;
  logic [NUM_CTX-1:0] flushed_pass = '0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      flushed_pass <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_state_o[c] == 4'(CS_IDLE)) begin
          flushed_pass[c] <= 1'b0;
        end else if (state_q[c] == 4'(CS_PARTIAL) && ctx_state_o[c] == 4'(CS_FREEING)) begin
          flushed_pass[c] <= 1'b1;
        end
        if (flushed_pass[c] && state_q[c] == 4'(CS_FINAL)
            && ctx_state_o[c] == 4'(CS_RELEASE)) begin
          flushed_ends <= flushed_ends + 1;
        end
      end
      if (fence_event_o && flushed_pass[bin_ctx_o]) second_fences <= second_fences + 1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      fences        <= fences + 32'(fence_event_o);
      partial_scans <= partial_scans + 32'(scan_take && scan_o.partial);
      first_scans   <= first_scans + 32'(scan_take && scan_o.first_valid);
      for (int c = 0; c < NUM_CTX; c++) begin
        if (state_q[c] == 4'(CS_PARTIAL) && ctx_state_o[c] != 4'(CS_PARTIAL)) begin
          partial_ends <= partial_ends + 1;
        end
      end
    end
  end

  final begin
    $display("tpz_pass_seq_sva: checked %0d fences %0d partial scans %0d partial ends", fences,
             partial_scans, partial_ends);
    $display("tpz_pass_seq_sva: reached %0d tiles started ahead of the scan", first_scans);
    $display("tpz_pass_seq_sva: reached %0d final render ends after a flush", flushed_ends);
    $display("tpz_pass_seq_sva: reached %0d second flushes of a pass", second_fences);
  end

endmodule

bind tpz_pass_seq tpz_pass_seq_sva u_pass_seq_sva (.*);
