// =============================================================================
// tpz_pass_render.sv : render control, scan command, slots and stored bits
// =============================================================================
`include "tpz_assert.svh"

module tpz_pass_render
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Command from the context state machines
    input  logic                           start_i,
    input  logic        [       CTX_W-1:0] ctx_i,
    input  logic                           partial_i,
    input  logic                           reload_i,
    input  logic                           first_i,
    input  logic        [  TILE_IDX_W-1:0] first_tile_i,
    input  logic                           first_reload_i,
    input  logic        [TILE_COORD_W-1:0] first_x_i,
    input  logic        [TILE_COORD_W-1:0] first_y_i,
    input  logic                           first_ready_i,
    input  logic                           flush_done_i,
    input  logic        [       SEQ_W-1:0] fence_seq_i,
    input  logic        [     EPOCH_W-1:0] epoch_i,
    input  logic        [  TILE_CNT_W-1:0] tiles_i,
    input  logic        [             2:0] num_slots_i,
    input  logic        [      ADDR_W-1:0] bitmap_base_i,
    input  logic                           abort_i,
    output logic        [       CTX_W-1:0] ctx_o,
    output logic                           busy_o,
    output logic                           done_o,
    output logic                           reads_done_o,
    // List reader
    input  logic                           lr_idle_i,
    output logic                           scan_valid_o,
    input  logic                           scan_ready_i,
    output scan_cmd_t                      scan_o,
    output logic                           scan_open_o,
    output logic                           scan_stop_o,
    input  logic                           scan_done_i,
    input  logic                           found_valid_i,
    output logic                           found_ready_o,
    input  tile_found_t                    found_i,
    output logic                           go_valid_o,
    input  logic                           go_ready_i,
    output logic        [      SLOT_W-1:0] go_slot_o,
    // Load and store
    output logic                           ld_valid_o,
    input  logic                           ld_ready_i,
    output tile_job_t                      ld_job_o,
    input  logic                           ld_done_i,
    input  logic        [      SLOT_W-1:0] ld_done_slot_i,
    output logic                           st_valid_o,
    input  logic                           st_ready_i,
    output tile_job_t                      st_job_o,
    input  logic                           st_done_i,
    input  logic        [      SLOT_W-1:0] st_done_slot_i,
    // Ordering buffer
    input  logic                           drained_i,
    input  logic        [      SLOT_W-1:0] drained_slot_i,
    output logic                           tile_done_o,
    // Stored-bitmap traffic
    output logic                           ar_valid_o,
    input  logic                           ar_ready_i,
    output axi_ax_t                        ar_o,
    input  logic                           r_valid_i,
    input  axi_hp_r_t                      r_i,
    output logic                           aw_valid_o,
    input  logic                           aw_ready_i,
    output axi_ax_t                        aw_o,
    output logic                           w_valid_o,
    input  logic                           w_ready_i,
    output axi_hp_w_t                      w_o,
    input  logic                           b_valid_i,
    input  axi_b_t                         b_i,
    output err_report_t                    err_o
);

  // ---------------------------------------------------------------------------
  // Scan command
  // ---------------------------------------------------------------------------
  // A partial render that starts a tile ahead of the scan sends two
  // commands. The first names that tile and goes once its flush writes have
  // their responses. The second skips it and follows at once, and the list
  // reader then reads each entry when the flush has written it.
  logic                  active_q;
  logic                  scan_seen_q;
  logic      [CTX_W-1:0] ctx_q;
  logic                  scan_valid_q;
  scan_cmd_t             scan_q;
  logic                  wait_first_q;
  logic                  wait_skip_q;
  logic                  nogo_q;
  logic                  end_scan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q        <= '0;
      scan_valid_q <= 1'b0;
      scan_q       <= '0;
      wait_first_q <= 1'b0;
      wait_skip_q  <= 1'b0;
      nogo_q       <= 1'b0;
    end else begin
      if (start_i) begin
        ctx_q              <= ctx_i;
        scan_valid_q       <= !first_i;
        wait_first_q       <= first_i;
        wait_skip_q        <= 1'b0;
        nogo_q             <= 1'b0;
        scan_q.ctx         <= ctx_i;
        scan_q.partial     <= partial_i;
        scan_q.fence_seq   <= partial_i ? fence_seq_i : '0;
        scan_q.epoch       <= epoch_i;
        scan_q.first_valid <= 1'b0;
        scan_q.first_tile  <= first_tile_i;
        scan_q.first_x     <= first_x_i;
        scan_q.first_y     <= first_y_i;
        scan_q.skip_valid  <= 1'b0;
        scan_q.skip_tile   <= first_tile_i;
      end else if (scan_valid_q) begin
        if (scan_ready_i && wait_skip_q) begin
          wait_skip_q        <= 1'b0;
          scan_q.first_valid <= 1'b0;
          scan_q.skip_valid  <= 1'b1;
        end else if (scan_ready_i) begin
          scan_valid_q <= 1'b0;
        end
      end else if (abort_i && (wait_first_q || wait_skip_q)) begin
        // An aborted render sends no further command. A tile whose command
        // was never sent gets no hand-off either.
        nogo_q       <= wait_first_q;
        wait_first_q <= 1'b0;
        wait_skip_q  <= 1'b0;
      end else if (wait_first_q && first_ready_i) begin
        scan_valid_q       <= 1'b1;
        wait_first_q       <= 1'b0;
        wait_skip_q        <= 1'b1;
        scan_q.first_valid <= 1'b1;
      end
    end
  end

  // Every entry is in memory from the end of the tail flush. A render that
  // did not start ahead begins after it.
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b1;
    end else if (start_i) begin
      open_q <= !first_i;
    end else if (flush_done_i) begin
      open_q <= 1'b1;
    end
  end

  assign scan_open_o = open_q;
  assign scan_stop_o = active_q && abort_i;

  assign end_scan     = active_q && !start_i && !scan_valid_q && abort_i
                     && (wait_first_q || wait_skip_q);
  assign scan_valid_o = scan_valid_q;
  assign scan_o = scan_q;
  assign ctx_o = ctx_q;

  // ---------------------------------------------------------------------------
  // Found tiles wait for their bitmap word
  // ---------------------------------------------------------------------------
  logic                           slots_found_ready;
  logic                           slots_active;
  logic                           slots_done;
  logic                           bm_ready;
  logic                           bm_reload;
  logic                           bm_busy;
  logic                           take;
  logic        [             2:0] in_flight;
  logic                           go_pending;
  logic                           slots_reading;

  // The first tile takes its slot at the start of the render, and its found
  // tile from the list reader is then dropped
  logic                           inject_q;
  logic                           absorb_q;
  logic        [  TILE_IDX_W-1:0] first_tile_q;
  logic        [TILE_COORD_W-1:0] first_x_q;
  logic        [TILE_COORD_W-1:0] first_y_q;
  logic                           first_known;
  logic                           first_reload;
  logic                           slot_valid;
  tile_found_t                    slot_found;
  logic                           slot_reload;

  always_comb begin
    slot_found          = found_i;
    slot_found.tile     = inject_q ? first_tile_q : found_i.tile;
    slot_found.tile_x   = inject_q ? first_x_q : found_i.tile_x;
    slot_found.tile_y   = inject_q ? first_y_q : found_i.tile_y;
    slot_found.has_list = inject_q || found_i.has_list;
    slot_found.last     = !inject_q && found_i.last;
  end

  assign slot_valid    = inject_q ? first_known : (found_valid_i && !absorb_q && bm_ready);
  assign slot_reload   = inject_q ? first_reload : bm_reload;
  assign found_ready_o = absorb_q || (!inject_q && slots_found_ready && bm_ready);
  assign take          = found_valid_i && found_ready_o && !absorb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q     <= 1'b0;
      absorb_q     <= 1'b0;
      first_tile_q <= '0;
      first_x_q    <= '0;
      first_y_q    <= '0;
    end else if (start_i) begin
      inject_q     <= first_i;
      absorb_q     <= first_i;
      first_tile_q <= first_tile_i;
      first_x_q    <= first_x_i;
      first_y_q    <= first_y_i;
    end else begin
      if (inject_q && slot_valid && slots_found_ready) begin
        inject_q <= 1'b0;
      end
      if ((absorb_q && found_valid_i) || (end_scan && wait_first_q)) begin
        absorb_q <= 1'b0;
      end
    end
  end

  tpz_pass_bitmap u_bitmap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .ctx_i         (ctx_i),
      .base_i        (bitmap_base_i),
      .tiles_i       (tiles_i),
      .read_i        (reload_i),
      .write_i       (partial_i),
      .scan_done_i   (scan_done_i || end_scan),
      .busy_o        (bm_busy),
      .first_i       (first_i),
      .first_tile_i  (first_tile_i),
      .first_reload_i(first_reload_i),
      .first_known_o (first_known),
      .first_reload_o(first_reload),
      .tile_valid_i  (found_valid_i && !absorb_q && !inject_q),
      .tile_i        (found_i.tile),
      .tile_ready_o  (bm_ready),
      .reload_o      (bm_reload),
      .tile_take_i   (take),
      .ar_valid_o    (ar_valid_o),
      .ar_ready_i    (ar_ready_i),
      .ar_o          (ar_o),
      .r_valid_i     (r_valid_i),
      .r_i           (r_i),
      .aw_valid_o    (aw_valid_o),
      .aw_ready_i    (aw_ready_i),
      .aw_o          (aw_o),
      .w_valid_o     (w_valid_o),
      .w_ready_i     (w_ready_i),
      .w_o           (w_o),
      .b_valid_i     (b_valid_i),
      .b_i           (b_i),
      .err_o         (err_o)
  );

  tpz_pass_slots u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .ctx_i         (ctx_i),
      .partial_i     (partial_i),
      .num_slots_i   (num_slots_i),
      .abort_i       (abort_i),
      .nogo_i        (nogo_q),
      .scan_done_i   (scan_done_i || end_scan),
      .active_o      (slots_active),
      .go_pending_o  (go_pending),
      .reading_o     (slots_reading),
      .done_o        (slots_done),
      .found_valid_i (slot_valid),
      .found_ready_o (slots_found_ready),
      .found_i       (slot_found),
      .reload_i      (slot_reload),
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
  // Completion
  // ---------------------------------------------------------------------------
  // A render is complete when every slot is free again and every stored-bit
  // write has its response, so the next render never reads a stale word.
  assign done_o = active_q && !start_i && !scan_valid_q && !wait_first_q && !wait_skip_q
                && !inject_q && !absorb_q && !slots_active && !bm_busy;
  assign busy_o = active_q;

  // Reads end once the scan has ended and every tile found has drained from
  // the ordering buffer. A drained tile has passed its last primitive, so the
  // list reader has decoded its whole list, and it must also have no read
  // outstanding. A list reader with no read in flight can still hold
  // undecoded entries, so idle alone is not enough.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_seen_q <= 1'b0;
    end else if (start_i) begin
      scan_seen_q <= 1'b0;
    end else if (active_q && (scan_done_i || end_scan)) begin
      scan_seen_q <= 1'b1;
    end
  end

  assign reads_done_o = active_q && !start_i && !scan_valid_q && !wait_first_q && !wait_skip_q
                     && !inject_q && !absorb_q && scan_seen_q && !found_valid_i && !go_pending
                     && !slots_reading && lr_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= start_i || (active_q && !done_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic unused_bits;
  assign unused_bits = ^{in_flight, slots_done};

  `TPZ_ASSERT(a_render_no_restart, start_i |-> !active_q)
  `TPZ_ASSERT(a_render_first_partial, start_i && first_i |-> partial_i)
  `TPZ_ASSERT(a_render_absorb_first,
              absorb_q && found_valid_i |-> (found_i.tile == first_tile_q) && !found_i.last)
  `TPZ_ASSERT(a_render_skip_after_first,
              scan_valid_o && scan_ready_i && scan_o.skip_valid |-> !absorb_q)
  `TPZ_ASSERT(a_render_scan_first, slots_active |-> active_q)
  `TPZ_ASSERT(a_render_nogo_abort, active_q && nogo_q |-> abort_i)
  `TPZ_ASSERT(a_render_reads_before_done, done_o |-> !scan_valid_q)
  `TPZ_ASSERT(a_render_skip_follows, wait_skip_q |-> scan_valid_q && scan_o.first_valid)
  `TPZ_ASSERT_HANDSHAKE(a_render_scan_hs, scan_valid_o, scan_ready_i, scan_o)
  `TPZ_ASSERT_KNOWN(a_render_ctrl_known, {busy_o, done_o, scan_valid_o, found_ready_o})

endmodule
