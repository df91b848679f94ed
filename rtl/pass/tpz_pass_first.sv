// =============================================================================
// tpz_pass_first.sv : first tile of a partial render
// =============================================================================
`include "tpz_assert.svh"

module tpz_pass_first
  import tpz_pkg::*;
  import tpz_pass_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Contexts
    input  ctx_cfg_t       [     NUM_CTX-1:0]            ctx_cfg_i,
    input  partition_t     [     NUM_CTX-1:0]            ctx_part_i,
    input  logic           [       CTX_W-1:0]            bin_ctx_i,
    input  logic                                         fence_flush_i,
    input  logic           [     NUM_CTX-1:0][SEQ_W-1:0] fence_seq_i,
    input  logic           [     NUM_CTX-1:0]            flushed_i,
    input  logic           [     NUM_CTX-1:0]            aborted_i,
    // Render and back end
    input  logic                                         render_start_i,
    input  logic                                         render_busy_i,
    input  logic                                         lr_idle_i,
    input  logic                                         order_idle_i,
    input  logic                                         ldst_idle_i,
    // List writer
    output logic                                         tail_flush_o,
    output logic                                         first_line_o,
    output logic                                         first_wait_o,
    input  logic                                         tail_flush_done_i,
    input  logic                                         first_ready_i,
    input  logic                                         evicted_valid_i,
    input  logic           [  TILE_IDX_W-1:0]            evicted_tile_i,
    input  logic                                         evicted_resident_i,
    output logic                                         res_start_o,
    input  logic                                         res_valid_i,
    output logic                                         res_ready_o,
    input  resident_tile_t                               res_i,
    input  logic                                         res_done_i,
    // Chosen tile
    output logic                                         chosen_o,
    output logic                                         known_o,
    output logic                                         go_o,
    output logic                                         lookup_o,
    output logic                                         bit_o,
    output logic           [  TILE_IDX_W-1:0]            tile_o,
    output logic           [TILE_COORD_W-1:0]            x_o,
    output logic           [TILE_COORD_W-1:0]            y_o,
    output logic                                         ready_o,
    output logic                                         flush_done_o,
    output logic                                         idle_o,
    // Bitmap word reads
    output logic                                         ar_valid_o,
    input  logic                                         ar_ready_i,
    output axi_ax_t                                      ar_o,
    output logic                                         track_valid_o,
    input  logic                                         r_valid_i,
    input  axi_hp_r_t                                    r_i,
    output err_report_t                                  err_o
);

  // ---------------------------------------------------------------------------
  // Resident lookup and standby tile
  // ---------------------------------------------------------------------------
  // A recorded standby tile is chosen at the fence with no lookup. When the
  // list writer reports it back in the tail cache, the tail flush writes its
  // line first, because a refill keeps its list below N. Otherwise the
  // lookup shows the oldest tile of the epoch, which is taken when its list
  // starts below N. Both candidates are split into x and y and have their
  // stored bit read on their own, so the choice never waits for one read
  // after another.
  typedef enum logic [1:0] {
    FT_IDLE,
    FT_LOOKUP,
    FT_CHOSEN
  } first_e;

  localparam int unsigned QUOT_W = 2 * ((TILE_COORD_W + 2) / 2);
  localparam int unsigned DIV_STEPS = QUOT_W / 2;
  localparam int unsigned DIV_CNT_W = $clog2(DIV_STEPS + 1);
  localparam int unsigned REM_W = TILE_COORD_W + 1;
  localparam int unsigned PRE_DEPTH = 4;

  first_e                    first_q;
  logic   [       SEQ_W-1:0] first_seq_q;
  logic   [       CTX_W-1:0] first_ctx_q;
  logic   [  TILE_COORD_W:0] tiles_x_q;
  logic                      res_take;
  logic                      res_none;
  logic                      take_standby;
  logic                      standby_now;

  // Standby and resident candidates
  logic                      sb_valid_q;
  logic   [  TILE_IDX_W-1:0] sb_tile_q;
  logic                      sb_split_q;
  logic   [TILE_COORD_W-1:0] sb_x_q;
  logic   [TILE_COORD_W-1:0] sb_y_q;
  logic                      sb_known_q;
  logic                      sb_bit_q;
  logic                      rs_valid_q;
  logic   [  TILE_IDX_W-1:0] rs_tile_q;
  logic                      rs_split_q;
  logic                      rs_known_q;
  logic                      rs_bit_q;
  logic                      standby_change;

  assign res_take = (first_q == FT_LOOKUP) && res_valid_i && (res_i.first_seq < first_seq_q);
  assign res_none = (first_q == FT_LOOKUP) && !res_take && res_done_i;
  assign take_standby = res_none && sb_valid_q;
  assign standby_change = (first_q == FT_LOOKUP) && evicted_valid_i
                       && (!sb_valid_q || (evicted_tile_i != sb_tile_q));

  assign standby_now = (first_q == FT_IDLE) && fence_flush_i && evicted_valid_i;

  assign res_start_o = (first_q == FT_IDLE) && fence_flush_i && !standby_now;
  assign res_ready_o = (first_q == FT_LOOKUP) && !res_take;
  assign tail_flush_o = res_take || res_none || standby_now;
  assign first_line_o = res_take || (standby_now && evicted_resident_i);
  assign first_wait_o = res_take || take_standby || standby_now;

  // ---------------------------------------------------------------------------
  // Index split
  // ---------------------------------------------------------------------------
  // Restoring division by the row length, two quotient bits per clock. The
  // index bits above the quotient are below the row length, so they seed the
  // remainder and only the y bits are iterated.
  logic                  div_busy_q;
  logic                  div_res_q;
  logic [    QUOT_W-1:0] div_quot_q;
  logic [     REM_W-1:0] div_rem_q;
  logic [ DIV_CNT_W-1:0] div_left_q;
  logic [       REM_W:0] div_try_hi;
  logic [     REM_W-1:0] div_rem_hi;
  logic                  div_bit_hi;
  logic [       REM_W:0] div_try_lo;
  logic [     REM_W-1:0] div_rem_lo;
  logic                  div_bit_lo;
  logic                  div_start;
  logic                  div_start_res;
  logic [TILE_IDX_W-1:0] div_tile;

  always_comb begin
    div_try_hi = {div_rem_q, div_quot_q[QUOT_W-1]};
    div_bit_hi = (div_try_hi >= (REM_W + 1)'(tiles_x_q));
    div_rem_hi = div_bit_hi ? REM_W'(div_try_hi - (REM_W + 1)'(tiles_x_q)) : REM_W'(div_try_hi);
    div_try_lo = {div_rem_hi, div_quot_q[QUOT_W-2]};
    div_bit_lo = (div_try_lo >= (REM_W + 1)'(tiles_x_q));
    div_rem_lo = div_bit_lo ? REM_W'(div_try_lo - (REM_W + 1)'(tiles_x_q)) : REM_W'(div_try_lo);
  end

  assign div_start_res = res_take;
  assign div_start     = res_take || standby_now || (standby_change && !rs_valid_q);
  assign div_tile      = res_take ? res_i.tile : evicted_tile_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_busy_q <= 1'b0;
      div_res_q  <= 1'b0;
      div_quot_q <= '0;
      div_rem_q  <= '0;
      div_left_q <= '0;
    end else if (div_start) begin
      div_busy_q <= 1'b1;
      div_res_q  <= div_start_res;
      div_quot_q <= QUOT_W'(div_tile);
      div_rem_q  <= REM_W'(div_tile >> QUOT_W);
      div_left_q <= DIV_CNT_W'(DIV_STEPS);
    end else if (div_busy_q) begin
      if (div_left_q == '0) begin
        div_busy_q <= 1'b0;
      end else begin
        div_left_q <= div_left_q - 1'b1;
        div_rem_q  <= div_rem_lo;
        div_quot_q <= {div_quot_q[QUOT_W-3:0], div_bit_hi, div_bit_lo};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stored bits of the candidates
  // ---------------------------------------------------------------------------
  // On a later flush each candidate's bitmap word is read on its own once the
  // previous render has completed, because its stored-bit writes are then
  // acknowledged. Reads return in order on one ID, and each carries its tile.
  logic                              later_q;
  logic                              pre_barrier;
  logic                              sb_want_q;
  logic                              rs_want_q;
  logic                              pre_ar_valid_q;
  axi_ax_t                           pre_ar_q;
  logic                              pre_issue;
  logic                              pre_issue_rs;
  logic                              pre_track_ready;
  logic                              pre_track_valid;
  logic    [         TILE_IDX_W-1:0] pre_track_tile;
  logic    [$clog2(PRE_DEPTH+1)-1:0] pre_track_count;
  logic                              pre_r_valid;
  logic                              pre_r_bit;
  logic    [             ADDR_W-1:0] pre_base;
  logic    [         TILE_IDX_W-1:0] pre_tile;
  logic                              pre_idle;

  // A render may start in the clock of the issue, and the read must then wait
  // for that render to end like any other
  assign pre_barrier = !render_busy_i && !render_start_i;
  assign pre_issue_rs = rs_want_q;
  assign pre_tile = pre_issue_rs ? rs_tile_q : sb_tile_q;
  assign pre_base = ctx_cfg_i[first_ctx_q].bitmap_base;
  assign pre_issue    = (rs_want_q || sb_want_q) && pre_barrier && pre_track_ready
                     && (!pre_ar_valid_q || ar_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_ar_valid_q <= 1'b0;
      pre_ar_q       <= '0;
    end else if (pre_issue) begin
      pre_ar_valid_q <= 1'b1;
      pre_ar_q.id    <= axi_id(CLS_BITMAP, SUB_BITMAP);
      pre_ar_q.addr  <= pre_base + ADDR_W'({pre_tile[TILE_IDX_W-1:BM_BIT_W], 4'd0});
      pre_ar_q.len   <= 8'd0;
      pre_ar_q.size  <= 3'($clog2(HP_DATA_W / 8));
    end else if (ar_ready_i) begin
      pre_ar_valid_q <= 1'b0;
    end
  end

  tpz_fifo #(
      .WIDTH(TILE_IDX_W),
      .DEPTH(PRE_DEPTH)
  ) u_pre_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pre_issue),
      .in_ready_o (pre_track_ready),
      .in_data_i  (pre_tile),
      .out_valid_o(pre_track_valid),
      .out_ready_i(pre_r_valid),
      .out_data_o (pre_track_tile),
      .count_o    (pre_track_count)
  );

  assign pre_r_valid = r_valid_i && pre_track_valid;
  assign pre_r_bit   = r_i.data[pre_track_tile[BM_BIT_W-1:0]];
  assign pre_idle    = !pre_track_valid && !pre_ar_valid_q;

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  logic                    first_known;
  logic                    first_go;
  logic                    first_lookup;
  logic                    first_chosen;
  logic                    first_bit;
  logic [  TILE_IDX_W-1:0] first_tile;
  logic [TILE_COORD_W-1:0] first_x;
  logic [TILE_COORD_W-1:0] first_y;
  logic                    first_ready;
  logic                    flush_done;

  // Next state of the lookup and the choice
  first_e                    first_d;
  logic   [       SEQ_W-1:0] first_seq_d;
  logic   [       CTX_W-1:0] first_ctx_d;
  logic   [  TILE_COORD_W:0] tiles_x_d;
  logic                      later_d;
  logic                      sb_valid_d;
  logic   [  TILE_IDX_W-1:0] sb_tile_d;
  logic                      sb_split_d;
  logic   [TILE_COORD_W-1:0] sb_x_d;
  logic   [TILE_COORD_W-1:0] sb_y_d;
  logic                      sb_known_d;
  logic                      sb_bit_d;
  logic                      sb_want_d;
  logic                      rs_valid_d;
  logic   [  TILE_IDX_W-1:0] rs_tile_d;
  logic                      rs_split_d;
  logic                      rs_known_d;
  logic                      rs_bit_d;
  logic                      rs_want_d;
  logic                      first_chosen_d;
  logic   [  TILE_IDX_W-1:0] first_tile_d;
  logic   [TILE_COORD_W-1:0] first_x_d;
  logic   [TILE_COORD_W-1:0] first_y_d;
  logic                      first_ready_d;
  logic                      flush_done_d;

  always_comb begin
    first_d        = first_q;
    first_seq_d    = first_seq_q;
    first_ctx_d    = first_ctx_q;
    tiles_x_d      = tiles_x_q;
    later_d        = later_q;
    sb_valid_d     = sb_valid_q;
    sb_tile_d      = sb_tile_q;
    sb_split_d     = sb_split_q;
    sb_x_d         = sb_x_q;
    sb_y_d         = sb_y_q;
    sb_known_d     = sb_known_q;
    sb_bit_d       = sb_bit_q;
    sb_want_d      = sb_want_q;
    rs_valid_d     = rs_valid_q;
    rs_tile_d      = rs_tile_q;
    rs_split_d     = rs_split_q;
    rs_known_d     = rs_known_q;
    rs_bit_d       = rs_bit_q;
    rs_want_d      = rs_want_q;
    first_chosen_d = first_chosen;
    first_tile_d   = first_tile;
    first_x_d      = first_x;
    first_y_d      = first_y;
    first_ready_d  = first_ready;
    flush_done_d   = flush_done;

    // The choice is held until the render starts with it or the tail
    // flush ends, so a back end that drains after the choice still lets
    // the tile start ahead
    if (render_start_i || tail_flush_done_i || fence_flush_i || aborted_i[first_ctx_q]) begin
      first_chosen_d = 1'b0;
    end
    if (first_ready_i) begin
      first_ready_d = 1'b1;
    end
    if (tail_flush_done_i) begin
      flush_done_d = 1'b1;
    end

    // Split results
    if (div_busy_q && (div_left_q == '0) && !div_start) begin
      if (div_res_q) begin
        rs_split_d = 1'b1;
      end else begin
        sb_split_d = 1'b1;
        sb_x_d = TILE_COORD_W'(div_rem_q);
        sb_y_d = TILE_COORD_W'(div_quot_q);
      end
    end

    // Stored bits, matched by tile
    if (pre_issue) begin
      if (pre_issue_rs) begin
        rs_want_d = 1'b0;
      end else begin
        sb_want_d = 1'b0;
      end
    end
    if (pre_r_valid) begin
      if (sb_valid_q && (pre_track_tile == sb_tile_q)) begin
        sb_known_d = 1'b1;
        sb_bit_d = pre_r_bit;
      end
      if (rs_valid_q && (pre_track_tile == rs_tile_q)) begin
        rs_known_d = 1'b1;
        rs_bit_d = pre_r_bit;
      end
    end

    case (first_q)
      FT_IDLE: begin
        if (fence_flush_i) begin
          first_seq_d = fence_seq_i[bin_ctx_i];
          first_ctx_d = bin_ctx_i;
          tiles_x_d = ctx_part_i[bin_ctx_i].tiles_x;
          later_d = flushed_i[bin_ctx_i];
          sb_valid_d = 1'b0;
          rs_valid_d = 1'b0;
          sb_want_d = 1'b0;
          rs_want_d = 1'b0;
          first_ready_d = 1'b0;
          flush_done_d = 1'b0;
          first_d = FT_LOOKUP;
          if (standby_now) begin
            sb_valid_d = 1'b1;
            sb_tile_d = evicted_tile_i;
            sb_split_d = 1'b0;
            sb_known_d = !flushed_i[bin_ctx_i];
            sb_bit_d = 1'b0;
            sb_want_d = flushed_i[bin_ctx_i];
            first_tile_d = evicted_tile_i;
            first_d = FT_CHOSEN;
          end
        end
      end

      FT_LOOKUP: begin
        // The standby register may still move while the pipeline empties
        if (standby_change && !res_take) begin
          sb_valid_d = 1'b1;
          sb_tile_d = evicted_tile_i;
          sb_split_d = 1'b0;
          sb_known_d = !later_q;
          sb_bit_d = 1'b0;
          sb_want_d = later_q;
        end
        if (res_take) begin
          rs_valid_d = 1'b1;
          rs_tile_d = res_i.tile;
          rs_split_d = 1'b0;
          rs_known_d = !later_q;
          rs_bit_d = 1'b0;
          rs_want_d = later_q;
          sb_want_d = 1'b0;
          first_tile_d = res_i.tile;
          first_d = FT_CHOSEN;
        end else if (res_none) begin
          first_tile_d = sb_tile_q;
          first_d = sb_valid_q ? FT_CHOSEN : FT_IDLE;
        end
      end

      // Wait for the split of the chosen tile
      FT_CHOSEN: begin
        if (rs_valid_q && rs_split_q) begin
          first_x_d = TILE_COORD_W'(div_rem_q);
          first_y_d = TILE_COORD_W'(div_quot_q);
          first_chosen_d = 1'b1;
          first_d = FT_IDLE;
        end else if (!rs_valid_q && sb_split_q) begin
          first_x_d = sb_x_q;
          first_y_d = sb_y_q;
          first_chosen_d = 1'b1;
          first_d = FT_IDLE;
        end
      end

      default: first_d = FT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q      <= FT_IDLE;
      first_seq_q  <= '0;
      first_ctx_q  <= '0;
      tiles_x_q    <= '0;
      later_q      <= 1'b0;
      sb_valid_q   <= 1'b0;
      sb_tile_q    <= '0;
      sb_split_q   <= 1'b0;
      sb_x_q       <= '0;
      sb_y_q       <= '0;
      sb_known_q   <= 1'b0;
      sb_bit_q     <= 1'b0;
      sb_want_q    <= 1'b0;
      rs_valid_q   <= 1'b0;
      rs_tile_q    <= '0;
      rs_split_q   <= 1'b0;
      rs_known_q   <= 1'b0;
      rs_bit_q     <= 1'b0;
      rs_want_q    <= 1'b0;
      first_chosen <= 1'b0;
      first_tile   <= '0;
      first_x      <= '0;
      first_y      <= '0;
      first_ready  <= 1'b0;
      flush_done   <= 1'b0;
    end else begin
      first_q      <= first_d;
      first_seq_q  <= first_seq_d;
      first_ctx_q  <= first_ctx_d;
      tiles_x_q    <= tiles_x_d;
      later_q      <= later_d;
      sb_valid_q   <= sb_valid_d;
      sb_tile_q    <= sb_tile_d;
      sb_split_q   <= sb_split_d;
      sb_x_q       <= sb_x_d;
      sb_y_q       <= sb_y_d;
      sb_known_q   <= sb_known_d;
      sb_bit_q     <= sb_bit_d;
      sb_want_q    <= sb_want_d;
      rs_valid_q   <= rs_valid_d;
      rs_tile_q    <= rs_tile_d;
      rs_split_q   <= rs_split_d;
      rs_known_q   <= rs_known_d;
      rs_bit_q     <= rs_bit_d;
      rs_want_q    <= rs_want_d;
      first_chosen <= first_chosen_d;
      first_tile   <= first_tile_d;
      first_x      <= first_x_d;
      first_y      <= first_y_d;
      first_ready  <= first_ready_d;
      flush_done   <= flush_done_d;
    end
  end

  assign first_known = rs_valid_q ? rs_known_q : sb_known_q;
  assign first_bit = rs_valid_q ? rs_bit_q : sb_bit_q;

  // A reload waits for its own store record in the load and store unit
  assign first_go = first_chosen && first_known && !fence_flush_i && !aborted_i[first_ctx_q]
                 && !render_busy_i && pre_idle
                 && lr_idle_i && order_idle_i && ldst_idle_i;
  assign first_lookup = (first_q != FT_IDLE) || fence_flush_i;

  // ---------------------------------------------------------------------------
  // Bitmap read errors
  // ---------------------------------------------------------------------------
  err_report_t pre_err;

  always_comb begin
    pre_err      = '0;
    pre_err.code = ERR_BUS;
    pre_err.cls  = CLS_BITMAP;
    pre_err.ctx  = first_ctx_q;
    pre_err.addr = pre_base + ADDR_W'({pre_track_tile[TILE_IDX_W-1:BM_BIT_W], 4'd0});
    if (pre_r_valid && (r_i.resp inside {RESP_SLVERR, RESP_DECERR})) begin
      pre_err.valid = 1'b1;
      pre_err.resp  = r_i.resp;
    end
  end

  // Outputs
  assign chosen_o      = first_chosen;
  assign known_o       = first_known;
  assign go_o          = first_go;
  assign lookup_o      = first_lookup;
  assign bit_o         = first_bit;
  assign tile_o        = first_tile;
  assign x_o           = first_x;
  assign y_o           = first_y;
  assign ready_o       = first_ready;
  assign flush_done_o  = flush_done;
  assign idle_o        = pre_idle;
  assign ar_valid_o    = pre_ar_valid_q;
  assign ar_o          = pre_ar_q;
  assign track_valid_o = pre_track_valid;
  assign err_o         = pre_err;

  logic unused_inputs;
  assign unused_inputs = ^{r_i.id, r_i.last, pre_track_count, div_quot_q[QUOT_W-1:TILE_COORD_W],
                           div_rem_q[REM_W-1:TILE_COORD_W]};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_first_one_flush, fence_flush_i |-> (first_q == FT_IDLE))
  `TPZ_ASSERT(a_first_in_frame, first_chosen |-> ((TILE_COORD_W + 1)'(first_x) < tiles_x_q))
  `TPZ_ASSERT(a_first_pre_no_render, pre_track_valid |-> !render_busy_i)
  `TPZ_ASSERT(a_first_pre_single, pre_r_valid |-> r_i.last)
  // The pipeline is empty before the lookup ends, so no eviction moves the
  // standby register in the clock the lookup ends
  `TPZ_ASSERT(a_first_standby_settled, res_none |-> !standby_change)
  // A standby tile chosen at the fence is never listed by a lookup
  `TPZ_ASSERT(a_first_standby_alone, standby_now |-> !res_start_o && first_wait_o)
  `TPZ_ASSERT(a_first_standby_kept, (first_q == FT_CHOSEN) && !rs_valid_q |-> sb_valid_q)
  `TPZ_ASSERT(a_first_ready_flush, first_ready_i |-> !flush_done)
  `TPZ_ASSERT(a_first_stable, first_chosen |-> (first_q == FT_IDLE))
  `TPZ_ASSERT(a_first_split_exact, first_chosen |-> (TILE_IDX_W'(first_y) * TILE_IDX_W'(tiles_x_q)
                                                   + TILE_IDX_W'(first_x)) == first_tile)

endmodule
