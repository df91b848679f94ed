// =============================================================================
// tpz_pass_slots.sv : tile slot scheduling for one render
// =============================================================================
`include "tpz_assert.svh"

module tpz_pass_slots
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Render control
    input  logic                     start_i,
    input  logic        [ CTX_W-1:0] ctx_i,
    input  logic                     partial_i,
    input  logic        [       2:0] num_slots_i,
    input  logic                     abort_i,
    input  logic                     nogo_i,
    input  logic                     scan_done_i,
    output logic                     active_o,
    output logic                     done_o,
    output logic                     go_pending_o,
    output logic                     reading_o,
    // Found tiles and stored bits
    input  logic                     found_valid_i,
    output logic                     found_ready_o,
    input  tile_found_t              found_i,
    input  logic                     reload_i,
    // Slot hand-off to the list reader
    output logic                     go_valid_o,
    input  logic                     go_ready_i,
    output logic        [SLOT_W-1:0] go_slot_o,
    // Load and store
    output logic                     ld_valid_o,
    input  logic                     ld_ready_i,
    output tile_job_t                ld_job_o,
    input  logic                     ld_done_i,
    input  logic        [SLOT_W-1:0] ld_done_slot_i,
    output logic                     st_valid_o,
    input  logic                     st_ready_i,
    output tile_job_t                st_job_o,
    input  logic                     st_done_i,
    input  logic        [SLOT_W-1:0] st_done_slot_i,
    // Ordering buffer
    input  logic                     drained_i,
    input  logic        [SLOT_W-1:0] drained_slot_i,
    // Status
    output logic                     tile_done_o,
    output logic        [       2:0] in_flight_o
);

  // ---------------------------------------------------------------------------
  // Render state
  // ---------------------------------------------------------------------------
  logic                                          active_q;
  logic        [    CTX_W-1:0]                   ctx_q;
  logic                                          partial_q;
  logic        [          2:0]                   num_slots_q;
  logic                                          scan_done_q;

  slot_state_e [NUM_SLOTS-1:0]                   slot_q;
  logic        [NUM_SLOTS-1:0][TILE_COORD_W-1:0] slot_x_q;
  logic        [NUM_SLOTS-1:0][TILE_COORD_W-1:0] slot_y_q;

  // ---------------------------------------------------------------------------
  // Slot grant
  // ---------------------------------------------------------------------------
  logic                                          free_valid;
  logic        [   SLOT_W-1:0]                   free_slot;
  logic                                          ld_valid_q;
  tile_job_t                                     ld_job_q;
  logic                                          order_ready;
  logic                                          grant;

  always_comb begin
    free_valid = 1'b0;
    free_slot  = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if ((3'(s) < num_slots_q) && (slot_q[s] == SLOT_FREE)) begin
        free_valid = 1'b1;
        free_slot  = SLOT_W'(s);
      end
    end
  end

  assign found_ready_o = active_q && free_valid && (!ld_valid_q || ld_ready_i) && order_ready;
  assign grant         = found_valid_i && found_ready_o;

  // An aborted render takes no load and no store. Its slots only carry the
  // tiles through the back end so that the list reader and the ordering
  // buffer drain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_valid_q <= 1'b0;
      ld_job_q   <= '0;
    end else if (grant && !abort_i) begin
      ld_valid_q       <= 1'b1;
      ld_job_q.slot    <= free_slot;
      ld_job_q.ctx     <= ctx_q;
      ld_job_q.tile_x  <= found_i.tile_x;
      ld_job_q.tile_y  <= found_i.tile_y;
      ld_job_q.reload  <= reload_i;
      ld_job_q.partial <= partial_q;
    end else if (ld_ready_i) begin
      ld_valid_q <= 1'b0;
    end
  end

  assign ld_valid_o = ld_valid_q;
  assign ld_job_o   = ld_job_q;

  // ---------------------------------------------------------------------------
  // Go in tile order
  // ---------------------------------------------------------------------------
  logic              order_valid;
  logic              drop_go;
  logic [SLOT_W-1:0] order_head;
  logic [  SLOT_W:0] order_count;

  tpz_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_go_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant),
      .in_ready_o (order_ready),
      .in_data_i  (free_slot),
      .out_valid_o(order_valid),
      .out_ready_i((go_valid_o && go_ready_i) || drop_go),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // A withdrawn tile of an aborted render leaves its slot with no hand-off
  assign drop_go      = nogo_i && order_valid && (slot_q[order_head] == SLOT_LOADED);
  assign go_valid_o   = order_valid && (slot_q[order_head] == SLOT_LOADED) && !nogo_i;
  assign go_slot_o    = order_head;
  assign go_pending_o = order_valid;

  // ---------------------------------------------------------------------------
  // Stores in drain order
  // ---------------------------------------------------------------------------
  logic              store_valid;
  logic [SLOT_W-1:0] store_slot;
  logic              store_ready;
  logic              store_take;
  logic [  SLOT_W:0] store_count;

  tpz_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_store_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drained_i && !abort_i),
      .in_ready_o (store_ready),
      .in_data_i  (drained_slot_i),
      .out_valid_o(store_valid),
      .out_ready_i(store_take),
      .out_data_o (store_slot),
      .count_o    (store_count)
  );

  assign st_valid_o = store_valid;
  assign store_take = st_valid_o && st_ready_i;

  always_comb begin
    st_job_o         = '0;
    st_job_o.slot    = store_slot;
    st_job_o.ctx     = ctx_q;
    st_job_o.tile_x  = slot_x_q[store_slot];
    st_job_o.tile_y  = slot_y_q[store_slot];
    st_job_o.partial = partial_q;
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q   <= {NUM_SLOTS{SLOT_FREE}};
      slot_x_q <= '0;
      slot_y_q <= '0;
    end else begin
      if (grant) begin
        slot_q[free_slot]   <= abort_i ? SLOT_LOADED : SLOT_LOADING;
        slot_x_q[free_slot] <= found_i.tile_x;
        slot_y_q[free_slot] <= found_i.tile_y;
      end
      if (ld_done_i) begin
        slot_q[ld_done_slot_i] <= SLOT_LOADED;
      end
      if (go_valid_o && go_ready_i) begin
        slot_q[order_head] <= SLOT_RENDER;
      end
      if (drop_go) begin
        slot_q[order_head] <= SLOT_FREE;
      end
      if (drained_i) begin
        slot_q[drained_slot_i] <= abort_i ? SLOT_FREE : SLOT_DRAINED;
      end
      if (store_take) begin
        slot_q[store_slot] <= SLOT_STORING;
      end
      if (st_done_i) begin
        slot_q[st_done_slot_i] <= SLOT_FREE;
      end
    end
  end

  assign tile_done_o = st_done_i;

  // A tile is read from the list until its slot drains
  always_comb begin
    reading_o = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      reading_o |= (slot_q[s] inside {SLOT_LOADING, SLOT_LOADED, SLOT_RENDER});
    end
  end

  always_comb begin
    in_flight_o = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      in_flight_o += 3'(slot_q[s] != SLOT_FREE);
    end
  end

  // ---------------------------------------------------------------------------
  // Render state
  // ---------------------------------------------------------------------------
  // A render ends when the scan has reported its end and every slot is free
  // again.
  assign done_o   = active_q && scan_done_q && (in_flight_o == '0) && !order_valid && !ld_valid_q;
  assign active_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      ctx_q       <= '0;
      partial_q   <= 1'b0;
      num_slots_q <= '0;
      scan_done_q <= 1'b0;
    end else begin
      if (start_i) begin
        active_q    <= 1'b1;
        ctx_q       <= ctx_i;
        partial_q   <= partial_i;
        num_slots_q <= num_slots_i;
        scan_done_q <= 1'b0;
      end else if (done_o) begin
        active_q <= 1'b0;
      end
      if (active_q && scan_done_i) begin
        scan_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic unused_bits;
  assign unused_bits = ^{order_count, store_count, found_i.tile, found_i.has_list, found_i.last};

  `TPZ_ASSERT(a_slots_grant_free, grant |-> slot_q[free_slot] == SLOT_FREE)
  `TPZ_ASSERT(a_slots_ld_done, ld_done_i |-> slot_q[ld_done_slot_i] == SLOT_LOADING)
  `TPZ_ASSERT(a_slots_drained, drained_i |-> slot_q[drained_slot_i] == SLOT_RENDER)
  `TPZ_ASSERT(a_slots_store_drained, store_take |-> slot_q[store_slot] == SLOT_DRAINED)
  `TPZ_ASSERT(a_slots_st_done, st_done_i |-> slot_q[st_done_slot_i] == SLOT_STORING)
  `TPZ_ASSERT(a_slots_store_room, drained_i |-> store_ready)
  `TPZ_ASSERT(a_slots_in_range, in_flight_o <= num_slots_q)
  `TPZ_ASSERT(a_slots_nogo_abort, drop_go |-> abort_i)
  `TPZ_ASSERT(a_slots_no_start_busy, start_i |-> !active_q)
  `TPZ_ASSERT(a_slots_num, start_i |-> (num_slots_i != '0) && (num_slots_i <= 3'(NUM_SLOTS)))
  `TPZ_ASSERT_HANDSHAKE(a_slots_ld_hs, ld_valid_o, ld_ready_i, ld_job_o)
  `TPZ_ASSERT_HANDSHAKE(a_slots_st_hs, st_valid_o, st_ready_i, st_job_o)
  `TPZ_ASSERT_HANDSHAKE(a_slots_go_hs, go_valid_o, go_ready_i, go_slot_o)

endmodule
