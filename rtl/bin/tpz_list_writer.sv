// =============================================================================
// tpz_list_writer.sv : tail store and cache, chunks and table writes
// =============================================================================
`include "tpz_assert.svh"

module tpz_list_writer
  import tpz_pkg::*;
  import tpz_lw_pkg::*;
  import tpz_bin_pkg::FLUSH_GROUP_LINES;
  import tpz_bin_pkg::FLUSH_GROUP_W;
  import tpz_bin_pkg::FLUSH_LINE_W;
  import tpz_bin_pkg::FLUSH_STORE_MAX;
  import tpz_bin_pkg::lw_flush_group_t;
  import tpz_bin_pkg::lw_flush_prog_t;
#(
    parameter int unsigned STORE_LINES = LW_STORE_LINES,
    localparam int unsigned STORE_W = $clog2(STORE_LINES),
    localparam int unsigned LINES = STORE_LINES + LW_CACHE_LINES
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  heap_cfg_t                                 heap_cfg_i,
    input  ctx_cfg_t       [NUM_CTX-1:0]              ctx_cfg_i,
    input  partition_t     [NUM_CTX-1:0]              ctx_part_i,
    input  logic           [NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,
    // Entries from the walker
    input  logic                                      entry_valid_i,
    output logic                                      entry_ready_o,
    input  bin_entry_t                                entry_i,
    output logic                                      commit_o,
    output logic                                      eop_done_o,
    // Sequencer control
    input  logic                                      flush_i,
    input  logic                                      epoch_change_i,
    input  logic                                      tail_flush_i,
    input  logic                                      first_line_i,
    input  logic                                      first_wait_i,
    input  logic           [NUM_CTX-1:0]              resume_i,
    output logic                                      tail_flush_done_o,
    output logic                                      first_ready_o,
    output logic                                      evicted_valid_o,
    output logic           [TILE_IDX_W-1:0]           evicted_tile_o,
    output logic                                      evicted_resident_o,
    output logic                                      idle_o,
    // Fence flush progress
    output lw_flush_group_t                           flush_group_o,
    output lw_flush_prog_t                            flush_progress_o,
    // Resident-tile lookup
    input  logic                                      res_start_i,
    output logic                                      res_valid_o,
    input  logic                                      res_ready_i,
    output resident_tile_t                            res_o,
    output logic                                      res_done_o,
    // List pages
    output logic                                      lpage_req_o,
    output logic           [  CTX_W-1:0]              lpage_ctx_o,
    input  logic                                      lpage_gnt_i,
    input  logic                                      lpage_fail_i,
    input  logic           [ PAGE_W-1:0]              lpage_i,
    input  logic                                      pages_freed_i,
    // Memory
    output axi_hp_req_t                               axi_req_o,
    input  axi_hp_rsp_t                               axi_rsp_i,
    output err_report_t                               err_o
);

  typedef enum logic [3:0] {
    WK_IDLE,
    WK_FLUSH_READ,
    WK_FLUSH_PUSH,
    WK_FLUSH_WAIT,
    WK_FIRST_READ,
    WK_FIRST_PUSH,
    WK_FIRST_DRAIN,
    WK_OLD_READ,
    WK_OLD_SHOW
  } walk_e;

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  logic             alive_q;
  logic             skid_ready;
  logic             skid_valid;
  bin_entry_t       skid_head;
  logic             skid_pop;
  logic       [1:0] skid_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign entry_ready_o = alive_q && skid_ready;

  tpz_fifo #(
      .WIDTH($bits(bin_entry_t)),
      .DEPTH(2)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (entry_valid_i && entry_ready_o),
      .in_ready_o (skid_ready),
      .in_data_i  (entry_i),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .out_data_o (skid_head),
      .count_o    (skid_count)
  );

  // ---------------------------------------------------------------------------
  // Allocation and look-ahead queue
  // ---------------------------------------------------------------------------
  walk_e                                                   walk_q;
  logic                                                    q_in_valid;
  logic                                                    q_in_ready;
  lw_item_t                                                q_in;
  logic                                                    q_out_valid;
  logic                                                    q_out_ready;
  lw_item_t                                                q_head;
  logic     [$clog2(LW_QUEUE_DEPTH+1)-1:0]                 q_count;
  logic                                                    rd_valid;
  logic                                                    rd_ready;
  lw_read_t                                                rd_req;
  logic                                                    refill_pop;
  logic                                                    ev_room;
  logic                                                    ev_rd_en;
  logic     [              LW_CACHE_W-1:0]                 ev_rd_line;
  logic                                                    ev_valid;
  logic     [             LW_VICTIM_W-1:0]                 ev_slot;
  logic     [                   CTX_W-1:0]                 ev_ctx;
  logic     [              TILE_IDX_W-1:0]                 ev_tile;
  logic                                                    done_valid;
  logic     [               LW_LINE_W-1:0]                 done_line;
  logic                                                    unpin_valid;
  logic     [             LW_VICTIM_W-1:0]                 unpin_slot;
  logic                                                    release_valid;
  logic     [             LW_VICTIM_W-1:0]                 release_slot;
  logic     [          LW_CACHE_LINES-1:0]                 line_valid;
  logic     [          LW_CACHE_LINES-1:0]                 line_filled;
  logic     [          LW_CACHE_LINES-1:0][     CTX_W-1:0] line_ctx;
  logic     [          LW_CACHE_LINES-1:0][TILE_IDX_W-1:0] line_tile;
  logic     [             STORE_LINES-1:0]                 store_live;
  logic     [                   CTX_W-1:0]                 store_ctx;
  logic                                                    victims_idle;
  logic                                                    walk_go;
  logic                                                    walk_rd_en;
  logic     [               LW_LINE_W-1:0]                 walk_line_q;
  lw_line_t                                                walk_data;

  tpz_lw_alloc #(
      .STORE_LINES(STORE_LINES)
  ) u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (walk_q == WK_IDLE),
      .pipe_flush_i   (flush_i),
      .epoch_change_i (epoch_change_i),
      .in_valid_i     (skid_valid),
      .in_ready_o     (skid_pop),
      .in_i           (skid_head),
      .q_valid_o      (q_in_valid),
      .q_ready_i      (q_in_ready),
      .q_item_o       (q_in),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_o           (rd_req),
      .refill_pop_i   (refill_pop),
      .evict_room_i   (ev_room),
      .ev_rd_en_o     (ev_rd_en),
      .ev_rd_line_o   (ev_rd_line),
      .ev_valid_o     (ev_valid),
      .ev_slot_o      (ev_slot),
      .ev_ctx_o       (ev_ctx),
      .ev_tile_o      (ev_tile),
      .done_valid_i   (done_valid),
      .done_line_i    (done_line),
      .unpin_valid_i  (unpin_valid),
      .unpin_slot_i   (unpin_slot),
      .release_valid_i(release_valid),
      .release_slot_i (release_slot),
      .line_valid_o   (line_valid),
      .line_filled_o  (line_filled),
      .line_ctx_o     (line_ctx),
      .line_tile_o    (line_tile),
      .store_live_o   (store_live),
      .store_ctx_o    (store_ctx),
      .victims_idle_o (victims_idle)
  );

  tpz_lw_ram_fifo #(
      .WIDTH($bits(lw_item_t)),
      .DEPTH(LW_QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (q_in_valid),
      .in_ready_o (q_in_ready),
      .in_data_i  (q_in),
      .out_valid_o(q_out_valid),
      .out_ready_i(q_out_ready),
      .out_data_o (q_head),
      .count_o    (q_count)
  );

  // ---------------------------------------------------------------------------
  // Append loop
  // ---------------------------------------------------------------------------
  logic                       rf_valid;
  lw_list_t                   rf_data;
  logic                       vr_en;
  logic     [LW_VICTIM_W-1:0] vr_addr;
  lw_list_t                   vr_data;
  logic                       wr_en;
  logic     [  LW_LINE_W-1:0] wr_line;
  lw_line_t                   wr_data;
  logic                       append_commit;
  logic     [      SEQ_W-1:0] append_commit_seq;
  logic                       beat_valid;
  logic                       beat_ready;
  lw_beat_t                   beat;
  logic                       spare_ok_q;
  logic                       append_busy;
  logic                       append_buffered;
  logic                       append_ready;
  logic                       eop_at_head;
  logic                       eop_pop;

  assign eop_at_head = q_out_valid && q_head.eop;
  assign q_out_ready = append_ready || eop_pop;

  tpz_lw_append #(
      .STORE_LINES(STORE_LINES)
  ) u_append (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .epoch_i      (epoch_i),
      .q_valid_i    (q_out_valid && !q_head.eop),
      .q_ready_o    (append_ready),
      .q_item_i     (q_head),
      .hold_i       ((walk_q != WK_IDLE) || walk_go),
      .walk_rd_en_i (walk_rd_en),
      .walk_rd_line_i(walk_line_q),
      .line_data_o  (walk_data),
      .rf_valid_i   (rf_valid),
      .rf_data_i    (rf_data),
      .rf_pop_o     (refill_pop),
      .vr_en_o      (vr_en),
      .vr_addr_o    (vr_addr),
      .vr_data_i    (vr_data),
      .unpin_valid_o(unpin_valid),
      .unpin_slot_o (unpin_slot),
      .wr_en_o      (wr_en),
      .wr_line_o    (wr_line),
      .wr_data_o    (wr_data),
      .commit_o     (append_commit),
      .commit_seq_o (append_commit_seq),
      .beat_valid_o (beat_valid),
      .beat_ready_i (beat_ready),
      .beat_o       (beat),
      .lpage_req_o  (lpage_req_o),
      .lpage_ctx_o  (lpage_ctx_o),
      .lpage_gnt_i  (lpage_gnt_i),
      .lpage_fail_i (lpage_fail_i),
      .lpage_i      (lpage_i),
      .spare_ok_i   (spare_ok_q),
      .pages_freed_i(pages_freed_i),
      .resume_i     (resume_i),
      .busy_o       (append_busy),
      .buffered_o   (append_buffered)
  );

  assign done_valid = wr_en;
  assign done_line  = wr_line;

  // ---------------------------------------------------------------------------
  // Eviction copy of the cache lines and the victim buffer
  // ---------------------------------------------------------------------------
  // The eviction copy mirrors every cache-line write, so an eviction reads
  // line state without taking the append loop's read port.
  logic                      copy_wr_en;
  logic     [LW_CACHE_W-1:0] copy_wr_line;
  lw_line_t                  copy_data;

  assign copy_wr_en   = wr_en && (wr_line >= LW_LINE_W'(STORE_LINES));
  assign copy_wr_line = LW_CACHE_W'(wr_line - LW_LINE_W'(STORE_LINES));

  tpz_ram_1r1w #(
      .WIDTH($bits(lw_line_t)),
      .DEPTH(LW_CACHE_LINES)
  ) u_copy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ev_rd_en),
      .rd_addr_i(ev_rd_line),
      .rd_data_o(copy_data),
      .wr_en_i  (copy_wr_en),
      .wr_addr_i(copy_wr_line),
      .wr_data_i(wr_data),
      .wr_mask_i({$bits(lw_line_t) {1'b1}})
  );

  tpz_ram_1r1w #(
      .WIDTH($bits(lw_list_t)),
      .DEPTH(LW_VICTIMS)
  ) u_victims (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (vr_en),
      .rd_addr_i(vr_addr),
      .rd_data_o(vr_data),
      .wr_en_i  (ev_valid),
      .wr_addr_i(ev_slot),
      .wr_data_i(copy_data.list),
      .wr_mask_i({$bits(lw_list_t) {1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Memory traffic
  // ---------------------------------------------------------------------------
  logic      mem_ev_valid;
  lw_evict_t mem_ev;
  logic      walk_push;
  logic      [     CTX_W-1:0] walk_ctx;
  logic      [TILE_IDX_W-1:0] walk_tile;
  logic      writes_idle;
  logic      writes_issued;
  logic [8:0] writes_out;
  logic      write_done;
  logic      chunks_issued;
  logic      line_done;
  logic      line_advance;
  logic      [TILE_IDX_W-1:0] line_done_tile;
  logic      walk_tracked;
  logic      mem_idle;

  always_comb begin
    mem_ev_valid = ev_valid || walk_push;
    mem_ev       = '0;
    if (ev_valid) begin
      mem_ev.has_slot = 1'b1;
      mem_ev.slot     = ev_slot;
      mem_ev.ctx      = ev_ctx;
      mem_ev.tile     = ev_tile;
      mem_ev.line     = copy_data;
    end else begin
      mem_ev.tracked = walk_tracked;
      mem_ev.advance = (walk_q == WK_FLUSH_PUSH);
      mem_ev.ctx     = walk_ctx;
      mem_ev.tile    = walk_tile;
      mem_ev.line    = walk_data;
    end
  end

  tpz_lw_mem u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .heap_base_i    (heap_cfg_i.heap_base),
      .ctx_cfg_i      (ctx_cfg_i),
      .epoch_i        (epoch_i),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_i           (rd_req),
      .rf_valid_o     (rf_valid),
      .rf_pop_i       (refill_pop),
      .rf_data_o      (rf_data),
      .ev_valid_i     (mem_ev_valid),
      .ev_room_o      (ev_room),
      .ev_i           (mem_ev),
      .bt_valid_i     (beat_valid),
      .bt_ready_o     (beat_ready),
      .bt_i           (beat),
      .release_valid_o(release_valid),
      .release_slot_o (release_slot),
      .writes_idle_o  (writes_idle),
      .writes_issued_o(writes_issued),
      .writes_out_o   (writes_out),
      .write_done_o   (write_done),
      .chunks_issued_o(chunks_issued),
      .line_done_o    (line_done),
      .line_advance_o (line_advance),
      .line_tile_o    (line_done_tile),
      .idle_o         (mem_idle),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .err_o          (err_o)
  );

  // ---------------------------------------------------------------------------
  // Lines seen by the walks
  // ---------------------------------------------------------------------------
  localparam int unsigned GROUP_SHIFT = $clog2(LW_GROUP);
  localparam int unsigned GROUP_W = LW_LINE_W - GROUP_SHIFT;
  localparam int unsigned STORE_GROUPS = STORE_LINES / LW_GROUP;

  logic                      walk_store;
  logic [    LW_CACHE_W-1:0] walk_index;
  logic [LW_CACHE_LINES-1:0] cache_live;
  logic [    2**GROUP_W-1:0] group_live;
  logic [       GROUP_W-1:0] walk_group;
  logic [       LW_LINE_W:0] walk_next;
  logic                      walk_last;
  logic                      line_live;

  assign walk_store = (walk_line_q < LW_LINE_W'(STORE_LINES));
  assign walk_index = LW_CACHE_W'(walk_line_q - LW_LINE_W'(STORE_LINES));
  assign cache_live = line_valid & line_filled;
  assign walk_group = walk_line_q[LW_LINE_W-1:GROUP_SHIFT];

  // Group numbers past the last line are never live, so the index stays in range
  always_comb begin
    group_live = '0;
    for (int group = 0; group < LINES / LW_GROUP; group++) begin
      if (group < STORE_GROUPS) begin
        group_live[group] = |store_live[group*LW_GROUP+:LW_GROUP];
      end else begin
        group_live[group] = |cache_live[(group-STORE_GROUPS)*LW_GROUP+:LW_GROUP];
      end
    end
  end

  // A group with no filled line is passed in one clock
  always_comb begin
    if (group_live[walk_group]) begin
      walk_next = (LW_LINE_W + 1)'(walk_line_q) + 1'b1;
    end else begin
      walk_next = (LW_LINE_W + 1)'({walk_group, GROUP_SHIFT'(0)}) + (LW_LINE_W + 1)'(LW_GROUP);
    end
  end

  assign walk_last = (walk_next >= (LW_LINE_W + 1)'(LINES));
  assign line_live = walk_store ? store_live[walk_line_q[STORE_W-1:0]] : cache_live[walk_index];
  assign walk_ctx  = walk_store ? store_ctx : line_ctx[walk_index];
  assign walk_tile = walk_store ? TILE_IDX_W'(walk_line_q) : line_tile[walk_index];

  // ---------------------------------------------------------------------------
  // Oldest tile
  // ---------------------------------------------------------------------------
  // Entries are written back in sequence order, so the first line written in
  // an epoch has the smallest first sequence number of every list. Its tile
  // and sequence number stay exact after an eviction, because a list only
  // grows within the epoch.
  logic                  oldest_seen_q;
  logic                  oldest_valid_q;
  logic [ LW_LINE_W-1:0] oldest_line_q;
  logic [TILE_IDX_W-1:0] oldest_tile_q;
  logic [     SEQ_W-1:0] oldest_seq_q;
  logic [TILE_IDX_W-1:0] wr_tile;

  assign wr_tile = (wr_line < LW_LINE_W'(STORE_LINES)) ? TILE_IDX_W'(wr_line)
                 : line_tile[LW_CACHE_W'(wr_line - LW_LINE_W'(STORE_LINES))];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_seen_q  <= 1'b0;
      oldest_valid_q <= 1'b0;
      oldest_line_q  <= '0;
      oldest_tile_q  <= '0;
      oldest_seq_q   <= '0;
    end else if (epoch_change_i) begin
      oldest_seen_q  <= 1'b0;
      oldest_valid_q <= 1'b0;
    end else begin
      if (wr_en && !oldest_seen_q) begin
        oldest_seen_q  <= 1'b1;
        oldest_valid_q <= 1'b1;
        oldest_line_q  <= wr_line;
        oldest_tile_q  <= wr_tile;
        oldest_seq_q   <= wr_data.list.first_seq;
      end
      if (ev_rd_en
          && (LW_LINE_W'(STORE_LINES) + LW_LINE_W'(ev_rd_line)) == oldest_line_q) begin
        oldest_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tail flush and resident lookup
  // ---------------------------------------------------------------------------
  logic                 pipe_empty;
  logic                 flush_req_q;
  logic                 flush_eop_q;
  logic                 flush_tail_q;
  logic                 res_req_q;
  logic                 first_line_q;
  logic                 first_wait_q;
  logic                 first_done_q;
  logic [LW_LINE_W-1:0] first_at_q;
  logic                 first_skip;
  logic                 start_eop;
  logic                 start_tail;
  logic                 start_res;
  logic                 standby_resident_q;
  logic [LW_CACHE_W-1:0] standby_line_q;
  logic                 standby_ok;

  assign pipe_empty = !append_busy && !ev_valid;
  assign walk_rd_en = (walk_q == WK_FLUSH_READ) || (walk_q == WK_FIRST_READ)
                   || (walk_q == WK_OLD_READ);

  // A fence keeps the marker in the replay buffer, so its flush never starts
  // in the clock of a fence
  assign start_eop  = eop_at_head && pipe_empty && !eop_done_o && !flush_i;
  // Every chunk beat made before the request is ahead of the walk's writes
  assign start_tail = flush_req_q && pipe_empty && !q_out_valid && !beat_valid && chunks_issued;
  assign start_res  = res_req_q && pipe_empty;
  assign walk_go    = (walk_q == WK_IDLE) && (start_eop || start_tail || start_res);

  // The line started first is written once, ahead of the walk
  assign first_skip = first_done_q && (walk_line_q == first_at_q);
  assign walk_push  = ((walk_q == WK_FLUSH_PUSH) || (walk_q == WK_FIRST_PUSH)) && ev_room;

  // The lookup shows the oldest tile, resident or not
  assign res_valid_o     = (walk_q == WK_OLD_SHOW);
  assign res_o.tile      = oldest_tile_q;
  assign res_o.first_seq = oldest_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q            <= WK_IDLE;
      walk_line_q       <= '0;
      flush_req_q       <= 1'b0;
      flush_eop_q       <= 1'b0;
      flush_tail_q      <= 1'b0;
      res_req_q         <= 1'b0;
      tail_flush_done_o <= 1'b0;
      eop_done_o        <= 1'b0;
      res_done_o        <= 1'b0;
      first_line_q      <= 1'b0;
      first_wait_q      <= 1'b0;
      first_done_q      <= 1'b0;
      first_at_q        <= '0;
    end else begin
      tail_flush_done_o <= 1'b0;
      eop_done_o        <= 1'b0;
      res_done_o        <= 1'b0;
      if (tail_flush_i) begin
        flush_req_q  <= 1'b1;
        first_wait_q <= first_wait_i;
        first_line_q <= first_line_i;
      end
      if (res_start_i) begin
        res_req_q <= 1'b1;
      end

      case (walk_q)
        WK_IDLE: begin
          walk_line_q <= '0;
          if (start_eop || start_tail) begin
            flush_eop_q <= start_eop;
          end
          if (start_eop) begin
            first_done_q <= 1'b0;
            walk_q       <= WK_FLUSH_READ;
          end else if (start_tail) begin
            flush_req_q  <= 1'b0;
            flush_tail_q <= 1'b1;
            first_done_q <= 1'b0;
            if (first_line_q) begin
              walk_line_q  <= first_at_q;
              first_line_q <= 1'b0;
              walk_q       <= WK_FIRST_READ;
            end else if (first_wait_q) begin
              walk_q <= WK_FIRST_DRAIN;
            end else begin
              walk_q <= WK_FLUSH_READ;
            end
          end else if (start_res) begin
            res_req_q   <= 1'b0;
            walk_line_q <= oldest_line_q;
            walk_q      <= WK_OLD_READ;
          end
        end
        WK_FIRST_READ: begin
          walk_q <= line_live ? WK_FIRST_PUSH : WK_FIRST_DRAIN;
          if (!line_live) begin
            first_done_q <= 1'b1;
          end
        end
        WK_FIRST_PUSH: begin
          if (walk_push) begin
            first_done_q <= 1'b1;
            walk_q       <= WK_FIRST_DRAIN;
          end
        end
        WK_FIRST_DRAIN: begin
          if (writes_issued && !walk_push) begin
            first_wait_q <= 1'b0;
            walk_line_q  <= '0;
            walk_q       <= WK_FLUSH_READ;
          end
        end
        // A filled line is read here and written in the next clock, and any
        // other line is passed
        WK_FLUSH_READ: begin
          if (line_live && !first_skip) begin
            walk_q <= WK_FLUSH_PUSH;
          end else if (walk_last) begin
            walk_q <= WK_FLUSH_WAIT;
          end else begin
            walk_line_q <= LW_LINE_W'(walk_next);
          end
        end
        WK_FLUSH_PUSH: begin
          if (walk_push) begin
            walk_line_q <= LW_LINE_W'(walk_next);
            walk_q      <= walk_last ? WK_FLUSH_WAIT : WK_FLUSH_READ;
          end
        end
        WK_FLUSH_WAIT: begin
          // Every write of the flush, and every earlier eviction, is acknowledged
          if (writes_idle && !walk_push) begin
            walk_q       <= WK_IDLE;
            flush_tail_q <= 1'b0;
            first_done_q <= 1'b0;
            if (flush_eop_q && !flush_i) begin
              eop_done_o <= 1'b1;
            end else if (flush_tail_q) begin
              tail_flush_done_o <= 1'b1;
            end
          end
        end
        // With no line written in the epoch nothing is shown
        WK_OLD_READ: begin
          if (tail_flush_i) begin
            walk_q <= WK_IDLE;
          end else if (oldest_seen_q) begin
            walk_q <= WK_OLD_SHOW;
          end else begin
            walk_q     <= WK_IDLE;
            res_done_o <= 1'b1;
          end
        end
        // Every other list starts at or above the oldest tile's, so none is
        // eligible when this one is passed. A tail flush ends the lookup, and
        // the line that holds the shown tile, if any, goes first.
        WK_OLD_SHOW: begin
          if (tail_flush_i) begin
            walk_q <= WK_IDLE;
            if (oldest_valid_q) begin
              first_at_q <= walk_line_q;
            end else if (standby_ok) begin
              first_at_q <= LW_LINE_W'(STORE_LINES) + LW_LINE_W'(standby_line_q);
            end else begin
              first_line_q <= 1'b0;
            end
          end else if (res_ready_i) begin
            walk_q     <= WK_IDLE;
            res_done_o <= 1'b1;
          end
        end
        // An unused code sets every register of the walk, so that the
        // equivalence reference holds no unknown value for them
        default: begin
          walk_q       <= WK_IDLE;
          walk_line_q  <= '0;
          flush_eop_q  <= 1'b0;
          flush_tail_q <= 1'b0;
          first_done_q <= 1'b0;
        end
      endcase

      // A standby tile back in the tail cache is chosen with its line, when
      // that line still holds the tile's state in the request clock
      if (tail_flush_i && first_line_i && (walk_q != WK_OLD_SHOW)) begin
        if (standby_ok) begin
          first_at_q <= LW_LINE_W'(STORE_LINES) + LW_LINE_W'(standby_line_q);
        end else begin
          first_line_q <= 1'b0;
        end
      end

      // A marker flush cut by a fence ends with no pulse, and the tail flush
      // that the fence then asks for walks every line again, so that the chosen
      // line goes first
      if (flush_i) begin
        flush_eop_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First-tile barrier
  // ---------------------------------------------------------------------------
  // Every write uses one ID, so once the writes queued up to the chosen line
  // are in the tracker, their count of responses covers all of them.
  logic       barrier_q;
  logic [8:0] barrier_count_q;
  logic [8:0] barrier_left;
  logic       barrier_set;

  assign barrier_set  = (walk_q == WK_FIRST_DRAIN) && writes_issued && !walk_push;
  assign barrier_left = writes_out - 9'(write_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_q       <= 1'b0;
      barrier_count_q <= '0;
      first_ready_o   <= 1'b0;
    end else begin
      first_ready_o <= 1'b0;
      if (barrier_set) begin
        barrier_q       <= (barrier_left != '0);
        barrier_count_q <= barrier_left;
        first_ready_o   <= (barrier_left == '0);
      end else if (barrier_q && write_done) begin
        barrier_count_q <= barrier_count_q - 1'b1;
        if (barrier_count_q == 9'd1) begin
          barrier_q     <= 1'b0;
          first_ready_o <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Last eligible evicted tile
  // ---------------------------------------------------------------------------
  // An evicted tile whose first entry has committed has entries below any
  // later fence of the same epoch.
  logic                 committed_q;
  logic [    SEQ_W-1:0] committed_seq_q;
  logic                 evict_eligible;

  assign evict_eligible = ev_valid && !copy_data.list.empty && committed_q
                       && (copy_data.list.first_seq <= committed_seq_q);

  // Spare pages wait one clock more than the commit, so that the sequencer
  // has turned the low watermark back on before a spare request can fail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q     <= 1'b0;
      committed_seq_q <= '0;
      evicted_valid_o <= 1'b0;
      evicted_tile_o  <= '0;
      spare_ok_q      <= 1'b0;
    end else if (epoch_change_i) begin
      committed_q     <= 1'b0;
      evicted_valid_o <= 1'b0;
      spare_ok_q      <= 1'b0;
    end else begin
      spare_ok_q <= committed_q;
      if (append_commit) begin
        committed_q     <= 1'b1;
        committed_seq_q <= append_commit_seq;
      end
      if (evict_eligible) begin
        evicted_valid_o <= 1'b1;
        evicted_tile_o  <= ev_tile;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fence flush progress
  // ---------------------------------------------------------------------------
  // A store line is fresh while its first entry belongs to a primitive that
  // has not committed. Entries arrive in sequence order, so a commit ends
  // every fresh line, and the entry written in the commit's clock is the
  // committing primitive's own.
  localparam int unsigned TRACKED_W = 10;
  localparam int unsigned STORE_GROUP_W = (STORE_W > GROUP_SHIFT) ? STORE_W - GROUP_SHIFT : 1;

  logic [STORE_LINES-1:0]                          fresh_q;
  logic                                            fresh_set;
  logic [2**STORE_GROUP_W-1:0][FLUSH_GROUP_LINES-1:0] store_groups;
  logic [2**STORE_GROUP_W-1:0][FLUSH_GROUP_LINES-1:0] fresh_groups;
  logic [    STORE_GROUP_W-1:0]                       store_group;
  logic                                            group_enter;
  logic                                            store_passed;
  logic                                            store_passed_q;
  logic [   TRACKED_W-1:0]                         tracked_out_q;
  logic                                            progress_stop_q;
  logic                                            walk_wrote_q;
  lw_flush_group_t                                 group_q;
  lw_flush_prog_t                                  progress_q;

  assign fresh_set = wr_en && (wr_line < LW_LINE_W'(STORE_LINES))
                  && !(committed_q && (wr_data.list.first_seq <= committed_seq_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (epoch_change_i || append_commit) begin
      fresh_q <= '0;
    end else if (fresh_set) begin
      fresh_q[wr_line[STORE_W-1:0]] <= 1'b1;
    end
  end

  // Store lines of a fence flush, and the chosen line when it is one of them
  assign walk_tracked = flush_tail_q && walk_store
                     && ((walk_q == WK_FLUSH_PUSH) || (walk_q == WK_FIRST_PUSH));

  // The walk lands on the first line of every store group
  for (genvar group = 0; group < 2 ** STORE_GROUP_W; group++) begin : g_groups
    if (group < STORE_GROUPS) begin : g_store
      assign store_groups[group] = store_live[group*FLUSH_GROUP_LINES+:FLUSH_GROUP_LINES];
      assign fresh_groups[group] = fresh_q[group*FLUSH_GROUP_LINES+:FLUSH_GROUP_LINES];
    end else begin : g_none
      assign store_groups[group] = '0;
      assign fresh_groups[group] = '0;
    end
  end

  assign store_group  = walk_line_q[GROUP_SHIFT+:STORE_GROUP_W];
  assign group_enter  = flush_tail_q && (walk_q == WK_FLUSH_READ) && walk_store
                     && (walk_line_q[GROUP_SHIFT-1:0] == '0);
  assign store_passed = flush_tail_q && (walk_q == WK_FLUSH_READ) && !walk_store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      group_q.valid <= group_enter;
      if (group_enter) begin
        group_q.ctx    <= store_ctx;
        group_q.group  <= FLUSH_GROUP_W'(walk_group);
        group_q.filled <= store_groups[store_group] & ~fresh_groups[store_group];
      end
    end
  end

  // Responses return in issue order on the one write ID, so the response to
  // a tracked line's last write covers every earlier write. The lines after
  // the last tracked one are empty, and are passed once every tracked write
  // has its response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_out_q   <= '0;
      store_passed_q  <= 1'b0;
      progress_stop_q <= 1'b0;
      walk_wrote_q    <= 1'b0;
      progress_q      <= '0;
    end else begin
      tracked_out_q <= tracked_out_q + TRACKED_W'(walk_push && walk_tracked)
                     - TRACKED_W'(line_done);

      if (tail_flush_i) begin
        store_passed_q   <= 1'b0;
        progress_stop_q  <= 1'b0;
        progress_q.lines <= '0;
      end else begin
        if (store_passed) begin
          store_passed_q <= 1'b1;
        end
        if (err_o.valid) begin
          progress_stop_q <= 1'b1;
        end
        if (!progress_stop_q && !err_o.valid) begin
          if (store_passed_q && (tracked_out_q == '0)) begin
            progress_q.lines <= FLUSH_LINE_W'(STORE_LINES);
          end else if (line_done && line_advance) begin
            progress_q.lines <= FLUSH_LINE_W'(line_done_tile[STORE_W-1:0]) + 1'b1;
          end
        end
      end
      if (walk_go && start_tail && !start_eop) begin
        progress_q.ctx <= store_ctx;
      end

      if (walk_q == WK_IDLE) begin
        walk_wrote_q <= 1'b0;
      end else if (walk_push && flush_tail_q) begin
        walk_wrote_q <= 1'b1;
      end
    end
  end

  assign flush_group_o    = group_q;
  assign flush_progress_o = progress_q;

  // Standby tile back in the tail cache
  // The flag and the line follow the line tags a clock late. Every valid line
  // counts, filled or not, so a set flag means the tile may be resident and a
  // clear flag means it is not. The sequencer reads them in the clock of the
  // fence's tail flush, two clocks after the last allocation and eviction.
  // While a lookup is asked for or runs, or with no tile recorded, the oldest
  // tile is compared instead, for a lookup that shows it after its line was
  // evicted.
  logic                      lookup_on;
  logic                      standby_valid;
  logic [    TILE_IDX_W-1:0] standby_tile;
  logic [LW_CACHE_LINES-1:0] evicted_match;
  logic [    LW_CACHE_W-1:0] standby_line;

  assign lookup_on     = res_req_q || (walk_q == WK_OLD_READ) || (walk_q == WK_OLD_SHOW);
  assign standby_valid = (evicted_valid_o && !lookup_on) || (oldest_seen_q && !oldest_valid_q);
  assign standby_tile  = (evicted_valid_o && !lookup_on) ? evicted_tile_o : oldest_tile_q;

  always_comb begin
    standby_line = '0;
    for (int line = 0; line < LW_CACHE_LINES; line++) begin
      evicted_match[line] = standby_valid && line_valid[line] && (line_tile[line] == standby_tile);
      if (evicted_match[line]) begin
        standby_line = standby_line | LW_CACHE_W'(line);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      standby_resident_q <= 1'b0;
      standby_line_q     <= '0;
    end else begin
      standby_resident_q <= (evicted_match != '0);
      standby_line_q     <= standby_line;
    end
  end

  // The reported line is used only while it is filled and holds the tile
  assign standby_ok = standby_resident_q && line_valid[standby_line_q]
                   && line_filled[standby_line_q] && (line_tile[standby_line_q] == standby_tile);

  assign evicted_resident_o = standby_resident_q;

  assign eop_pop = eop_done_o;
  assign commit_o = append_commit || eop_done_o;
  assign idle_o   = alive_q && !skid_valid && !q_out_valid && (q_count == '0) && !append_busy
                 && !append_buffered
                 && mem_idle && (walk_q == WK_IDLE) && !ev_valid && victims_idle;

  // The tile shape does not matter here, only the tile index
  logic unused_inputs;
  assign unused_inputs = ^{skid_count, ctx_part_i, heap_cfg_i.heap_pages, heap_cfg_i.stack_base,
                           heap_cfg_i.low_mark, heap_cfg_i.resume_mark, heap_cfg_i.vertex_cap};

  // A tracked line is a store line, so its tile index is the line number
  logic unused_tile;
  assign unused_tile = ^line_done_tile[TILE_IDX_W-1:STORE_W];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Store lines are addressed by the low bits of the tile index, and line
  // numbers are sized for the full store
  if (STORE_LINES != 2 ** STORE_W || STORE_LINES < LW_GROUP || STORE_LINES > LW_STORE_LINES)
  begin : g_store_check
    $error("tpz_list_writer: STORE_LINES must be a power of two from 64 to LW_STORE_LINES");
  end
  if (LW_GROUP != FLUSH_GROUP_LINES || STORE_LINES > FLUSH_STORE_MAX) begin : g_flush_check
    $error("tpz_list_writer: the flush progress covers the store in groups of FLUSH_GROUP_LINES");
  end

  `TPZ_ASSERT(a_lw_first_skip_tail, first_done_q |-> flush_tail_q)
  `TPZ_ASSERT(a_lw_first_shown, tail_flush_i && first_line_i
                                |-> res_valid_o || (evicted_valid_o && evicted_resident_o
                                                    && (walk_q != WK_OLD_READ) && !res_req_q))
  `TPZ_ASSERT(a_lw_oldest_live, oldest_valid_q && (walk_q == WK_OLD_SHOW) |-> line_live)
  // The oldest-tile register matches its line while resident
  `TPZ_ASSERT(a_lw_oldest_exact, oldest_valid_q && (walk_q == WK_OLD_SHOW)
                                 |-> (walk_tile == oldest_tile_q)
                                     && (walk_data.list.first_seq == oldest_seq_q))
  // No list of the epoch starts below the oldest tile's
  `TPZ_ASSERT(a_lw_oldest_least, wr_en && oldest_seen_q && !wr_data.list.empty
                                 |-> (wr_data.list.first_seq >= oldest_seq_q))
  // One line at most holds the standby tile, and the reported line holds it
  `TPZ_ASSERT(a_lw_standby_one, $onehot0(evicted_match))
  `TPZ_ASSERT(a_lw_standby_line, standby_resident_q && $stable(standby_tile)
                                 && $stable(line_valid) && $stable(line_tile)
                                 |-> line_valid[standby_line_q]
                                     && (line_tile[standby_line_q] == standby_tile))
  // A flag read before it follows a dropped line chooses no line
  `TPZ_COVER(c_lw_standby_fallback, tail_flush_i && first_line_i && (walk_q != WK_OLD_SHOW)
                                    && !standby_ok)
  `TPZ_ASSERT(a_lw_lookup_no_evict, (walk_q inside {WK_OLD_READ, WK_OLD_SHOW}) |-> !ev_valid)
  `TPZ_ASSERT(a_lw_first_waits, tail_flush_i && first_line_i |-> first_wait_i)
  `TPZ_ASSERT(a_lw_barrier_count, barrier_q && write_done |-> (barrier_count_q != '0))
  `TPZ_ASSERT(a_lw_barrier_once, barrier_set |-> !barrier_q)
  `TPZ_ASSERT(a_lw_commit_order, append_commit && committed_q && !epoch_change_i
                                 |-> (append_commit_seq >= committed_seq_q))
  `TPZ_ASSERT(a_lw_no_double_commit, !(append_commit && eop_done_o))
  `TPZ_ASSERT(a_lw_evicted_committed, evicted_valid_o |-> committed_q)
  // The resident flag is current when the sequencer reads it
  `TPZ_ASSERT(a_lw_resident_settled,
              res_start_i || (tail_flush_i && first_wait_i && !res_valid_o)
              |-> !ev_valid && !(q_in_valid && q_in_ready)
                  && $past(!ev_valid && !(q_in_valid && q_in_ready)))
  `TPZ_ASSERT(a_lw_resident_exact,
              $stable(standby_valid) && $stable(standby_tile) && $stable(line_valid)
              && $stable(line_tile) |-> evicted_resident_o == (evicted_match != '0))
  `TPZ_ASSERT(a_lw_epoch_change_idle, epoch_change_i |-> !q_out_valid && !append_busy)
  `TPZ_ASSERT(a_lw_ev_port, !(ev_rd_en && walk_rd_en))
  // A walk starts with every eviction in the write queue, so the chosen line
  // and the lines after it are written behind them
  `TPZ_ASSERT(a_lw_walk_behind_evicts,
              (walk_q inside {WK_FIRST_PUSH, WK_FIRST_DRAIN, WK_FLUSH_PUSH, WK_FLUSH_WAIT})
              |-> !ev_valid)
  // A tail flush may end the lookup with a line shown and not taken
  `TPZ_ASSERT(a_lw_res_hold, res_valid_o && !res_ready_i && !tail_flush_i
                             |=> res_valid_o && $stable(res_o))
  // Every chunk beat made before a fence flush is issued ahead of its walk
  `TPZ_ASSERT(a_lw_walk_after_chunks, walk_wrote_q && (walk_q != WK_IDLE)
                                      |-> !beat_valid && chunks_issued)
  `TPZ_ASSERT(a_lw_group_after_request, flush_group_o.valid |-> !tail_flush_i)
  `TPZ_ASSERT(a_lw_group_fence_only, group_enter |-> !flush_eop_q)
  `TPZ_ASSERT(a_lw_tracked_count, line_done |-> (tracked_out_q != '0))
  `TPZ_ASSERT(a_lw_progress_rises, !$past(tail_flush_i)
                                   |-> (flush_progress_o.lines >= $past(flush_progress_o.lines)))
  `TPZ_ASSERT(a_lw_progress_store, flush_progress_o.lines <= FLUSH_LINE_W'(STORE_LINES))
  `TPZ_ASSERT_KNOWN(a_lw_ctrl_known, {entry_ready_o, commit_o, eop_done_o, tail_flush_done_o,
                                      idle_o, res_valid_o, res_done_o, lpage_req_o, first_ready_o,
                                      evicted_valid_o, evicted_resident_o, flush_group_o.valid,
                                      flush_progress_o})

endmodule
