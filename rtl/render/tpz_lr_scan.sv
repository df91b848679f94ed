// =============================================================================
// tpz_lr_scan.sv : tile-table scan for the list reader
// =============================================================================
`include "tpz_assert.svh"

module tpz_lr_scan
  import tpz_pkg::*;
  import tpz_lr_pkg::*;
  import tpz_bin_pkg::FLUSH_GROUP_LINES;
  import tpz_bin_pkg::FLUSH_STORE_MAX;
  import tpz_bin_pkg::FLUSH_GROUPS;
  import tpz_bin_pkg::FLUSH_GROUP_W;
  import tpz_bin_pkg::lw_flush_group_t;
  import tpz_bin_pkg::lw_flush_prog_t;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  ctx_cfg_t        [NUM_CTX-1:0] ctx_cfg_i,
    input  partition_t      [NUM_CTX-1:0] ctx_part_i,
    // Command
    input  logic                          scan_valid_i,
    output logic                          scan_ready_o,
    input  scan_cmd_t                     scan_i,
    input  logic                          open_i,
    input  logic                          stop_i,
    // Fence flush progress
    input  logic                          flush_start_i,
    input  lw_flush_group_t               flush_group_i,
    input  lw_flush_prog_t                flush_prog_i,
    output logic            [  CTX_W-1:0] ctx_o,
    output logic                          partial_o,
    output logic            [  SEQ_W-1:0] fence_seq_o,
    output logic                          busy_o,
    output logic                          done_o,
    // Visited tiles
    output logic                          found_valid_o,
    input  logic                          found_ready_i,
    output tile_found_t                   found_o,
    output logic                          list_valid_o,
    input  logic                          list_ready_i,
    output lr_list_t                      list_o,
    // Table reads
    output logic                          ar_valid_o,
    input  logic                          ar_ready_i,
    output axi_ax_t                       ar_o,
    input  logic                          r_valid_i,
    input  axi_hp_r_t                     r_i,
    output err_report_t                   err_o
);

  localparam int unsigned CNT_W = $clog2(LR_FOUND_DEPTH + 1);
  localparam int unsigned POS_W = $clog2(FLUSH_GROUP_LINES);
  localparam int unsigned STORE_W = $clog2(FLUSH_STORE_MAX);
  localparam int unsigned STEP_W = POS_W + 1;

  typedef struct packed {
    logic [TILE_IDX_W-1:0]   tile;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [ADDR_W-1:0]       addr;
  } pending_t;

  typedef struct packed {
    tile_found_t found;
    lr_list_t    list;
  } visit_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCAN,
    ST_FINISH
  } state_e;

  // ---------------------------------------------------------------------------
  // Command registers
  // ---------------------------------------------------------------------------
  state_e state_d, state_q;
  logic [     CTX_W-1:0] ctx_q;
  logic                  partial_q;
  logic [     SEQ_W-1:0] fence_q;
  logic [   EPOCH_W-1:0] epoch_q;
  logic                  first_q;
  logic                  skip_valid_q;
  logic [TILE_IDX_W-1:0] skip_tile_q;
  logic issuing_d, issuing_q;
  logic [TILE_COORD_W-1:0] next_x_d, next_x_q;
  logic [TILE_COORD_W-1:0] next_y_d, next_y_q;
  logic [TILE_IDX_W-1:0] next_tile_d, next_tile_q;
  logic [      ADDR_W-1:0] table_base_q;
  logic [      ADDR_W-1:0] next_addr;
  logic [TILE_COORD_W-1:0] last_x;
  logic [TILE_COORD_W-1:0] last_y;
  logic [TILE_COORD_W-1:0] last_x_q;
  logic [TILE_COORD_W-1:0] last_y_q;
  logic                    last_tile;
  logic                    scan_take;

  // The last tile coordinates are taken with the command, as the table base
  // is, because the context's partition holds for the whole scan. Counts run
  // to 2048, so the last index still fits the coordinate width.
  assign last_x       = last_x_q;
  assign last_y       = last_y_q;
  assign last_tile    = (next_x_q == last_x) && (next_y_q == last_y);

  // The entry address is formed from registers, to keep the adder off the
  // scan command input, which arrives late in the clock
  assign next_addr    = table_base_q + (ADDR_W'(next_tile_q) << $clog2(TABLE_ENTRY_BYTES));

  assign scan_ready_o = (state_q == ST_IDLE);
  assign ctx_o        = ctx_q;
  assign partial_o    = partial_q;
  assign fence_seq_o  = fence_q;

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // Every table read owns a place in both output FIFOs from issue, so the read
  // channel is never held up by a full FIFO.
  logic                 pend_push;
  logic                 pend_pop;
  logic                 pend_valid;
  logic                 pend_ready;
  pending_t             pend_in;
  pending_t             pend_out;
  logic     [CNT_W-1:0] pend_count;
  logic     [CNT_W-1:0] found_count;
  logic     [CNT_W-1:0] list_count;
  logic                 hold_valid_q;
  logic     [  CNT_W:0] found_used;
  logic     [  CNT_W:0] list_used;
  logic                 credit_ok;

  assign found_used = (CNT_W + 1)'(pend_count) + (CNT_W + 1)'(found_count) + (CNT_W + 1)'(hold_valid_q);
  assign list_used  = (CNT_W + 1)'(pend_count) + (CNT_W + 1)'(list_count) + (CNT_W + 1)'(hold_valid_q);
  assign credit_ok  = (found_used < (CNT_W + 1)'(LR_FOUND_DEPTH))
                   && (list_used < (CNT_W + 1)'(LR_FOUND_DEPTH));

  // ---------------------------------------------------------------------------
  // Filled masks of the store lines
  // ---------------------------------------------------------------------------
  // The masks of the latest fence flush are kept by group, and a group counts
  // only once it has been received for the context of the scan.
  logic [      FLUSH_GROUP_W:0] groups_q;
  logic [            CTX_W-1:0] mask_ctx_q;
  logic [    FLUSH_GROUP_W-1:0] cur_group;
  logic                         cur_store;
  logic                         mask_range;
  logic                         mask_known;
  logic                         mask_need;
  logic                         mask_rd;
  logic                         mask_rd_q;
  logic [    FLUSH_GROUP_W-1:0] mask_rd_group_q;
  logic                         mw_valid_q;
  logic [    FLUSH_GROUP_W-1:0] mw_group_q;
  logic [FLUSH_GROUP_LINES-1:0] mw_q;
  logic [FLUSH_GROUP_LINES-1:0] mask_rd_data;
  logic [            POS_W-1:0] cur_pos;
  logic                         cur_filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_q   <= '0;
      mask_ctx_q <= '0;
    end else if (flush_start_i) begin
      groups_q <= '0;
    end else if (flush_group_i.valid) begin
      groups_q   <= (FLUSH_GROUP_W + 1)'(flush_group_i.group) + 1'b1;
      mask_ctx_q <= flush_group_i.ctx;
    end
  end

  tpz_ram_1r1w #(
      .WIDTH(FLUSH_GROUP_LINES),
      .DEPTH(FLUSH_GROUPS)
  ) u_masks (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (mask_rd),
      .rd_addr_i(cur_group),
      .rd_data_o(mask_rd_data),
      .wr_en_i  (flush_group_i.valid),
      .wr_addr_i(flush_group_i.group),
      .wr_data_i(flush_group_i.filled),
      .wr_mask_i({FLUSH_GROUP_LINES{1'b1}})
  );

  assign cur_group = next_tile_q[POS_W+:FLUSH_GROUP_W];
  assign cur_pos = next_tile_q[POS_W-1:0];
  assign cur_store = (next_tile_q[TILE_IDX_W-1:STORE_W] == '0);
  assign mask_range = partial_q && !first_q && cur_store && (mask_ctx_q == ctx_q)
                   && ((FLUSH_GROUP_W + 1)'(cur_group) < groups_q);
  assign mask_known = mask_range && mw_valid_q && (mw_group_q == cur_group);
  assign mask_need = mask_range && !mask_known;
  assign mask_rd = (state_q == ST_SCAN) && issuing_q && mask_need && !mask_rd_q;
  assign cur_filled = mw_q[cur_pos];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_rd_q       <= 1'b0;
      mask_rd_group_q <= '0;
      mw_valid_q      <= 1'b0;
      mw_group_q      <= '0;
      mw_q            <= '0;
    end else begin
      mask_rd_q <= mask_rd;
      if (mask_rd) begin
        mask_rd_group_q <= cur_group;
      end
      if (flush_start_i || scan_take) begin
        mw_valid_q <= 1'b0;
      end else if (mask_rd_q) begin
        mw_valid_q <= 1'b1;
        mw_group_q <= mask_rd_group_q;
        mw_q       <= mask_rd_data;
      end
    end
  end

  // Passing empty store tiles
  // The step runs to the next filled line, and stops at the end of the group
  // or of the tile row, so x and y only ever step forward.
  logic [FLUSH_GROUP_LINES-1:0] mask_ahead;
  logic [FLUSH_GROUP_LINES-1:0] mask_from;
  logic [           STEP_W-1:0] set_dist;
  logic [           STEP_W-1:0] next_set;
  logic [       TILE_COORD_W:0] row_left;
  logic                         step_row_end;
  logic [       TILE_COORD_W:0] step_len;
  logic [ TILE_IDX_W-POS_W-1:0] group_next;
  logic [       TILE_IDX_W-1:0] tile_set_step;
  logic [       TILE_IDX_W-1:0] tile_row_step;
  logic                         pass_empty;

  // Two encoders run side by side. The first sees the mask shifted down to
  // the current line and gives the distance, and the second gives the line
  // itself, which is the low part of the next tile index. Neither is
  // followed by an adder.
  always_comb begin
    mask_ahead = mw_q >> cur_pos;
    set_dist   = STEP_W'(FLUSH_GROUP_LINES) - STEP_W'(cur_pos);
    for (int i = FLUSH_GROUP_LINES - 1; i >= 0; i--) begin
      if (mask_ahead[i]) begin
        set_dist = STEP_W'(i);
      end
    end
  end

  always_comb begin
    mask_from = mw_q & ({FLUSH_GROUP_LINES{1'b1}} << cur_pos);
    next_set  = STEP_W'(FLUSH_GROUP_LINES);
    for (int i = FLUSH_GROUP_LINES - 1; i >= 0; i--) begin
      if (mask_from[i]) begin
        next_set = STEP_W'(i);
      end
    end
  end

  // Tile advances
  assign row_left = (TILE_COORD_W + 1)'(last_x) - (TILE_COORD_W + 1)'(next_x_q) + 1'b1;
  assign step_len = (TILE_COORD_W + 1)'(set_dist);
  assign step_row_end = (step_len >= row_left);
  assign group_next = next_tile_q[TILE_IDX_W-1:POS_W] + 1'b1;
  assign tile_set_step = next_set[POS_W] ? {group_next, POS_W'(0)}
                                         : {next_tile_q[TILE_IDX_W-1:POS_W], next_set[POS_W-1:0]};
  assign tile_row_step = next_tile_q + TILE_IDX_W'(row_left);
  assign pass_empty = (state_q == ST_SCAN) && issuing_q && mask_known && !cur_filled;

  // Ready tiles
  // A tile's entry is read only once the flush has written it and has the
  // response, so a read never returns a state older than the tile's last
  // entries.
  logic tile_ready;
  logic issue_ok;
  logic stop_now;

  assign tile_ready = open_i || !partial_q || first_q
                   || ((flush_prog_i.ctx == ctx_q)
                       && (next_tile_q < TILE_IDX_W'(flush_prog_i.lines)));
  assign issue_ok = tile_ready && !mask_need && !(mask_known && !cur_filled);
  assign stop_now   = (state_q == ST_SCAN) && issuing_q && stop_i && !tile_ready && !mask_need
                   && !(mask_known && !cur_filled);

  // ---------------------------------------------------------------------------
  // Table read issue
  // ---------------------------------------------------------------------------
  // Only the first 16 bytes of an entry are read; they hold the epoch, head,
  // tail, first sequence number and tail offset.
  always_comb begin
    ar_o      = '0;
    ar_o.id   = axi_id(CLS_LIST_READ, SUB_TABLE);
    ar_o.addr = next_addr;
    ar_o.len  = 8'd0;
    ar_o.size = 3'($clog2(HP_DATA_W / 8));
  end

  assign ar_valid_o = (state_q == ST_SCAN) && issuing_q && issue_ok && credit_ok && pend_ready;
  assign pend_push  = ar_valid_o && ar_ready_i;

  always_comb begin
    pend_in.tile   = next_tile_q;
    pend_in.tile_x = next_x_q;
    pend_in.tile_y = next_y_q;
    pend_in.addr   = next_addr;
  end

  tpz_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(LR_TABLE_READS)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pend_push),
      .in_ready_o (pend_ready),
      .in_data_i  (pend_in),
      .out_valid_o(pend_valid),
      .out_ready_i(pend_pop),
      .out_data_o (pend_out),
      .count_o    (pend_count)
  );

  // ---------------------------------------------------------------------------
  // Entry check
  // ---------------------------------------------------------------------------
  logic                 rsp_error;
  logic   [EPOCH_W-1:0] rsp_epoch;
  logic   [       31:0] rsp_head;
  logic   [       31:0] rsp_tail;
  logic   [  SEQ_W-1:0] rsp_first_seq;
  logic   [        7:0] rsp_tail_offset;
  logic                 rsp_match;
  logic                 rsp_visit;
  visit_t               rsp_visit_data;

  assign pend_pop        = r_valid_i;
  assign rsp_error       = (r_i.resp == RESP_SLVERR) || (r_i.resp == RESP_DECERR);
  assign rsp_epoch       = r_i.data[31:0];
  assign rsp_head        = r_i.data[63:32];
  assign rsp_tail        = r_i.data[95:64];
  assign rsp_first_seq   = r_i.data[119:96];
  assign rsp_tail_offset = r_i.data[127:120];
  assign rsp_match       = !rsp_error && (rsp_epoch == epoch_q);
  // The tile started ahead of the scan is visited on its own command, and the
  // scan that follows passes over it
  always_comb begin
    if (first_q) begin
      rsp_visit = 1'b1;
    end else if (skip_valid_q && (pend_out.tile == skip_tile_q)) begin
      rsp_visit = 1'b0;
    end else begin
      rsp_visit = partial_q ? (rsp_match && (rsp_first_seq < fence_q)) : 1'b1;
    end
  end

  always_comb begin
    rsp_visit_data                  = '0;
    rsp_visit_data.found.tile       = pend_out.tile;
    rsp_visit_data.found.tile_x     = pend_out.tile_x;
    rsp_visit_data.found.tile_y     = pend_out.tile_y;
    rsp_visit_data.found.has_list   = rsp_match;
    rsp_visit_data.list.tile_x      = pend_out.tile_x;
    rsp_visit_data.list.tile_y      = pend_out.tile_y;
    rsp_visit_data.list.has_list    = rsp_match;
    rsp_visit_data.list.head        = rsp_head;
    rsp_visit_data.list.tail        = rsp_tail;
    rsp_visit_data.list.tail_offset = rsp_tail_offset;
  end

  // ---------------------------------------------------------------------------
  // Last-tile hold
  // ---------------------------------------------------------------------------
  // The newest visited tile waits here until the next one arrives or the scan
  // ends, so that the final tile can carry last.
  visit_t hold_q;
  logic   out_push;
  visit_t out_data;
  logic   pend_empty;
  logic   flush_hold;
  logic   found_ready_int;
  logic   list_ready_int;

  assign pend_empty = (pend_count == '0);
  assign flush_hold = (state_q == ST_SCAN) && !issuing_q && pend_empty && hold_valid_q;

  always_comb begin
    out_push = 1'b0;
    out_data = hold_q;
    if (r_valid_i && rsp_visit && hold_valid_q) begin
      out_push = 1'b1;
    end else if (flush_hold) begin
      out_push            = 1'b1;
      out_data.found.last = !first_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (r_valid_i && rsp_visit) begin
      hold_valid_q <= 1'b1;
    end else if (flush_hold) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && rsp_visit) begin
      hold_q <= rsp_visit_data;
    end
  end

  tpz_fifo #(
      .WIDTH($bits(tile_found_t)),
      .DEPTH(LR_FOUND_DEPTH)
  ) u_found_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (found_ready_int),
      .in_data_i  (out_data.found),
      .out_valid_o(found_valid_o),
      .out_ready_i(found_ready_i),
      .out_data_o (found_o),
      .count_o    (found_count)
  );

  tpz_fifo #(
      .WIDTH($bits(lr_list_t)),
      .DEPTH(LR_FOUND_DEPTH)
  ) u_list_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (list_ready_int),
      .in_data_i  (out_data.list),
      .out_valid_o(list_valid_o),
      .out_ready_i(list_ready_i),
      .out_data_o (list_o),
      .count_o    (list_count)
  );

  // ---------------------------------------------------------------------------
  // Scan state
  // ---------------------------------------------------------------------------
  assign scan_take = scan_valid_i && scan_ready_o;

  always_comb begin
    state_d = state_q;
    done_o  = 1'b0;
    case (state_q)
      ST_IDLE: begin
        if (scan_take) begin
          state_d = ST_SCAN;
        end
      end
      ST_SCAN: begin
        if (!issuing_q && pend_empty && !hold_valid_q) begin
          state_d = ST_FINISH;
        end
      end
      ST_FINISH: begin
        if (found_count == '0) begin
          state_d = ST_IDLE;
          done_o  = !first_q;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  // Walk position
  always_comb begin
    issuing_d   = issuing_q;
    next_x_d    = next_x_q;
    next_y_d    = next_y_q;
    next_tile_d = next_tile_q;
    if (scan_take) begin
      issuing_d = 1'b1;
      if (scan_i.first_valid) begin
        next_x_d    = scan_i.first_x;
        next_y_d    = scan_i.first_y;
        next_tile_d = scan_i.first_tile;
      end else begin
        next_x_d    = '0;
        next_y_d    = '0;
        next_tile_d = '0;
      end
    end else if (pend_push) begin
      next_tile_d = next_tile_q + 1'b1;
      if (last_tile || first_q) begin
        issuing_d = 1'b0;
      end else if (next_x_q == last_x) begin
        next_x_d = '0;
        next_y_d = next_y_q + 1'b1;
      end else begin
        next_x_d = next_x_q + 1'b1;
      end
    end else if (pass_empty) begin
      next_tile_d = step_row_end ? tile_row_step : tile_set_step;
      if (step_row_end && (next_y_q == last_y)) begin
        issuing_d = 1'b0;
      end else if (step_row_end) begin
        next_x_d = '0;
        next_y_d = next_y_q + 1'b1;
      end else begin
        next_x_d = next_x_q + TILE_COORD_W'(step_len);
      end
    end else if (stop_now) begin
      issuing_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      issuing_q    <= 1'b0;
      ctx_q        <= '0;
      partial_q    <= 1'b0;
      fence_q      <= '0;
      epoch_q      <= '0;
      first_q      <= 1'b0;
      skip_valid_q <= 1'b0;
      skip_tile_q  <= '0;
      next_x_q     <= '0;
      next_y_q     <= '0;
      next_tile_q  <= '0;
      table_base_q <= '0;
      last_x_q     <= '0;
      last_y_q     <= '0;
    end else begin
      state_q     <= state_d;
      issuing_q   <= issuing_d;
      next_x_q    <= next_x_d;
      next_y_q    <= next_y_d;
      next_tile_q <= next_tile_d;
      if (scan_take) begin
        ctx_q        <= scan_i.ctx;
        partial_q    <= scan_i.partial;
        fence_q      <= scan_i.fence_seq;
        epoch_q      <= scan_i.epoch;
        first_q      <= scan_i.first_valid;
        skip_valid_q <= scan_i.skip_valid;
        skip_tile_q  <= scan_i.skip_tile;
        table_base_q <= ctx_cfg_i[scan_i.ctx].table_base;
        last_x_q     <= TILE_COORD_W'(ctx_part_i[scan_i.ctx].tiles_x - 1'b1);
        last_y_q     <= TILE_COORD_W'(ctx_part_i[scan_i.ctx].tiles_y - 1'b1);
      end
    end
  end

  assign busy_o = (state_q != ST_IDLE) || list_valid_o;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  always_comb begin
    err_o       = '0;
    err_o.valid = r_valid_i && rsp_error;
    err_o.code  = ERR_BUS;
    err_o.cls   = CLS_LIST_READ;
    err_o.resp  = r_i.resp;
    err_o.ctx   = ctx_q;
    err_o.addr  = pend_out.addr;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic unused_inputs;
  assign unused_inputs = ^{ctx_cfg_i, ctx_part_i, r_i.id, r_i.last};

  // Groups arrive in order from group 0, one per flush
  `TPZ_ASSERT(
      a_scan_group_order,
      flush_group_i.valid && !flush_start_i |-> (flush_group_i.group == '0) || ((FLUSH_GROUP_W + 1)'(flush_group_i.group) == groups_q))
  `TPZ_ASSERT(a_scan_group_not_at_start, flush_start_i |-> !flush_group_i.valid)
  `TPZ_ASSERT(
      a_scan_part_held,
      state_q != ST_IDLE |-> last_x_q == TILE_COORD_W'(ctx_part_i[ctx_q].tiles_x - 1'b1) && last_y_q == TILE_COORD_W'(ctx_part_i[ctx_q].tiles_y - 1'b1))
  `TPZ_ASSERT(a_scan_step_forward, pass_empty |-> (step_len != '0) && (row_left != '0))
  `TPZ_ASSERT(a_scan_set_step, tile_set_step == next_tile_q + TILE_IDX_W'(step_len))
  `TPZ_ASSERT(a_scan_ready_kept, ar_valid_o && !ar_ready_i |=> ar_valid_o)

  `TPZ_ASSERT(a_scan_rsp_expected, r_valid_i |-> pend_valid)
  `TPZ_ASSERT(a_scan_rsp_single, r_valid_i |-> r_i.last)
  `TPZ_ASSERT(a_scan_found_room, out_push |-> found_ready_int && list_ready_int)
  `TPZ_ASSERT(a_scan_first_partial, scan_take && scan_i.first_valid |-> scan_i.partial)
  `TPZ_ASSERT(a_scan_first_alone, scan_take |-> !(scan_i.first_valid && scan_i.skip_valid))
  `TPZ_ASSERT(a_scan_first_one_read, pend_push && first_q |=> !issuing_q)
  `TPZ_ASSERT(a_scan_first_no_last, out_push && first_q |-> !out_data.found.last)
  `TPZ_ASSERT(a_scan_no_cmd_busy, scan_valid_i && (state_q != ST_IDLE) |-> !scan_take)
  `TPZ_ASSERT_HANDSHAKE(a_scan_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `TPZ_ASSERT_HANDSHAKE(a_scan_found_hs, found_valid_o, found_ready_i, found_o)
  `TPZ_ASSERT_KNOWN(a_scan_found_known, found_o, found_valid_o)

endmodule
