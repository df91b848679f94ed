// =============================================================================
// tb_pass_seq.sv : pass sequencer with behavioural neighbours
// =============================================================================
`timescale 1ns / 1ps

module tb_pass_seq;

  import tpz_pkg::*;

  localparam int NUM_ERR = 5;
  localparam longint unsigned TABLE_A = 40'h10_0000_0000;
  localparam longint unsigned TABLE_STEP = 40'h00_0100_0000;
  localparam int WATCHDOG = 2000000;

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
  logic                                       pipe_flush;
  logic                                       epoch_change;
  logic                                       tail_flush;
  logic                                       eop_done;
  logic                                       lw_idle;
  logic                                       res_start;
  logic                                       res_ready;
  logic        [  NUM_CTX-1:0]                ctx_hold;
  logic        [  NUM_CTX-1:0]                ctx_abort;
  logic                                       low_mark_off;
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
      .setup_drained_i    (1'b1),
      .oldest_valid_i     (1'b0),
      .oldest_eop_i       (1'b0),
      .oldest_seq_i       ('0),
      .oldest_attr_i      ('0),
      .last_commit_valid_i(1'b0),
      .last_commit_seq_i  ('0),
      .last_commit_attr_i ('0),
      .pipe_flush_o       (pipe_flush),
      .epoch_change_o     (epoch_change),
      .tail_flush_o       (tail_flush),
      .tail_flush_done_i  (1'b0),
      .eop_done_i         (eop_done),
      .lw_idle_i          (lw_idle),
      .res_start_o        (res_start),
      .res_valid_i        (1'b0),
      .res_ready_o        (res_ready),
      .res_i              ('0),
      .res_done_i         (1'b0),
      .heap_ready_i       (heap_ready),
      .ctx_hold_o         (ctx_hold),
      .ctx_abort_o        (ctx_abort),
      .low_mark_off_o     (low_mark_off),
      .overflow_i         ('0),
      .resume_ok_i        (1'b0),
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
  int          p_ctx       [      $];
  int unsigned p_epoch     [      $];
  bit          p_abort_exp [      $];
  bit          p_abort_race[      $];
  bit          p_done      [      $];
  bit          p_rendered  [      $];
  bit          p_heap_abort[      $];
  int          p_frees     [      $];
  int          next_bind;
  int          next_input;
  int          next_render;
  int          next_done;
  int          bound_pass  [NUM_CTX];

  // Table memory, one 32-bit epoch word per entry
  int unsigned table_epoch [longint unsigned];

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
            check(p_abort_race[p] || (pass_done.aborted == p_abort_exp[p]), $sformatf(
                  "pass %0d aborted %0d, expected %0d", p, pass_done.aborted, p_abort_exp[p]));
            check(p_abort_exp[p] || p_abort_race[p] || p_rendered[p], $sformatf(
                  "pass %0d done without render", p));
            check(
                p_heap_abort[p] ? (p_frees[p] <= 1) : (p_frees[p] == 1 && free_wait_q.size() == 0),
                $sformatf("pass %0d released after %0d page frees", p, p_frees[p]));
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

  // Epoch checks at every pass start, called from the input stand-in so that
  // the pass index is read before that clock's input is taken
  int epoch_seen;

  task automatic check_epoch_change();
    if (rst_n && epoch_change) begin
      int p;
      int c;
      p = next_input;
      c = int'(bin_ctx);
      check(p < num_passes && p_ctx[p] == c, $sformatf(
            "epoch change of context %0d outside a pass start, input at pass %0d", c, p));
      if (p < num_passes) begin
        check(epoch[c] != 0, "epoch zero in use");
        p_epoch[p] = epoch[c];
        for (int t = 0; t < p_tiles_x[p] * p_tiles_y[p]; t++) begin
          check(table_rd(entry_addr(c, t)) != epoch[c], $sformatf(
                "stale entry of tile %0d matches epoch %h in pass %0d", t, epoch[c], p));
        end
        epoch_seen++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Setup: triangle input in submission order
  // ---------------------------------------------------------------------------
  int beats_left;
  bit eop_wait_low;
  int eop_done_wait[$];
  bit lw_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      eop_accepted <= 1'b0;
      eop_wait_low = 1'b0;
      beats_left   = -1;
    end else begin
      check_epoch_change();
      eop_accepted <= 1'b0;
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
        if (beats_left < 0) begin
          beats_left = p_beats[p];
        end
        if ($urandom_range(2) != 0) begin
          if (beats_left == 0) begin
            eop_accepted <= 1'b1;
            eop_wait_low = 1'b1;
            beats_left   = -1;
            next_input++;
            if (!bin_drop) begin
              eop_done_wait.push_back($urandom_range(60, 3));
            end
          end else begin
            beats_left--;
            // The list writer stand-in marks a random tile of the current epoch
            if (!bin_drop && $urandom_range(3) == 0) begin
              table_epoch[entry_addr(int'(bin_ctx), $urandom_range(p_tiles_x[p]*p_tiles_y[p]-1))] =
                  epoch[bin_ctx];
            end
          end
        end
      end
    end
  end

  // List writer: tail flush at the end marker
  always @(posedge clk) begin
    if (!rst_n) begin
      eop_done <= 1'b0;
      lw_idle  <= 1'b0;
      eop_done_wait.delete();
    end else begin
      eop_done <= 1'b0;
      if (eop_done_wait.size() > 0) begin
        if (eop_done_wait[0] == 0) begin
          eop_done <= 1'b1;
          void'(eop_done_wait.pop_front());
        end else begin
          eop_done_wait[0]--;
        end
      end
      lw_idle <= (eop_done_wait.size() == 0) && !(bin_enable && $urandom_range(1));
      if (pipe_flush) begin
        check(bin_drop || u_dut.aborted_q != '0, "pipe flush outside an abort");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Heap: page frees and rebuild
  // ---------------------------------------------------------------------------
  int free_wait_q[$];
  int free_ctx_q[$];
  int rebuilds;
  int rebuild_wait;
  int frees_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_ready <= 1'b0;
      free_done  <= 1'b0;
      heap_ready <= 1'b1;
      free_wait_q.delete();
      rebuild_wait = 0;
    end else begin
      free_done <= 1'b0;
      if (free_valid && free_ready) begin
        check(free_req.kind == FREE_CONTEXT, "free request other than FREE_CONTEXT");
        check(bound_pass[free_req.ctx] >= 0, "free for an unbound context");
        check(free_wait_q.size() == 0, "second free request before free_done");
        free_wait_q.push_back($urandom_range(80, 2));
        if (bound_pass[free_req.ctx] >= 0) begin
          p_frees[bound_pass[free_req.ctx]]++;
        end
        frees_seen++;
      end
      free_ready <= ($urandom_range(1) == 0);
      if (free_wait_q.size() > 0) begin
        if (free_wait_q[0] == 0) begin
          free_done <= 1'b1;
          void'(free_wait_q.pop_front());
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
    end
  end

  // ---------------------------------------------------------------------------
  // List reader: tile scan and slot hand-off
  // ---------------------------------------------------------------------------
  bit scan_active;
  int scan_pass;
  int scan_next_tile;
  int scan_tiles;
  int found_gap;
  int await_go[$];
  int in_raster_slot[$];
  int in_raster_wait[$];
  int tile_go_order[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_ready  <= 1'b0;
      scan_done   <= 1'b0;
      found_valid <= 1'b0;
      go_ready    <= 1'b0;
      lr_idle     <= 1'b1;
      scan_active = 1'b0;
      await_go.delete();
    end else begin
      scan_done <= 1'b0;
      if (scan_valid && scan_ready) begin
        int p;
        p = bound_pass[scan.ctx];
        check(!scan_active, "scan while a scan is active");
        check(p >= 0, $sformatf("render of unbound context %0d", scan.ctx));
        for (int q = 0; q < p; q++) begin
          check(p_rendered[q] || p_abort_exp[q], $sformatf("pass %0d rendered before pass %0d", p, q
                ));
        end
        check(!scan.partial, "partial render without an overflow");
        check(ld_out == 0 && st_out == 0 && writes_out == 0 && ldst_idle,
              "render started before the previous stores were acknowledged");
        if (p >= 0) begin
          check(scan.epoch == p_epoch[p], "scan epoch differs from the pass epoch");
          check(int'(render_pass) == p || render_ctx == scan.ctx, "render context");
          p_rendered[p] = 1'b1;
          next_render   = p + 1;
          scan_pass     = p;
          scan_tiles    = p_tiles_x[p] * p_tiles_y[p];
          num_slots_cur = p_slots[p];
        end
        scan_active    = 1'b1;
        scan_next_tile = 0;
        found_gap      = $urandom_range(5);
      end
      scan_ready <= !scan_active && ($urandom_range(1) == 0);

      // Found tiles
      if (found_valid && found_ready) begin
        await_go.push_back(int'(found.tile));
        found_valid <= 1'b0;
        scan_next_tile++;
        found_gap = $urandom_range(8);
        if (scan_next_tile == scan_tiles) begin
          scan_done <= 1'b1;
          scan_active = 1'b0;
        end
      end else if (scan_active && !found_valid && scan_next_tile < scan_tiles) begin
        if (found_gap == 0) begin
          found_valid    <= 1'b1;
          found.tile     <= TILE_IDX_W'(scan_next_tile);
          found.tile_x   <= TILE_COORD_W'(scan_next_tile % p_tiles_x[scan_pass]);
          found.tile_y   <= TILE_COORD_W'(scan_next_tile / p_tiles_x[scan_pass]);
          found.has_list <= $urandom_range(1);
          found.last     <= (scan_next_tile == scan_tiles - 1);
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
  int st_wait[$];
  int write_wait[$];
  int max_in_flight;
  int tiles_stored;

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_ready  <= 1'b0;
      st_ready  <= 1'b0;
      ld_done   <= 1'b0;
      st_done   <= 1'b0;
      ldst_idle <= 1'b1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_state[s] = 0;
      end
      ld_out     = 0;
      st_out     = 0;
      writes_out = 0;
      ld_wait_slot.delete();
      ld_wait.delete();
      st_wait_slot.delete();
      st_wait.delete();
      write_wait.delete();
    end else begin
      int busy;
      ld_done <= 1'b0;
      st_done <= 1'b0;

      if (ld_valid && ld_ready) begin
        check(int'(ld_job.slot) < num_slots_cur, $sformatf("slot %0d beyond num_slots", ld_job.slot
              ));
        check(slot_state[ld_job.slot] inside {0, 6}, $sformatf(
              "slot %0d loaded while in use", ld_job.slot));
        check(!ld_job.reload && !ld_job.partial, "reload or partial load without a flush");
        slot_state[ld_job.slot] = 1;
        ld_wait_slot.push_back(int'(ld_job.slot));
        ld_wait.push_back($urandom_range(40, 1));
        ld_out++;
      end
      if (st_valid && st_ready) begin
        check(slot_state[st_job.slot] inside {4, 6}, $sformatf(
              "store of slot %0d before it drained", st_job.slot));
        check(!st_job.partial, "partial store without a flush");
        slot_state[st_job.slot] = 5;
        st_wait_slot.push_back(int'(st_job.slot));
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
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: table clear writes
  // ---------------------------------------------------------------------------
  longint unsigned aw_addr_q   [$];
  int              aw_len_q    [$];
  int              b_wait      [$];
  int              w_beat;
  longint          clear_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      aw_addr_q.delete();
      aw_len_q.delete();
      b_wait.delete();
      w_beat = 0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        check(axi_req.aw.id[AXI_ID_W-1-:AXI_CLASS_W] == CLS_BITMAP,
              "write outside the BITMAP class");
        check(((axi_req.aw.addr % 4096) + (int'(axi_req.aw.len) + 1) * 16) <= 4096,
              "burst crosses 4 KB");
        aw_addr_q.push_back(longint'(axi_req.aw.addr));
        aw_len_q.push_back(int'(axi_req.aw.len));
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        longint unsigned a;
        check(aw_addr_q.size() > 0, "write data before its address");
        if (aw_addr_q.size() > 0) begin
          a = aw_addr_q[0] + longint'(w_beat) * 16;
          check(axi_req.w.data == '0 && axi_req.w.strb == '1, "table clear writes other than zero");
          if (a % 32 == 0) begin
            table_epoch[a] = 32'd0;
          end
          clear_beats++;
          check(axi_req.w.last == (w_beat == aw_len_q[0]), "w.last misplaced");
          if (w_beat == aw_len_q[0]) begin
            w_beat = 0;
            void'(aw_addr_q.pop_front());
            void'(aw_len_q.pop_front());
            b_wait.push_back($urandom_range(30, 1));
          end else begin
            w_beat++;
          end
        end
      end
      axi_rsp.aw_ready <= ($urandom_range(1) == 0);
      axi_rsp.w_ready  <= ($urandom_range(3) != 0);
      axi_rsp.b_valid  <= 1'b0;
      foreach (b_wait[i]) begin
        if (b_wait[i] > 0) begin
          b_wait[i]--;
        end
      end
      if (b_wait.size() > 0 && b_wait[0] == 0 && !(axi_rsp.b_valid && !axi_req.b_ready)) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id    <= axi_id(CLS_BITMAP, '0);
        axi_rsp.b.resp  <= RESP_OKAY;
        void'(b_wait.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------
  int inject_every = 0;
  bit inject_heap = 1'b0;
  int injected;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_in     <= '0;
      heap_error <= 1'b0;
    end else begin
      err_in     <= '0;
      heap_error <= 1'b0;
      if (inject_every > 0 && $urandom_range(inject_every - 1) == 0) begin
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
        // An error in the clock of the release may or may not reach the pass
        if ((err_in[c].valid || heap_error) && ctx_release[c] && bound_pass[c] >= 0) begin
          p_abort_race[bound_pass[c]] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic add_passes(int count, int max_tiles);
    for (int i = 0; i < count; i++) begin
      int tx;
      tx = $urandom_range(max_tiles, 1);
      p_tiles_x.push_back(tx);
      p_tiles_y.push_back($urandom_range(max_tiles, 1));
      p_slots.push_back($urandom_range(NUM_SLOTS, 1));
      p_beats.push_back($urandom_range(40));
      p_ctx.push_back(-1);
      p_epoch.push_back(0);
      p_abort_exp.push_back(1'b0);
      p_abort_race.push_back(1'b0);
      p_done.push_back(1'b0);
      p_rendered.push_back(1'b0);
      p_heap_abort.push_back(1'b0);
      p_frees.push_back(0);
    end
    num_passes = p_tiles_x.size();
  endtask

  task automatic run_until_done(string phase);
    int cycles;
    cycles = 0;
    $display("tb_pass_seq: %s from cycle %0d", phase, cycle);
    while (next_done < num_passes && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    check(next_done == num_passes, $sformatf(
          "%s: watchdog, %0d of %0d passes done", phase, next_done, num_passes));
    repeat (20) @(posedge clk);
    check(u_dut.state_q == '0, $sformatf("%s: contexts not idle at the end", phase));
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!found_ready && !res_ready && !axi_req.b_ready && !axi_req.r_ready,
          "ready output high in reset");
    check(!scan_valid && !ld_valid && !st_valid && !free_valid && !bin_enable && !axi_req.aw_valid,
          "valid output high in reset");
    rst_n <= 1'b1;
  endtask

  initial begin
    heap_cfg      = '0;
    ctx_desc      = '0;
    ctx_part      = '0;
    ctx_pass      = '0;
    epoch_wr      = 1'b0;
    epoch_wr_ctx  = '0;
    epoch_wr_data = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c]            = '0;
      ctx_cfg[c].table_base = ADDR_W'(TABLE_A + longint'(c) * TABLE_STEP);
    end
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

    // Epoch wrap: jump forward close to the wrap on both contexts
    bind_enable = 1'b0;
    repeat (5) @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      epoch_wr      <= 1'b1;
      epoch_wr_ctx  <= CTX_W'(c);
      epoch_wr_data <= 32'hFFFF_FFFD;
      @(posedge clk);
    end
    epoch_wr <= 1'b0;
    bind_enable = 1'b1;
    add_passes(10, 6);
    run_until_done("epoch wrap");
    check(epoch[0] < 32'h10 && epoch[1] < 32'h10, "epoch did not wrap");

    // Reset with memory kept; the first passes must clear their tables
    apply_reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int t = 0; t < 64; t++) begin
        table_epoch[entry_addr(c, t)] = 32'd1;
      end
    end
    add_passes(4, 6);
    run_until_done("reset with memory kept");

    // Bus errors in every class
    inject_every = 300;
    add_passes(16, 5);
    run_until_done("bus errors");
    inject_every = 0;
    add_passes(3, 4);
    run_until_done("clean passes after bus errors");

    // Heap errors abort both contexts and rebuild
    inject_every = 500;
    inject_heap  = 1'b1;
    add_passes(8, 4);
    run_until_done("heap errors");
    inject_every = 0;
    inject_heap  = 1'b0;
    add_passes(3, 4);
    run_until_done("clean passes after heap errors");
    check(rebuilds > 0, "no rebuild after heap errors");

    $display(
        "tb_pass_seq: %0d passes, %0d tiles stored, %0d errors injected, %0d rebuilds, %0d frees, at most %0d tiles in flight, %0d clear beats",
        num_passes, tiles_stored, injected, rebuilds, frees_seen, max_in_flight, clear_beats);
    $display("tb_pass_seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_pass_seq: FAILED");
    end
    $finish;
  end

endmodule
