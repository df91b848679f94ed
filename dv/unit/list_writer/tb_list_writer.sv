// =============================================================================
// tb_list_writer.sv : list writer unit testbench
// =============================================================================
`timescale 1ns / 1ps

module tb_list_writer #(
    parameter int unsigned STORE_LINES = tpz_lw_pkg::LW_STORE_LINES
);

  import tpz_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam logic [ADDR_W-1:0] HEAP_BASE = 40'h01_0000_0000;
  localparam logic [ADDR_W-1:0] TABLE0 = 40'h00_2000_0000;
  localparam logic [ADDR_W-1:0] TABLE1 = 40'h00_3000_0000;
  // Random tiles cover the store and 4,064 cache tiles
  localparam int unsigned FRAME_TILES = STORE_LINES + 4064;
  localparam int unsigned MARKER_SEQ = 32'hffff_ffff;
  // Tiles from here on are kept in the tail cache, the others in the store
  localparam int unsigned CACHE_TILE0 = STORE_LINES;
  localparam int unsigned HALF_STORE = STORE_LINES * 2040 / 4096;
  localparam int unsigned NEAR_STORE = STORE_LINES - STORE_LINES / 256;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                      clk;
  logic                                      rst_n;
  heap_cfg_t                                 heap_cfg;
  ctx_cfg_t       [NUM_CTX-1:0]              ctx_cfg;
  partition_t     [NUM_CTX-1:0]              ctx_part;
  logic           [NUM_CTX-1:0][EPOCH_W-1:0] epoch;
  logic                                      entry_valid;
  logic                                      entry_ready;
  bin_entry_t                                entry;
  logic                                      commit;
  logic                                      eop_done;
  logic                                      pipe_flush;
  logic                                      epoch_change;
  logic                                      tail_flush;
  logic                                      tail_flush_done;
  logic                                      first_line;
  logic                                      first_wait;
  logic           [NUM_CTX-1:0]              resume;
  logic                                      first_ready;
  logic                                      evicted_valid;
  logic           [TILE_IDX_W-1:0]           evicted_tile;
  logic                                      evicted_resident;
  logic                                      idle;
  logic                                      res_start;
  logic                                      res_valid;
  logic                                      res_ready;
  resident_tile_t                            res;
  logic                                      res_done;
  logic                                      lpage_req;
  logic           [  CTX_W-1:0]              lpage_ctx;
  logic                                      lpage_gnt;
  logic                                      lpage_fail;
  logic           [ PAGE_W-1:0]              lpage;
  logic                                      pages_freed;
  axi_hp_req_t                               axi_req;
  axi_hp_rsp_t                               axi_rsp;
  err_report_t                               err;
  tpz_bin_pkg::lw_flush_group_t              flush_group;
  tpz_bin_pkg::lw_flush_prog_t               flush_progress;

  tpz_list_writer #(
      .STORE_LINES(STORE_LINES)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .heap_cfg_i       (heap_cfg),
      .ctx_cfg_i        (ctx_cfg),
      .ctx_part_i       (ctx_part),
      .epoch_i          (epoch),
      .entry_valid_i    (entry_valid),
      .entry_ready_o    (entry_ready),
      .entry_i          (entry),
      .commit_o         (commit),
      .eop_done_o       (eop_done),
      .flush_i          (pipe_flush),
      .epoch_change_i   (epoch_change),
      .tail_flush_i     (tail_flush),
      .first_line_i     (first_line),
      .first_wait_i     (first_wait),
      .resume_i         (resume),
      .first_ready_o    (first_ready),
      .evicted_valid_o  (evicted_valid),
      .evicted_tile_o   (evicted_tile),
      .evicted_resident_o(evicted_resident),
      .tail_flush_done_o(tail_flush_done),
      .idle_o           (idle),
      .flush_group_o    (flush_group),
      .flush_progress_o (flush_progress),
      .res_start_i      (res_start),
      .res_valid_o      (res_valid),
      .res_ready_i      (res_ready),
      .res_o            (res),
      .res_done_o       (res_done),
      .lpage_req_o      (lpage_req),
      .lpage_ctx_o      (lpage_ctx),
      .lpage_gnt_i      (lpage_gnt),
      .lpage_fail_i     (lpage_fail),
      .lpage_i          (lpage),
      .pages_freed_i    (pages_freed),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .err_o            (err)
  );

  tb_hp_mem #(
      .SEED(11)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // ---------------------------------------------------------------------------
  // Reference model: the entries of every tile's list, in order
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned seq;
    longint      rec;
  } ref_entry_t;

  ref_entry_t  lists         [NUM_CTX] [int][$];
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned seed;
  int unsigned commits;
  int unsigned prims_sent;
  int unsigned next_page;
  int unsigned pages_granted;
  int unsigned seq_q;
  int unsigned epoch_prims   [      $];
  int unsigned commit_base;
  longint      rec_q;
  string       phase;
  bit          random_valid;
  bit          stop_sending;
  bit          watch_evicted;

  function automatic void check(bit cond, string what);
    if (cond) passed++;
    else begin
      failed++;
      if (failed < 40) $display("tb_list_writer: ERROR %s (cycle %0d, %s)", what, cycle, phase);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("tb_list_writer: watchdog expired in phase '%s' at cycle %0d", phase, cycle);
      $display("tb_list_writer: %0d passed, %0d failed", passed, failed + 1);
      $error("tb_list_writer: FAILED");
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n && commit) commits++;
  end
  // The last eligible evicted tile must hold an entry of a primitive of the
  // epoch that has committed. Sequence numbers rise within an epoch.
  int unsigned         evicted_seen;
  logic                evicted_valid_q;
  logic [TILE_IDX_W-1:0] evicted_tile_q;
  always @(negedge clk) begin
    if (!rst_n) begin
      evicted_valid_q = 1'b0;
    end else if (evicted_valid && (!evicted_valid_q || evicted_tile != evicted_tile_q)) begin
      int          last;
      int unsigned top_seq;
      bit          ok;
      last    = int'(commits - commit_base) - 1;
      top_seq = 0;
      while (last >= 0 && last < epoch_prims.size() && epoch_prims[last] == MARKER_SEQ) last--;
      if (last >= 0 && last < epoch_prims.size()) top_seq = epoch_prims[last];
      ok = (last >= 0) && lists[0].exists(evicted_tile) && lists[0][evicted_tile].size() != 0;
      if (ok) ok = (lists[0][evicted_tile][0].seq <= top_seq);
      if (watch_evicted) begin
        check(ok, $sformatf("evicted tile %0d recorded with no committed entry", evicted_tile));
        evicted_seen++;
      end
    end
    if (rst_n) begin
      evicted_valid_q = evicted_valid;
      evicted_tile_q  = evicted_tile;
    end
  end

  // Evictions of one watched tile and table writes issued to its entry.
  // Writes stop when the tile is evicted.
  int          watch_tile;
  int unsigned watch_evicts;
  int unsigned watch_issued;
  bit          watch_slow;
  always @(posedge clk) begin
    if (rst_n && u_dut.ev_valid && u_dut.ev_ctx == '0 && u_dut.ev_tile == TILE_IDX_W'(watch_tile))
    begin
      watch_evicts++;
      if (watch_slow) u_mem.ready_pct = 0;
    end
    if (rst_n && axi_req.aw_valid && axi_rsp.aw_ready
        && axi_req.aw.addr == table_base(0) + ADDR_W'(watch_tile) * 32)
      watch_issued++;
  end

  // A table read of one tile that is still in flight at a tail flush.
  // Its response must be dropped, and idle stays low until it returns.
  int          late_tile;
  int unsigned late_ar_cycle;
  int unsigned late_r_cycle;
  int unsigned late_flush_cycle;
  int unsigned late_other_ar;
  bit          late_watch;
  int unsigned entries_sent, entries_taken;
  always @(posedge clk) begin
    if (rst_n && entry_valid && entry_ready) entries_taken++;
  end

  // Store bank of a line: the low five bits exclusive-ORed with the five-bit
  // fold of the row, rotated left by one bit
  function automatic int unsigned bank_of(int unsigned line);
    int unsigned row = line >> 5;
    int unsigned fold = 0;
    while (row != 0) begin
      fold ^= row & 31;
      row >>= 5;
    end
    return (line & 31) ^ (((fold << 1) | (fold >> 4)) & 31);
  endfunction

  // Store tiles of one bank, in tile order
  function automatic void bank_tiles(int unsigned bank, ref int tiles[$]);
    tiles.delete();
    for (int unsigned line = 0; line < STORE_LINES; line++) begin
      if (bank_of(line) == bank) tiles.push_back(line);
    end
  endfunction

  // Store traffic seen inside the list writer: clocks with a bank read and a
  // write-back to the same bank, clocks stalled on a full write buffer, and
  // the buffered lines at the last fence, marker walk and epoch change
  int unsigned same_bank_clocks;
  int unsigned same_line_clocks;
  int unsigned buffer_stalls;
  int unsigned buffered_at_fence;
  int unsigned buffered_at_walk;
  int unsigned buffered_at_epoch;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_append.u_store.rd_en_i && u_dut.u_append.u_store.wr_en_i) begin
        if (bank_of(u_dut.u_append.u_store.rd_line_i)
            == bank_of(u_dut.u_append.u_store.wr_line_i)) same_bank_clocks++;
        if (u_dut.u_append.u_store.rd_line_i == u_dut.u_append.u_store.wr_line_i)
          same_line_clocks++;
      end
      if (u_dut.u_append.store_stall) buffer_stalls++;
      if (pipe_flush) buffered_at_fence = $countones(u_dut.u_append.u_store.wb_valid_q);
      if (u_dut.start_eop && u_dut.walk_q == 0)
        buffered_at_walk = $countones(u_dut.u_append.u_store.wb_valid_q);
      if (epoch_change) buffered_at_epoch = $countones(u_dut.u_append.u_store.wb_valid_q);
    end
  end

  // List pages, distinct and in order, after a short random delay. With a
  // budget set, requests beyond it fail.
  int unsigned page_wait;
  int          page_budget;
  int unsigned pages_failed;
  always @(posedge clk) begin
    if (!rst_n) begin
      lpage_gnt  <= 1'b0;
      lpage_fail <= 1'b0;
      page_wait = 0;
    end else begin
      lpage_gnt  <= 1'b0;
      lpage_fail <= 1'b0;
      if (lpage_req && !lpage_gnt && !lpage_fail) begin
        page_wait++;
        if (page_wait > 2 + ($urandom % 4)) begin
          if (page_budget == 0) begin
            lpage_fail <= 1'b1;
            pages_failed++;
          end else begin
            lpage_gnt <= 1'b1;
            lpage     <= PAGE_W'(next_page);
            next_page++;
            pages_granted++;
            if (page_budget > 0) page_budget--;
          end
          page_wait = 0;
        end
      end
    end
  end

  // Bus errors are expected only where a phase injects them
  bit          expect_err;
  int unsigned errors_seen;
  err_report_t err_last;
  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      if (expect_err) begin
        errors_seen++;
        err_last = err;
      end else begin
        check(1'b0, $sformatf("bus error reported at %h", err.addr));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory decoding
  // ---------------------------------------------------------------------------
  function automatic logic [ADDR_W-1:0] table_base(int ctx);
    return ctx == 0 ? TABLE0 : TABLE1;
  endfunction

  function automatic bit [255:0] read_entry(int ctx, int tile);
    bit [255:0] value;
    for (int b = 0; b < 32; b++) value[8*b+:8] = u_mem.read_byte(table_base(ctx) + tile * 32 + b);
    return value;
  endfunction

  // Walk one list from memory and compare it with the model, entry by entry.
  // With partial set, the list may end in a prefix of the entries after
  // 'allowed', which belong to the primitive cut by a fence.
  function automatic void compare_list(int ctx, int tile, int unsigned extra_seq, bit partial);
    table_entry_t te;
    ref_entry_t   got      [$];
    int unsigned  chunk;
    int unsigned  offset;
    int unsigned  last_seq;
    longint       last_rec;
    int unsigned  steps;
    ref_entry_t   want     [$];

    te = table_entry_t'(read_entry(ctx, tile));
    if (lists[ctx].exists(tile)) want = lists[ctx][tile];
    if (te.epoch != epoch[ctx]) begin
      check(want.size() == 0, $sformatf(
            "ctx %0d tile %0d has no list, model has %0d entries", ctx, tile, want.size()));
      return;
    end
    chunk  = te.head_chunk;
    offset = 0;
    steps  = 0;
    while (!(chunk == te.tail_chunk && offset == te.tail_offset) && steps < 100000) begin
      longint base = HEAP_BASE + longint'(chunk) * 64;
      byte unsigned b0 = u_mem.read_byte(base + offset);
      steps++;
      if (offset >= 60 || b0 == ENTRY_PAD) begin
        chunk  = u_mem.read_word(base + 60);
        offset = 0;
        continue;
      end
      if (b0[7]) begin
        bit [63:0] word;
        ref_entry_t entry_value;
        for (int b = 0; b < 8; b++) word[8*b+:8] = u_mem.read_byte(base + offset + b);
        check(word[63:60] == 0, "long entry reserved bits");
        entry_value.seq = word[31:8];
        entry_value.rec = {word[6:0], word[59:32]};
        got.push_back(entry_value);
        offset += 8;
      end else begin
        ref_entry_t   entry_value;
        byte unsigned b1 = u_mem.read_byte(base + offset + 1);
        if (got.size() == 0) begin
          check(1'b0, $sformatf("ctx %0d tile %0d list starts with a short entry", ctx, tile));
          return;
        end
        entry_value.seq = got[$].seq + b0[6:0];
        entry_value.rec = (got[$].rec & ~longint'(127)) + (got[$].rec & 127) + b1[6:0];
        check(b1[7] == 0 && (got[$].rec & 127) + b1[6:0] < 128, "short entry record delta");
        got.push_back(entry_value);
        offset += 2;
      end
    end
    check(steps < 100000, "list walk ends");

    if (partial && got.size() > want.size()) begin
      for (int k = want.size(); k < got.size(); k++) begin
        check(got[k].seq == extra_seq, $sformatf(
              "ctx %0d tile %0d entry %0d beyond the model", ctx, tile, k));
      end
      while (got.size() > want.size()) void'(got.pop_back());
    end
    if (got.size() != want.size()) begin
      check(1'b0, $sformatf(
            "ctx %0d tile %0d has %0d entries, model %0d", ctx, tile, got.size(), want.size()));
      return;
    end
    foreach (want[k]) begin
      if (got[k].seq != want[k].seq || got[k].rec != want[k].rec) begin
        check(1'b0, $sformatf(
              "ctx %0d tile %0d entry %0d: seq %0d rec %h, model seq %0d rec %h",
              ctx,
              tile,
              k,
              got[k].seq,
              got[k].rec,
              want[k].seq,
              want[k].rec
              ));
        return;
      end
    end
    passed++;
    if (want.size() != 0 && !partial) begin
      check(te.first_seq == want[0].seq && te.last_seq == want[$].seq && te.last_rec == want[$].rec,
            $sformatf("ctx %0d tile %0d table fields", ctx, tile));
    end
  endfunction

  task automatic compare_all(int ctx, bit partial, int unsigned extra_seq);
    foreach (lists[ctx][tile]) compare_list(ctx, tile, extra_seq, partial);
    // A sample of untouched tiles must still read as empty
    for (int k = 0; k < 200; k++) begin
      int tile = $urandom % FRAME_TILES;
      if (!lists[ctx].exists(tile)) compare_list(ctx, tile, 0, 1'b0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Inputs change a little after the edge, and outputs are sampled between
  // edges, so no simulator can order them against the DUT's registers
  task automatic step();
    @(posedge clk);
    #0.1;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) step();
  endtask

  task automatic send(bin_entry_t item);
    if (stop_sending) return;
    entry       = item;
    entry_valid = 1'b1;
    do @(negedge clk); while (!entry_ready);
    step();
    entries_sent++;
    entry_valid = 1'b0;
    while (random_valid && ($urandom % 100) < 20) step();
  endtask

  // One primitive over the given tiles
  task automatic send_prim(int ctx, int tiles[$], bit record = 1'b1, bit next_seq = 1'b0);
    bin_entry_t item;
    if (next_seq) seq_q++;
    else seq_q += 1 + (($urandom % 100) < 10 ? $urandom % 400 : $urandom % 3);
    if (($urandom % 100) < 8) rec_q += 128 + $urandom % 4096;
    else rec_q += $urandom % 40;
    rec_q &= (longint'(1) << REC_W) - 1;
    item     = '0;
    item.ctx = CTX_W'(ctx);
    item.seq = SEQ_W'(seq_q);
    item.rec = REC_W'(rec_q);
    epoch_prims.push_back(seq_q);
    if (tiles.size() == 0) begin
      item.no_tile = 1'b1;
      item.last    = 1'b1;
      send(item);
    end
    foreach (tiles[k]) begin
      ref_entry_t value;
      item.tile = TILE_IDX_W'(tiles[k]);
      item.last = (k == tiles.size() - 1);
      if (record) begin
        value.seq = seq_q;
        value.rec = rec_q;
        lists[ctx][tiles[k]].push_back(value);
      end
      send(item);
    end
    prims_sent++;
  endtask

  task automatic end_pass(int ctx);
    bin_entry_t item;
    item         = '0;
    item.ctx     = CTX_W'(ctx);
    item.eop     = 1'b1;
    item.last    = 1'b1;
    item.no_tile = 1'b1;
    send(item);
    do @(negedge clk); while (!eop_done);
    step();
    prims_sent++;
    epoch_prims.push_back(MARKER_SEQ);
  endtask

  task automatic new_epoch(int ctx);
    wait_cycles(2);
    epoch[ctx] = epoch[ctx] + 1;
    step();
    epoch_change = 1'b1;
    step();
    epoch_change = 1'b0;
    lists[ctx].delete();
    epoch_prims.delete();
    commit_base = commits;
  endtask

  // Random primitives over a window of tiles
  task automatic random_prims(int ctx, int count, int tile_lo, int tile_hi, int max_tiles);
    repeat (count) begin
      int tiles[$];
      int n = ($urandom % 100 < 5) ? 0 : 1 + $urandom % max_tiles;
      if (stop_sending) break;
      while (tiles.size() < n) begin
        int tile = tile_lo + $urandom % (tile_hi - tile_lo + 1);
        bit seen = 1'b0;
        foreach (tiles[k]) if (tiles[k] == tile) seen = 1'b1;
        if (!seen) tiles.push_back(tile);
      end
      send_prim(ctx, tiles);
    end
  endtask

  // Resident lookup. It shows one tile, whose list is the oldest of the
  // epoch, within 5 clocks, and ends once that tile is passed. It shows
  // nothing when no list of the epoch has an entry. The tile's table entry is
  // checked when the lookup follows a tail flush.
  int lookup_seen[int];

  task automatic lookup(int ctx, output int unsigned shown, input bit after_flush = 1'b1);
    int          seen      [int];
    int unsigned start;
    int unsigned first_at;
    int unsigned first_seq;
    int unsigned oldest;
    int unsigned stalls;
    bit          any;
    any    = 1'b0;
    oldest = 0;
    foreach (lists[ctx][tile]) begin
      if (lists[ctx][tile].size() != 0 && (!any || lists[ctx][tile][0].seq < oldest)) begin
        oldest = lists[ctx][tile][0].seq;
        any    = 1'b1;
      end
    end
    shown = 0;
    stalls = 0;
    step();
    res_start = 1'b1;
    start     = cycle;
    step();
    res_start = 1'b0;
    first_at  = 0;
    while (!res_done) begin
      res_ready = ($urandom % 100) < 70;
      @(negedge clk);
      if (res_valid && first_at == 0) begin
        first_at  = cycle;
        first_seq = res.first_seq;
      end
      if (res_valid && !res_ready) stalls++;
      if (res_valid && res_ready) begin
        table_entry_t te;
        check(!seen.exists(res.tile), "resident tile listed once");
        seen[res.tile] = 1;
        if (after_flush) begin
          te = table_entry_t'(read_entry(ctx, res.tile));
          check(te.epoch == epoch[ctx] && te.first_seq == res.first_seq, $sformatf(
                "resident tile %0d first sequence %0d", res.tile, res.first_seq));
        end
        if (any) begin
          check(lists[ctx].exists(res.tile) && lists[ctx][res.tile].size() != 0
                && lists[ctx][res.tile][0].seq == oldest, $sformatf(
                "lookup shows tile %0d, whose list is not the oldest", res.tile));
        end
        shown++;
      end
      step();
      check(cycle - start <= 6 + stalls, $sformatf("lookup still running %0d clocks after the start",
                                                   cycle - start));
    end
    res_ready = 1'b1;
    lookup_seen = seen;
    check(shown <= 1, $sformatf("lookup shows %0d tiles", shown));
    check(!any || shown == 1, "lookup shows the oldest tile when a list has an entry");
    if (shown == 1) begin
      check(first_at - start <= 5, $sformatf("oldest tile shown %0d clocks after the start",
                                             first_at - start));
      check(!any || first_seq == oldest, $sformatf(
            "oldest tile shown with first sequence %0d, model %0d", first_seq, oldest));
    end
  endtask

  // Rounds over tiles lo to lo + count - 1, each in a new random order
  task automatic shuffled(int lo, int count, int rounds, ref int pattern[$]);
    int order[$];
    pattern.delete();
    for (int k = 0; k < count; k++) order.push_back(lo + k);
    repeat (rounds) begin
      order.shuffle();
      foreach (order[k]) pattern.push_back(order[k]);
    end
  endtask

  // Entries per clock over a run of single-tile primitives
  task automatic measure(string name, int ctx, int pattern[$], int count, output real rate);
    int unsigned start;
    int unsigned stop;
    int unsigned sent = 0;
    random_valid = 1'b0;
    start = cycle;
    for (int k = 0; k < count; k++) begin
      int tiles[$];
      tiles.push_back(pattern[k%pattern.size()]);
      send_prim(ctx, tiles);
      sent++;
    end
    // The rate counts until the last entry is in the tail cache
    while (commits - commit_base < epoch_prims.size()) step();
    stop = cycle;
    rate = real'(sent) / real'(stop - start);
    $display("tb_list_writer: rate %-28s %0d entries in %0d clocks, %0.3f per clock", name, sent,
             stop - start, rate);
    random_valid = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Flush progress monitor
  // ---------------------------------------------------------------------------
  // Every write address in issue order, the clock of every write response,
  // the first clock at which the progress passes each line, and the group
  // reports with the count of writes issued up to and in their clock
  typedef struct {
    int unsigned group;
    int unsigned ctx;
    bit [63:0]   filled;
    int unsigned issued;
  } group_seen_t;

  longint        progress_aw     [$];
  int unsigned   progress_b      [$];
  int unsigned   progress_pass   [int];
  group_seen_t   progress_groups [$];
  int unsigned   progress_clock;
  int unsigned   progress_req;
  int unsigned   progress_last;
  bit            progress_armed;
  bit            progress_beat_held;
  bit            progress_beat_seen;
  int unsigned   progress_req_aw;
  int unsigned   progress_first_ready;

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int  pattern[$];
    real rate;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($urandom(seed));

    heap_cfg              = '0;
    heap_cfg.heap_base    = HEAP_BASE;
    ctx_cfg               = '0;
    ctx_cfg[0].table_base = TABLE0;
    ctx_cfg[1].table_base = TABLE1;
    ctx_part              = '0;
    epoch                 = {32'd9, 32'd5};
    entry_valid           = 1'b0;
    entry                 = '0;
    pipe_flush            = 1'b0;
    epoch_change          = 1'b0;
    tail_flush            = 1'b0;
    res_start             = 1'b0;
    res_ready             = 1'b1;
    random_valid          = 1'b1;
    watch_evicted         = 1'b1;
    watch_tile            = -1;
    watch_slow            = 1'b0;
    first_line            = 1'b0;
    first_wait            = 1'b0;
    resume                = '0;
    pages_freed           = 1'b0;
    page_budget           = -1;
    expect_err            = 1'b0;
    seq_q                 = 0;
    rec_q                 = 64'h1234_5000 >> 5;
    phase                 = "reset";

    rst_n                 = 1'b0;
    wait_cycles(4);
    check(!entry_ready && !res_valid && !lpage_req, "ready low in reset");
    rst_n = 1'b1;
    @(negedge clk);
    check(!entry_ready, "no entry taken in the first clock after reset");
    wait_cycles(2);
    check(idle && !commit && !eop_done, "idle out of reset");
    $display("tb_list_writer: seed %0d", seed);

    // Random entry streams over random tiles, one pass
    phase = "random pass";
    u_mem.lat_min = 20;
    u_mem.lat_max = 200;
    random_prims(0, 3000, 0, 600, 4);
    end_pass(0);
    check(entries_taken == entries_sent, $sformatf(
          "%0d entries taken, %0d sent", entries_taken, entries_sent));
    check(commits == prims_sent, $sformatf("%0d commits for %0d primitives", commits, prims_sent));
    compare_all(0, 1'b0, 0);

    // Double eviction of one tile within the memory latency. Every write uses
    // one ID, so the memory may not reorder their responses.
    phase = "double eviction";
    new_epoch(0);
    u_mem.lat_min = 250;
    u_mem.lat_max = 450;
    for (int round = 0; round < 6; round++) begin
      int tiles[$];
      tiles = '{CACHE_TILE0 + 7};
      send_prim(0, tiles);
      random_prims(0, 140, CACHE_TILE0 + 904 + round * 140, CACHE_TILE0 + 1043 + round * 140, 1);
      send_prim(0, tiles);
      random_prims(0, 140, CACHE_TILE0 + 2404 + round * 140, CACHE_TILE0 + 2543 + round * 140,
                   1);
    end
    end_pass(0);
    compare_all(0, 1'b0, 0);
    $display("tb_list_writer: %0d responses returned out of order", u_mem.reordered);
    check(u_mem.reordered == 0, "no responses reordered on one ID");

    // Rates
    phase = "rates";
    new_epoch(0);
    u_mem.lat_min = 200;
    u_mem.lat_max = 200;
    u_mem.ready_pct = 100;
    u_mem.resp_pct = 100;
    u_mem.reorder = 1'b0;
    pattern = '{11, 12};
    measure("A B A B", 0, pattern, 2000, rate);
    check(rate >= 0.9, "A B A B at 0.9 entries per clock or more");
    pattern = '{21, 22, 23};
    measure("A B C A B C", 0, pattern, 2000, rate);
    check(rate >= 0.9, "A B C A B C at 0.9 entries per clock or more");
    pattern.delete();
    for (int k = 0; k < 60; k++) pattern.push_back(100 + k * 3);
    measure("mesh, 60 tiles", 0, pattern, 3000, rate);
    check(rate >= 0.9, "mesh at 0.9 entries per clock or more");
    pattern.delete();
    for (int k = 0; k < 4000; k++) pattern.push_back($urandom % 8160);
    measure("scattered, 8160 tiles", 0, pattern, 4000, rate);
    if (STORE_LINES >= 8160) check(rate >= 0.9, "scattered over 8160 tiles at 0.9 per clock or more");
    end_pass(0);
    compare_all(0, 1'b0, 0);

    // Scattered single-tile entries over half the store and nearly all of it,
    // shuffled in every round (2,040 and 4,080 tiles at the full store)
    new_epoch(0);
    shuffled(0, HALF_STORE, 3, pattern);
    measure($sformatf("scattered, %0d tiles", HALF_STORE), 0, pattern, pattern.size(), rate);
    check(rate >= 0.9, $sformatf("scattered over %0d tiles at 0.9 entries per clock or more",
                                 HALF_STORE));
    end_pass(0);
    compare_all(0, 1'b0, 0);
    new_epoch(0);
    shuffled(0, NEAR_STORE, 2, pattern);
    measure($sformatf("scattered, %0d tiles", NEAR_STORE), 0, pattern, pattern.size(), rate);
    check(rate >= 0.9, $sformatf("scattered over %0d tiles at 0.9 entries per clock or more",
                                 NEAR_STORE));
    end_pass(0);
    compare_all(0, 1'b0, 0);
    u_mem.ready_pct = 80;
    u_mem.resp_pct = 85;
    u_mem.reorder = 1'b1;
    u_mem.lat_min = 20;
    u_mem.lat_max = 300;

    // Store banks. Entries on one line and on a few lines of one bank in
    // consecutive clocks keep the full rate through the buffer and the loop
    // forwards. Distinct tiles of one bank fill the write buffer and stall
    // the loop, at one entry in two clocks or better.
    phase = "store banks";
    u_mem.lat_min = 200;
    u_mem.lat_max = 200;
    u_mem.ready_pct = 100;
    u_mem.resp_pct = 100;
    u_mem.reorder = 1'b0;
    begin
      int one_bank[$];
      int unsigned stalls_before;
      bank_tiles(5, one_bank);
      check(one_bank.size() >= 8, "eight tiles in one bank");
      new_epoch(0);
      pattern = '{one_bank[0]};
      measure("one line", 0, pattern, 500, rate);
      check(rate >= 0.9, "one line at 0.9 entries per clock or more");
      pattern = '{one_bank[1], one_bank[2]};
      measure("A B A B, one bank", 0, pattern, 1000, rate);
      check(rate >= 0.9, "A B A B in one bank at 0.9 entries per clock or more");
      pattern = '{one_bank[3], one_bank[4], one_bank[5]};
      measure("A B C A B C, one bank", 0, pattern, 1500, rate);
      check(rate >= 0.9, "A B C A B C in one bank at 0.9 entries per clock or more");
      end_pass(0);
      compare_all(0, 1'b0, 0);

      // Diagonal and anti-diagonal of a frame 32 tiles wide, in rounds
      pattern.delete();
      for (int k = 0; k < 32; k++) pattern.push_back(33 * k % STORE_LINES);
      measure("diagonal, 32 tiles wide", 0, pattern, 1600, rate);
      check(rate >= 0.9, "diagonal at 0.9 entries per clock or more");
      pattern.delete();
      for (int k = 0; k < 32; k++) pattern.push_back((32 * k + 31 - k) % STORE_LINES);
      measure("anti-diagonal, 32 tiles wide", 0, pattern, 1600, rate);
      check(rate >= 0.9, "anti-diagonal at 0.9 entries per clock or more");
      end_pass(0);
      compare_all(0, 1'b0, 0);

      // A read and a write-back of one bank, and of one line, in one clock:
      // the tile three entries back is in the same bank, or is the same tile
      new_epoch(0);
      same_bank_clocks = 0;
      same_line_clocks = 0;
      pattern.delete();
      for (int k = 0; k < 200; k++) begin
        int other_bank[$];
        bank_tiles(6 + k % 8, other_bank);
        pattern.push_back(one_bank[k%8]);
        pattern.push_back(other_bank[k%other_bank.size()]);
        pattern.push_back(other_bank[(k+3)%other_bank.size()] ^ 1);
        pattern.push_back((k % 2 == 0) ? one_bank[(k+1)%8] : one_bank[k%8]);
      end
      measure("bank three back", 0, pattern, pattern.size(), rate);
      check(rate >= 0.9, "a read and a write of one bank in one clock keep 0.9 per clock");
      $display("tb_list_writer: %0d clocks with a read and a write-back in one bank, %0d on one line",
               same_bank_clocks, same_line_clocks);
      check(same_bank_clocks > 0 && same_line_clocks > 0,
            "reads and write-backs met on one bank and on one line");
      end_pass(0);
      compare_all(0, 1'b0, 0);

      // Write buffer full: rounds over every tile of one bank, and the
      // marker's walk starts with writes still buffered
      new_epoch(0);
      stalls_before = buffer_stalls;
      pattern = one_bank;
      measure("distinct tiles, one bank", 0, pattern, 4 * one_bank.size(), rate);
      check(rate >= 0.5, "distinct tiles of one bank at 0.5 entries per clock or more");
      check(buffer_stalls > stalls_before, "the full write buffer stalls the loop");
      $display("tb_list_writer: %0d clocks stalled on the write buffer",
               buffer_stalls - stalls_before);
      buffered_at_walk = 0;
      random_valid = 1'b0;
      for (int k = 0; k < 12; k++) begin
        int tiles[$];
        tiles = '{one_bank[k]};
        send_prim(0, tiles);
      end
      end_pass(0);
      random_valid = 1'b1;
      $display("tb_list_writer: %0d lines buffered when the marker's walk started",
               buffered_at_walk);
      check(buffered_at_walk > 0, "the marker's walk starts with lines buffered");
      compare_all(0, 1'b0, 0);

      // One bank with the buffer full, and tiles repeated one to four
      // entries later (A A, A B A, A B C A, A B C D A), so that entries wait
      // in S1 through stall clocks and must still take the write-back made
      // in the clock of their read
      new_epoch(0);
      stalls_before = buffer_stalls;
      random_valid = 1'b0;
      pattern.delete();
      for (int k = 0; k < 600; k++) begin
        int tiles[$];
        int distance = 1 + (k / 4) % 4;
        if (k % 4 == 3 && k >= 4) tiles = '{pattern[pattern.size() - distance]};
        else tiles = '{one_bank[8 + ($urandom % (one_bank.size() - 8))]};
        pattern.push_back(tiles[0]);
        send_prim(0, tiles);
      end
      random_valid = 1'b1;
      end_pass(0);
      check(buffer_stalls > stalls_before, "repeated tiles met a full write buffer");
      compare_all(0, 1'b0, 0);

      // A fence meets buffered writes, then the tail flush and the lookup
      for (int round = 0; round < 3; round++) begin
        int unsigned committed;
        int unsigned cut_seq;
        int unsigned shown;
        new_epoch(0);
        prims_sent  = 0;
        commits     = 0;
        commit_base = 0;
        random_prims(0, 200, 0, STORE_LINES - 1, 2);
        random_valid = 1'b0;
        fork
          begin
            for (int k = 0; k < 400 && !stop_sending; k++) begin
              int tiles[$];
              tiles = '{one_bank[k%one_bank.size()]};
              send_prim(0, tiles);
            end
          end
          begin
            wait_cycles(100 + round * 37);
            stop_sending = 1'b1;
          end
        join
        stop_sending = 1'b0;
        random_valid = 1'b1;
        entry_valid  = 1'b0;
        pipe_flush   = 1'b1;
        step();
        pipe_flush = 1'b0;
        committed  = commits;
        step();
        tail_flush = 1'b1;
        step();
        tail_flush = 1'b0;
        do @(negedge clk); while (!tail_flush_done);
        step();
        $display("tb_list_writer: fence with %0d lines buffered", buffered_at_fence);
        check(buffered_at_fence > 0, "the fence meets buffered writes");
        cut_seq = 0;
        for (int j = committed - commit_base; j < epoch_prims.size(); j++) begin
          if (cut_seq == 0) cut_seq = epoch_prims[j];
          foreach (lists[0][tile]) begin
            for (int k = lists[0][tile].size() - 1; k >= 0; k--) begin
              if (lists[0][tile][k].seq == epoch_prims[j]) lists[0][tile].delete(k);
            end
          end
        end
        compare_all(0, 1'b1, cut_seq);
        lookup(0, shown);
      end

      // An epoch change meets buffered writes of the old epoch, and the new
      // epoch starts on the same tiles
      for (int round = 0; round < 3; round++) begin
        int tiles[$];
        new_epoch(0);
        prims_sent  = 0;
        commits     = 0;
        commit_base = 0;
        random_valid = 1'b0;
        for (int k = 0; k < 40; k++) begin
          tiles = '{one_bank[k%16]};
          send_prim(0, tiles);
        end
        do @(negedge clk); while (u_dut.append_busy || u_dut.q_out_valid || u_dut.skid_valid);
        epoch[0] = epoch[0] + 1;
        epoch_change = 1'b1;
        step();
        epoch_change = 1'b0;
        lists[0].delete();
        epoch_prims.delete();
        commit_base = commits;
        $display("tb_list_writer: epoch change with %0d lines buffered", buffered_at_epoch);
        check(buffered_at_epoch > 0, "the epoch change meets buffered writes");
        for (int k = 0; k < 40; k++) begin
          tiles = '{one_bank[(k+round)%8]};
          send_prim(0, tiles);
        end
        random_valid = 1'b1;
        end_pass(0);
        compare_all(0, 1'b0, 0);
      end

      // A pass above the capacity, two rounds over 10,240 tiles at the full
      // store. Its cache tiles miss the binning target, so the rate is
      // reported and the lists are checked.
      new_epoch(0);
      prims_sent  = 0;
      commits     = 0;
      commit_base = 0;
      shuffled(0, STORE_LINES + STORE_LINES / 4, 2, pattern);
      measure($sformatf("scattered, %0d tiles", STORE_LINES + STORE_LINES / 4), 0, pattern,
              pattern.size(), rate);
      end_pass(0);
      check(commits == prims_sent, $sformatf("%0d commits for %0d primitives", commits,
                                             prims_sent));
      compare_all(0, 1'b0, 0);
    end
    u_mem.ready_pct = 80;
    u_mem.resp_pct = 85;
    u_mem.reorder = 1'b1;
    u_mem.lat_min = 20;
    u_mem.lat_max = 300;

    // Second context, then a fence in the first
    phase = "second context";
    watch_evicted = 1'b0;
    new_epoch(1);
    random_prims(1, 1500, 0, 300, 3);
    end_pass(1);
    compare_all(1, 1'b0, 0);

    phase = "fence";
    new_epoch(0);
    watch_evicted = 1'b1;
    random_prims(0, 1500, 0, 400, 3);
    begin
      int unsigned cut_seq;
      int unsigned committed;
      int unsigned residents;
      int          seen      [int];
      // Stop mid-stream: the pipeline is discarded and the tail flushed
      // The stream stops wherever it is, possibly inside a primitive
      fork
        random_prims(0, 400, 0, 400, 3);
        begin
          wait_cycles(150);
          stop_sending = 1'b1;
        end
      join
      stop_sending = 1'b0;
      entry_valid  = 1'b0;
      step();
      pipe_flush = 1'b1;
      step();
      pipe_flush = 1'b0;
      committed  = commits;
      step();
      tail_flush = 1'b1;
      step();
      tail_flush = 1'b0;
      do @(negedge clk); while (!tail_flush_done);
      step();
      check(commits == committed, "no commit after the pipeline is discarded");
      // The model keeps the committed primitives, and the next one may be partial
      cut_seq = 0;
      for (int j = committed - commit_base; j < epoch_prims.size(); j++) begin
        if (cut_seq == 0) cut_seq = epoch_prims[j];
        foreach (lists[0][tile]) begin
          for (int k = lists[0][tile].size() - 1; k >= 0; k--) begin
            if (lists[0][tile][k].seq == epoch_prims[j]) lists[0][tile].delete(k);
          end
        end
      end
      $display("tb_list_writer: fence after %0d of %0d primitives", committed - commit_base,
               epoch_prims.size());
      compare_all(0, 1'b1, cut_seq);

      // Resident tiles and their first sequence numbers
      lookup(0, residents);
      $display("tb_list_writer: %0d resident tiles listed after the fence", residents);
      check(residents > 0, "resident tiles after the fence");
    end

    // After the flush the context starts a new epoch, and the list pages were
    // freed, so the writer asks for a new page
    phase = "after fence";
    new_epoch(0);
    prims_sent  = 0;
    commits     = 0;
    commit_base = 0;
    random_prims(0, 1000, 0, 200, 2);
    end_pass(0);
    check(commits == prims_sent, $sformatf("%0d commits for %0d primitives", commits, prims_sent));
    compare_all(0, 1'b0, 0);

    // A triangle wider than the tail cache evicts its own tiles before it
    // commits, so none of them may be recorded as the last eligible evicted
    // tile. Once it has committed, the next triangle's evictions record its
    // tiles.
    // Sequence numbers start again at 0, as in a new pass.
    phase = "wide first triangle";
    new_epoch(0);
    begin
      int tiles[$];
      int unsigned seen_before;
      for (int k = 0; k < 300; k++) tiles.push_back(CACHE_TILE0 + 300 + k);
      seen_before = evicted_seen;
      seq_q       = 32'hffff_ffff;
      send_prim(0, tiles, 1'b1, 1'b1);
      while (commits - commit_base < epoch_prims.size()) step();
      step();
      check(!evicted_valid, "no evicted tile recorded before the first commit");
      tiles.delete();
      for (int k = 0; k < 200; k++) tiles.push_back(CACHE_TILE0 + 1000 + k);
      send_prim(0, tiles);
      while (commits - commit_base < epoch_prims.size()) step();
      step();
      check(evicted_valid && evicted_seen > seen_before,
            "an evicted tile recorded after the first commit");
    end
    end_pass(0);
    compare_all(0, 1'b0, 0);

    // The oldest line is evicted by its own triangle before the first commit,
    // so no tile is recorded. The lookup then shows the evicted oldest tile,
    // which no line holds, and taking it with first_line flushes no line
    // first. Its list must be complete in memory at first_ready. In the
    // second round the store lines start above it.
    phase = "oldest tile evicted, none recorded";
    for (int round = 0; round < 2; round++) begin
      int          tiles     [$];
      int unsigned start;
      int unsigned wide_seq;
      bit          shown;
      int          tile_o;
      new_epoch(0);
      prims_sent  = 0;
      commits     = 0;
      commit_base = 0;
      for (int k = 0; k < 300; k++) tiles.push_back(CACHE_TILE0 + 2000 + k);
      send_prim(0, tiles);
      wide_seq = seq_q;
      if (round == 1) begin
        tiles.delete();
        for (int k = 0; k < 64; k++) tiles.push_back(k);
        send_prim(0, tiles);
      end
      while (commits - commit_base < epoch_prims.size()) step();
      do step(); while (!idle);
      check(!evicted_valid, "no tile recorded when the oldest line was evicted before the commit");
      step();
      pipe_flush = 1'b1;
      step();
      pipe_flush = 1'b0;
      step();
      res_start = 1'b1;
      start     = cycle;
      step();
      res_start = 1'b0;
      shown     = 1'b0;
      res_ready = 1'b0;
      while (!shown && !res_done && cycle - start < 20) begin
        @(negedge clk);
        if (res_valid) begin
          shown  = 1'b1;
          tile_o = int'(res.tile);
          check(cycle - start <= 5, $sformatf("evicted oldest tile shown %0d clocks after the start",
                                              cycle - start));
          check(res.first_seq == SEQ_W'(wide_seq) && tile_o >= CACHE_TILE0 + 2000
                && tile_o < CACHE_TILE0 + 2300, $sformatf(
                "lookup shows tile %0d first sequence %0d, oldest list starts at %0d", tile_o,
                res.first_seq, wide_seq));
          tail_flush = 1'b1;
          first_line = 1'b1;
          first_wait = 1'b1;
        end
        step();
        tail_flush = 1'b0;
        first_line = 1'b0;
        first_wait = 1'b0;
      end
      res_ready = 1'b1;
      check(shown, "evicted oldest tile shown by the lookup");
      if (!shown) begin
        tail_flush = 1'b1;
        step();
        tail_flush = 1'b0;
      end else begin
        do @(negedge clk); while (!first_ready && !tail_flush_done);
        check(first_ready, "first_ready ahead of tail_flush_done");
        compare_list(0, tile_o, 0, 1'b0);
        step();
      end
      do @(negedge clk); while (!tail_flush_done);
      step();
      compare_all(0, 1'b0, 0);
    end

    // Tile X is evicted, its table write held back by a slow memory, and X is
    // touched again and refilled from its victim entry. The fence then takes
    // X's line as the first tile. Its table entry must hold the whole list
    // when first_ready is pulsed, so the refilled line's write must not
    // overtake the queued eviction of X.
    phase = "first tile after a queued eviction";
    begin
      int unsigned rounds_queued = 0;
      int unsigned rounds_unissued = 0;
      for (int round = 0; round < 8; round++) begin
        int          tile_x;
        int          tiles     [$];
        int          sent;
        bit          shown;
        bit          queued;
        bit          unissued;
        longint      top;
        logic [ADDR_W-1:0] entry_addr;
        new_epoch(0);
        u_mem.lat_min   = 250;
        u_mem.lat_max   = 400;
        u_mem.ready_pct = 80;
        tile_x          = CACHE_TILE0 + 100 + round;
        entry_addr      = table_base(0) + tile_x * 32;
        tiles           = '{tile_x};
        send_prim(0, tiles);
        sent      = 0;
        watch_tile   = tile_x;
        watch_evicts = 0;
        watch_issued = 0;
        watch_slow   = 1'b1;
        // Near a full tail cache the primitives are spaced out, so the
        // eviction queue is empty when X is evicted
        while (watch_evicts == 0 && sent < 600) begin
          tiles = '{CACHE_TILE0 + 1904 + round * 600 + sent};
          send_prim(0, tiles);
          sent++;
          if (sent > 100) wait_cycles(30);
        end
        check(sent < 600, "tile X evicted");
        watch_slow = 1'b0;

        // X comes back while its eviction waits. With the eviction queue
        // full nothing moves, so writes start again after a while.
        tiles = '{tile_x};
        fork
          send_prim(0, tiles);
          begin
            wait_cycles(60);
            u_mem.ready_pct = 4;
          end
        join
        while (commits - commit_base < epoch_prims.size()) step();

        // Fence, lookup, and X's line taken first. No write is issued until
        // the tail flush, so the writes still queued stay ahead of X's line.
        u_mem.ready_pct = 0;
        step();
        pipe_flush = 1'b1;
        step();
        pipe_flush = 1'b0;
        res_start  = 1'b1;
        step();
        res_start = 1'b0;
        shown     = 1'b0;
        while (!shown && !res_done) begin
          @(negedge clk);
          if (res_valid && res.tile == TILE_IDX_W'(tile_x)) begin
            shown      = 1'b1;
            unissued   = (watch_issued < watch_evicts);
            queued     = unissued
                      || (u_mem.pending_writes(entry_addr, entry_addr + 32, top) != 0);
            res_ready  = 1'b0;
            tail_flush = 1'b1;
            first_line = 1'b1;
            first_wait = 1'b1;
            u_mem.ready_pct = 4;
          end else begin
            res_ready = 1'b1;
          end
          step();
          tail_flush = 1'b0;
          first_line = 1'b0;
          first_wait = 1'b0;
        end
        res_ready = 1'b1;
        check(shown, "tile X resident at the fence");
        u_mem.ready_pct = 4;
        if (!shown) begin
          tail_flush = 1'b1;
          step();
          tail_flush = 1'b0;
        end else begin
          if (queued) rounds_queued++;
          if (unissued) rounds_unissued++;
          do @(negedge clk); while (!first_ready);
          compare_list(0, tile_x, 0, 1'b0);
        end
        u_mem.ready_pct = 80;
        do @(negedge clk); while (!tail_flush_done);
        step();
        compare_all(0, 1'b0, 0);
      end
      $display("tb_list_writer: %0d of 8 fences with a write of tile X unanswered, %0d unissued",
               rounds_queued, rounds_unissued);
      check(rounds_unissued > 0, "an eviction of tile X not issued at the fence");
    end

    // A fence, a marker, an epoch change and a cleared table entry each meet
    // a primitive on one store tile, in a random order of tiles
    phase = "events on one tile";
    u_mem.lat_min = 20;
    u_mem.lat_max = 300;
    for (int round = 0; round < 4; round++) begin
      int tiles[$];
      int tile_t;
      tile_t = $urandom % CACHE_TILE0;
      new_epoch(0);
      prims_sent  = 0;
      commits     = 0;
      commit_base = 0;
      shuffled(0, CACHE_TILE0, 1, pattern);
      for (int k = 0; k < 300; k++) begin
        tiles = '{pattern[k]};
        send_prim(0, tiles);
      end
      tiles = '{tile_t};
      repeat (3) send_prim(0, tiles, 1'b1, 1'b1);

      // Marker right behind tile T, then the other context starts on T
      end_pass(0);
      compare_all(0, 1'b0, 0);
      watch_evicted = 1'b0;
      new_epoch(1);
      send_prim(1, tiles);
      random_prims(1, 200, 0, CACHE_TILE0 - 1, 2);
      send_prim(1, tiles);
      end_pass(1);
      watch_evicted = 1'b1;
      compare_all(1, 1'b0, 0);
      compare_all(0, 1'b0, 0);

      // A new epoch of the first context, then T again
      new_epoch(0);
      send_prim(0, tiles);
      random_prims(0, 100, 0, CACHE_TILE0 - 1, 2);

      // Fence with T in the pipeline, then the flush and T again after the
      // next epoch change, with T's table entry cleared as the sequencer does
      fork
        repeat (200) send_prim(0, tiles);
        begin
          wait_cycles(40 + $urandom % 40);
          stop_sending = 1'b1;
        end
      join
      stop_sending = 1'b0;
      entry_valid  = 1'b0;
      step();
      pipe_flush = 1'b1;
      step();
      pipe_flush = 1'b0;
      step();
      tail_flush = 1'b1;
      step();
      tail_flush = 1'b0;
      do @(negedge clk); while (!tail_flush_done);
      step();
      for (int b = 0; b < 32; b += 4) u_mem.write_word(table_base(0) + tile_t * 32 + b, 32'd0);
      new_epoch(0);
      prims_sent  = 0;
      commits     = 0;
      commit_base = 0;
      send_prim(0, tiles);
      random_prims(0, 200, 0, CACHE_TILE0 - 1, 2);
      send_prim(0, tiles);
      end_pass(0);
      check(commits == prims_sent, $sformatf("%0d commits for %0d primitives", commits,
                                             prims_sent));
      compare_all(0, 1'b0, 0);
    end

    // A pass over more tiles than the store, cut by a fence, then the lookup
    phase = "over the capacity";
    new_epoch(0);
    prims_sent  = 0;
    commits     = 0;
    commit_base = 0;
    random_prims(0, 2000, 0, FRAME_TILES - 1, 2);
    begin
      int unsigned committed;
      int unsigned cut_seq;
      int unsigned shown;
      fork
        random_prims(0, 400, 0, FRAME_TILES - 1, 3);
        begin
          wait_cycles(120);
          stop_sending = 1'b1;
        end
      join
      stop_sending = 1'b0;
      entry_valid  = 1'b0;
      step();
      pipe_flush = 1'b1;
      step();
      pipe_flush = 1'b0;
      committed  = commits;
      step();
      tail_flush = 1'b1;
      step();
      tail_flush = 1'b0;
      do @(negedge clk); while (!tail_flush_done);
      step();
      cut_seq = 0;
      for (int j = committed - commit_base; j < epoch_prims.size(); j++) begin
        if (cut_seq == 0) cut_seq = epoch_prims[j];
        foreach (lists[0][tile]) begin
          for (int k = lists[0][tile].size() - 1; k >= 0; k--) begin
            if (lists[0][tile][k].seq == epoch_prims[j]) lists[0][tile].delete(k);
          end
        end
      end
      compare_all(0, 1'b1, cut_seq);

      lookup(0, shown);
      $display("tb_list_writer: lookup over the capacity shows %0d lines", shown);
      check(shown > 0, "lines shown by the lookup");
    end

    // The last eligible evicted tile and its resident flag. A miss on the
    // recorded tile either leaves it recorded, and then it is resident, or
    // evicts another tile, which is then recorded and not resident. At a fence
    // a recorded tile is chosen with no lookup, with first_line when it is
    // resident, and its list must be complete in memory at first_ready. A
    // wrong line written first leaves the table entry behind the list.
    phase = "standby tile";
    begin
      int unsigned taken_back;
      int unsigned moved;
      int unsigned chosen;
      int unsigned chosen_line;
      taken_back  = 0;
      moved       = 0;
      chosen      = 0;
      chosen_line = 0;
      for (int round = 0; round < 8; round++) begin
        int unsigned committed;
        int unsigned cut_seq;
        int unsigned shown;
        int          tile_e;
        bit          resident_e;
        bit          valid_e;
        bit          back_e;
        back_e = 1'b0;
        new_epoch(0);
        prims_sent  = 0;
        commits     = 0;
        commit_base = 0;
        random_prims(0, 500, CACHE_TILE0, FRAME_TILES - 1, 2);
        // Odd rounds take again until the last take finds the tile back
        for (int take = 0; take < 6 || (round % 2 == 1 && !back_e && take < 12); take++) begin
          int tiles[$];
          do step(); while (!idle);
          wait_cycles(2);

          // A primitive over 150 new tiles fills the cache with its own
          // lines, so the miss right behind it evicts a line that is not
          // yet eligible and the recorded tile stays
          if (take % 2 == 1) begin
            tiles.delete();
            while (tiles.size() < 150) begin
              int  tile;
              bit  seen;
              tile = CACHE_TILE0 + $urandom % (FRAME_TILES - CACHE_TILE0);
              seen = 1'b0;
              foreach (tiles[k]) if (tiles[k] == tile) seen = 1'b1;
              if (!seen) tiles.push_back(tile);
            end
            send_prim(0, tiles);
          end
          if (!evicted_valid) break;
          tile_e = int'(evicted_tile);
          tiles  = '{tile_e};
          send_prim(0, tiles, 1'b1, 1'b1);
          do step(); while (!idle);
          wait_cycles(2);
          check(evicted_valid, "a tile stays recorded");
          back_e = (int'(evicted_tile) == tile_e);
          if (back_e) begin
            check(evicted_resident, $sformatf("tile %0d taken again reads as resident", tile_e));
            taken_back++;
          end else begin
            check(!evicted_resident, $sformatf("tile %0d just evicted reads as resident",
                                               evicted_tile));
            moved++;
          end
        end

        // Fence with entries in flight, then the flag two clocks later. In
        // odd rounds whose last miss took the recorded tile back, the fence
        // follows at once, so the flag is still set and the line goes first.
        if (!(back_e && round % 2 == 1)) begin
          fork
            random_prims(0, 400, (round % 2 == 0) ? CACHE_TILE0 : 0, FRAME_TILES - 1, 3);
            begin
              wait_cycles(60 + $urandom % 80);
              stop_sending = 1'b1;
            end
          join
        end
        stop_sending = 1'b0;
        entry_valid  = 1'b0;
        step();
        pipe_flush = 1'b1;
        step();
        pipe_flush = 1'b0;
        committed  = commits;
        step();
        valid_e    = evicted_valid;
        tile_e     = int'(evicted_tile);
        resident_e = evicted_resident;
        cut_seq    = 0;
        for (int j = committed - commit_base; j < epoch_prims.size(); j++) begin
          if (cut_seq == 0) cut_seq = epoch_prims[j];
          foreach (lists[0][tile]) begin
            for (int k = lists[0][tile].size() - 1; k >= 0; k--) begin
              if (lists[0][tile][k].seq == epoch_prims[j]) lists[0][tile].delete(k);
            end
          end
        end
        if (valid_e) begin
          first_wait = 1'b1;
          first_line = resident_e;
          tail_flush = 1'b1;
          step();
          tail_flush = 1'b0;
          first_wait = 1'b0;
          first_line = 1'b0;
          do @(negedge clk); while (!first_ready && !tail_flush_done);
          check(first_ready, "first_ready ahead of tail_flush_done");
          check(lists[0].exists(tile_e) && lists[0][tile_e].size() != 0, $sformatf(
                "recorded tile %0d has committed entries", tile_e));
          compare_list(0, tile_e, cut_seq, 1'b1);
          if (resident_e) chosen_line++;
          else chosen++;
          step();
          do @(negedge clk); while (!tail_flush_done);
          step();
        end else begin
          // The lookup runs after the tail flush here, so that the lines it
          // shows can be checked against their table entries
          tail_flush = 1'b1;
          step();
          tail_flush = 1'b0;
          do @(negedge clk); while (!tail_flush_done);
          step();
          lookup(0, shown);
        end
        compare_all(0, 1'b1, cut_seq);
      end
      $display("tb_list_writer: standby tile taken back %0d, moved %0d, chosen at the fence %0d, chosen with its line %0d",
               taken_back, moved, chosen, chosen_line);
      check(taken_back > 0 && moved > 0, "the recorded tile both taken back and replaced");
      check(chosen > 0, "a recorded tile chosen at the fence");
      check(chosen_line > 0, "a recorded tile taken back chosen with its line");
    end

    // A standby tile taken again by a miss whose entry the fence discards.
    // The line is only taken at the fence and is dropped in the clock after
    // it. Read two clocks after the fence, the flag is clear. Read one clock
    // after it, the flag is still set, and the tail flush asked for with
    // first_line must write no line first, because the line holds no state
    // of the tile. The tile's list must still be complete at first_ready.
    phase = "standby line not filled";
    begin
      int unsigned fallbacks;
      int unsigned clear_late;
      int unsigned skipped;
      fallbacks  = 0;
      clear_late = 0;
      skipped    = 0;
      u_mem.lat_min = 250;
      u_mem.lat_max = 300;
      for (int round = 0; round < 16; round++) begin
        int          tiles     [$];
        int          tile_t;
        int unsigned committed;
        int unsigned cut_seq;
        int unsigned taken;
        bit          flag_p1;
        bit          staged;
        new_epoch(0);
        prims_sent  = 0;
        commits     = 0;
        commit_base = 0;
        random_prims(0, 400, CACHE_TILE0, FRAME_TILES - 1, 2);
        do step(); while (!idle);
        wait_cycles(2);

        // Primitive P covers 201 new tiles and ends on a tile X evicted
        // before. Its misses evict every older line, and the last of them is
        // recorded as T. X waits for its table read at the head of the loop,
        // so P stays uncommitted and every later victim is a line of P,
        // which is not eligible. The miss on T that follows takes a line for
        // T again, keeps T recorded, and waits in the queue behind X.
        tiles.delete();
        while (tiles.size() < 201) begin
          int  tile;
          bit  seen;
          tile = CACHE_TILE0 + $urandom % (FRAME_TILES - CACHE_TILE0);
          seen = lists[0].exists(tile);
          foreach (tiles[k]) if (tiles[k] == tile) seen = 1'b1;
          if (!seen) tiles.push_back(tile);
        end
        foreach (lists[0][tile]) begin
          bit resident = 1'b0;
          for (int line = 0; line < tpz_lw_pkg::LW_CACHE_LINES; line++) begin
            if (u_dut.line_valid[line] && int'(u_dut.line_tile[line]) == tile) resident = 1'b1;
          end
          if (!resident && lists[0][tile].size() != 0) begin
            tiles.push_back(tile);
            break;
          end
        end
        random_valid = 1'b0;
        send_prim(0, tiles);
        do @(negedge clk); while (u_dut.skid_valid);
        wait_cycles(4);
        tile_t = int'(evicted_tile);
        taken  = entries_taken;
        tiles  = '{tile_t};
        fork
          send_prim(0, tiles, 1'b1, 1'b1);
        join_none
        // The fence follows as soon as the flag shows T taken again, while
        // its entry is still ahead of the write-back
        begin
          int unsigned waited = 0;
          do begin
            @(negedge clk);
            waited++;
          end while (!(evicted_valid && int'(evicted_tile) == tile_t && evicted_resident)
                     && waited < 2000);
          staged = (waited < 2000);
        end
        random_valid = 1'b1;
        if (!staged) skipped++;
        step();

        entry_valid = 1'b0;
        pipe_flush  = 1'b1;
        step();
        pipe_flush = 1'b0;
        committed  = commits;
        flag_p1    = evicted_resident;
        cut_seq    = 0;
        for (int j = committed - commit_base; j < epoch_prims.size(); j++) begin
          if (cut_seq == 0) cut_seq = epoch_prims[j];
          foreach (lists[0][tile]) begin
            for (int k = lists[0][tile].size() - 1; k >= 0; k--) begin
              if (lists[0][tile][k].seq == epoch_prims[j]) lists[0][tile].delete(k);
            end
          end
        end
        if (staged && fallbacks <= clear_late) begin
          // Read one clock after the fence, with the flag still set
          check(flag_p1, "flag set in the clock after the fence");

          if (flag_p1 && !u_dut.standby_ok) fallbacks++;
          first_wait = 1'b1;
          first_line = flag_p1;
          tail_flush = 1'b1;
          step();
        end else begin
          // Read two clocks after the fence, as the sequencer does
          step();
          if (staged) begin
            check(!evicted_resident, "flag clear two clocks after the fence");
            if (!evicted_resident) clear_late++;
          end
          first_wait = evicted_valid;
          first_line = evicted_valid && evicted_resident;
          tile_t     = int'(evicted_tile);
          tail_flush = 1'b1;
          step();
        end
        tail_flush = 1'b0;
        if (first_wait) begin
          first_wait = 1'b0;
          first_line = 1'b0;
          do @(negedge clk); while (!first_ready && !tail_flush_done);
          check(first_ready, "first_ready ahead of tail_flush_done");
          compare_list(0, tile_t, cut_seq, 1'b1);
          step();
        end
        first_line = 1'b0;
        do @(negedge clk); while (!tail_flush_done);
        step();
        check(commits == committed, "no commit after the fence");
        compare_all(0, 1'b1, cut_seq);
      end
      $display("tb_list_writer: stale flag taken with no chosen line %0d times, flag clear late %0d times, %0d rounds not staged",
               fallbacks, clear_late, skipped);
      check(fallbacks > 0, "a stale flag taken with no chosen line");
      u_mem.lat_min = 20;
      u_mem.lat_max = 300;
    end

    // The minimum heap: one page left, and a primitive whose 64 tiles fill it
    // exactly must commit without asking for another page
    phase = "one page left";
    new_epoch(0);
    prims_sent   = 0;
    commits      = 0;
    commit_base  = 0;
    pages_failed = 0;
    page_budget  = 1;
    begin
      int tiles[$];
      for (int k = 0; k < 64; k++) tiles.push_back(($urandom % 60) * 64 + k);
      send_prim(0, tiles);
      wait_cycles(300);
      check(commits == 1, "primitive that fits the last page commits");
      check(pages_failed == 0, "no page asked for while the last page has room");
      tiles = '{4000};
      send_prim(0, tiles);
      wait_cycles(300);
      check(pages_failed == 1 && commits == 1,
            "a primitive beyond the last page fails its page request and waits");
      pipe_flush = 1'b1;
      step();
      pipe_flush = 1'b0;
      step();
      tail_flush = 1'b1;
      step();
      tail_flush = 1'b0;
      do @(negedge clk); while (!tail_flush_done);
      step();
    end
    page_budget = -1;

    // A miss reads tile T's entry, and a fence discards that entry while the
    // read is in flight. The read returns long after the tail flush, when
    // the next epoch has its own table read of tile U queued behind it on
    // the same ID. U's refill must take U's own response.
    phase = "table read after the flush";
    new_epoch(0);
    begin
      int tiles[$];
      int unsigned cut_seq;
      int unsigned committed;
      late_tile        = CACHE_TILE0 + 5;
      late_ar_cycle    = 0;
      late_r_cycle     = 0;
      late_flush_cycle = 0;
      late_other_ar    = 0;
      watch_tile   = late_tile;
      watch_slow   = 1'b0;
      watch_evicts = 0;
      tiles = '{late_tile};
      send_prim(0, tiles);
      for (int k = 0; k < 400; k++) begin
        tiles = '{CACHE_TILE0 + 100 + k};
        send_prim(0, tiles);
      end
      while (!idle) step();
      check(watch_evicts > 0, "tile T evicted before it is touched again");
      wait_cycles(20);
      late_watch    = 1'b1;
      u_mem.lat_min = 4000;
      u_mem.lat_max = 4000;
      tiles = '{late_tile};
      send_prim(0, tiles);
      for (int k = 0; k < 50 && late_ar_cycle == 0; k++) step();
      u_mem.lat_min = 20;
      u_mem.lat_max = 60;
      check(late_ar_cycle != 0, "table read of the re-touched tile issued");
      // The fence discards the pipeline, with the read in flight
      entry_valid = 1'b0;
      step();
      pipe_flush = 1'b1;
      step();
      pipe_flush = 1'b0;
      committed  = commits;
      step();
      tail_flush = 1'b1;
      late_flush_cycle = cycle;
      step();
      tail_flush = 1'b0;
      do @(negedge clk); while (!tail_flush_done);
      step();
      check(late_r_cycle == 0, "the table read still in flight at tail_flush_done");
      cut_seq = 0;
      for (int j = committed - commit_base; j < epoch_prims.size(); j++) begin
        if (cut_seq == 0) cut_seq = epoch_prims[j];
        foreach (lists[0][tile]) begin
          for (int k = lists[0][tile].size() - 1; k >= 0; k--) begin
            if (lists[0][tile][k].seq == epoch_prims[j]) lists[0][tile].delete(k);
          end
        end
      end
      compare_all(0, 1'b1, cut_seq);

      // Next epoch at once: U is touched, evicted and touched again, so its
      // refill reads the table while T's response is still to come
      new_epoch(0);
      watch_tile   = CACHE_TILE0 + 9;
      watch_evicts = 0;
      tiles = '{CACHE_TILE0 + 9};
      send_prim(0, tiles);
      for (int k = 0; k < 400 && watch_evicts == 0; k++) begin
        tiles = '{CACHE_TILE0 + 600 + k};
        send_prim(0, tiles);
      end
      check(watch_evicts > 0, "tile U evicted before it is touched again");
      wait_cycles(150);
      tiles = '{CACHE_TILE0 + 9};
      send_prim(0, tiles);
      wait_cycles(20);
      check(late_r_cycle == 0 && late_other_ar > 0, $sformatf(
            "a table read of the next epoch issued before the late response (%0d reads, response at %0d)",
            late_other_ar, late_r_cycle));
      end_pass(0);
      while (!idle) step();
      check(late_r_cycle != 0, "the late table read returned");
      compare_all(0, 1'b0, 0);
      $display("tb_list_writer: table read at %0d, tail flush at %0d, response at %0d, %0d reads behind it",
               late_ar_cycle, late_flush_cycle, late_r_cycle, late_other_ar);
      late_watch = 1'b0;
    end

    // Write errors name the context that owns the write
    phase = "write error owner";
    watch_evicted = 1'b0;
    new_epoch(1);
    expect_err         = 1'b1;
    errors_seen        = 0;
    u_mem.err_wr_lo    = HEAP_BASE;
    u_mem.err_wr_hi    = HEAP_BASE + 64'h1_0000_0000;
    u_mem.err_wr_count = 1;
    random_prims(1, 400, 0, FRAME_TILES - 1, 2);
    end_pass(1);
    check(errors_seen == 1 && err_last.ctx == 1 && err_last.cls == CLS_LIST_WRITE,
          "chunk write error reported for its context");
    new_epoch(1);
    errors_seen        = 0;
    u_mem.err_wr_lo    = TABLE1;
    u_mem.err_wr_hi    = TABLE1 + 32 * FRAME_TILES;
    u_mem.err_wr_count = 1;
    random_prims(1, 100, 0, CACHE_TILE0 - 1, 2);
    end_pass(1);
    check(errors_seen == 1 && err_last.ctx == 1
          && err_last.addr >= TABLE1 && err_last.addr < TABLE1 + 32 * FRAME_TILES,
          "table write error reported for its context and address");

    // A table read error on one beat keeps the response of the first failing
    // beat. Tile T is evicted by 400 other tiles, so touching it again reads
    // its entry, and only that read fails.
    phase = "table read error on one beat";
    begin
      typedef struct {
        int        beat;
        axi_resp_e resp;
        axi_resp_e after;
      } beat_case_t;
      beat_case_t cases[$];
      int tiles[$];
      int tile;
      cases = '{
          '{0, RESP_DECERR, RESP_OKAY},
          '{1, RESP_DECERR, RESP_OKAY},
          '{0, RESP_DECERR, RESP_SLVERR},
          '{0, RESP_SLVERR, RESP_DECERR}
      };
      foreach (cases[c]) begin
        tile = CACHE_TILE0 + 20 + c;
        new_epoch(1);
        errors_seen        = 0;
        u_mem.err_resp     = cases[c].resp;
        u_mem.err_rd_beat  = cases[c].beat;
        u_mem.err_rd_after = cases[c].after;
        u_mem.err_rd_lo    = TABLE1 + 32 * tile;
        u_mem.err_rd_hi    = TABLE1 + 32 * (tile + 1);
        u_mem.err_rd_count = 1;
        tiles              = '{tile};
        send_prim(1, tiles);
        for (int k = 0; k < 400; k++) begin
          tiles = '{CACHE_TILE0 + 1000 + k};
          send_prim(1, tiles);
        end
        while (!idle) step();
        tiles = '{tile};
        send_prim(1, tiles);
        end_pass(1);
        while (!idle) step();
        check(u_mem.err_rd_count == 0, $sformatf("table read of tile %0d issued", tile));
        check(errors_seen == 1 && err_last.cls == CLS_LIST_WRITE && err_last.ctx == 1
              && err_last.addr == TABLE1 + 32 * tile && err_last.resp == cases[c].resp,
              $sformatf("table read error on beat %0d reported as %0d, %0d reports",
                        cases[c].beat, err_last.resp, errors_seen));
      end
      u_mem.err_rd_count = 0;
      u_mem.err_resp     = RESP_SLVERR;
      u_mem.err_rd_beat  = -1;
      u_mem.err_rd_after = RESP_OKAY;
    end
    expect_err = 1'b0;
    new_epoch(1);
    new_epoch(0);
    watch_evicted = 1'b1;

    // Reset in mid-traffic, then an entry in the first clock after it
    phase = "reset in traffic";
    fork
      random_prims(0, 200, 0, 200, 2);
      begin
        wait_cycles(100);
        stop_sending = 1'b1;
      end
    join
    stop_sending = 1'b0;
    rst_n = 1'b0;
    entry_valid = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    entry_valid = 1'b1;
    entry = '0;
    @(negedge clk);
    check(!entry_ready, "no entry taken in the first clock after reset");
    step();
    entry_valid = 1'b0;
    wait_cycles(20);
    check(idle, "idle after reset");


    // Fence flushes with the flush progress watched: dense store lines with
    // the first tile waited for, sparse lines over a slow memory, and a
    // chunk beat still queued at the fence. Every fence ends inside a
    // primitive, so some lines start at or above N.
    phase = "progress, dense lines";
    new_epoch(0);
    u_mem.lat_min   = 20;
    u_mem.lat_max   = 200;
    u_mem.ready_pct = 80;
    progress_clear();
    random_prims(0, 2500, 0, (STORE_LINES < 1024 ? STORE_LINES : 1024) - 1, 4);
    random_prims(0, 100, CACHE_TILE0, CACHE_TILE0 + 300, 2);
    cut_prim(0, 40, 0, STORE_LINES - 1);
    progress_fence(0, 1'b1);

    phase = "progress, sparse lines";
    new_epoch(0);
    u_mem.lat_min = 250;
    u_mem.lat_max = 450;
    progress_clear();
    random_prims(0, 40, 0, STORE_LINES - 1, 1);
    random_prims(0, 10, CACHE_TILE0, FRAME_TILES - 1, 1);
    cut_prim(0, 6, 0, STORE_LINES - 1);
    progress_fence(0, 1'b0);

    phase = "progress, chunk beat at the fence";
    new_epoch(0);
    u_mem.lat_min = 20;
    u_mem.lat_max = 200;
    progress_clear();
    random_prims(0, 600, 0, 255, 3);
    fork
      random_prims(0, 400, 0, 255, 3);
      begin
        u_mem.ready_pct = 0;
        do step(); while (!u_dut.u_mem.bt_out_valid);
        wait_cycles(20);
        stop_sending = 1'b1;
      end
    join
    stop_sending = 1'b0;
    entry_valid  = 1'b0;
    progress_beat_held = 1'b1;
    progress_fence(0, 1'b0);
    progress_beat_held = 1'b0;
    check(progress_beat_seen, "chunk beat queued at the fence request");
    u_mem.ready_pct = 80;

    // The chosen line sits above other filled store lines. It is written
    // first, and the progress must still pass each lower line only at the
    // response to its own writes.
    for (int round = 0; round < 2; round++) begin
      int tiles[$];
      int top;
      phase = $sformatf("progress, chosen line above filled lines, round %0d", round);
      top   = STORE_LINES * 3 / 4 + 5 + round;
      new_epoch(0);
      u_mem.lat_min = (round == 0) ? 20 : 250;
      u_mem.lat_max = (round == 0) ? 200 : 450;
      progress_clear();
      tiles = '{top};
      send_prim(0, tiles);
      if (round == 0) random_prims(0, 1500, 0, top - 1, 3);
      else random_prims(0, 40, 0, top - 1, 1);
      random_prims(0, 60, top + 1, STORE_LINES - 1, 2);
      cut_prim(0, 20, 0, STORE_LINES - 1);
      progress_fence(0, 1'b1, top);
    end
    u_mem.lat_min = 20;
    u_mem.lat_max = 200;

    // A chunk beat of the chosen tile waits behind other tiles' beats with
    // W held at the request: the lookup's oldest tile, then a standby tile
    // back in the tail cache
    begin
      int unsigned staged_count;
      staged_count = 0;
      for (int round = 0; round < 4; round++) begin
        int tiles [$];
        int others[$];
        int tile_c;
        bit staged;
        phase = $sformatf("first tile, chunk beat held, lookup, round %0d", round);
        new_epoch(0);
        tile_c = (37 + round * 1001) % STORE_LINES;
        tiles  = '{tile_c};
        send_prim(0, tiles);
        random_prims(0, 100, 0, STORE_LINES - 1, 3);
        others = '{(tile_c + 1) % STORE_LINES, (tile_c + 65) % STORE_LINES};
        first_tile_held(0, tile_c, 1'b1, others, staged);
        if (staged) staged_count++;
      end
      check(staged_count > 0, "the oldest tile's chunk beat waits behind others at the request");
      $display("tb_list_writer: %0d of 4 lookup rounds staged", staged_count);

      staged_count = 0;
      for (int round = 0; round < 8 && staged_count < 2; round++) begin
        int others[$];
        int tile_t;
        bit ok;
        bit staged;
        phase = $sformatf("first tile, chunk beat held, standby, round %0d", round);
        new_epoch(0);
        stage_standby(0, tile_t, ok);
        if (!ok) continue;
        others = '{3 + round, STORE_LINES / 2 + round};
        first_tile_held(0, tile_t, 1'b0, others, staged);
        if (staged) staged_count++;
      end
      check(staged_count > 0, "a standby tile's chunk beat waits behind others at the request");
      $display("tb_list_writer: %0d standby rounds staged", staged_count);
    end

    // Resume after the wait for an older pass. The second context's first
    // page of the epoch, or its spare page, is refused while its append loop
    // is empty. The older pass's frees alone must not draw a page into it,
    // and its resume must let it ask again. The eviction monitor follows the
    // first context only.
    watch_evicted = 1'b0;
    for (int round = 0; round < 2; round++) begin
      int unsigned granted;
      int          tiles   [$];
      bit          finished;
      phase        = round == 0 ? "resume after a refused first page"
                                : "resume after a refused spare page";
      page_budget  = round;
      pages_failed = 0;
      new_epoch(1);
      prims_sent   = 0;
      commits      = 0;
      commit_base  = 0;

      // Tileless primitive, then 40 new lists in the second round, so the
      // spare page is asked for once the primitives have committed
      tiles = '{};
      send_prim(1, tiles);
      for (int k = 0; k < 40 * round; k += 2) begin
        tiles = '{k * 7, k * 7 + 3};
        send_prim(1, tiles);
      end
      wait_cycles(300);
      check(commits == prims_sent, "primitives ahead of the refused page commit");
      check(pages_failed == 1 && !lpage_req && !u_dut.u_append.busy_o,
            "one page request refused with the append loop empty");

      granted     = pages_granted;
      page_budget = -1;
      pages_freed = 1'b1;
      step();
      pages_freed = 1'b0;
      wait_cycles(100);
      check(pages_granted == granted && !lpage_req,
            "frees alone draw no page into a context with an empty append loop");

      resume[1] = 1'b1;
      step();
      resume[1] = 1'b0;
      finished  = 1'b0;
      fork
        begin
          random_prims(1, 400, 0, 1000, 3);
          end_pass(1);
          finished = 1'b1;
        end
        wait_cycles(100_000);
      join_any
      disable fork;
      check(finished, $sformatf("pass ends after the resume (%0d of %0d primitives committed)",
                                commits - commit_base, prims_sent));
      if (!finished) break;
      check(commits == prims_sent, $sformatf("%0d commits for %0d primitives", commits,
                                             prims_sent));
      compare_all(1, 1'b0, 0);
    end
    page_budget = -1;

    $display("tb_list_writer: %0d pages granted, %0d write beats, %0d read beats", pages_granted,
             u_mem.write_beats, u_mem.read_beats);
    $display("tb_list_writer: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_list_writer: FAILED");
    $finish;
  end

  // Placed after the test sequence, so the sequence's random stream is that
  // of the earlier phases
  always @(posedge clk) begin
    if (rst_n && late_watch) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        if (axi_req.ar.addr == table_base(0) + ADDR_W'(late_tile) * 32 && late_ar_cycle == 0) begin
          late_ar_cycle = cycle;
        end else if (late_ar_cycle != 0 && late_r_cycle == 0) begin
          late_other_ar++;
        end
      end
      if (axi_rsp.r_valid && axi_req.r_ready && late_ar_cycle != 0 && late_r_cycle == 0) begin
        late_r_cycle = cycle;
      end
      if (late_flush_cycle != 0 && late_r_cycle == 0) begin
        check(!idle, "list writer idle with a table read of the flush still in flight");
      end
    end
  end


  // Flush progress monitor and its phases
  task automatic progress_clear();
    while (!idle) step();
    progress_aw.delete();
    progress_b.delete();
    progress_pass.delete();
    progress_groups.delete();
    progress_armed = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      progress_clock++;
      if (axi_req.aw_valid && axi_rsp.aw_ready) progress_aw.push_back(longint'(axi_req.aw.addr));
      if (axi_rsp.b_valid && axi_req.b_ready) progress_b.push_back(progress_clock);
      if (tail_flush) begin
        progress_req   = progress_clock;
        progress_armed = 1'b1;
        progress_last  = 0;
        progress_req_aw      = progress_aw.size();
        progress_first_ready = 0;
        progress_pass.delete();
        progress_groups.delete();
        if (progress_beat_held) progress_beat_seen = u_dut.u_mem.bt_out_valid;
      end else if (progress_armed) begin
        int unsigned lines;
        lines = flush_progress.lines;
        if (progress_clock == progress_req + 1) begin
          check(lines == 0, $sformatf("flush progress %0d in the clock after the request", lines));
        end
        check(lines >= progress_last, $sformatf("flush progress falls from %0d to %0d",
                                                progress_last, lines));
        check(lines <= STORE_LINES, $sformatf("flush progress %0d beyond the store", lines));
        for (int unsigned line = progress_last; line < lines; line++) begin
          progress_pass[line] = progress_clock;
        end
        if (lines > progress_last) progress_last = lines;
        if (flush_group.valid) begin
          group_seen_t seen;
          seen.group  = flush_group.group;
          seen.ctx    = flush_group.ctx;
          seen.filled = flush_group.filled;
          seen.issued = progress_aw.size();
          progress_groups.push_back(seen);
        end
      end
      if (first_ready && progress_first_ready == 0) progress_first_ready = progress_clock;
      if (flush_group.valid && !progress_armed) check(1'b0, "group reported outside a fence flush");
    end else begin
      progress_armed = 1'b0;
    end
  end

  // A marker flush reports nothing
  always @(posedge clk) begin
    if (rst_n && eop_done) progress_armed = 1'b0;
  end

  // One primitive over new tiles that is cut by the fence: its entries are
  // sent and never its last one
  task automatic cut_prim(int ctx, int count, int tile_lo, int tile_hi);
    bin_entry_t item;
    int         tiles[$];
    while (tiles.size() < count) begin
      int  tile = tile_lo + $urandom % (tile_hi - tile_lo + 1);
      bit  seen = 1'b0;
      foreach (tiles[k]) if (tiles[k] == tile) seen = 1'b1;
      if (!seen) tiles.push_back(tile);
    end
    seq_q += 1;
    item     = '0;
    item.ctx = CTX_W'(ctx);
    item.seq = SEQ_W'(seq_q);
    item.rec = REC_W'(rec_q);
    epoch_prims.push_back(seq_q);
    foreach (tiles[k]) begin
      ref_entry_t value;
      value.seq = seq_q;
      value.rec = rec_q;
      lists[ctx][tiles[k]].push_back(value);
      item.tile = TILE_IDX_W'(tiles[k]);
      item.last = 1'b0;
      send(item);
    end
    while (commits - commit_base < epoch_prims.size() - 1) step();
    wait_cycles(50);
  endtask

  // Fence, then the progress and the groups are checked against the write
  // responses and the model. With a chosen tile, the lookup must show it and
  // the tail flush takes it with its line. That line is written first, and
  // its response may not move the progress past lower lines that the walk
  // has not written yet.
  task automatic progress_fence(int ctx, bit wait_first, int chosen = -1);
    int unsigned committed;
    int unsigned top_seq;
    int          last;
    bit          any_committed;
    int unsigned done_clock;
    int unsigned first_walk;
    bit          walk_seen;
    int unsigned filled_lines;
    int unsigned fresh_lines;
    int unsigned cut_seq;
    int unsigned need_of   [int];
    int          chosen_at;
    int          above;

    step();
    pipe_flush = 1'b1;
    step();
    pipe_flush = 1'b0;
    committed  = commits;
    cut_seq    = drop_uncommitted(ctx, committed);
    step();
    if (chosen >= 0) begin
      bit shown = 1'b0;
      res_start = 1'b1;
      step();
      res_start = 1'b0;
      res_ready = 1'b0;
      while (!shown && !res_done) begin
        @(negedge clk);
        if (res_valid) begin
          shown = 1'b1;
          check(int'(res.tile) == chosen, $sformatf("lookup shows tile %0d, oldest is %0d",
                                                     res.tile, chosen));
        end
        if (!shown) step();
      end
      check(shown, "oldest tile shown by the lookup");
      first_line = shown;
    end
    tail_flush = 1'b1;
    first_wait = wait_first;
    step();
    tail_flush = 1'b0;
    first_wait = 1'b0;
    first_line = 1'b0;
    res_ready  = 1'b1;
    if (progress_beat_held) begin
      wait_cycles(40);
      u_mem.ready_pct = 80;
    end
    if (wait_first) begin
      do @(negedge clk); while (!first_ready && !tail_flush_done);
      check(first_ready, "first_ready ahead of tail_flush_done");
      if (chosen >= 0) compare_list(ctx, chosen, cut_seq, 1'b1);
    end
    do @(negedge clk); while (!tail_flush_done);
    done_clock = progress_clock;
    step();
    progress_armed = 1'b0;

    // Last committed primitive of the epoch
    last = int'(committed - commit_base) - 1;
    while (last >= 0 && last < epoch_prims.size() && epoch_prims[last] == MARKER_SEQ) last--;
    any_committed = (last >= 0 && last < epoch_prims.size());
    top_seq = any_committed ? epoch_prims[last] : 0;

    // One group per 64 store lines, in order, each with the model's mask
    check(progress_groups.size() == STORE_LINES / 64, $sformatf(
          "%0d groups reported for %0d store lines", progress_groups.size(), STORE_LINES));
    foreach (progress_groups[k]) begin
      bit [63:0] want = '0;
      for (int i = 0; i < 64; i++) begin
        int tile = k * 64 + i;
        if (any_committed && lists[ctx].exists(tile) && lists[ctx][tile].size() != 0
            && lists[ctx][tile][0].seq <= top_seq) want[i] = 1'b1;
        if (lists[ctx].exists(tile) && lists[ctx][tile].size() != 0) begin
          if (want[i]) filled_lines++;
          else fresh_lines++;
        end
      end
      check(progress_groups[k].group == k && progress_groups[k].ctx == ctx, $sformatf(
            "group report %0d names group %0d of context %0d", k, progress_groups[k].group,
            progress_groups[k].ctx));
      check(progress_groups[k].filled == want, $sformatf(
            "group %0d mask %h, model %h", k, progress_groups[k].filled, want));
    end

    // Writes of each store line: the table write, then the partial beat
    // when the entry's offset is not on a beat boundary
    walk_seen = 1'b0;
    chosen_at = -1;
    foreach (progress_aw[i]) begin
      longint addr = progress_aw[i];
      if (addr >= table_base(ctx) && addr < table_base(ctx) + 32 * longint'(STORE_LINES)) begin
        int           tile = int'((addr - table_base(ctx)) / 32);
        table_entry_t te   = table_entry_t'(read_entry(ctx, tile));
        bit           part = (te.tail_offset[3:0] != 0);
        if (!walk_seen) first_walk = i;
        walk_seen = 1'b1;
        check(!need_of.exists(tile), $sformatf("store line %0d written twice", tile));
        need_of[tile] = i + 1 + part;
        if (tile == chosen) chosen_at = i;
        if (part) check(i + 1 < progress_aw.size() && progress_aw[i+1] >= HEAP_BASE, $sformatf(
                        "tile %0d table write not followed by its partial beat", tile));
        if (int'(tile / 64) < progress_groups.size() && tile != chosen) begin
          check(progress_groups[tile/64].issued <= i, $sformatf(
                "tile %0d written before its group was reported", tile));
        end
      end
    end
    if (chosen >= 0) begin
      check(chosen_at >= 0 && chosen_at == first_walk, $sformatf(
            "chosen line %0d not written first", chosen));
      if (chosen_at >= 0 && progress_b.size() >= need_of[chosen]) begin
        check(progress_first_ready > progress_b[need_of[chosen]-1], $sformatf(
              "first_ready in clock %0d, chosen line's response in clock %0d",
              progress_first_ready, progress_b[need_of[chosen]-1]));
      end
    end

    // Every store line's table write and partial beat, and every write
    // before them, have responses before the progress passes the line. A
    // line written by the walk is passed within two clocks of its last
    // response. The chosen line is passed with the next line above it that
    // the walk writes, or at the end of the store.
    above = -1;
    foreach (need_of[tile]) begin
      if (tile > chosen && chosen >= 0 && above < 0) above = tile;
    end
    foreach (need_of[tile]) begin
      int unsigned need = need_of[tile];
      int unsigned bound;
      check(progress_b.size() >= need, $sformatf("tile %0d writes without a response", tile));
      check(progress_pass.exists(tile), $sformatf("flush progress never passes tile %0d", tile));
      if (progress_b.size() >= need && progress_pass.exists(tile)) begin
        check(progress_pass[tile] > progress_b[need-1], $sformatf(
              "progress passes tile %0d in clock %0d, response in clock %0d", tile,
              progress_pass[tile], progress_b[need-1]));
        if (tile != chosen) bound = progress_b[need-1] + 2;
        else if (above >= 0 && progress_b.size() >= need_of[above])
          bound = progress_b[need_of[above]-1] + 2;
        else bound = done_clock + 1;
        check(progress_pass[tile] <= bound, $sformatf(
              "progress passes tile %0d in clock %0d, bound %0d", tile, progress_pass[tile],
              bound));
      end
    end
    // The monitor sees the progress a clock after the pulse seen here
    check(progress_pass.exists(STORE_LINES - 1) && progress_pass[STORE_LINES-1] <= done_clock + 1,
          "flush progress covers the store by the end of the flush");

    // No chunk beat after the first write of the walk: every later heap
    // write is the partial beat of the table write just before it
    if (walk_seen) begin
      for (int unsigned i = first_walk; i < progress_aw.size(); i++) begin
        if (progress_aw[i] >= HEAP_BASE) begin
          longint prev = progress_aw[i-1];
          bit     ok   = (prev >= table_base(ctx) && prev < table_base(ctx) + 32 * longint'(FRAME_TILES));
          if (ok) begin
            table_entry_t te = table_entry_t'(read_entry(ctx, int'((prev - table_base(ctx)) / 32)));
            ok = (te.tail_offset[3:0] != 0);
          end
          check(ok, $sformatf("chunk write %h issued after the walk's first write", progress_aw[i]));
        end
      end
    end
    $display("tb_list_writer: %s, %0d lines below N, %0d at or above, progress done %0d clocks after the request",
             phase, filled_lines, fresh_lines, progress_pass.exists(STORE_LINES - 1)
             ? progress_pass[STORE_LINES-1] - progress_req : 0);
    compare_all(ctx, 1'b1, cut_seq);
  endtask

  // The model keeps the committed primitives. The first primitive after them
  // may be partly in memory, and its sequence number is returned.
  function automatic int unsigned drop_uncommitted(int ctx, int unsigned committed);
    int unsigned cut_seq = 0;
    for (int j = committed - commit_base; j < epoch_prims.size(); j++) begin
      if (cut_seq == 0) cut_seq = epoch_prims[j];
      foreach (lists[ctx][tile]) begin
        for (int k = lists[ctx][tile].size() - 1; k >= 0; k--) begin
          if (lists[ctx][tile][k].seq == epoch_prims[j]) lists[ctx][tile].delete(k);
        end
      end
    end
    return cut_seq;
  endfunction

  // Chunks of one tile's list, walked from its table entry in memory
  function automatic void tile_chunks(int ctx, int tile, ref int unsigned chunks[$]);
    table_entry_t te;
    int unsigned  chunk;
    chunks.delete();
    te = table_entry_t'(read_entry(ctx, tile));
    if (te.epoch != epoch[ctx]) return;
    chunk = te.head_chunk;
    chunks.push_back(chunk);
    while (chunk != te.tail_chunk && chunks.size() < 10000) begin
      chunk = u_mem.read_word(HEAP_BASE + longint'(chunk) * 64 + 60);
      chunks.push_back(chunk);
    end
  endfunction

  task automatic drain();
    do step(); while (u_dut.skid_valid || u_dut.q_out_valid || u_dut.append_busy);
    wait_cycles(2);
  endtask

  // Chunk beats of other tiles fill the W queue and wait in the beat queue,
  // then entries of the chosen tile add one of its own beats behind them. W
  // is held through the fence and the tail-flush request. The list reader
  // reads the chunk at first_ready, so first_ready must follow the response
  // to that beat, and the chosen line's table write must be issued after it.
  // The chosen tile is the lookup's oldest tile, or the recorded standby
  // tile back in the tail cache.
  task automatic first_tile_held(int ctx, int tile_c, bit by_lookup, int others[$],
                                 output bit staged);
    int unsigned  committed;
    int unsigned  cut_seq;
    int unsigned  waiting;
    int unsigned  sent;
    int unsigned  chunks    [$];
    int           table_at;
    int           beat_at;
    int           other_at;
    bit           shown;
    bit           part;
    table_entry_t te;

    progress_clear();
    random_valid = 1'b0;
    u_mem.hold_w = 1'b1;
    sent = 0;
    while (u_dut.u_mem.bt_count == 0 && sent < 400) begin
      int tiles[$];
      tiles = '{others[sent%others.size()]};
      send_prim(ctx, tiles);
      sent++;
      drain();
    end
    waiting = u_dut.u_mem.bt_count;
    sent    = 0;
    while (u_dut.u_mem.bt_count == waiting && sent < 40) begin
      int tiles[$];
      tiles = '{tile_c};
      send_prim(ctx, tiles);
      sent++;
      drain();
    end
    staged = (waiting != 0) && (u_dut.u_mem.bt_count > waiting);
    random_valid = 1'b1;

    // Fence, then the request with the chosen tile
    step();
    pipe_flush = 1'b1;
    step();
    pipe_flush = 1'b0;
    committed  = commits;
    cut_seq    = drop_uncommitted(ctx, committed);
    step();
    if (by_lookup) begin
      res_start = 1'b1;
      step();
      res_start = 1'b0;
      res_ready = 1'b0;
      shown     = 1'b0;
      while (!shown && !res_done) begin
        @(negedge clk);
        if (res_valid) begin
          shown = 1'b1;
          check(int'(res.tile) == tile_c, $sformatf("lookup shows tile %0d, oldest is %0d",
                                                     res.tile, tile_c));
        end
        if (!shown) step();
      end
      check(shown, "oldest tile shown by the lookup");
      first_line = shown;
    end else begin
      check(evicted_valid && int'(evicted_tile) == tile_c && evicted_resident, $sformatf(
            "standby tile %0d recorded and resident at the fence", tile_c));
      first_line = evicted_resident;
    end
    first_wait = 1'b1;
    tail_flush = 1'b1;
    step();
    tail_flush = 1'b0;
    first_wait = 1'b0;
    first_line = 1'b0;
    res_ready  = 1'b1;
    wait_cycles(40);
    check(progress_first_ready == 0, "first_ready while W is held");
    u_mem.hold_w = 1'b0;
    do @(negedge clk); while (!first_ready && !tail_flush_done);
    check(first_ready, "first_ready ahead of tail_flush_done");
    compare_list(ctx, tile_c, cut_seq, 1'b1);
    step();
    do @(negedge clk); while (!tail_flush_done);
    step();
    progress_armed = 1'b0;

    // Writes issued after the request, in order: chunk beats of other tiles
    // and of the chosen tile, and the chosen line's table write and partial
    // beat, which is the write right after it
    tile_chunks(ctx, tile_c, chunks);
    te       = table_entry_t'(read_entry(ctx, tile_c));
    part     = (te.tail_offset[3:0] != 0);
    table_at = -1;
    beat_at  = -1;
    other_at = -1;
    for (int i = progress_req_aw; i < progress_aw.size(); i++) begin
      if (progress_aw[i] == table_base(ctx) + 32 * longint'(tile_c) && table_at < 0) table_at = i;
    end
    for (int i = progress_req_aw; i < progress_aw.size(); i++) begin
      longint addr = progress_aw[i];
      if (addr >= HEAP_BASE && !(part && table_at >= 0 && i == table_at + 1)) begin
        int unsigned chunk = int'((addr - HEAP_BASE) / 64);
        bit          mine  = 1'b0;
        foreach (chunks[k]) if (chunks[k] == chunk) mine = 1'b1;
        if (mine && beat_at < 0) beat_at = i;
        if (!mine && beat_at < 0 && other_at < 0) other_at = i;
      end
    end
    staged = staged && (other_at >= 0) && (beat_at > other_at);
    check(table_at >= 0, $sformatf("chosen tile %0d table write after the request", tile_c));
    if (staged && table_at >= 0) begin
      check(beat_at < table_at, $sformatf(
            "chosen tile %0d table write issued ahead of its chunk beat", tile_c));
      check(progress_b.size() > beat_at && progress_first_ready > progress_b[beat_at], $sformatf(
            "first_ready in clock %0d, chosen tile's chunk beat answered in clock %0d",
            progress_first_ready, progress_b.size() > beat_at ? progress_b[beat_at] : 0));
    end
    if (table_at >= 0) begin
      check(progress_b.size() >= table_at + 1 + part
            && progress_first_ready > progress_b[table_at+part], $sformatf(
            "first_ready in clock %0d before the chosen line's response", progress_first_ready));
    end
    $display("tb_list_writer: %s, tile %0d, beats issued after the request: other at %0d, chosen at %0d, table write at %0d",
             phase, tile_c, other_at - int'(progress_req_aw), beat_at - int'(progress_req_aw),
             table_at - int'(progress_req_aw));
    compare_all(ctx, 1'b1, cut_seq);
  endtask

  // A standby tile back in the tail cache: the recorded tile is touched
  // again, and either stays recorded, then resident, or another tile is
  // recorded. A primitive over 150 new tiles ahead of the touch fills the
  // cache with lines that are not yet eligible.
  task automatic stage_standby(int ctx, output int tile_t, output bit ok);
    ok     = 1'b0;
    tile_t = -1;
    random_prims(ctx, 500, CACHE_TILE0, FRAME_TILES - 1, 2);
    for (int take = 0; take < 16 && !ok; take++) begin
      int tiles[$];
      do step(); while (!idle);
      wait_cycles(2);
      if (take % 2 == 1) begin
        tiles.delete();
        while (tiles.size() < 150) begin
          int tile;
          bit seen;
          tile = CACHE_TILE0 + $urandom % (FRAME_TILES - CACHE_TILE0);
          seen = 1'b0;
          foreach (tiles[k]) if (tiles[k] == tile) seen = 1'b1;
          if (!seen) tiles.push_back(tile);
        end
        send_prim(ctx, tiles);
      end
      if (!evicted_valid) continue;
      tile_t = int'(evicted_tile);
      tiles  = '{tile_t};
      send_prim(ctx, tiles, 1'b1, 1'b1);
      do step(); while (!idle);
      wait_cycles(2);
      ok = evicted_valid && int'(evicted_tile) == tile_t && evicted_resident;
    end
  endtask


endmodule
