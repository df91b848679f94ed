// =============================================================================
// tb_pass_seq.sv : pass sequencer with behavioural neighbours
// =============================================================================
`timescale 1ns / 1ps

module tb_pass_seq;

  import tpz_pkg::*;

  localparam int NUM_ERR = 5;
  localparam longint unsigned TABLE_A = 40'h10_0000_0000;
  localparam longint unsigned TABLE_STEP = 40'h00_0100_0000;
  localparam longint unsigned BITMAP_A = 40'h20_0000_0FC0;
  localparam longint unsigned BITMAP_STEP = 40'h00_0100_0000;
  localparam longint unsigned HEAP_A = 40'h30_0123_4000;
  localparam int WATCHDOG = 2000000;
  localparam int REPLAY_MAX = 24;
  localparam int PAGES_PER_PASS = 256;

  // Context states as seen on ctx_state_o
  localparam int ST_BIN = 3;
  localparam int ST_ENDING = 4;
  localparam int ST_WAIT_OLDER = 8;
  localparam int ST_FENCE = 9;
  localparam int ST_FREEING = 11;

  // Overflow stimulus per pass
  typedef enum int {
    OVF_NONE,
    OVF_RANDOM,
    OVF_FIRST,
    OVF_LAST,
    OVF_EMPTY,
    OVF_TOO_SMALL,
    OVF_TOP_EMPTY,
    OVF_TOP_RACE,
    OVF_EXIT
  } ovf_mode_e;

  // Last sequence number, held by the last triangle of the OVF_TOP passes
  localparam int SEQ_TOP = (1 << SEQ_W) - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  heap_cfg_t                                  heap_cfg;
  ctx_cfg_t    [  NUM_CTX-1:0]                ctx_cfg;
  logic        [  NUM_CTX-1:0]                ctx_bound;
  logic        [  NUM_CTX-1:0][PASS_ID_W-1:0] ctx_pass;
  pass_desc_t  [  NUM_CTX-1:0]                ctx_desc;
  partition_t  [  NUM_CTX-1:0]                ctx_part;
  logic        [  NUM_CTX-1:0]                ctx_release;
  logic        [  NUM_CTX-1:0][          3:0] ctx_state;
  pass_done_t                                 pass_done;
  logic                                       epoch_wr;
  logic        [    CTX_W-1:0]                epoch_wr_ctx;
  logic        [  EPOCH_W-1:0]                epoch_wr_data;
  logic        [  NUM_CTX-1:0][  EPOCH_W-1:0] epoch;
  err_report_t [  NUM_ERR-1:0]                err_in;
  logic        [    CTX_W-1:0]                bin_ctx;
  logic                                       bin_enable;
  logic                                       bin_drop;
  logic                                       fence;
  logic                                       replay;
  logic                                       eop_accepted;
  logic                                       setup_drained;
  logic                                       oldest_valid;
  logic                                       oldest_eop;
  logic        [    SEQ_W-1:0]                oldest_seq;
  logic        [   ADDR_W-1:0]                oldest_attr;
  logic                                       last_commit_valid;
  logic        [    SEQ_W-1:0]                last_commit_seq;
  logic        [   ADDR_W-1:0]                last_commit_attr;
  logic                                       pipe_flush;
  logic                                       epoch_change;
  logic                                       tail_flush;
  logic                                       tail_flush_done;
  logic                                       first_line;
  logic                                       first_wait;
  logic        [  NUM_CTX-1:0]                resume;
  logic                                       first_ready;
  logic                                       sb_valid;
  logic        [ TILE_IDX_W-1:0]              sb_tile;
  logic                                       sb_resident;
  logic                                       eop_done;
  logic                                       lw_idle;
  logic                                       res_start;
  logic                                       res_ready;
  logic                                       res_empty;
  logic                                       lk_valid;
  resident_tile_t                             lk_res;
  logic                                       lk_done;
  logic        [  NUM_CTX-1:0]                ctx_hold;
  logic        [  NUM_CTX-1:0]                ctx_abort;
  logic                                       low_mark_off;
  logic        [  NUM_CTX-1:0]                overflow;
  logic                                       resume_ok;
  logic                                       heap_ready;
  logic                                       free_valid;
  logic                                       free_ready;
  free_req_t                                  free_req;
  logic                                       free_done;
  logic                                       rebuild;
  logic                                       heap_error;
  logic        [    CTX_W-1:0]                render_ctx;
  logic        [PASS_ID_W-1:0]                render_pass;
  logic                                       scan_valid;
  logic                                       scan_ready;
  scan_cmd_t                                  scan;
  logic                                       scan_open;
  logic                                       scan_stop;
  logic                                       scan_done;
  logic                                       found_valid;
  logic                                       found_ready;
  tile_found_t                                found;
  logic                                       go_valid;
  logic                                       go_ready;
  logic        [   SLOT_W-1:0]                go_slot;
  logic                                       lr_idle;
  logic                                       ld_valid;
  logic                                       ld_ready;
  tile_job_t                                  ld_job;
  logic                                       ld_done;
  logic        [   SLOT_W-1:0]                ld_done_slot;
  logic                                       st_valid;
  logic                                       st_ready;
  tile_job_t                                  st_job;
  logic                                       st_done;
  logic        [   SLOT_W-1:0]                st_done_slot;
  logic                                       ldst_idle;
  logic                                       ldst_jobs_idle;
  logic        [  NUM_CTX-1:0]                ldst_ctx_idle;
  int                                         writes_ctx     [NUM_CTX];
  logic                                       drained;
  logic        [   SLOT_W-1:0]                drained_slot;
  logic                                       order_idle;
  axi_hp_req_t                                axi_req;
  axi_hp_rsp_t                                axi_rsp;
  err_report_t                                err_out;
  logic                                       tile_done;
  logic                                       flush_event;
  logic                                       fence_event;
  logic        [PASS_ID_W-1:0]                fence_pass;
  logic        [    SEQ_W-1:0]                fence_seq;

  tpz_pass_seq #(
      .NUM_ERR(NUM_ERR)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .heap_cfg_i         (heap_cfg),
      .ctx_cfg_i          (ctx_cfg),
      .ctx_bound_i        (ctx_bound),
      .ctx_pass_i         (ctx_pass),
      .ctx_desc_i         (ctx_desc),
      .ctx_part_i         (ctx_part),
      .ctx_release_o      (ctx_release),
      .ctx_state_o        (ctx_state),
      .pass_done_o        (pass_done),
      .epoch_wr_i         (epoch_wr),
      .epoch_wr_ctx_i     (epoch_wr_ctx),
      .epoch_wr_data_i    (epoch_wr_data),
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
      .first_line_o       (first_line),
      .first_wait_o       (first_wait),
      .resume_o           (resume),
      .tail_flush_done_i  (tail_flush_done),
      .first_ready_i      (first_ready),
      .evicted_valid_i    (sb_valid),
      .evicted_tile_i     (sb_tile),
      .evicted_resident_i (sb_resident),
      .eop_done_i         (eop_done),
      .lw_idle_i          (lw_idle),
      .res_start_o        (res_start),
      .res_valid_i        (lk_valid),
      .res_ready_o        (res_ready),
      .res_i              (lk_res),
      .res_done_i         (res_empty || lk_done),
      .heap_ready_i       (heap_ready),
      .ctx_hold_o         (ctx_hold),
      .ctx_abort_o        (ctx_abort),
      .low_mark_off_o     (low_mark_off),
      .overflow_i         (overflow),
      .resume_ok_i        (resume_ok),
      .free_valid_o       (free_valid),
      .free_ready_i       (free_ready),
      .free_o             (free_req),
      .free_done_i        (free_done),
      .rebuild_o          (rebuild),
      .heap_error_i       (heap_error),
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
      .ld_done_slot_i     (ld_done_slot),
      .st_valid_o         (st_valid),
      .st_ready_i         (st_ready),
      .st_job_o           (st_job),
      .st_done_i          (st_done),
      .st_done_slot_i     (st_done_slot),
      .ldst_idle_i        (ldst_idle),
      .ldst_jobs_idle_i   (ldst_jobs_idle),
      .ldst_ctx_idle_i    (ldst_ctx_idle),
      .drained_i          (drained),
      .drained_slot_i     (drained_slot),
      .order_idle_i       (order_idle),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .err_o              (err_out),
      .tile_done_o        (tile_done),
      .flush_o            (flush_event),
      .fence_event_o      (fence_event),
      .fence_pass_o       (fence_pass),
      .fence_seq_o        (fence_seq)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_pass_seq: %s (cycle %0d)", what, cycle);
    end
  endfunction

  // Passes in submission order
  int          num_passes;
  int          p_tiles_x   [      $];
  int          p_tiles_y   [      $];
  int          p_slots     [      $];
  int          p_beats     [      $];
  int          p_seq0      [      $];
  int          p_ctx       [      $];
  int unsigned p_epoch     [      $];
  bit          p_abort_exp [      $];
  bit          p_abort_race[      $];
  bit          p_done      [      $];
  bit          p_rendered  [      $];
  bit          p_heap_abort[      $];
  int          p_frees     [      $];
  ovf_mode_e   p_ovf_mode  [      $];
  int          p_ovf_left  [      $];
  int          p_fences    [      $];
  int          p_exit_stage[      $];
  int          p_partials  [      $];
  int          next_bind;
  int          next_input;
  int          next_render;
  int          next_done;
  int          bound_pass  [NUM_CTX];

  // Triangle i of pass p: sequence number, record address and tiles
  function automatic int tri_seq(int p, int i);
    return p_seq0[p] + 3 * i + ((i * 7 + p) % 3);
  endfunction

  function automatic int tri_page(int p, int i);
    return (p % 4) * PAGES_PER_PASS + i / 3;
  endfunction

  function automatic longint unsigned tri_attr(int p, int i);
    return HEAP_A + longint'(tri_page(p, i)) * 4096 + longint'(i % 3) * 32;
  endfunction

  function automatic int tri_num_tiles(int p, int i);
    return (p_tiles_x[p] * p_tiles_y[p] > 1 && ((i + p) % 3 == 0)) ? 2 : 1;
  endfunction

  function automatic int tri_tile(int p, int i, int k);
    int n;
    int t0;
    n  = p_tiles_x[p] * p_tiles_y[p];
    t0 = int'((longint'(i) * 7919 + longint'(p) * 104729 + 13) % n);
    return (k == 0) ? t0 : (t0 + 1 + (i % (n - 1 > 0 ? n - 1 : 1))) % n;
  endfunction

  // Table memory, one 32-bit epoch word per entry
  int unsigned table_epoch[longint unsigned];

  function automatic longint unsigned entry_addr(int c, int t);
    return longint'(ctx_cfg[c].table_base) + longint'(t) * 32;
  endfunction

  function automatic int unsigned table_rd(longint unsigned addr);
    if (table_epoch.exists(addr)) begin
      return table_epoch[addr];
    end
    return 32'd1;
  endfunction

  always @(posedge clk) begin
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Registers and job queue
  // ---------------------------------------------------------------------------
  bit bind_enable = 1'b1;
  int free_wait[NUM_CTX];
  longint bind_cycle[NUM_CTX];

  // An error that names the context in the clock of its release may or may
  // not reach the pass
  function automatic bit error_names(int c);
    bit named;
    named = heap_error;
    for (int k = 0; k < NUM_ERR; k++) begin
      named |= err_in[k].valid && (int'(err_in[k].ctx) == c);
    end
    return named;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_bound <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        bound_pass[c] = -1;
        free_wait[c]  = 0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_release[c]) begin
          int p;
          p = bound_pass[c];
          check(p >= 0, "release of an unbound context");
          if (p >= 0) begin
            check(pass_done.valid && pass_done.pass == PASS_ID_W'(p), "pass_done with the release");
            check(p == next_done, $sformatf("pass %0d done, expected %0d", p, next_done));
            if (error_names(c)) p_abort_race[p] = 1'b1;
            check(p_abort_race[p] || (pass_done.aborted == p_abort_exp[p]), $sformatf(
                  "pass %0d aborted %0d, expected %0d", p, pass_done.aborted, p_abort_exp[p]));
            check(p_abort_exp[p] || p_abort_race[p] || p_rendered[p], $sformatf(
                  "pass %0d done without render", p));
            check(
                p_heap_abort[p] ? (p_frees[p] <= 1) : (p_frees[p] == 1 && !free_pending(c)),
                $sformatf("pass %0d released after %0d page frees", p, p_frees[p]));
            if (!pass_done.aborted) begin
              check_pairs(c, p);
            end
            check(writes_ctx[c] == 0, $sformatf(
                  "pass %0d done with %0d of its store responses outstanding", p, writes_ctx[c]));
            drop_entries(c, p);
            p_done[p] = 1'b1;
            next_done++;
          end
          ctx_bound[c] <= 1'b0;
          bound_pass[c] = -1;
          free_wait[c]  = $urandom_range(6, 1);
        end else if (bound_pass[c] < 0 && free_wait[c] > 0) begin
          free_wait[c]--;
        end
      end
      if (pass_done.valid) begin
        check(|ctx_release, "pass_done without a release");
      end

      // Bind the oldest unbound pass to a free context
      for (int c = 0; c < NUM_CTX; c++) begin
        if (bind_enable && bound_pass[c] < 0 && free_wait[c] == 0 && !ctx_bound[c]
            && next_bind < num_passes && $urandom_range(
                3
            ) == 0) begin
          ctx_bound[c]          <= 1'b1;
          ctx_pass[c]           <= PASS_ID_W'(next_bind);
          ctx_part[c].tiles_x   <= TILE_COORD_W'(p_tiles_x[next_bind]);
          ctx_part[c].tiles_y   <= TILE_COORD_W'(p_tiles_y[next_bind]);
          ctx_part[c].num_slots <= 3'(p_slots[next_bind]);
          bound_pass[c]    = next_bind;
          bind_cycle[c]    = cycle;
          p_ctx[next_bind] = c;
          next_bind++;
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List model: entries committed by the list writer stand-in
  // ---------------------------------------------------------------------------
  int          e_ctx  [$];
  int          e_pass [$];
  int          e_tri  [$];
  int          e_tile [$];
  int          e_seq  [$];
  int unsigned e_epoch[$];
  int          e_done [$];

  function automatic void add_entries(int c, int p, int i);
    for (int k = 0; k < tri_num_tiles(p, i); k++) begin
      e_ctx.push_back(c);
      e_pass.push_back(p);
      e_tri.push_back(i);
      e_tile.push_back(tri_tile(p, i, k));
      e_seq.push_back(tri_seq(p, i));
      e_epoch.push_back(epoch[c]);
      e_done.push_back(0);
      table_epoch[entry_addr(c, tri_tile(p, i, k))] = epoch[c];
    end
  endfunction

  // Every primitive-tile pair of a finished pass is rendered exactly once
  function automatic void check_pairs(int c, int p);
    int count[longint];
    int bad;
    bad = 0;
    foreach (e_pass[j]) begin
      if (e_pass[j] == p && e_ctx[j] == c) begin
        longint key;
        key = longint'(e_tri[j]) * 4096 + longint'(e_tile[j]);
        if (!count.exists(key)) begin
          count[key] = 0;
        end
        count[key] += e_done[j];
        if (e_done[j] != 1) begin
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf("pass %0d: %0d list entries rendered other than once", p, bad));
    bad = 0;
    for (int i = 0; i < p_beats[p]; i++) begin
      for (int k = 0; k < tri_num_tiles(p, i); k++) begin
        longint key;
        key = longint'(i) * 4096 + longint'(tri_tile(p, i, k));
        if (!count.exists(key) || count[key] != 1) begin
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf("pass %0d: %0d primitive-tile pairs not rendered exactly once", p, bad
          ));
    pairs_checked++;
  endfunction

  function automatic void drop_entries(int c, int p);
    for (int j = e_pass.size() - 1; j >= 0; j--) begin
      if (e_pass[j] == p && e_ctx[j] == c) begin
        e_ctx.delete(j);
        e_pass.delete(j);
        e_tri.delete(j);
        e_tile.delete(j);
        e_seq.delete(j);
        e_epoch.delete(j);
        e_done.delete(j);
      end
    end
  endfunction

  int pairs_checked;

  // ---------------------------------------------------------------------------
  // Epoch changes: pass start and flush
  // ---------------------------------------------------------------------------
  int epoch_seen;
  int fl_phase[NUM_CTX];
  int unsigned fl_epoch[NUM_CTX];

  // Epoch and clean-count model. The epoch advances by one at BIN and at
  // each flush, and from 0xFFFFFFFF to one. The clean count is zero after
  // reset, a new table base or an EPOCH write at or below the current epoch,
  // and is the end of the last clear otherwise. The memory model never
  // answers a clear write with an error.
  int unsigned m_epoch      [NUM_CTX];
  int unsigned m_clean      [NUM_CTX];
  longint      m_base       [NUM_CTX];
  bit          m_wrote_above[NUM_CTX];
  bit          m_cleared    [NUM_CTX];
  int          m_clear_ctx;
  int unsigned m_clear_end;
  int          wraps_seen   [NUM_CTX];
  int          wrap_clears;
  int          wrap_clears_flush[NUM_CTX];
  int          clears_checked;
  int          write_no_clear;

  task automatic write_epoch(int c, int unsigned value);
    epoch_wr      <= 1'b1;
    epoch_wr_ctx  <= CTX_W'(c);
    epoch_wr_data <= value;
    @(posedge clk);
    epoch_wr <= 1'b0;
    if (value <= m_epoch[c]) begin
      m_clean[c] = 0;
    end
    m_wrote_above[c] = (value > m_epoch[c]);
    m_cleared[c]     = 1'b0;
    m_epoch[c]       = value;
    @(posedge clk);
    check(epoch[c] == value, $sformatf("EPOCH %h after a write of %h", epoch[c], value));
  endtask

  task automatic check_epoch_change();
    if (rst_n && epoch_change) begin
      int p;
      int c;
      c = int'(bin_ctx);
      p = bound_pass[c];
      check(p >= 0, $sformatf("epoch change of unbound context %0d", c));
      if (p >= 0) begin
        int unsigned expected;
        check(epoch[c] != 0, "epoch zero in use");
        expected = (m_epoch[c] == 32'hFFFF_FFFF) ? 32'd1 : m_epoch[c] + 1;
        check(epoch[c] == expected, $sformatf(
              "context %0d epoch %h after %h, expected %h", c, epoch[c], m_epoch[c], expected));
        if (m_epoch[c] == 32'hFFFF_FFFF) begin
          wraps_seen[c]++;
          // The wrap cleared every entry that can carry epoch one
          for (int t = 0; t < p_tiles_x[p] * p_tiles_y[p]; t++) begin
            check(table_rd(entry_addr(c, t)) != epoch[c], $sformatf(
                  "entry of tile %0d holds epoch %h after the wrap", t, epoch[c]));
          end
        end
        m_epoch[c] = epoch[c];
        if (p_epoch[p] == 0) begin
          check(fl_phase[c] == 0, "pass start epoch change during a flush");
          check(m_clean[c] >= p_tiles_x[p] * p_tiles_y[p], $sformatf(
                "pass %0d binning with %0d tiles and a clean count of %0d", p,
                p_tiles_x[p] * p_tiles_y[p], m_clean[c]));
          if (m_wrote_above[c] && !m_cleared[c]) begin
            write_no_clear++;
          end
          m_wrote_above[c] = 1'b0;
          for (int t = 0; t < p_tiles_x[p] * p_tiles_y[p]; t++) begin
            check(table_rd(entry_addr(c, t)) != epoch[c], $sformatf(
                  "stale entry of tile %0d matches epoch %h in pass %0d", t, epoch[c], p));
          end
        end else begin
          check(fl_phase[c] == 9 || ctx_abort[c], $sformatf(
                "flush epoch change of context %0d in phase %0d", c, fl_phase[c]));
          check(epoch[c] == p_epoch[p] + 1 || (p_epoch[p] == '1 && epoch[c] == 1), $sformatf(
                "flush epoch %h after %h", epoch[c], p_epoch[p]));
          if (fl_phase[c] == 9) begin
            fl_phase[c] = 10;
          end
        end
        p_epoch[p] = epoch[c];
        epoch_seen++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Setup: triangle input and the replay buffer
  // ---------------------------------------------------------------------------
  int              rq             [      $];  // triangle index, -1 for the marker
  int              rq_sent;
  bit              fenced;
  int              in_next;
  bit              eop_wait_low;
  bit              top_hold;
  int              commit_wait;
  int              eop_wait;
  int              drained_wait;
  bit              p_lc_valid     [      $];
  int              p_lc_seq       [      $];
  longint unsigned p_lc_attr      [      $];
  bit              lm_expect      [NUM_CTX];
  bit              lm_was_bin     [NUM_CTX];
  int              lm_after       [NUM_CTX];
  int              exp_n          [NUM_CTX];
  int              too_small_exp;
  int              frees_early;
  int              lm_bin_exits;
  bit              exit_armed     [NUM_CTX];
  int              exit_overflows;
  int              too_small_seen;

  function automatic int bin_pass();
    return bound_pass[bin_ctx];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      eop_accepted      <= 1'b0;
      eop_done          <= 1'b0;
      setup_drained     <= 1'b1;
      oldest_valid      <= 1'b0;
      oldest_eop        <= 1'b0;
      oldest_seq        <= '0;
      oldest_attr       <= '0;
      last_commit_valid <= 1'b0;
      last_commit_seq   <= '0;
      last_commit_attr  <= '0;
      rq.delete();
      rq_sent      = 0;
      fenced       = 1'b0;
      in_next      = 0;
      eop_wait_low = 1'b0;
      top_hold     = 1'b0;
      commit_wait  = 0;
      eop_wait     = -1;
      drained_wait = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        lm_expect[c]  = 1'b0;
        lm_after[c]   = 0;
        exit_armed[c] = 1'b0;
      end
    end else begin
      int bp;
      check_epoch_change();
      eop_accepted <= 1'b0;
      eop_done     <= 1'b0;
      bp = bin_pass();

      // Fence, replay and abort as setup sees them
      if (pipe_flush) begin
        check(ctx_abort[bin_ctx] || ctx_state[bin_ctx] == ST_FENCE, "pipe flush outside a fence");
        fenced       = 1'b1;
        rq_sent      = 0;
        eop_wait     = -1;
        drained_wait = $urandom_range(4);
      end
      if (replay) begin
        check(fenced, "replay without a fence");
        fenced      = 1'b0;
        // Now and then the replayed primitive commits late, so the marker can
        // be taken first and the context leaves BIN with the watermark off
        commit_wait = ($urandom_range(3) == 0) ? $urandom_range(80, 40) : $urandom_range(8, 3);
        // The marker goes in well before the replayed primitive commits
        if (bp >= 0 && p_ovf_mode[bp] == OVF_EXIT && p_exit_stage[bp] == 0) begin
          p_exit_stage[bp] = 1;
          commit_wait      = 80;
        end
      end
      if (bin_drop) begin
        rq.delete();
        rq_sent  = 0;
        fenced   = 1'b0;
        eop_wait = -1;
      end
      if (drained_wait > 0) begin
        drained_wait--;
      end
      setup_drained <= (drained_wait == 0);

      // Input in submission order
      if (!bin_enable) begin
        eop_wait_low = 1'b0;
      end
      if (bin_enable && !eop_wait_low && next_input < num_passes) begin
        int p;
        p = next_input;
        check(int'(bin_ctx) == p_ctx[p] && bound_pass[p_ctx[p]] == p, $sformatf(
              "binning context %0d, input belongs to pass %0d", bin_ctx, p));
        check(!bin_drop || p_abort_exp[p] || p_abort_race[p], $sformatf(
              "input of pass %0d dropped", p));
        check(bin_drop || !fenced, "input taken while fenced");
        // A too-small pass keeps its marker back until the error, because the
        // watermark counts again once the marker leaves BIN
        if ((bin_drop || rq.size() < REPLAY_MAX) && $urandom_range(2) != 0
            && !(in_next == p_beats[p] && p_ovf_mode[p] == OVF_TOO_SMALL && !bin_drop
                 && (overflow[p_ctx[p]] || replay))
            && !(in_next == p_beats[p] && !bin_drop && p_ovf_left[p] > 0
                 && p_ovf_mode[p] == OVF_TOP_EMPTY)
            && !(in_next == p_beats[p] && !bin_drop && p_ovf_mode[p] == OVF_TOP_RACE && p % 2 == 1
                 && (p_ovf_left[p] > 0 || top_hold))
            && !(in_next == p_beats[p] && !bin_drop && p_ovf_mode[p] == OVF_EXIT
                 && p_exit_stage[p] == 0)) begin
          if (in_next == p_beats[p]) begin
            eop_accepted <= 1'b1;
            eop_wait_low = 1'b1;
            in_next      = 0;
            next_input++;
            if (!bin_drop) begin
              rq.push_back(-1);
            end
          end else begin
            if (!bin_drop) begin
              rq.push_back(in_next);
            end
            in_next++;
          end
        end
      end

      // Walker: one entry per clock into the pipeline, and an entry takes at
      // least two clocks to reach the list writer
      if (!fenced && rq_sent < rq.size()) begin
        if (rq_sent == 0 && commit_wait < 2) begin
          commit_wait = 2;
        end
        rq_sent++;
      end

      // List writer: commit in order, the marker after its tail flush
      if (commit_wait > 0) begin
        commit_wait--;
      end
      if (!fenced && !pipe_flush && rq_sent > 0 && bp >= 0) begin
        if (rq[0] >= 0) begin
          if (commit_wait == 0) begin
            int i;
            i = rq[0];
            add_entries(int'(bin_ctx), bp, i);
            p_lc_valid[bp] = 1'b1;
            p_lc_seq[bp]   = tri_seq(bp, i);
            p_lc_attr[bp]  = tri_attr(bp, i);
            if (lm_expect[bin_ctx] && tri_seq(bp, i) >= exp_n[bin_ctx]) begin
              lm_expect[bin_ctx] = 1'b0;
              lm_after[bin_ctx]  = 3;
            end
            void'(rq.pop_front());
            rq_sent--;
            commit_wait = ($urandom_range(9) == 0) ? $urandom_range(40) : $urandom_range(4);
          end
        end else if (eop_wait < 0) begin
          eop_wait = $urandom_range(60, 3);
        end else if (eop_wait == 0) begin
          eop_done <= 1'b1;
          void'(rq.pop_front());
          rq_sent--;
          eop_wait           = -1;
          lm_expect[bin_ctx] = 1'b0;
        end else begin
          eop_wait--;
        end
      end

      // Replay-buffer outputs
      oldest_valid <= (rq.size() > 0);
      oldest_eop   <= (rq.size() > 0) && (rq[0] < 0);
      if (rq.size() > 0 && rq[0] >= 0 && bp >= 0) begin
        oldest_seq  <= SEQ_W'(tri_seq(bp, rq[0]));
        oldest_attr <= ADDR_W'(tri_attr(bp, rq[0]));
      end
      if (bp >= 0) begin
        last_commit_valid <= p_lc_valid[bp];
        last_commit_seq   <= SEQ_W'(p_lc_seq[bp]);
        last_commit_attr  <= ADDR_W'(p_lc_attr[bp]);
      end else begin
        last_commit_valid <= 1'b0;
      end

      // Low watermark off from the replay until the first primitive commits
      for (int c = 0; c < NUM_CTX; c++) begin
        // Leaving BIN for ENDING turns the watermark back on
        if (lm_was_bin[c] && ctx_state[c] == ST_ENDING && bin_ctx == CTX_W'(c)) begin
          check(!low_mark_off, "low watermark still off after the context left BIN for ENDING");
          if (lm_expect[c]) begin
            lm_bin_exits++;
            if (bound_pass[c] >= 0 && p_ovf_mode[bound_pass[c]] == OVF_EXIT
                && p_exit_stage[bound_pass[c]] == 1) begin
              p_exit_stage[bound_pass[c]] = 2;
              exit_armed[c] = 1'b1;
            end
          end
        end
        if (ctx_abort[c] || !(ctx_state[c] inside {ST_BIN, ST_ENDING})
            || (lm_was_bin[c] && ctx_state[c] == ST_ENDING)) begin
          lm_expect[c] = 1'b0;
        end
        lm_was_bin[c] = (ctx_state[c] == ST_BIN);
        if (lm_expect[c] && bin_ctx == CTX_W'(c)) begin
          check(low_mark_off, "low watermark on before the first primitive after a flush");
        end
        if (lm_after[c] > 0) begin
          lm_after[c]--;
          if (lm_after[c] == 0) begin
            check(!low_mark_off || (bin_ctx != CTX_W'(c)),
                  "low watermark still off after the first primitive committed");
          end
        end
      end
    end
  end

  // Without the standby stand-in the resident lookup finds no line. With it
  // the lookup stand-in below answers.
  always @(posedge clk) begin
    res_empty <= rst_n && !sb_enable && res_start;
  end

  // Standby tile: with sb_enable set, the tile of the first entry of the
  // binning context's epoch, which has committed and lies below every fence
  // of the epoch, and a resident flag drawn at each epoch change
  bit sb_enable;
  bit sb_flag;
  bit sb_record;
  int sb_with_line;
  int sb_direct;
  int sb_first_scans;
  bit sb_res_seen[NUM_CTX];

  // Tail flush and idle. With tf_long set the flush runs on long after the
  // chosen tile's first_ready, as a walk over many store lines does.
  int tf_wait;
  int fr_wait;
  bit tf_long;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_flush_done <= 1'b0;
      first_ready     <= 1'b0;
      lw_idle         <= 1'b0;
      tf_wait = -1;
      fr_wait = -1;
    end else begin
      tail_flush_done <= 1'b0;
      first_ready     <= 1'b0;
      if (fr_wait == 0) begin
        first_ready <= 1'b1;
        fr_wait = -1;
      end else if (fr_wait > 0) begin
        fr_wait--;
      end
      if (tail_flush) begin
        check(tf_wait < 0, "second tail flush before the first is done");
        tf_wait = $urandom_range(50, 1);
        if (first_wait && tf_long) begin
          tf_wait = $urandom_range(400, 200);
          fr_wait = $urandom_range(60, 1);
        end else if (first_wait) begin
          tf_wait = $urandom_range(60, 10);
          fr_wait = $urandom_range(tf_wait - 5, 1);
        end
      end else if (tf_wait > 0) begin
        tf_wait--;
      end else if (tf_wait == 0) begin
        tail_flush_done <= 1'b1;
        tf_wait = -1;
        if (fl_phase[bin_ctx] == 2) begin
          fl_phase[bin_ctx] = skip_early[bin_ctx] ? 4 : 3;
          skip_early[bin_ctx] = 1'b0;
        end
      end
      lw_idle <= (eop_wait < 0) && (tf_wait < 0) && !(bin_enable && $urandom_range(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Heap: overflow, page frees and rebuild
  // ---------------------------------------------------------------------------
  int free_wait_q[$];
  int free_ctx_q[$];
  int rebuilds;
  int rebuild_wait;
  int frees_seen;
  int flush_frees;
  bit exp_keep_all[NUM_CTX];
  int exp_keep[NUM_CTX];
  int prev_state[NUM_CTX];
  bit prev_resume_ok;
  bit prev_marker_oldest;
  bit prev_eop_done;
  int waits_resumed;
  int waits_fenced;
  int resume_pulses;
  int fence_drops;
  int fence_drops_marker;
  int overflows_raised;

  // A render is complete when every tile it visited is stored
  // A free of the other context may still be under way at a release
  function automatic bit free_pending(int c);
    bit pending;
    pending = 1'b0;
    foreach (free_ctx_q[k]) begin
      pending |= (free_ctx_q[k] == c);
    end
    return pending;
  endfunction

  function automatic bit render_complete();
    bit ok;
    ok = !scan_active && await_go.size() == 0 && in_raster_slot.size() == 0 && ld_out == 0
      && st_out == 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ok &= (slot_state[s] inside {0, 6});
    end
    return ok;
  endfunction

  // The list reader's last read of the render: the scan has ended and every
  // tile handed off has left the list reader
  function automatic bit reads_complete();
    return !scan_active && await_go.size() == 0 && in_raster_slot.size() == 0;
  endfunction

  function automatic bit ovf_trigger(int c, int p);
    case (p_ovf_mode[p])
      OVF_RANDOM: return $urandom_range(p_fences[p] > 0 ? 25 : 120) == 0;
      OVF_TOO_SMALL: return p_lc_valid[p] && $urandom_range(10) == 0;
      OVF_FIRST: return rq.size() > 0 && rq[0] == 0 && rq_sent > 0 && !p_lc_valid[p];
      OVF_LAST: return ctx_state[c] == ST_ENDING && rq.size() > 1 && rq[0] >= 0 && rq_sent > 0;
      OVF_EMPTY: return ctx_state[c] == ST_BIN && rq.size() == 0 && p_lc_valid[p];
      OVF_TOP_EMPTY:
      return ctx_state[c] == ST_BIN && rq.size() == 0 && p_lc_valid[p] && p_lc_seq[p] == SEQ_TOP;
      // With no older pass the context fences at once instead of waiting
      OVF_TOP_RACE:
      return rq.size() > 0 && rq[0] == p_beats[p] - 1 && rq_sent > 0
          && ctx_state[NUM_CTX-1-c] inside {0, 1, 2};
      OVF_EXIT: return rq.size() > 0 && rq[0] == 0 && rq_sent > 0 && !p_lc_valid[p];
      default: return 1'b0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      free_ready <= 1'b0;
      free_done  <= 1'b0;
      heap_ready <= 1'b1;
      overflow   <= '0;
      resume_ok  <= 1'b0;
      free_wait_q.delete();
      free_ctx_q.delete();
      rebuild_wait = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        fl_phase[c]   = 0;
        skip_early[c] = 1'b0;
        prev_state[c] = 0;
      end
    end else begin
      free_done <= 1'b0;
      if (free_valid && free_ready) begin
        int c;
        c = int'(free_req.ctx);
        check(bound_pass[c] >= 0, "free for an unbound context");
        check(free_wait_q.size() == 0, "second free request before free_done");
        // A request granted before an abort may still be presented after it
        case (ctx_abort[c] ? FREE_CONTEXT : free_req.kind)
          FREE_CONTEXT: begin
            check(fl_phase[c] == 0, "context freed during a flush");
            if (bound_pass[c] >= 0 && free_req.kind == FREE_CONTEXT) begin
              p_frees[bound_pass[c]]++;
            end
          end
          FREE_LIST_ALL: begin
            check(fl_phase[c] == 4 && reads_complete(), $sformatf(
                  "list pages freed before the list reader's last read (phase %0d, %0d %0d %0d %0d %0d slots %0d %0d %0d %0d abort %0d ctxabort %b)",
                  fl_phase[c],
                  scan_active,
                  await_go.size(),
                  in_raster_slot.size(),
                  ld_out,
                  st_out,
                  slot_state[0],
                  slot_state[1],
                  slot_state[2],
                  slot_state[3],
                  p_abort_exp[bound_pass[c]],
                  ctx_abort
                  ));
            fl_phase[c] = 6;
            flush_frees++;
            if (!render_complete()) begin
              frees_early++;
            end
          end
          FREE_VERTEX_TO: begin
            check(fl_phase[c] == 7 && !exp_keep_all[c], $sformatf(
                  "vertex pages freed in flush phase %0d", fl_phase[c]));
            check(int'(free_req.keep_page) == exp_keep[c], $sformatf(
                  "kept page %0d, expected %0d", free_req.keep_page, exp_keep[c]));
            fl_phase[c] = 8;
            flush_frees++;
          end
          default: check(1'b0, "free of the whole vertex log");
        endcase
        free_wait_q.push_back($urandom_range(80, 2));
        free_ctx_q.push_back(c);
        frees_seen++;
      end
      free_ready <= ($urandom_range(1) == 0);
      // A heap error halts the free under way, which then never reports done
      if (heap_error) begin
        free_wait_q.delete();
        free_ctx_q.delete();
      end
      if (free_wait_q.size() > 0) begin
        if (free_wait_q[0] == 0) begin
          int c;
          c = free_ctx_q[0];
          free_done <= 1'b1;
          // Freed pages end every overflow
          overflow  <= '0;
          if (fl_phase[c] == 6) begin
            fl_phase[c] = exp_keep_all[c] ? 9 : 7;
          end else if (fl_phase[c] == 8) begin
            fl_phase[c] = 9;
          end
          void'(free_wait_q.pop_front());
          void'(free_ctx_q.pop_front());
        end else begin
          free_wait_q[0]--;
        end
      end
      if (rebuild) begin
        rebuilds++;
        rebuild_wait = $urandom_range(40, 5);
        heap_ready <= 1'b0;
      end else if (rebuild_wait > 0) begin
        rebuild_wait--;
        if (rebuild_wait == 0) begin
          heap_ready <= 1'b1;
        end
      end

      // Overflow of the binning context
      for (int c = 0; c < NUM_CTX; c++) begin
        int p;
        p = bound_pass[c];
        if (p >= 0 && !overflow[c] && !(free_wait_q.size() > 0 && free_wait_q[0] == 0)
            && p_ovf_left[p] > 0 && (ctx_state[c] inside {ST_BIN, ST_ENDING}) && !low_mark_off
            && !ctx_abort[c] && bin_ctx == CTX_W'(c) && ovf_trigger(
                c, p
            )) begin
          overflow[c] <= 1'b1;
          resume_ok   <= (p_ovf_mode[p] != OVF_TOO_SMALL) && ($urandom_range(2) == 0);
          // Hold the first primitive back so that the fence meets it
          if (p_ovf_mode[p] inside {OVF_FIRST, OVF_EXIT}) begin
            commit_wait = 12;
          end
          // The last triangle commits after the overflow is seen and before
          // the fence pulse reaches the list writer
          if (p_ovf_mode[p] == OVF_TOP_RACE) begin
            commit_wait = 2;
            top_hold    = (p % 2 == 1);
          end
          p_ovf_left[p]--;
          overflows_raised++;
        end
      end

      // Stack empty in the clock after the context left BIN for ENDING, with
      // the replayed primitive still uncommitted. The watermark is back on
      // there, so this must fence and not report the heap too small.
      for (int c = 0; c < NUM_CTX; c++) begin
        if (exit_armed[c]) begin
          exit_armed[c] = 1'b0;
          if (ctx_state[c] == ST_ENDING && bin_ctx == CTX_W'(c) && !ctx_abort[c] && !overflow[c]
              && rq.size() > 0 && rq[0] >= 0
              && !(free_wait_q.size() > 0 && free_wait_q[0] == 0)) begin
            overflow[c] <= 1'b1;
            resume_ok   <= 1'b0;
            exit_overflows++;
            overflows_raised++;
          end
        end
      end

      // Replay ends the flush; a too-small pass overflows again at once. A
      // replay before N is taken drops a fence that would wrap N to 0.
      if (replay) begin
        top_hold = 1'b0;
      end
      if (replay && fl_phase[bin_ctx] == 0) begin
        int p;
        p = bound_pass[bin_ctx];
        check(p >= 0 && p_lc_valid[p] && p_lc_seq[p] == SEQ_TOP && !(rq.size() > 0 && rq[0] >= 0),
              "fence dropped before the last sequence number committed");
        fence_drops++;
        fence_drops_marker += (rq.size() > 0);
      end else if (replay) begin
        int c;
        int p;
        c = int'(bin_ctx);
        p = bound_pass[c];
        check(fl_phase[c] == 10, $sformatf("replay in flush phase %0d", fl_phase[c]));
        fl_phase[c]  = 0;
        skip_early[c] = 1'b0;
        lm_expect[c] = 1'b1;
        if (p >= 0 && p_ovf_mode[p] == OVF_TOO_SMALL && p_ovf_left[p] == 0) begin
          overflow[c] <= 1'b1;
          p_abort_exp[p] = 1'b1;
          too_small_exp++;
        end
      end

      // Leaving the wait for the older pass follows resume_ok. A wait that
      // ends in binning tells the list writer, which may then ask for pages.
      for (int c = 0; c < NUM_CTX; c++) begin
        if (resume[c] && !ctx_abort[c]) begin
          check(prev_state[c] == ST_WAIT_OLDER && ctx_state[c] inside {ST_BIN, ST_ENDING},
                $sformatf("resume pulse of context %0d from state %0d to %0d", c, prev_state[c],
                          ctx_state[c]));
          resume_pulses++;
        end
        if (prev_state[c] == ST_WAIT_OLDER && ctx_state[c] != ST_WAIT_OLDER && !ctx_abort[c]) begin
          if (ctx_state[c] == ST_FENCE) begin
            check(!prev_resume_ok, "fence after the wait although resume_ok was high");
            waits_fenced++;
          end else if (ctx_state[c] == ST_BIN || (ctx_state[c] == ST_ENDING && !prev_marker_oldest)) begin
            check(prev_resume_ok, "resumed without resume_ok");
            check(resume[c], "wait resumed in binning with no resume pulse");
            waits_resumed++;
          end else begin
            check(
                (ctx_state[c] == ST_ENDING && prev_marker_oldest) || (prev_eop_done
                  && ctx_state[c] == 5),
                $sformatf("left the wait for state %0d", ctx_state[c]));
          end
        end
        if (ctx_abort[c]) begin
          fl_phase[c] = 0;
          skip_early[c] = 1'b0;
        end
        prev_state[c] = int'(ctx_state[c]);
      end
      prev_resume_ok     = resume_ok;
      prev_marker_oldest = oldest_valid && oldest_eop;
      prev_eop_done      = eop_done;
    end
  end

  // Fence log, fence point and the kept page
  int fences_seen;
  int cov_fence_first;
  int cov_fence_marker;
  int cov_fence_empty;
  int cov_two_flushes;
  int cov_fence_ctx[NUM_CTX];
  int flushes_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fence_event) begin
        int c;
        int p;
        int n;
        c = int'(bin_ctx);
        p = bound_pass[c];
        check(p >= 0 && ctx_state[c] == ST_FENCE, "fence event outside a fence");
        if (p >= 0) begin
          exp_keep_all[c] = 1'b0;
          if (rq.size() > 0 && rq[0] >= 0) begin
            n           = tri_seq(p, rq[0]);
            exp_keep[c] = tri_page(p, rq[0]);
          end else if (p_lc_valid[p]) begin
            n           = p_lc_seq[p] + 1;
            exp_keep[c] = int'((p_lc_attr[p] - HEAP_A) >> 12);
          end else begin
            n               = 0;
            exp_keep_all[c] = 1'b1;
          end
          check(n <= SEQ_TOP, $sformatf("pass %0d fenced past the last sequence number", p));
          check(int'(fence_seq) == n, $sformatf(
                "pass %0d fenced at %0d, expected %0d", p, fence_seq, n));
          check(fence_pass == PASS_ID_W'(p), "fence log pass");
          check(fl_phase[c] == 0, "fence during a flush");
          exp_n[c]    = n;
          fl_phase[c] = 1;
          p_fences[p]++;

          // Cover points
          cov_fence_ctx[c]++;
          cov_two_flushes += (p_fences[p] == 2);
          cov_fence_first += (rq.size() > 0 && rq[0] == 0 && !p_lc_valid[p]);
          cov_fence_empty += (rq.size() == 0);
          cov_fence_marker += (rq.size() > 0 && rq[0] >= 0 && rq[rq.size()-1] < 0);
        end
        fences_seen++;
      end
      if (tail_flush) begin
        check(fl_phase[bin_ctx] == 1 || ctx_abort[bin_ctx], $sformatf(
              "tail flush in flush phase %0d", fl_phase[bin_ctx]));
        if (fl_phase[bin_ctx] == 1) begin
          fl_phase[bin_ctx] = 2;
        end
      end
      if (flush_event) begin
        // The pulse follows the load job by one clock of 2 ns
        check(flush_due > 0 && $realtime == flush_due_time + 2.0, $sformatf(
              "flush pulse with %0d first tiles due, the last at %0t", flush_due,
              flush_due_time));
        if (flush_due > 0) flush_due--;
        flushes_seen++;
      end
      if (err_out.valid) begin
        check(err_out.code == ERR_HEAP_TOO_SMALL || err_out.code == ERR_BUS, "error code");
        if (err_out.code == ERR_HEAP_TOO_SMALL) begin
          too_small_seen++;
          check(err_out.ctx == bin_ctx, "heap-too-small context");
        end else begin
          check(1'b0, $sformatf("bus error reported by the unit at %h", err_out.addr));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List reader: tile scan and slot hand-off
  // ---------------------------------------------------------------------------
  bit scan_active;
  int scan_pass;
  int scan_ctx;
  bit scan_partial;
  int scan_fence;
  int unsigned scan_epoch;
  bit scan_read_ok;
  int visit[$];
  int found_gap;
  int await_go[$];
  int in_raster_slot[$];
  int in_raster_wait[$];
  int renders_partial;
  int renders_final;
  int max_tiles_seen;

  // A partial render counts as a flush when its first tile starts, which is
  // when the sequencer hands that tile's load job over. One with no tile
  // below N is not counted.
  bit tile_started;
  int renders_partial_tiles;
  int flush_due;
  realtime flush_due_time;

  function automatic bit has_entries(int c, int p, int t);
    foreach (e_pass[j]) begin
      if (e_ctx[j] == c && e_pass[j] == p && e_tile[j] == t && e_epoch[j] == scan_epoch
          && (!scan_partial || e_seq[j] < scan_fence)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void render_tile(int c, int p, int t);
    foreach (e_pass[j]) begin
      if (e_ctx[j] == c && e_pass[j] == p && e_tile[j] == t && e_epoch[j] == scan_epoch
          && (!scan_partial || e_seq[j] < scan_fence)) begin
        e_done[j]++;
      end
    end
  endfunction

  // Bookkeeping at the start of a render: by its scan, or by its first tile
  // when that starts ahead
  bit early_open;
  bit first_scan;
  // A skip scan taken while the tail flush still runs waits for scan_open,
  // and one of an aborted render ends there on scan_stop
  bit skip_early[NUM_CTX];
  bit skip_scan;
  int skip_early_seen;
  int skip_stopped;
  int skip_open_waits;
  int early_tile;
  int cur_ctx;
  int cur_pass;
  bit cur_partial;
  bit cur_read_ok;

  task automatic open_render(int c, bit partial, int fence_seq, int unsigned scan_ep, bit early);
    int p;
    p = bound_pass[c];
    check(!scan_active, "scan while a scan is active");
    check(p >= 0, $sformatf("render of unbound context %0d", c));
    for (int q = 0; q < p; q++) begin
      check(p_done[q] || (!partial && (p_rendered[q] || p_abort_exp[q])), $sformatf(
            "pass %0d rendered before pass %0d", p, q));
    end
    // A render starts once the previous render's jobs have left the load and
    // store unit. Their write responses may still be outstanding.
    check(early || (ld_out == 0 && st_out == 0 && ldst_jobs_idle), $sformatf(
          "render started before the previous jobs left the load and store unit (%0d %0d %0d %0d %0d %0d %0d)",
          ld_out,
          st_out,
          writes_out,
          ldst_jobs_idle,
          aw_addr_q.size(),
          b_id.size(),
          ar_addr_q.size()
          ));
    if (p >= 0) begin
      check(scan_ep == epoch[c] && scan_ep == p_epoch[p],
            "scan epoch differs from the pass epoch");
      if (!early) begin
        check(render_pass == PASS_ID_W'(p) && render_ctx == CTX_W'(c), "render context");
      end
      if (partial) begin
        check(fl_phase[c] == 3 || (early && fl_phase[c] == 2) || ctx_abort[c], $sformatf(
              "partial render in flush phase %0d", fl_phase[c]));
        check(fence_seq == exp_n[c], $sformatf(
              "partial render below %0d, fenced at %0d", fence_seq, exp_n[c]));
        if (fl_phase[c] == 3 && !early) begin
          fl_phase[c] = 4;
        end
      end else begin
        check(fl_phase[c] == 0, "final render during a flush");
        p_rendered[p] = 1'b1;
        next_render   = p + 1;
      end
      // Stored bits in memory match every earlier partial render of the pass
      scan_read_ok = (p_partials[p] > 0);
      if (scan_read_ok) begin
        check_bitmap(c, p);
      end
      // The stored-bitmap model follows a render started with its first tile
      // from its start
      if (early) begin
        cur_ctx     = c;
        cur_pass    = p;
        cur_partial = 1'b1;
        cur_read_ok = (p_partials[p] > 0);
        check(bm_idle(), "render started before the previous stored bits were acknowledged");
      end
      tile_started = 1'b0;
      if (partial) begin
        p_partials[p]++;
        renders_partial++;
      end else begin
        renders_final++;
      end
      scan_pass     = p;
      scan_ctx      = c;
      scan_partial  = partial;
      scan_fence    = fence_seq;
      scan_epoch    = scan_ep;
      num_slots_cur = p_slots[p];
      visit.delete();
      if (!early) begin
        for (int t = 0; t < p_tiles_x[p] * p_tiles_y[p]; t++) begin
          if (!partial || has_entries(c, p, t)) begin
            visit.push_back(t);
          end
        end
      end
      if (p_tiles_x[p] * p_tiles_y[p] > max_tiles_seen) begin
        max_tiles_seen = p_tiles_x[p] * p_tiles_y[p];
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_ready  <= 1'b0;
      scan_done   <= 1'b0;
      found_valid <= 1'b0;
      go_ready    <= 1'b0;
      lr_idle     <= 1'b1;
      scan_active = 1'b0;
      skip_scan   = 1'b0;
      foreach (skip_early[c]) begin
        skip_early[c] = 1'b0;
      end
      await_go.delete();
      visit.delete();
    end else begin
      scan_done <= 1'b0;
      if (scan_active && skip_scan && scan_open) begin
        check(!skip_early[scan_ctx], "scan_open before tail_flush_done");
      end
      // A partial render that starts with its first tile ahead of the scan
      // is opened here, and its two scan commands only fill the visit list
      if (u_dut.render_start && u_dut.render_first) begin
        open_render(int'(u_dut.render_start_ctx), 1'b1, exp_n[u_dut.render_start_ctx],
                    epoch[u_dut.render_start_ctx], 1'b1);
        early_open = 1'b1;
        early_tile = int'(u_dut.first_tile);
        await_go.push_back(early_tile);
      end
      if (scan_valid && scan_ready && scan.first_valid) begin
        int t;
        t = int'(scan.first_tile);
        check(!scan_active, "scan while a scan is active");
        check(early_open && scan.partial && int'(scan.ctx) == scan_ctx,
              "first-tile scan outside a render started ahead");
        check(sb_valid ? (t == int'(sb_tile)) : (t == lk_tile), $sformatf(
              "first tile %0d, standby tile %0d, oldest tile %0d", t, sb_tile, lk_tile));
        check(int'(scan.first_x) == t % p_tiles_x[scan_pass]
              && int'(scan.first_y) == t / p_tiles_x[scan_pass], $sformatf(
              "first tile %0d at x %0d y %0d", t, scan.first_x, scan.first_y));
        check(has_entries(scan_ctx, scan_pass, t), $sformatf(
              "first tile %0d has no entry below the fence", t));
        visit.delete();
        visit.push_back(t);
        skip_scan     = 1'b0;
        first_scan    = 1'b1;
        scan_active   = 1'b1;
        found_gap     = $urandom_range(5);
        sb_first_scans++;
      end else if (scan_valid && scan_ready && scan.skip_valid) begin
        int c;
        c = int'(scan.ctx);
        check(!scan_active, "scan while a scan is active");
        check(early_open && scan.partial && c == scan_ctx, "skip scan outside a render started ahead");
        check(fl_phase[c] inside {2, 3} || ctx_abort[c], $sformatf(
              "skip scan in flush phase %0d", fl_phase[c]));
        if (fl_phase[c] == 3) begin
          fl_phase[c] = 4;
        end else if (fl_phase[c] == 2) begin
          skip_early[c] = 1'b1;
          skip_early_seen++;
        end
        skip_scan = 1'b1;
        early_open = 1'b0;
        first_scan = 1'b0;
        visit.delete();
        for (int t = 0; t < p_tiles_x[scan_pass] * p_tiles_y[scan_pass]; t++) begin
          if (t != int'(scan.skip_tile) && has_entries(c, scan_pass, t)) begin
            visit.push_back(t);
          end
        end
        scan_active = 1'b1;
        found_gap   = $urandom_range(5);
        if (visit.size() == 0) begin
          scan_done <= 1'b1;
          scan_active = 1'b0;
        end
      end else if (scan_valid && scan_ready) begin
        early_open = 1'b0;
        first_scan = 1'b0;
        skip_scan  = 1'b0;
        open_render(int'(scan.ctx), scan.partial, int'(scan.fence_seq), scan.epoch, 1'b0);
        scan_active = 1'b1;
        found_gap   = $urandom_range(5);
        if (visit.size() == 0) begin
          scan_done <= 1'b1;
          scan_active = 1'b0;
        end
      end
      scan_ready <= !scan_active && ($urandom_range(1) == 0);

      // Found tiles
      if (found_valid && found_ready) begin
        int t;
        t = int'(found.tile);
        // The render took the first tile's slot at its start
        if (first_scan) begin
          check(t == early_tile, "first-tile scan found another tile");
        end else begin
          await_go.push_back(t);
        end
        render_tile(scan_ctx, scan_pass, t);
        found_valid <= 1'b0;
        void'(visit.pop_front());
        found_gap = $urandom_range(8);
        if (visit.size() == 0) begin
          scan_done <= !first_scan;
          scan_active = 1'b0;
          first_scan  = 1'b0;
        end
      end else if (scan_active && skip_scan && !scan_open && scan_stop) begin
        // An aborted render's scan ends at the first tile not yet written
        check(ctx_abort[scan_ctx], "scan_stop without an abort");
        visit.delete();
        scan_done <= 1'b1;
        scan_active = 1'b0;
        skip_scan   = 1'b0;
        skip_stopped++;
      end else if (scan_active && skip_scan && !scan_open && !found_valid) begin
        // Tiles wait until the tail flush has written them
        check(fl_phase[scan_ctx] inside {2, 3, 4} || ctx_abort[scan_ctx], $sformatf(
              "skip scan waits in flush phase %0d", fl_phase[scan_ctx]));
        skip_open_waits++;
      end else if (scan_active && !found_valid && visit.size() > 0) begin
        if (found_gap == 0) begin
          int t;
          t = visit[0];
          found_valid    <= 1'b1;
          found.tile     <= TILE_IDX_W'(t);
          found.tile_x   <= TILE_COORD_W'(t % p_tiles_x[scan_pass]);
          found.tile_y   <= TILE_COORD_W'(t / p_tiles_x[scan_pass]);
          found.has_list <= has_entries(scan_ctx, scan_pass, t);
          found.last     <= (visit.size() == 1) && !first_scan;
        end else begin
          found_gap--;
        end
      end

      // Go, in found order
      if (go_valid && go_ready) begin
        check(await_go.size() > 0, "go without a found tile");
        if (await_go.size() > 0) begin
          void'(await_go.pop_front());
        end
        check(
            slot_state[go_slot] == 2 || (p_abort_exp[scan_pass] && slot_state[go_slot] inside {0, 6}),
            $sformatf("go for slot %0d before its load", go_slot));
        slot_state[go_slot] = 3;
        in_raster_slot.push_back(int'(go_slot));
        in_raster_wait.push_back($urandom_range(120, 1));
      end
      go_ready <= ($urandom_range(2) != 0);
      lr_idle  <= !scan_active && !found_valid && (await_go.size() == 0) && (in_raster_slot.size() == 0);
    end
  end

  // Ordering buffer: a slot drains some time after its go
  always @(posedge clk) begin
    if (!rst_n) begin
      drained    <= 1'b0;
      order_idle <= 1'b1;
      in_raster_slot.delete();
      in_raster_wait.delete();
    end else begin
      drained <= 1'b0;
      foreach (in_raster_wait[i]) begin
        if (in_raster_wait[i] > 0) begin
          in_raster_wait[i]--;
        end
      end
      if (in_raster_slot.size() > 0 && in_raster_wait[0] == 0) begin
        drained      <= 1'b1;
        drained_slot <= SLOT_W'(in_raster_slot[0]);
        slot_state[in_raster_slot[0]] = p_abort_exp[scan_pass] ? 6 : 4;
        void'(in_raster_slot.pop_front());
        void'(in_raster_wait.pop_front());
      end
      order_idle <= (in_raster_slot.size() == 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Load and store
  // ---------------------------------------------------------------------------
  // slot_state: 0 free, 1 loading, 2 loaded, 3 rendering, 4 drained, 5 storing,
  // 6 drained in an aborted render, which may or may not be stored
  int slot_state[NUM_SLOTS];
  int num_slots_cur;
  int ld_out;
  int st_out;
  int writes_out;
  int ld_wait_slot[$];
  int ld_wait[$];
  int st_wait_slot[$];
  int st_wait_ctx[$];
  int st_wait[$];
  int write_wait[$];
  int write_wait_ctx[$];
  int max_in_flight;
  int tiles_stored;
  int reloads_seen;
  bit stored[longint];

  function automatic longint stored_key(int p, int t);
    return longint'(p) * 64'h100_0000 + longint'(t);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_ready  <= 1'b0;
      st_ready  <= 1'b0;
      ld_done   <= 1'b0;
      st_done   <= 1'b0;
      ldst_idle <= 1'b1;
      ldst_jobs_idle <= 1'b1;
      ldst_ctx_idle <= '1;
      for (int c = 0; c < NUM_CTX; c++) begin
        writes_ctx[c] = 0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_state[s] = 0;
      end
      ld_out     = 0;
      st_out     = 0;
      writes_out = 0;
      ld_wait_slot.delete();
      ld_wait.delete();
      st_wait_slot.delete();
      st_wait_ctx.delete();
      st_wait.delete();
      write_wait.delete();
      write_wait_ctx.delete();
    end else begin
      int busy;
      ld_done <= 1'b0;
      st_done <= 1'b0;

      if (ld_valid && ld_ready) begin
        int t;
        bit exp;
        t   = int'(ld_job.tile_y) * p_tiles_x[scan_pass] + int'(ld_job.tile_x);
        exp = stored.exists(stored_key(scan_pass, t));
        check(int'(ld_job.slot) < num_slots_cur, $sformatf("slot %0d beyond num_slots", ld_job.slot
              ));
        check(slot_state[ld_job.slot] inside {0, 6}, $sformatf(
              "slot %0d loaded while in use", ld_job.slot));
        check(ld_job.reload == exp, $sformatf(
              "pass %0d tile %0d reload %0d, stored bit %0d", scan_pass, t, ld_job.reload, exp));
        check(ld_job.partial == scan_partial, "load job partial flag");
        check(int'(ld_job.ctx) == scan_ctx, "load job context");
        if (ld_job.partial && !tile_started) begin
          renders_partial_tiles++;
          flush_due++;
          flush_due_time = $realtime;
        end
        tile_started = 1'b1;
        reloads_seen += ld_job.reload;
        slot_state[ld_job.slot] = 1;
        ld_wait_slot.push_back(int'(ld_job.slot));
        ld_wait.push_back($urandom_range(40, 1));
        ld_out++;
      end
      if (st_valid && st_ready) begin
        int t;
        t = int'(st_job.tile_y) * p_tiles_x[scan_pass] + int'(st_job.tile_x);
        check(slot_state[st_job.slot] inside {4, 6}, $sformatf(
              "store of slot %0d before it drained", st_job.slot));
        check(st_job.partial == scan_partial, "store job partial flag");
        if (st_job.partial) begin
          stored[stored_key(scan_pass, t)] = 1'b1;
        end
        slot_state[st_job.slot] = 5;
        st_wait_slot.push_back(int'(st_job.slot));
        st_wait_ctx.push_back(int'(st_job.ctx));
        st_wait.push_back($urandom_range(40, 1));
        st_out++;
      end
      if (ld_wait.size() > 0) begin
        if (ld_wait[0] == 0) begin
          ld_done      <= 1'b1;
          ld_done_slot <= SLOT_W'(ld_wait_slot[0]);
          slot_state[ld_wait_slot[0]] = 2;
          void'(ld_wait.pop_front());
          void'(ld_wait_slot.pop_front());
          ld_out--;
        end else begin
          ld_wait[0]--;
        end
      end
      if (st_wait.size() > 0) begin
        if (st_wait[0] == 0) begin
          st_done      <= 1'b1;
          st_done_slot <= SLOT_W'(st_wait_slot[0]);
          slot_state[st_wait_slot[0]] = 0;
          void'(st_wait.pop_front());
          void'(st_wait_slot.pop_front());
          st_out--;
          writes_out++;
          writes_ctx[st_wait_ctx[0]]++;
          write_wait_ctx.push_back(st_wait_ctx[0]);
          void'(st_wait_ctx.pop_front());
          write_wait.push_back($urandom_range(90, 1));
          tiles_stored++;
        end else begin
          st_wait[0]--;
        end
      end
      foreach (write_wait[i]) begin
        if (write_wait[i] > 0) begin
          write_wait[i]--;
        end
      end
      while (write_wait.size() > 0 && write_wait[0] == 0) begin
        void'(write_wait.pop_front());
        writes_out--;
        writes_ctx[write_wait_ctx[0]]--;
        void'(write_wait_ctx.pop_front());
      end
      busy = 0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        busy += !(slot_state[s] inside {0, 6});
      end
      if (busy > max_in_flight) begin
        max_in_flight = busy;
      end
      check(busy <= num_slots_cur || num_slots_cur == 0, "more tiles in flight than slots");
      ld_ready <= ($urandom_range(2) != 0);
      st_ready <= ($urandom_range(2) != 0);
      ldst_idle <= (ld_out == 0) && (st_out == 0) && (writes_out == 0) && !(ld_valid && ld_ready)
                && !(st_valid && st_ready);
      ldst_jobs_idle <= (ld_out == 0) && (st_out == 0) && !(ld_valid && ld_ready)
                     && !(st_valid && st_ready);
      // Store records of one context, held until the responses of its stores
      for (int c = 0; c < NUM_CTX; c++) begin
        ldst_ctx_idle[c] <= (writes_ctx[c] == 0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: table clear writes and the stored bitmap
  // ---------------------------------------------------------------------------
  logic            [HP_DATA_W-1:0] bm_mem         [longint unsigned];
  longint unsigned                 aw_addr_q      [$];
  int                              aw_len_q       [$];
  logic            [ AXI_ID_W-1:0] aw_id_q        [$];
  logic            [ AXI_ID_W-1:0] b_id           [$];
  int                              b_wait         [$];
  longint unsigned                 ar_addr_q      [$];
  int                              ar_len_q       [$];
  logic            [ AXI_ID_W-1:0] ar_id_q        [$];
  int                              ar_wait        [$];
  int                              r_beat;
  int                              w_beat;
  longint                          clear_beats;
  longint                          bm_write_beats;
  longint                          bm_read_beats;

  function automatic longint unsigned bm_base(int c);
    return longint'(ctx_cfg[c].bitmap_base);
  endfunction

  function automatic int bm_words(int p);
    return (p_tiles_x[p] * p_tiles_y[p] + 127) / 128;
  endfunction

  function automatic logic [HP_DATA_W-1:0] bm_rd(longint unsigned a);
    if (bm_mem.exists(a)) begin
      return bm_mem[a];
    end
    return '1;
  endfunction

  // Clear writes of the other context are not behind the render barrier
  function automatic bit bm_idle();
    bit idle;
    idle = (ar_addr_q.size() == 0);
    foreach (aw_id_q[i]) begin
      idle &= (aw_id_q[i][AXI_SUB_W-1:0] == 0);
    end
    foreach (b_id[i]) begin
      idle &= (b_id[i][AXI_SUB_W-1:0] == 0);
    end
    return idle;
  endfunction

  function automatic void check_bitmap(int c, int p);
    int bad;
    bad = 0;
    for (int t = 0; t < p_tiles_x[p] * p_tiles_y[p]; t++) begin
      logic [HP_DATA_W-1:0] word;
      word = bm_rd(bm_base(c) + longint'(t / 128) * 16);
      if (word[t%128] != stored.exists(stored_key(p, t))) begin
        bad++;
      end
    end
    check(bad == 0, $sformatf(
          "pass %0d: %0d stored bits in memory differ from the stored tiles", p, bad));
  endfunction

  // The render as the unit starts it, which is ahead of the scan handshake
  bit cur_scan_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_scan_seen = 1'b0;
    end else begin
      if (scan_valid && !cur_scan_seen && !scan.first_valid && !scan.skip_valid) begin
        cur_ctx     = int'(scan.ctx);
        cur_pass    = bound_pass[cur_ctx];
        cur_partial = scan.partial;
        cur_read_ok = (cur_pass >= 0) && (p_partials[cur_pass] > 0);
        check(bm_idle(), "render started before the previous stored bits were acknowledged");
      end
      cur_scan_seen = scan_valid;
    end
  end

  function automatic bit in_bitmap(longint unsigned a, int len);
    int c;
    int p;
    c = cur_ctx;
    p = cur_pass;
    return a >= bm_base(
        c
    ) && (a + longint'(len + 1) * 16) <= bm_base(
        c
    ) + longint'(bm_words(
        p
    )) * 16;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      aw_addr_q.delete();
      aw_len_q.delete();
      aw_id_q.delete();
      b_id.delete();
      b_wait.delete();
      ar_addr_q.delete();
      ar_len_q.delete();
      ar_id_q.delete();
      ar_wait.delete();
      w_beat = 0;
      r_beat = 0;
    end else begin
      logic [AXI_SUB_W-1:0] sub;

      // Write addresses
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        sub = axi_req.aw.id[AXI_SUB_W-1:0];
        check(axi_req.aw.id[AXI_ID_W-1-:AXI_CLASS_W] == CLS_BITMAP,
              "write outside the BITMAP class");
        check(((axi_req.aw.addr % 4096) + (int'(axi_req.aw.len) + 1) * 16) <= 4096,
              "burst crosses 4 KB");
        if (sub != 0) begin
          check(cur_partial && in_bitmap(longint'(axi_req.aw.addr), int'(axi_req.aw.len)),
                $sformatf(
                "stored-bitmap write at %h outside a partial render's bitmap", axi_req.aw.addr));
        end
        aw_addr_q.push_back(longint'(axi_req.aw.addr));
        aw_len_q.push_back(int'(axi_req.aw.len));
        aw_id_q.push_back(axi_req.aw.id);
      end

      // Write data
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        longint unsigned a;
        check(aw_addr_q.size() > 0, "write data before its address");
        if (aw_addr_q.size() > 0) begin
          a = aw_addr_q[0] + longint'(w_beat) * 16;
          check(axi_req.w.strb == '1, "partial write strobe");
          if (aw_id_q[0][AXI_SUB_W-1:0] == 0) begin
            check(axi_req.w.data == '0, "table clear writes other than zero");
            if (a % 32 == 0) begin
              table_epoch[a] = 32'd0;
            end
            clear_beats++;
          end else begin
            bm_mem[a] = axi_req.w.data;
            bm_write_beats++;
          end
          check(axi_req.w.last == (w_beat == aw_len_q[0]), "w.last misplaced");
          if (w_beat == aw_len_q[0]) begin
            w_beat = 0;
            b_id.push_back(aw_id_q[0]);
            b_wait.push_back($urandom_range(30, 1));
            void'(aw_addr_q.pop_front());
            void'(aw_len_q.pop_front());
            void'(aw_id_q.pop_front());
          end else begin
            w_beat++;
          end
        end
      end

      // Read addresses, only for passes that have flushed
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        check(axi_req.ar.id == axi_id(CLS_BITMAP, 3'd1), "stored-bitmap read ID");
        // A candidate's word is read for the binning context's pass ahead of
        // its render, and only on a later flush
        if (u_dut.pre_ar_valid) begin
          int c;
          int p;
          c = int'(bin_ctx);
          p = bound_pass[c];
          check(p >= 0 && p_partials[p] > 0, $sformatf(
                "first tile's stored-bitmap word read on the first flush of pass %0d", p));
          check(axi_req.ar.len == 8'd0 && longint'(axi_req.ar.addr) >= bm_base(c)
                && longint'(axi_req.ar.addr) < bm_base(c) + longint'(bm_words(p)) * 16,
                $sformatf("first tile's stored-bitmap read at %h", axi_req.ar.addr));
        end else begin
          check(cur_read_ok, $sformatf(
                "stored bitmap read for pass %0d, which has not flushed", cur_pass));
          check(in_bitmap(longint'(axi_req.ar.addr), int'(axi_req.ar.len)), $sformatf(
                "stored-bitmap read at %h outside the bitmap", axi_req.ar.addr));
        end
        check(((axi_req.ar.addr % 4096) + (int'(axi_req.ar.len) + 1) * 16) <= 4096,
              "read burst crosses 4 KB");
        ar_addr_q.push_back(longint'(axi_req.ar.addr));
        ar_len_q.push_back(int'(axi_req.ar.len));
        ar_id_q.push_back(axi_req.ar.id);
        ar_wait.push_back($urandom_range(60, 10));
      end

      axi_rsp.aw_ready <= ($urandom_range(1) == 0);
      axi_rsp.w_ready  <= ($urandom_range(3) != 0);
      axi_rsp.ar_ready <= ($urandom_range(1) == 0);

      // Write responses
      axi_rsp.b_valid  <= 1'b0;
      foreach (b_wait[i]) begin
        if (b_wait[i] > 0) begin
          b_wait[i]--;
        end
      end
      if (b_wait.size() > 0 && b_wait[0] == 0) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id    <= b_id[0];
        axi_rsp.b.resp  <= RESP_OKAY;
        void'(b_wait.pop_front());
        void'(b_id.pop_front());
      end

      // Read data in order, with gaps
      axi_rsp.r_valid <= 1'b0;
      foreach (ar_wait[i]) begin
        if (ar_wait[i] > 0) begin
          ar_wait[i]--;
        end
      end
      if (ar_wait.size() > 0 && ar_wait[0] == 0 && $urandom_range(3) != 0) begin
        axi_rsp.r_valid <= 1'b1;
        axi_rsp.r.id    <= ar_id_q[0];
        axi_rsp.r.data  <= bm_rd(ar_addr_q[0] + longint'(r_beat) * 16);
        axi_rsp.r.resp  <= RESP_OKAY;
        axi_rsp.r.last  <= (r_beat == ar_len_q[0]);
        bm_read_beats++;
        if (r_beat == ar_len_q[0]) begin
          r_beat = 0;
          void'(ar_addr_q.pop_front());
          void'(ar_len_q.pop_front());
          void'(ar_id_q.pop_front());
          void'(ar_wait.pop_front());
        end else begin
          r_beat++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------
  int inject_every = 0;
  bit inject_heap = 1'b0;
  int injected;
  // With inject_at_skip set, one bus error of the rendering context lands
  // while its skip scan waits for the tail flush
  bit inject_at_skip = 1'b0;
  bit skip_injected;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_in     <= '0;
      heap_error <= 1'b0;
    end else begin
      err_in     <= '0;
      heap_error <= 1'b0;
      if (!skip_scan) begin
        skip_injected = 1'b0;
      end
      if (inject_at_skip && scan_active && skip_scan && !scan_open && !skip_injected
          && bound_pass[scan_ctx] >= 0 && !ctx_release[scan_ctx] && $urandom_range(3) == 0) begin
        err_in[0].valid <= 1'b1;
        err_in[0].code  <= ERR_BUS;
        err_in[0].cls   <= axi_class_e'(0);
        err_in[0].resp  <= RESP_SLVERR;
        err_in[0].ctx   <= CTX_W'(scan_ctx);
        p_abort_exp[bound_pass[scan_ctx]] = 1'b1;
        skip_injected = 1'b1;
        injected++;
      end else if (inject_every > 0 && $urandom_range(inject_every - 1) == 0) begin
        int c;
        c = $urandom_range(NUM_CTX - 1);
        if (bound_pass[c] >= 0 && !ctx_release[c] && cycle > bind_cycle[c] + 2) begin
          if (inject_heap) begin
            heap_error <= 1'b1;
            for (int k = 0; k < NUM_CTX; k++) begin
              if (bound_pass[k] >= 0) begin
                p_abort_exp[bound_pass[k]]  = 1'b1;
                p_heap_abort[bound_pass[k]] = 1'b1;
              end
            end
          end else begin
            automatic int k = $urandom_range(NUM_ERR - 1);
            err_in[k].valid <= 1'b1;
            err_in[k].code  <= ERR_BUS;
            err_in[k].cls   <= axi_class_e'(k == 1 ? CLS_LIST_WRITE : k);
            err_in[k].resp  <= RESP_SLVERR;
            err_in[k].ctx   <= CTX_W'(c);
            p_abort_exp[bound_pass[c]] = 1'b1;
          end
          injected++;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (error_names(c) && ctx_release[c] && bound_pass[c] >= 0) begin
          p_abort_race[bound_pass[c]] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic add_pass(int tiles_x, int tiles_y, int beats, ovf_mode_e mode, int overflows);
    p_tiles_x.push_back(tiles_x);
    p_tiles_y.push_back(tiles_y);
    p_slots.push_back($urandom_range(NUM_SLOTS, 1));
    p_beats.push_back(beats);
    p_seq0.push_back($urandom_range(1000));
    p_ctx.push_back(-1);
    p_epoch.push_back(0);
    p_abort_exp.push_back(1'b0);
    p_abort_race.push_back(1'b0);
    p_done.push_back(1'b0);
    p_rendered.push_back(1'b0);
    p_heap_abort.push_back(1'b0);
    p_frees.push_back(0);
    p_ovf_mode.push_back(mode);
    p_ovf_left.push_back(overflows);
    p_fences.push_back(0);
    p_exit_stage.push_back(0);
    p_partials.push_back(0);
    p_lc_valid.push_back(1'b0);
    p_lc_seq.push_back(0);
    p_lc_attr.push_back(0);
    num_passes = p_tiles_x.size();
    if (mode inside {OVF_TOP_EMPTY, OVF_TOP_RACE}) begin
      p_seq0[num_passes-1] = SEQ_TOP - 3 * (beats - 1) - (((beats - 1) * 7 + num_passes - 1) % 3);
    end
  endtask

  task automatic add_passes(int count, int max_tiles, ovf_mode_e mode = OVF_NONE,
                            int max_overflows = 0);
    for (int i = 0; i < count; i++) begin
      add_pass($urandom_range(max_tiles, 1), $urandom_range(max_tiles, 1),
               (mode == OVF_NONE) ? $urandom_range(40) : $urandom_range(40, 4), mode,
               (mode == OVF_NONE) ? 0 : $urandom_range(max_overflows, 1));
    end
  endtask

  task automatic run_until_done(string phase);
    int cycles;
    cycles = 0;
    $display("tb_pass_seq: %s from cycle %0d", phase, cycle);
    while (next_done < num_passes && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (next_done != num_passes) begin
      $display(
          "tb_pass_seq: states %0d %0d, phases %0d %0d, bound %0d %0d, replay %0d sent %0d fenced %0d, overflow %b, scan %0d visit %0d",
          ctx_state[0], ctx_state[1], fl_phase[0], fl_phase[1], bound_pass[0], bound_pass[1],
          rq.size(), rq_sent, fenced, overflow, scan_active, visit.size());
    end
    check(next_done == num_passes, $sformatf(
          "%s: watchdog, %0d of %0d passes done", phase, next_done, num_passes));
    repeat (20) @(posedge clk);
    check(ctx_state == '0, $sformatf("%s: contexts not idle at the end", phase));
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!found_ready && !res_ready && !axi_req.b_ready && !axi_req.r_ready,
          "ready output high in reset");
    check(
        !scan_valid && !ld_valid && !st_valid && !free_valid && !bin_enable && !axi_req.aw_valid
          && !axi_req.ar_valid,
        "valid output high in reset");
    rst_n <= 1'b1;
  endtask

  initial begin
    heap_cfg           = '0;
    heap_cfg.heap_base = ADDR_W'(HEAP_A);
    ctx_desc           = '0;
    ctx_part           = '0;
    ctx_pass           = '0;
    epoch_wr           = 1'b0;
    epoch_wr_ctx       = '0;
    epoch_wr_data      = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c]             = '0;
      ctx_cfg[c].table_base  = ADDR_W'(TABLE_A + longint'(c) * TABLE_STEP);
      ctx_cfg[c].bitmap_base = ADDR_W'(BITMAP_A + longint'(c) * BITMAP_STEP);
      // Stale stored bits from an earlier frame
      for (int w = 0; w < 64; w++) begin
        bm_mem[bm_base(c)+longint'(w)*16] = {$urandom, $urandom, $urandom, $urandom};
      end
    end
    sb_enable   = 1'b0;
    sb_flag     = 1'b0;
    num_passes  = 0;
    next_bind   = 0;
    next_input  = 0;
    next_render = 0;
    next_done   = 0;

    // Stale entries from before reset carry small epochs
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int t = 0; t < 64; t++) begin
        table_epoch[entry_addr(c, t)] = $urandom_range(3, 1);
      end
    end

    apply_reset();

    // Life cycle with two contexts
    add_passes(16, 6);
    run_until_done("life cycle");

    // Table base change to a region with stale entries
    ctx_cfg[1].table_base = ADDR_W'(TABLE_A + 4 * TABLE_STEP);
    for (int t = 0; t < 64; t++) begin
      table_epoch[entry_addr(1, t)] = epoch[1] + 1;
    end
    add_passes(4, 8);
    run_until_done("table base change");

    // Overflow in either context during back-to-back passes, one or two
    // flushes per pass
    add_passes(16, 12, OVF_RANDOM, 2);
    run_until_done("overflow, back to back");

    // Fence points at the edges of a pass
    add_passes(6, 6, OVF_FIRST, 1);
    run_until_done("overflow on the first primitive");
    add_passes(6, 6, OVF_LAST, 1);
    run_until_done("overflow after the marker");
    add_passes(6, 6, OVF_EMPTY, 1);
    run_until_done("overflow with an empty replay buffer");

    // More tiles than one bitmap burst, across a 4 KB boundary
    add_pass(40, 45, 60, OVF_RANDOM, 2);
    add_pass(33, 20, 60, OVF_RANDOM, 2);
    add_pass(40, 45, 30, OVF_NONE, 0);
    run_until_done("large frames");

    // The first primitive after a flush does not fit
    add_passes(6, 6, OVF_TOO_SMALL, 1);
    run_until_done("heap too small");
    add_passes(3, 6, OVF_RANDOM, 1);
    run_until_done("overflow after heap too small");

    // EPOCH written above the current epoch: no clear, and the epoch
    // advances from the written value. Passes are added until each context
    // has bound one.
    bind_enable = 1'b0;
    repeat (5) @(posedge clk);
    write_no_clear = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      write_epoch(c, epoch[c] + 1000);
    end
    bind_enable = 1'b1;
    for (int round = 0; round < 4 && write_no_clear < NUM_CTX; round++) begin
      add_passes(3, 4, OVF_RANDOM, 1);
      run_until_done("epoch written above the current epoch");
    end
    check(write_no_clear == NUM_CTX, $sformatf(
          "%0d of %0d contexts bound with no clear after a larger EPOCH", write_no_clear,
          NUM_CTX));

    // At and below the current epoch the table is cleared from entry 0
    bind_enable = 1'b0;
    repeat (5) @(posedge clk);
    write_epoch(0, epoch[0]);
    write_epoch(1, epoch[1] - 700);
    bind_enable = 1'b1;
    add_passes(4, 4, OVF_RANDOM, 1);
    run_until_done("epoch written at or below the current epoch");

    // A new table base after a larger EPOCH clears the new table, whose stale
    // entries carry the next epoch, and the epoch goes on from the value
    bind_enable = 1'b0;
    repeat (5) @(posedge clk);
    write_epoch(0, epoch[0] + 500);
    ctx_cfg[0].table_base = ADDR_W'(TABLE_A + 6 * TABLE_STEP);
    for (int t = 0; t < 64; t++) begin
      table_epoch[entry_addr(0, t)] = epoch[0] + 1;
    end
    bind_enable = 1'b1;
    begin
      int first_pass;
      bit bound_zero;
      first_pass = num_passes;
      bound_zero = 1'b0;
      for (int round = 0; round < 4 && !bound_zero; round++) begin
        add_passes(2, 4);
        run_until_done("new table base after an EPOCH write");
        for (int p = first_pass; p < num_passes; p++) bound_zero |= (p_ctx[p] == 0);
      end
      check(bound_zero, "no pass bound to the first context after its table moved");
    end

    // Epoch wrap: jump forward close to the wrap on both contexts, and run
    // passes until each context has wrapped at BIN or at a flush. The wrap
    // clears the table from entry 0.
    bind_enable = 1'b0;
    repeat (5) @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      write_epoch(c, 32'hFFFF_FFFC);
    end
    bind_enable = 1'b1;
    for (int round = 0; round < 4 && (wraps_seen[0] == 0 || wraps_seen[1] == 0); round++) begin
      add_passes(10, 6, OVF_RANDOM, 2);
      run_until_done("epoch wrap");
    end
    check(epoch[0] < 32'h20 && epoch[1] < 32'h20, "epoch did not wrap");
    check(wraps_seen[0] > 0 && wraps_seen[1] > 0 && wrap_clears >= NUM_CTX, $sformatf(
          "wraps %0d and %0d, %0d wrap clears", wraps_seen[0], wraps_seen[1], wrap_clears));

    // Wrap at a flush: a context written 0xFFFFFFFE binds at 0xFFFFFFFF and
    // fences on its first primitive, so the advance after the frees is the
    // one due at 0xFFFFFFFF. One pass at a time, so the context fences at
    // once.
    bind_enable = 1'b0;
    repeat (5) @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      write_epoch(c, 32'hFFFF_FFFE);
    end
    bind_enable = 1'b1;
    for (int k = 0; k < 12 && (wrap_clears_flush[0] == 0 || wrap_clears_flush[1] == 0); k++) begin
      add_pass($urandom_range(6, 1), $urandom_range(6, 1), 6, OVF_FIRST, 1);
      run_until_done("epoch wrap at a flush");
    end
    check(wrap_clears_flush[0] > 0 && wrap_clears_flush[1] > 0, $sformatf(
          "wrap clears at a flush %0d and %0d", wrap_clears_flush[0], wrap_clears_flush[1]));
    $display(
        "tb_pass_seq: epoch wraps %0d and %0d, %0d wrap clears (%0d and %0d at a flush), %0d clears checked",
        wraps_seen[0], wraps_seen[1], wrap_clears, wrap_clears_flush[0], wrap_clears_flush[1],
        clears_checked);

    // Reset with memory kept; the first passes must clear their tables
    apply_reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int t = 0; t < 64; t++) begin
        table_epoch[entry_addr(c, t)] = 32'd1;
      end
    end
    add_passes(4, 6, OVF_RANDOM, 1);
    run_until_done("reset with memory kept");

    // Bus errors in every class, with overflows
    inject_every = 300;
    add_passes(16, 5, OVF_RANDOM, 2);
    run_until_done("bus errors");
    inject_every = 0;
    add_passes(3, 4);
    run_until_done("clean passes after bus errors");

    // Heap errors abort both contexts and rebuild
    inject_every = 500;
    inject_heap  = 1'b1;
    add_passes(8, 4, OVF_RANDOM, 1);
    run_until_done("heap errors");
    inject_every = 0;
    inject_heap  = 1'b0;
    add_passes(3, 4);
    run_until_done("clean passes after heap errors");
    check(rebuilds > 0, "no rebuild after heap errors");

    // Standby tile at the fence, with its resident flag set or clear
    sb_enable = 1'b1;
    add_passes(40, 12, OVF_RANDOM, 3);
    run_until_done("standby tile");
    // A fence on the first primitive has no committed entry, so the lookup
    // shows a tile whose list starts at N, or nothing
    add_passes(8, 12, OVF_FIRST, 1);
    run_until_done("oldest tile at N");
    sb_enable = 1'b0;
    $display("tb_pass_seq: standby tile taken at the fence %0d, with its line %0d, first-tile scans %0d",
             sb_direct, sb_with_line, sb_first_scans);
    check(sb_direct > 0 && sb_with_line > 0 && sb_first_scans > 0,
          "standby tile not taken both with and without its line");
    $display("tb_pass_seq: oldest tile taken from the lookup %0d, passed %0d, nothing shown %0d",
             lk_taken, lk_passed, lk_empty);
    check(lk_taken > 0 && lk_passed > 0, "oldest tile from the lookup not both taken and passed");
    $display("tb_pass_seq: skip scans during the tail flush %0d, clocks held for scan_open %0d, stopped %0d",
             skip_early_seen, skip_open_waits, skip_stopped);
    check(skip_early_seen > 0 && skip_open_waits > 0,
          "no skip scan taken while the tail flush ran");

    // Tail flushes that run long after the first tile's list is ready, so
    // the skip scan waits for scan_open, and bus errors while it waits
    tf_long = 1'b1;
    sb_enable = 1'b1;
    add_passes(12, 12, OVF_RANDOM, 2);
    run_until_done("long tail flush");
    // A skip scan waits only when its render started ahead, so the passes
    // are repeated, up to four times, until an abort has stopped one
    inject_at_skip = 1'b1;
    for (int round = 0; round < 4 && skip_stopped == 0; round++) begin
      add_passes(16, 12, OVF_RANDOM, 2);
      run_until_done("errors while the skip scan waits");
    end
    inject_at_skip = 1'b0;
    add_passes(3, 12, OVF_RANDOM, 1);
    run_until_done("clean passes after errors in the skip scan");
    sb_enable = 1'b0;
    tf_long   = 1'b0;
    $display("tb_pass_seq: skip scans stopped by an abort %0d", skip_stopped);
    check(skip_stopped > 0, "no skip scan stopped by an abort");

    // Overflow once the last sequence number has committed, and as it
    // commits inside the fence
    add_passes(6, 6, OVF_TOP_EMPTY, 1);
    run_until_done("overflow after the last sequence number");
    for (int p = 0; p < num_passes; p++) begin
      if (p_ovf_mode[p] == OVF_TOP_EMPTY) begin
        check(p_ovf_left[p] == 0 && p_fences[p] == 0, $sformatf(
              "pass %0d: %0d overflows left, %0d fences after the last sequence number", p,
              p_ovf_left[p], p_fences[p]));
      end
    end
    // One pass at a time, so the context is the oldest and fences at once
    for (int k = 0; k < 16; k++) begin
      add_passes(1, 6, OVF_TOP_RACE, 1);
      run_until_done("overflow as the last sequence number commits");
    end
    $display("tb_pass_seq: fences dropped at the last sequence number %0d, %0d with the marker in",
             fence_drops, fence_drops_marker);
    check(fence_drops_marker > 0 && fence_drops > fence_drops_marker,
          "fence not dropped both with and without the marker in");

    // Fence on the first primitive, then a stack-empty overflow in ENDING
    // before the replayed primitive commits. One pass at a time, so the
    // context fences at once.
    begin
      int first_exit;
      first_exit = num_passes;
      for (int k = 0; k < 8; k++) begin
        add_pass($urandom_range(6, 1), $urandom_range(6, 1), 6, OVF_EXIT, 1);
        run_until_done("stack empty in ENDING after the exit from BIN");
      end
      for (int p = first_exit; p < num_passes; p++) begin
        check(p_exit_stage[p] == 2 && p_fences[p] == 2 && !p_abort_exp[p], $sformatf(
              "pass %0d: exit stage %0d, %0d fences, expected a second fence from ENDING", p,
              p_exit_stage[p], p_fences[p]));
      end
      $display("tb_pass_seq: stack-empty overflows in ENDING after the exit from BIN %0d",
               exit_overflows);
      check(exit_overflows == num_passes - first_exit,
            "stack-empty overflow in ENDING not raised in every pass");
    end

    // Overflow path cover points
    check(cov_fence_ctx[0] > 0 && cov_fence_ctx[1] > 0, "no fence in one of the contexts");
    check(cov_fence_first > 0, "no fence on the first primitive");
    check(cov_fence_marker > 0, "no fence with the marker accepted");
    check(cov_fence_empty > 0, "no fence with an empty replay buffer");
    check(cov_two_flushes > 0, "no pass with two flushes");
    check(waits_resumed > 0 && waits_fenced > 0, "wait for the older pass not seen both ways");
    check(resume_pulses == waits_resumed, $sformatf(
          "%0d resume pulses for %0d waits resumed", resume_pulses, waits_resumed));
    check(reloads_seen > 0, "no reload after a flush");
    check(max_tiles_seen > 256, "no frame of more than two bitmap words");
    check(flushes_seen == renders_partial_tiles, $sformatf(
          "%0d flush pulses for %0d partial renders that started a tile", flushes_seen,
          renders_partial_tiles));
    $display("tb_pass_seq: %0d partial renders, %0d of them with no tile below N",
             renders_partial, renders_partial - renders_partial_tiles);
    check(renders_partial_tiles < renders_partial,
          "no partial render without a tile below N, so the flush count rule was not exercised");
    check(too_small_seen == too_small_exp && too_small_exp > 0, $sformatf(
          "%0d heap-too-small reports, %0d expected", too_small_seen, too_small_exp));
    check(lm_bin_exits > 0, "no context left BIN for ENDING with the low watermark off");
    check(frees_early > 0, $sformatf(
          "no flush freed its list pages before its render completed (%0d flushes)", flush_frees));

    $display(
        "tb_pass_seq: %0d passes, %0d tiles stored, %0d errors injected, %0d rebuilds, %0d frees, at most %0d tiles in flight, %0d clear beats",
        num_passes, tiles_stored, injected, rebuilds, frees_seen, max_in_flight, clear_beats);
    $display(
        "tb_pass_seq: %0d overflows, %0d fences (%0d/%0d by context), %0d partial and %0d final renders, %0d reloads, %0d pair checks",
        overflows_raised, fences_seen, cov_fence_ctx[0], cov_fence_ctx[1], renders_partial,
        renders_final, reloads_seen, pairs_checked);
    $display(
        "tb_pass_seq: fences on the first primitive %0d, after the marker %0d, with an empty replay buffer %0d, second flushes %0d, waits resumed %0d, waits fenced %0d, too small %0d",
        cov_fence_first, cov_fence_marker, cov_fence_empty, cov_two_flushes, waits_resumed,
        waits_fenced, too_small_seen);
    $display("tb_pass_seq: bitmap beats %0d read, %0d written", bm_read_beats, bm_write_beats);
    $display("tb_pass_seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_pass_seq: FAILED");
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Clears against the clean-count model
  // ---------------------------------------------------------------------------
  int m_prev_state[NUM_CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        m_epoch[c]       = 0;
        m_clean[c]       = 0;
        m_base[c]        = 0;
        m_wrote_above[c] = 1'b0;
        m_cleared[c]     = 1'b0;
        m_prev_state[c]  = 0;
      end
      m_clear_ctx = -1;
    end else begin
      // Bind: a new table base restarts the clean count
      for (int c = 0; c < NUM_CTX; c++) begin
        if (m_prev_state[c] == 0 && ctx_state[c] != 0) begin
          if (longint'(ctx_cfg[c].table_base) != m_base[c]) begin
            m_clean[c] = 0;
          end
          m_base[c] = longint'(ctx_cfg[c].table_base);
        end
        m_prev_state[c] = int'(ctx_state[c]);
      end

      if (u_dut.clear_done && m_clear_ctx >= 0) begin
        m_clean[m_clear_ctx] = m_clear_end;
        m_clear_ctx = -1;
      end

      // A clear runs only when the pass has more tiles than the clean count,
      // or when an advance is due at 0xFFFFFFFF, which clears from entry 0
      if (u_dut.clear_start) begin
        int          c;
        int          p;
        int unsigned tiles;
        bit          wrap;
        int unsigned first;
        int unsigned last;
        c     = int'(u_dut.clear_ctx);
        p     = bound_pass[c];
        tiles = (p >= 0) ? p_tiles_x[p] * p_tiles_y[p] : 0;
        wrap  = (m_epoch[c] == 32'hFFFF_FFFF);
        first = wrap ? 0 : m_clean[c];
        last  = (wrap && m_clean[c] > tiles) ? m_clean[c] : tiles;
        check(p >= 0 && m_clear_ctx < 0, "clear with no bound pass, or over another clear");
        check(wrap || m_clean[c] < tiles, $sformatf(
              "context %0d clears with a clean count of %0d and %0d tiles at epoch %h", c,
              m_clean[c], tiles, m_epoch[c]));
        check(int'(u_dut.clear_first) == first && int'(u_dut.clear_end) == last, $sformatf(
              "context %0d clears entries %0d to %0d, expected %0d to %0d", c, u_dut.clear_first,
              u_dut.clear_end, first, last));
        m_clear_ctx  = c;
        m_clear_end  = last;
        m_cleared[c] = 1'b1;
        wrap_clears += wrap;
        wrap_clears_flush[c] += wrap && (int'(ctx_state[c]) == ST_FREEING);
        clears_checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Standby tile stand-in and its checks
  // ---------------------------------------------------------------------------
  // These processes come last, so the other processes keep their random streams
  always @(posedge clk) begin
    if (!rst_n) begin
      sb_valid    <= 1'b0;
      sb_tile     <= '0;
      sb_resident <= 1'b0;
    end else begin
      int c;
      int p;
      bit found_tile;
      c = int'(bin_ctx);
      p = bound_pass[c];
      found_tile = 1'b0;
      if (epoch_change && sb_enable) begin
        sb_flag   = ($urandom_range(1) == 0);
        sb_record = ($urandom_range(2) != 0);
      end
      // The list writer's register stops moving once the pipeline is flushed
      if (sb_enable && p >= 0 && ctx_state[c] == ST_FENCE) begin
        found_tile = sb_valid;
      end else if (sb_enable && p >= 0) begin
        foreach (e_pass[j]) begin
          if (!found_tile && e_ctx[j] == c && e_pass[j] == p && e_epoch[j] == epoch[c]) begin
            sb_tile <= TILE_IDX_W'(e_tile[j]);
            found_tile = 1'b1;
          end
        end
      end
      sb_valid    <= found_tile && !epoch_change && sb_record;
      sb_resident <= sb_flag;
    end
  end

  // Lookup stand-in: three clocks after the start it shows the tile of the
  // epoch's first committed entry, whose list is the oldest, until it is
  // taken by a tail flush or passed. With no committed entry it shows,
  // half of the time, a tile whose list starts at N, which must be passed,
  // and otherwise nothing.
  logic [2:0] lk_delay;
  bit         lk_shown;
  bit         lk_below;
  int         lk_tile;
  int         lk_taken;
  int         lk_passed;
  int         lk_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_delay <= '0;
      lk_valid <= 1'b0;
      lk_res   <= '0;
      lk_done  <= 1'b0;
    end else begin
      int c;
      int p;
      bit found;
      c        = int'(bin_ctx);
      p        = bound_pass[c];
      lk_delay <= {lk_delay[1:0], sb_enable && res_start};
      lk_done  <= 1'b0;
      if (lk_delay[1]) begin
        found = 1'b0;
        foreach (e_pass[j]) begin
          if (!found && p >= 0 && e_ctx[j] == c && e_pass[j] == p && e_epoch[j] == epoch[c]) begin
            lk_tile            = e_tile[j];
            lk_res.tile      <= TILE_IDX_W'(e_tile[j]);
            lk_res.first_seq <= SEQ_W'(e_seq[j]);
            found = 1'b1;
          end
        end
        lk_below = found;
        lk_shown = found || ($urandom_range(1) == 0);
        if (!found) begin
          lk_tile            = 0;
          lk_res.tile      <= '0;
          lk_res.first_seq <= fence_seq;
        end
        lk_valid <= lk_shown;
        lk_done  <= !lk_shown;
        if (!lk_shown) lk_empty++;
      end else if (lk_valid && tail_flush) begin
        lk_valid <= 1'b0;
      end else if (lk_valid && res_ready) begin
        lk_valid <= 1'b0;
        lk_done  <= 1'b1;
      end
    end
  end

  // A recorded standby tile is taken at the fence with no lookup, with
  // first_line when it is resident again. Otherwise the lookup runs.
  bit sb_fence[NUM_CTX];

  always @(posedge clk) begin
    if (rst_n) begin
      int c;
      c = int'(bin_ctx);
      if (fence_event) begin
        sb_fence[c]    = 1'b1;
        sb_res_seen[c] = 1'b0;
      end
      if (res_start) begin
        check(!sb_valid, "lookup started with a standby tile recorded");
        sb_res_seen[c] = 1'b1;
      end
      if (tail_flush && sb_fence[c]) begin
        sb_fence[c] = 1'b0;
        if (sb_valid) begin
          check(first_wait && fence_event && !res_start && !sb_res_seen[c],
                "standby tile: tail flush with first_wait at the fence");
          check(first_line == sb_resident, "first_line follows the standby tile's resident flag");
          if (sb_resident) sb_with_line++;
          else sb_direct++;
        end else if (sb_enable && lk_valid && lk_below) begin
          check(first_line && first_wait, "oldest tile below N taken from the lookup");
          lk_taken++;
        end else begin
          check(!first_line, "first line asked for with no tile below N shown");
          check(!first_wait, "first_wait with no standby tile");
          if (sb_enable) lk_passed++;
        end
      end
      if (ctx_abort[c]) begin
        sb_fence[c] = 1'b0;
      end
    end
  end

endmodule
