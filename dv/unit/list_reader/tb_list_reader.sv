// =============================================================================
// tb_list_reader.sv : list reader against an independent list model
// =============================================================================
`timescale 1ns / 1ps

module tb_list_reader;

  import tpz_pkg::*;
  import tpz_bin_pkg::lw_flush_group_t;
  import tpz_bin_pkg::lw_flush_prog_t;
  import tpz_lr_pkg::LR_POOL;
  import tb_lr_pkg::*;

  // ---------------------------------------------------------------------------
  // Memory map of the test
  // ---------------------------------------------------------------------------
  localparam longint unsigned HEAP_BASE = 40'h20_0000_0000;
  localparam longint unsigned TABLE_BASE = 40'h30_0000_0000;
  localparam longint unsigned TABLE_STEP = 40'h00_1000_0000;
  localparam longint unsigned REC_BASE = 35'h6_4000_0000;
  localparam int MAX_TILES = 256;
  localparam int WATCHDOG = 400000;

  typedef enum int {
    ERR_NONE_INJ,
    ERR_TABLE_INJ,
    ERR_CHUNK_INJ,
    ERR_VERTEX_INJ
  } inject_e;

  typedef struct {
    bit              tile_end;
    int              tile_x;
    int              tile_y;
    int unsigned     seq;
    longint unsigned rec;
  } item_t;

  typedef struct {
    int tile;
    int tile_x;
    int tile_y;
    bit has_list;
    bit last;
  } visit_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  heap_cfg_t                  heap_cfg;
  ctx_cfg_t     [NUM_CTX-1:0] ctx_cfg;
  partition_t   [NUM_CTX-1:0] ctx_part;
  logic         [  CTX_W-1:0] render_ctx;
  logic                       scan_valid;
  logic                       scan_ready;
  scan_cmd_t                  scan;
  logic                       scan_open;
  logic                       scan_stop;
  logic                       flush_start;
  lw_flush_group_t            flush_group;
  lw_flush_prog_t             flush_prog;
  logic                       scan_done;
  logic                       found_valid;
  logic                       found_ready;
  tile_found_t                found;
  logic                       go_valid;
  logic                       go_ready;
  logic         [ SLOT_W-1:0] go_slot;
  logic                       idle;
  logic                       prim_valid;
  logic                       prim_ready;
  raster_prim_t               prim;
  axi_hp_req_t                list_req;
  axi_hp_rsp_t                list_rsp;
  axi_hp_req_t                vtx_req;
  axi_hp_rsp_t                vtx_rsp;
  err_report_t                err;

  tpz_list_reader u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .heap_cfg_i   (heap_cfg),
      .ctx_cfg_i    (ctx_cfg),
      .ctx_part_i   (ctx_part),
      .render_ctx_i (render_ctx),
      .scan_valid_i (scan_valid),
      .scan_ready_o (scan_ready),
      .scan_i       (scan),
      .scan_open_i  (scan_open),
      .scan_stop_i  (scan_stop),
      .scan_done_o  (scan_done),
      .flush_start_i(flush_start),
      .flush_group_i(flush_group),
      .flush_prog_i (flush_prog),
      .found_valid_o(found_valid),
      .found_ready_i(found_ready),
      .found_o      (found),
      .go_valid_i   (go_valid),
      .go_ready_o   (go_ready),
      .go_slot_i    (go_slot),
      .idle_o       (idle),
      .prim_valid_o (prim_valid),
      .prim_ready_i (prim_ready),
      .prim_o       (prim),
      .list_req_o   (list_req),
      .list_rsp_i   (list_rsp),
      .vtx_req_o    (vtx_req),
      .vtx_rsp_i    (vtx_rsp),
      .err_o        (err)
  );

  tb_lr_axi_port u_list_port (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (list_req),
      .rsp_o (list_rsp)
  );

  tb_lr_axi_port u_vtx_port (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (vtx_req),
      .rsp_o (vtx_rsp)
  );

  // ---------------------------------------------------------------------------
  // Scene model
  // ---------------------------------------------------------------------------
  tb_mem           mem;
  int              passed = 0;
  int              failed = 0;
  int              tiles_x;
  int              tiles_y;
  int              scene_ctx;
  int unsigned     epoch;
  bit              used_chunk     [int unsigned];
  bit              tile_match     [MAX_TILES];
  int unsigned     tile_first_seq [MAX_TILES];
  longint unsigned tile_table_addr[MAX_TILES];
  int unsigned     tile_seq       [MAX_TILES]    [$];
  longint unsigned tile_rec       [MAX_TILES]    [$];
  int              tile_chunk_ord [MAX_TILES]    [$];
  longint unsigned tile_chunk_addr[MAX_TILES]    [$];

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_list_reader: %s", what);
    end
  endfunction

  function automatic int unsigned new_chunk();
    int unsigned c;
    do begin
      c = $urandom_range(32'h3FFFF);
    end while (used_chunk.exists(
        c
    ));
    used_chunk[c] = 1'b1;
    return c;
  endfunction

  function automatic longint unsigned chunk_addr(int unsigned c);
    return HEAP_BASE + longint'(c) * 64;
  endfunction

  function automatic void write_record(longint unsigned rec);
    longint unsigned addr;
    addr = rec * 32;
    if (!mem.data.exists(addr)) begin
      for (int i = 0; i < 32; i++) begin
        mem.wr(addr + longint'(i), 8'($urandom));
      end
    end
  endfunction

  // Writes one list with the entry and chunk format of the specification
  function automatic void encode_list(int t, output int unsigned head, output int unsigned tail,
                                      output int tail_offset);
    int unsigned     chunk;
    int              offset;
    int              ord;
    int unsigned     prev_seq;
    longint unsigned prev_rec;
    chunk  = new_chunk();
    head   = chunk;
    offset = 0;
    ord    = 0;
    tile_chunk_addr[t].push_back(chunk_addr(chunk));
    for (int i = 0; i < tile_seq[t].size(); i++) begin
      int unsigned     seq;
      longint unsigned rec;
      longint          seq_delta;
      longint          rec_delta;
      bit              use_long;
      int              size;
      seq = tile_seq[t][i];
      rec = tile_rec[t][i];
      seq_delta = longint'(seq) - longint'(prev_seq);
      rec_delta = longint'(rec) - longint'(prev_rec);
      use_long  = (i == 0) || (seq_delta < 1) || (seq_delta > 127) || (rec_delta < 0)
               || (rec_delta > 127) || ((rec >> 7) != (prev_rec >> 7))
               || ($urandom_range(9) == 0);
      size = use_long ? 8 : 2;
      if (offset + size > 60) begin
        int unsigned next;
        for (int b = offset; b < 60; b++) begin
          mem.wr(chunk_addr(chunk) + longint'(b), 8'h00);
        end
        next = new_chunk();
        mem.wr32(chunk_addr(chunk) + 60, next);
        chunk  = next;
        offset = 0;
        ord++;
        tile_chunk_addr[t].push_back(chunk_addr(chunk));
      end
      if (use_long) begin
        longint unsigned word;
        word        = 64'h0;
        word[7]     = 1'b1;
        word[6:0]   = rec[34:28];
        word[31:8]  = seq[23:0];
        word[59:32] = rec[27:0];
        mem.wr64(chunk_addr(chunk) + longint'(offset), word);
      end else begin
        mem.wr(chunk_addr(chunk) + longint'(offset), 8'(seq_delta));
        mem.wr(chunk_addr(chunk) + longint'(offset) + 1, 8'(rec_delta));
      end
      tile_chunk_ord[t].push_back(ord);
      offset += size;
      prev_seq = seq;
      prev_rec = rec;
    end
    // Bytes past the tail offset are left as junk, which must never be read
    for (int b = offset; b < 64; b++) begin
      mem.wr(chunk_addr(chunk) + longint'(b), 8'($urandom_range(255, 1)));
    end
    tail        = chunk;
    tail_offset = offset;
  endfunction

  function automatic void build_scene(int ctx, int max_len, int size_x = 0, int size_y = 0);
    mem.clear();
    used_chunk.delete();
    scene_ctx = ctx;
    tiles_x   = $urandom_range(8, 1);
    tiles_y   = $urandom_range(MAX_TILES / tiles_x, 1);
    if (tiles_y > 6) begin
      tiles_y = 6;
    end
    if (size_x > 0) begin
      tiles_x = size_x;
      tiles_y = size_y;
    end
    epoch = $urandom_range(32'hFFFF_FFFF, 1);
    ctx_part[ctx].tiles_x = TILE_COORD_W'(tiles_x);
    ctx_part[ctx].tiles_y = TILE_COORD_W'(tiles_y);
    for (int t = 0; t < tiles_x * tiles_y; t++) begin
      longint unsigned entry_addr;
      int unsigned     head;
      int unsigned     tail;
      int              tail_offset;
      int unsigned     seq;
      longint unsigned rec;
      int              count;
      tile_seq[t].delete();
      tile_rec[t].delete();
      tile_chunk_ord[t].delete();
      tile_chunk_addr[t].delete();
      entry_addr         = TABLE_BASE + longint'(ctx) * TABLE_STEP + longint'(t) * 32;
      tile_table_addr[t] = entry_addr;
      tile_match[t]      = ($urandom_range(4) != 0);
      count              = tile_match[t] ? $urandom_range(max_len, 1) : 0;
      seq                = $urandom_range(200);
      rec                = REC_BASE + longint'($urandom_range(4000));
      for (int i = 0; i < count; i++) begin
        case ($urandom_range(
            9
        ))
          0: seq += $urandom_range(400, 128);
          1: seq += 127;
          default: seq += $urandom_range(4, 1);
        endcase
        case ($urandom_range(
            9
        ))
          0: rec = REC_BASE + longint'($urandom_range(8000));
          1: rec += longint'($urandom_range(140, 120));
          2: rec = ((rec >> 7) + 1) << 7;
          default: rec += longint'($urandom_range(3));
        endcase
        tile_seq[t].push_back(seq);
        tile_rec[t].push_back(rec);
        write_record(rec);
      end
      if (tile_match[t]) begin
        encode_list(t, head, tail, tail_offset);
        tile_first_seq[t] = tile_seq[t][0];
        mem.wr32(entry_addr, epoch);
        mem.wr32(entry_addr + 4, head);
        mem.wr32(entry_addr + 8, tail);
        for (int b = 0; b < 3; b++) begin
          mem.wr(entry_addr + 12 + longint'(b), tile_seq[t][0][8*b+:8]);
          mem.wr(entry_addr + 16 + longint'(b), tile_seq[t][count-1][8*b+:8]);
        end
        mem.wr(entry_addr + 15, 8'(tail_offset));
        for (int b = 19; b < 32; b++) begin
          mem.wr(entry_addr + longint'(b), 8'($urandom));
        end
      end else begin
        // Stale entry from another epoch
        for (int b = 0; b < 32; b++) begin
          mem.wr(entry_addr + longint'(b), 8'($urandom));
        end
        mem.wr32(entry_addr, epoch ^ (32'h1 << $urandom_range(31)));
        tile_first_seq[t] = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected output
  // ---------------------------------------------------------------------------
  visit_t exp_found   [$];
  item_t  exp_items   [$];
  int     exp_errors;
  int     exp_err_cls;
  int     seen_errors;
  int     slot_q      [$];
  int     go_wait     [$];
  bit     checking;
  bit     done_seen;

  // A scan that stops early visits only the tiles below scan_limit, and a
  // skip command never visits scan_skip
  int scan_limit = -1;
  int scan_skip = -1;

  function automatic void expect_scan(bit partial, int unsigned fence, inject_e inject,
                                      int err_tile, int err_ord, int err_prim);
    int kept;
    int tiles;
    exp_found.delete();
    exp_items.delete();
    kept  = 0;
    tiles = (scan_limit >= 0 && scan_limit < tiles_x * tiles_y) ? scan_limit : tiles_x * tiles_y;
    for (int t = 0; t < tiles; t++) begin
      bit     match;
      bit     visit;
      visit_t v;
      match = tile_match[t] && !(inject == ERR_TABLE_INJ && t == err_tile);
      visit = partial ? (match && tile_first_seq[t] < fence) : 1'b1;
      if (t == scan_skip) begin
        visit = 1'b0;
      end
      if (visit) begin
        v.tile     = t;
        v.tile_x   = t % tiles_x;
        v.tile_y   = t / tiles_x;
        v.has_list = match;
        v.last     = 1'b0;
        exp_found.push_back(v);
        if (match) begin
          for (int i = 0; i < tile_seq[t].size(); i++) begin
            item_t it;
            if (inject == ERR_CHUNK_INJ && t == err_tile && tile_chunk_ord[t][i] >= err_ord) begin
              break;
            end
            if (partial && tile_seq[t][i] >= fence) begin
              continue;
            end
            if (inject == ERR_VERTEX_INJ && kept++ == err_prim) begin
              continue;
            end
            it.tile_end = 1'b0;
            it.tile_x   = v.tile_x;
            it.tile_y   = v.tile_y;
            it.seq      = tile_seq[t][i];
            it.rec      = tile_rec[t][i];
            exp_items.push_back(it);
          end
        end
        begin
          item_t it;
          it.tile_end = 1'b1;
          it.tile_x   = v.tile_x;
          it.tile_y   = v.tile_y;
          it.seq      = 0;
          it.rec      = 0;
          exp_items.push_back(it);
        end
      end
    end
    if (exp_found.size() > 0) begin
      exp_found[exp_found.size()-1].last = 1'b1;
    end
  endfunction

  function automatic int count_kept(bit partial, int unsigned fence);
    int n;
    n = 0;
    for (int t = 0; t < tiles_x * tiles_y; t++) begin
      if (tile_match[t] && (!partial || tile_first_seq[t] < fence)) begin
        foreach (tile_seq[t][i]) begin
          if (!partial || tile_seq[t][i] < fence) begin
            n++;
          end
        end
      end
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Tile hand-off and output checks
  // ---------------------------------------------------------------------------
  int found_ready_pct = 60;
  int prim_ready_pct = 60;
  int go_delay_max = 30;
  bit err_before_tail = 0;

  // A chunk error aimed at one chunk of one tile, when aim_tile is set
  int aim_tile = -1;
  int aim_ord = 0;

  // Chunk reads in flight, told from table reads by their 64-byte length
  int chunk_reads = 0;
  int chunk_reads_peak = 0;
  int chunk_ids[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_reads = 0;
      chunk_ids.delete();
    end else begin
      if (list_req.ar_valid && list_rsp.ar_ready && list_req.ar.len == 8'(64 / (HP_DATA_W / 8) - 1)) begin
        chunk_reads++;
        chunk_ids.push_back(int'(list_req.ar.id));
      end
      if (list_rsp.r_valid && list_req.r_ready && list_rsp.r.last && chunk_ids.size() > 0
          && int'(list_rsp.r.id) == chunk_ids[0]) begin
        chunk_reads--;
        void'(chunk_ids.pop_front());
      end
      if (chunk_reads > chunk_reads_peak) begin
        chunk_reads_peak = chunk_reads;
      end
    end
  end

  // A scan command that is never taken would hang the test, which waits
  // for it without a bound, so the wait ends the run at the watchdog
  int unsigned scan_wait = 0;
  always @(posedge clk) begin
    scan_wait = (scan_valid && !scan_ready) ? scan_wait + 1 : 0;
    if (scan_wait >= WATCHDOG) begin
      $display("tb_list_reader: %0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_list_reader: scan command not taken after %0d cycles", scan_wait);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      found_ready <= 1'b0;
      prim_ready  <= 1'b0;
      go_valid    <= 1'b0;
      go_slot     <= '0;
    end else begin
      // Found tiles
      if (found_valid && found_ready) begin
        if (exp_found.size() == 0) begin
          check(0, "found tile with none expected");
        end else begin
          visit_t v;
          v = exp_found.pop_front();
          check(
              found.tile == TILE_IDX_W'(v.tile) && found.tile_x == TILE_COORD_W'(v.tile_x)
                && found.tile_y == TILE_COORD_W'(v.tile_y) && found.has_list == v.has_list
                && found.last == v.last,
              $sformatf(
              "found tile %0d has_list %0d last %0d, expected tile %0d has_list %0d last %0d",
              found.tile,
              found.has_list,
              found.last,
              v.tile,
              v.has_list,
              v.last
              ));
          go_wait.push_back($urandom_range(go_delay_max));
        end
      end
      found_ready <= ($urandom_range(99) < found_ready_pct);

      // Slot hand-off
      if (go_valid && go_ready) begin
        slot_q.push_back(int'(go_slot));
        void'(go_wait.pop_front());
        go_valid <= 1'b0;
      end else if (!go_valid && go_wait.size() > 0) begin
        if (go_wait[0] == 0) begin
          go_valid <= 1'b1;
          go_slot  <= SLOT_W'($urandom);
        end else begin
          go_wait[0]--;
        end
      end

      // Primitives
      if (prim_valid && prim_ready) begin
        check(slot_q.size() > 0, "primitive before its go");
        if (exp_items.size() == 0) begin
          check(0, "primitive with none expected");
        end else begin
          item_t it;
          it = exp_items.pop_front();
          check(
              prim.tile_end == it.tile_end && prim.tile_x == TILE_COORD_W'(it.tile_x)
                && prim.tile_y == TILE_COORD_W'(it.tile_y),
              $sformatf(
              "item tile_end %0d at (%0d,%0d), expected tile_end %0d at (%0d,%0d)",
              prim.tile_end,
              prim.tile_x,
              prim.tile_y,
              it.tile_end,
              it.tile_x,
              it.tile_y
              ));
          if (slot_q.size() > 0) begin
            check(int'(prim.slot) == slot_q[0], "slot differs from the go of the tile");
          end
          if (!it.tile_end) begin
            logic [255:0] record;
            for (int b = 0; b < 32; b++) begin
              record[8*b+:8] = mem.rd(it.rec * 32 + longint'(b));
            end
            check(prim.seq == SEQ_W'(it.seq) && prim.attr == ADDR_W'(it.rec * 32), $sformatf(
                  "entry seq %0d attr %h, expected seq %0d attr %h",
                  prim.seq,
                  prim.attr,
                  it.seq,
                  it.rec * 32
                  ));
            for (int v = 0; v < 3; v++) begin
              check(
                  prim.v[v].x == record[48*v+:24] && prim.v[v].y == record[48*v+24+:24]
                    && prim.v[v].z == record[144+32*v+:32],
                  $sformatf("vertex %0d of seq %0d differs from its record", v, it.seq));
            end
          end else if (slot_q.size() > 0) begin
            void'(slot_q.pop_front());
          end
        end
      end
      prim_ready <= ($urandom_range(99) < prim_ready_pct);

      // Errors
      if (err.valid) begin
        seen_errors++;
        check(
            err.code == ERR_BUS && int'(err.cls) == exp_err_cls && err.ctx == CTX_W'(scene_ctx)
              && (err.resp == RESP_SLVERR || err.resp == RESP_DECERR),
            $sformatf("error report class %0d", err.cls));
        check(err.resp == (int'(err.cls) == int'(CLS_VERTEX) ? u_vtx_port.last_err_resp
                                                             : u_list_port.last_err_resp),
              $sformatf("error response %0d, not that of the first failing beat", err.resp));
        check(
            longint'(err.addr) == (int'(err.cls) == int'(CLS_VERTEX) ? u_vtx_port.last_err_addr
                                                                     : u_list_port.last_err_addr),
            $sformatf("error address %h", err.addr));
      end
      if (scan_done) begin
        check(!done_seen, "second scan_done");
        check(exp_found.size() == 0, "scan_done before every found tile");
        done_seen = 1'b1;
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Tail response against the end of its tile
  // ---------------------------------------------------------------------------
  // Clocks of the aimed list's events, seen inside the chain unit: the head
  // and tail responses, the decoder finishing the head chunk, the tile end
  // and the release of the slot. The smallest free count of the pool is kept
  // as well.
  longint          tb_cycle = 0;
  bit              race_watch = 0;
  longint unsigned race_head_addr;
  longint unsigned race_tail_addr;
  longint          race_head;
  longint          race_tail;
  longint          race_decoded;
  longint          race_end;
  longint          race_release;
  int              pool_low = LR_POOL;

  function automatic void race_clear();
    race_head    = -1;
    race_tail    = -1;
    race_decoded = -1;
    race_end     = -1;
    race_release = -1;
  endfunction

  always @(posedge clk) begin
    tb_cycle++;
    if (rst_n && u_dut.u_chain.init_q == (LR_POOL)) begin
      if (int'(u_dut.u_chain.free_count) < pool_low) begin
        pool_low = int'(u_dut.u_chain.free_count);
      end
    end
    if (rst_n && race_watch) begin
      if (u_dut.u_chain.rsp_done && !u_dut.u_chain.order_tail
          && longint'(u_dut.u_chain.fetch_addr_q[u_dut.u_chain.order_list]) == race_head_addr) begin
        race_head = tb_cycle;
      end
      if (u_dut.u_chain.rsp_done && u_dut.u_chain.order_tail
          && longint'(u_dut.u_chain.tail_addr_q[u_dut.u_chain.order_list]) == race_tail_addr) begin
        race_tail = tb_cycle;
      end
      if (u_dut.u_chain.release_buf && u_dut.u_chain.dec_meta_q.head
          && u_dut.u_chain.dec_meta_q.tile_x == '0 && u_dut.u_chain.dec_meta_q.tile_y == '0) begin
        race_decoded = tb_cycle;
      end
      if (u_dut.u_chain.emit_end && u_dut.u_chain.dec_meta_q.tile_x == '0
          && u_dut.u_chain.dec_meta_q.tile_y == '0) begin
        race_end = tb_cycle;
      end
      if (u_dut.u_chain.load_release && u_dut.u_chain.load_info.tile_x == '0
          && u_dut.u_chain.load_info.tile_y == '0) begin
        race_release = tb_cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan runner
  // ---------------------------------------------------------------------------
  task automatic run_scan(bit partial, int unsigned fence, inject_e inject);
    int err_tile;
    int err_ord;
    int err_prim;
    int cycles;
    err_tile                = -1;
    err_ord                 = 0;
    err_prim                = -1;
    u_list_port.err_addr_en = 0;
    u_vtx_port.err_index_en = 0;
    exp_err_cls             = -1;
    case (inject)
      ERR_TABLE_INJ: begin
        err_tile                = $urandom_range(tiles_x * tiles_y - 1);
        u_list_port.err_addr_en = 1;
        u_list_port.err_addr    = tile_table_addr[err_tile];
        exp_err_cls             = int'(CLS_LIST_READ);
      end
      ERR_CHUNK_INJ: begin
        if (aim_tile >= 0) begin
          err_tile = aim_tile;
        end
        for (int t = 0; t < tiles_x * tiles_y && aim_tile < 0; t++) begin
          if (tile_match[t] && (!err_before_tail || tile_chunk_addr[t].size() > 1)
              && (err_tile < 0 || $urandom_range(1) == 0)) begin
            err_tile = t;
          end
        end
        if (err_tile >= 0) begin
          err_ord = $urandom_range(tile_chunk_addr[err_tile].size() - (err_before_tail ? 2 : 1));
          if (aim_tile >= 0) begin
            err_ord = aim_ord;
          end
          u_list_port.err_addr_en = 1;
          u_list_port.err_addr    = tile_chunk_addr[err_tile][err_ord];
          exp_err_cls             = int'(CLS_LIST_READ);
        end
      end
      ERR_VERTEX_INJ: begin
        int kept;
        kept = count_kept(partial, fence);
        if (kept > 0) begin
          err_prim                = $urandom_range(kept - 1);
          u_vtx_port.err_index_en = 1;
          u_vtx_port.err_index    = u_vtx_port.ar_count + err_prim;
          exp_err_cls             = int'(CLS_VERTEX);
        end
      end
      default: ;
    endcase
    expect_scan(partial, fence, (exp_err_cls < 0) ? ERR_NONE_INJ : inject, err_tile, err_ord,
                err_prim);
    exp_errors  = (exp_err_cls < 0) ? 0 : 1;
    seen_errors = 0;
    done_seen   = 1'b0;

    $display("tb_list_reader: scan of %0dx%0d tiles, partial %0d, fence %0d, inject %0d", tiles_x,
             tiles_y, partial, fence, inject);

    // Command
    render_ctx     <= CTX_W'(scene_ctx);
    scan.ctx       <= CTX_W'(scene_ctx);
    scan.partial   <= partial;
    scan.fence_seq <= SEQ_W'(fence);
    scan.epoch     <= epoch;
    scan.first_valid <= 1'b0;
    scan.skip_valid  <= 1'b0;
    scan_valid     <= 1'b1;
    do begin
      @(posedge clk);
    end while (!scan_ready);
    scan_valid <= 1'b0;

    // Drain
    cycles = 0;
    while (!(done_seen && exp_items.size() == 0 && idle) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    check(cycles < WATCHDOG, $sformatf(
          "watchdog after %0d cycles, %0d items and %0d tiles left",
          cycles,
          exp_items.size(),
          exp_found.size()
          ));
    repeat (3) @(posedge clk);
    check(seen_errors == exp_errors, $sformatf(
          "%0d error reports, expected %0d", seen_errors, exp_errors));
    check(!prim_valid && !found_valid, "output valid after the scan");
    check(int'(u_dut.u_chain.free_count) == LR_POOL, $sformatf(
          "%0d of %0d chunk buffers free after the scan", u_dut.u_chain.free_count, LR_POOL));
    u_list_port.err_addr_en = 0;
    u_vtx_port.err_index_en = 0;
  endtask


  // ---------------------------------------------------------------------------
  // Tail races
  // ---------------------------------------------------------------------------
  // Tile 0 holds a list of a head and a tail chunk, and 15 tiles follow, so
  // the ninth tile waits for its slot. Either the tail read fails, or the
  // head read fails while the tail read is held. The tail response is aimed,
  // by its delay after the head response, at every clock from before to after
  // the clock in which the decoder finishes the head chunk, which is where
  // the tile ends on a failed head. A clean scan whose lists fill the pool
  // follows.
  task automatic run_tail_race(bit head_fails);
    int offsets;
    int delay;
    int settle;
    int seen[int];
    offsets = 0;
    do begin
      build_scene(0, 50, 8, 2);
    end while (!(tile_match[0] && tile_chunk_addr[0].size() == 2));
    u_list_port.min_lat      = 40;
    u_list_port.max_lat      = 40;
    u_vtx_port.min_lat       = 40;
    u_vtx_port.max_lat       = 40;
    u_list_port.ar_ready_pct = 100;
    u_vtx_port.ar_ready_pct  = 100;
    u_list_port.r_bubble_pct = 0;
    u_vtx_port.r_bubble_pct  = 0;
    prim_ready_pct           = 100;
    found_ready_pct          = 100;
    go_delay_max             = 0;
    race_head_addr           = tile_chunk_addr[0][0];
    race_tail_addr           = tile_chunk_addr[0][1];
    u_list_port.hold_en      = 1;
    u_list_port.hold_addr    = race_tail_addr;
    u_list_port.ref_addr     = race_head_addr;
    aim_tile                 = 0;
    aim_ord                  = head_fails ? 0 : 1;
    race_watch               = 1;

    // The tail answers long after the head chunk has been decoded
    u_list_port.hold_delay = 300;
    u_list_port.ref_cycle  = -1;
    race_clear();
    run_scan(1'b0, 0, ERR_CHUNK_INJ);
    check(race_head >= 0 && race_tail >= 0 && race_decoded >= 0 && race_end >= 0, $sformatf(
          "race events not seen: head %0d tail %0d decoded %0d end %0d", race_head, race_tail,
          race_decoded, race_end));
    settle = int'(race_decoded - race_head);

    // Tail response from before to after the decoder finishes the head
    for (delay = (settle > 12) ? settle - 12 : 0; delay <= settle + 2; delay++) begin
      u_list_port.hold_delay = delay;
      u_list_port.ref_cycle  = -1;
      race_clear();
      run_scan(1'b0, 0, ERR_CHUNK_INJ);
      check(race_head >= 0 && race_tail >= 0 && race_decoded >= 0 && race_end >= 0, $sformatf(
            "race events not seen at delay %0d", delay));
      seen[int'(race_tail - race_decoded)] = 1;
      if (head_fails) begin
        // The tile ends on the failed head whatever the tail does
        check(race_end == race_decoded, $sformatf(
              "failed head: tile end at %0d, head finished at %0d", race_end, race_decoded));
      end else begin
        // The tile ends on the failed tail, after the head's entries
        check(race_end > race_tail && race_end > race_decoded, $sformatf(
              "failed tail: tile end at %0d, tail at %0d, head finished at %0d", race_end,
              race_tail, race_decoded));
      end
      check(race_release > race_tail, $sformatf(
            "slot of tile 0 released at %0d, before its tail response at %0d", race_release,
            race_tail));
      offsets++;
    end
    $display("tb_list_reader: tail race, head fails %0d, %0d delays, settle %0d", head_fails,
             offsets, settle);
    check(seen.exists(-1) && seen.exists(0) && seen.exists(1), $sformatf(
          "tail responses did not meet the clocks around the head's end (head fails %0d)",
          head_fails));
    u_list_port.hold_en = 0;
    aim_tile            = -1;
    race_watch          = 0;

    // Clean scan whose lists fill the pool
    build_scene(1, 700, 8, 2);
    pool_low = LR_POOL;
    run_scan(1'b0, 0, ERR_NONE_INJ);
    check(pool_low <= 1, $sformatf("pool not filled, %0d buffers free at least", pool_low));
    u_list_port.r_bubble_pct = 20;
    u_vtx_port.r_bubble_pct  = 20;
    go_delay_max             = 30;
  endtask

  // ---------------------------------------------------------------------------
  // Scans behind a fence's tail flush
  // ---------------------------------------------------------------------------
  // The table entries are written only as the flush progress passes them, so
  // an entry read too early holds a stale epoch. The filled masks cover every
  // tile with a list, and some others.
  typedef enum int {
    FS_PROGRESS,
    FS_MASKS,
    FS_STOP,
    FS_OTHER_CTX,
    FS_ABSENT
  } flush_mode_e;

  byte unsigned    saved_entry   [MAX_TILES][32];
  bit              entry_written [MAX_TILES];
  bit              mask_bit      [MAX_TILES];
  int              groups_sent;
  int              group_ctx;
  int              table_reads;
  int              table_reads_masked;
  int              fs_passes;

  function automatic void hide_entries();
    for (int t = 0; t < tiles_x * tiles_y; t++) begin
      for (int b = 0; b < 32; b++) begin
        saved_entry[t][b] = mem.rd(tile_table_addr[t] + longint'(b));
      end
      mem.wr32(tile_table_addr[t], epoch ^ 32'h8000_0001);
      entry_written[t] = 1'b0;
    end
  endfunction

  function automatic void write_entries(int below);
    for (int t = 0; t < tiles_x * tiles_y && t < below; t++) begin
      if (!entry_written[t]) begin
        for (int b = 0; b < 32; b++) begin
          mem.wr(tile_table_addr[t] + longint'(b), saved_entry[t][b]);
        end
        entry_written[t] = 1'b1;
      end
    end
  endfunction

  // Table reads against the flush progress and the masks sent
  always @(posedge clk) begin
    if (rst_n && list_req.ar_valid && list_rsp.ar_ready
        && (list_req.ar.id[AXI_SUB_W-1:0] == AXI_SUB_W'(0))) begin
      longint unsigned a;
      int t;
      a = longint'(list_req.ar.addr) - (TABLE_BASE + longint'(scene_ctx) * TABLE_STEP);
      t = int'(a / 32);
      table_reads++;
      if (t >= 0 && t < MAX_TILES) begin
        check(scan_open || entry_written[t], $sformatf(
              "table read of tile %0d before the flush progress passed it", t));
        if (group_ctx == scene_ctx && (t / 64) < groups_sent) begin
          table_reads_masked++;
          check(mask_bit[t], $sformatf("table read of tile %0d, whose line is not filled", t));
        end
      end
    end
  end

  task automatic run_flush_scan(flush_mode_e mode);
    int tiles;
    int unsigned fence;
    int stop_at;
    int cycles;
    bit use_masks;
    bit other;
    tiles     = tiles_x * tiles_y;
    use_masks = mode inside {FS_MASKS, FS_STOP, FS_OTHER_CTX};
    other     = (mode == FS_OTHER_CTX);
    fence     = $urandom_range(400, 150);
    stop_at   = (mode == FS_STOP) ? $urandom_range(tiles - 1) : -1;
    scan_skip = ($urandom_range(1) == 0) ? $urandom_range(tiles - 1) : -1;
    scan_limit = stop_at;
    // A bit is set for every list that starts below the fence, and for some
    // other tiles, which then cost a read
    for (int t = 0; t < MAX_TILES; t++) begin
      mask_bit[t] = (t < tiles) && ((tile_match[t] && tile_first_seq[t] < fence)
                                    || $urandom_range(5) == 0);
    end
    hide_entries();
    expect_scan(1'b1, fence, ERR_NONE_INJ, -1, 0, -1);
    done_seen   = 1'b0;
    seen_errors = 0;
    exp_errors  = 0;
    exp_err_cls = -1;
    groups_sent = 0;
    group_ctx   = other ? (1 - scene_ctx) : scene_ctx;
    table_reads = 0;
    table_reads_masked = 0;
    $display("tb_list_reader: flush scan %0d of %0dx%0d tiles, fence %0d, stop at %0d, skip %0d",
             mode, tiles_x, tiles_y, fence, stop_at, scan_skip);

    // Groups of an earlier fence of the same context, with every line empty,
    // which the scan of this flush must never use
    scan_open <= 1'b0;
    scan_stop <= 1'b0;
    for (int g = 0; g * 64 < tiles; g++) begin
      flush_group.valid  <= 1'b1;
      flush_group.ctx    <= CTX_W'(scene_ctx);
      flush_group.group  <= 7'(g);
      flush_group.filled <= '0;
      @(posedge clk);
    end
    flush_group.valid <= 1'b0;
    flush_start <= 1'b1;
    flush_prog  <= '0;
    @(posedge clk);
    flush_start <= 1'b0;
    flush_prog.ctx <= CTX_W'(group_ctx);

    fork
      // Command, sent before or after the first groups
      begin
        repeat ($urandom_range(20)) @(posedge clk);
        render_ctx       <= CTX_W'(scene_ctx);
        scan.ctx         <= CTX_W'(scene_ctx);
        scan.partial     <= 1'b1;
        scan.fence_seq   <= SEQ_W'(fence);
        scan.epoch       <= epoch;
        scan.first_valid <= 1'b0;
        scan.skip_valid  <= (scan_skip >= 0);
        scan.skip_tile   <= TILE_IDX_W'((scan_skip >= 0) ? scan_skip : 0);
        scan_valid       <= 1'b1;
        do begin
          @(posedge clk);
        end while (!scan_ready);
        scan_valid <= 1'b0;
      end
      // Groups as the walk passes them
      begin
        if (use_masks) begin
          int gap;
          repeat ($urandom_range(30, 1)) @(posedge clk);
          for (int g = 0; g * 64 < tiles; g++) begin
            flush_group.valid <= 1'b1;
            flush_group.ctx   <= CTX_W'(group_ctx);
            flush_group.group <= 7'(g);
            for (int i = 0; i < 64; i++) begin
              flush_group.filled[i] <= mask_bit[g*64+i];
            end
            @(posedge clk);
            groups_sent = g + 1;
            // Valid is lowered only for a gap. With a lowering and a raising
            // of the bit in one time step, the unit never saw the second
            // group when the testbench ran in the timing mode of Verilator.
            gap = $urandom_range(3);
            if (gap > 0 || (g + 1) * 64 >= tiles) begin
              flush_group.valid <= 1'b0;
            end
            repeat (gap) @(posedge clk);
          end
        end
      end
      // Progress, with each entry written before the progress passes it
      begin
        int lines;
        lines = 0;
        if (mode != FS_ABSENT) begin
          while (lines < tiles && (stop_at < 0 || lines < stop_at)) begin
            repeat ($urandom_range(12)) @(posedge clk);
            lines += $urandom_range(4, 1);
            if (stop_at >= 0 && lines > stop_at) begin
              lines = stop_at;
            end
            if (lines > tiles) begin
              lines = tiles;
            end
            // The walk reports a group before any of its lines is written
            if (use_masks && !other && lines > 64 * groups_sent) begin
              lines = 64 * groups_sent;
            end
            if (!other) begin
              write_entries(lines);
            end
            flush_prog.lines <= 14'(lines);
            @(posedge clk);
          end
        end
        if (mode == FS_STOP) begin
          // The render is aborted while the scan waits at the first tile
          // that is not written
          repeat ($urandom_range(400, 250)) @(posedge clk);
          scan_stop <= 1'b1;
        end else begin
          repeat ($urandom_range(300, 20)) @(posedge clk);
          write_entries(tiles);
          scan_open <= 1'b1;
        end
      end
    join

    cycles = 0;
    while (!(done_seen && exp_items.size() == 0 && idle) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    check(cycles < WATCHDOG, $sformatf(
          "watchdog after %0d cycles, %0d items and %0d tiles left",
          cycles,
          exp_items.size(),
          exp_found.size()
          ));
    repeat (3) @(posedge clk);
    if (mode == FS_OTHER_CTX || mode == FS_ABSENT || mode == FS_PROGRESS) begin
      check(table_reads == tiles, $sformatf("%0d table reads of %0d tiles", table_reads, tiles));
    end
    if (mode == FS_MASKS) begin
      int filled;
      filled = 0;
      for (int t = 0; t < tiles; t++) begin
        filled += mask_bit[t];
      end
      check(table_reads == filled, $sformatf("%0d table reads of %0d filled tiles", table_reads,
                                             filled));
    end
    check(!prim_valid && !found_valid, "output valid after the scan");
    write_entries(tiles);
    scan_open  <= 1'b1;
    scan_stop  <= 1'b0;
    @(posedge clk);
    scan_limit = -1;
    scan_skip  = -1;
    groups_sent = 0;
    fs_passes++;
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    scan_valid <= 1'b0;
    repeat (4) @(posedge clk);
    check(!scan_ready && !go_ready && !list_req.r_ready && !vtx_req.r_ready,
          "ready output high in reset");
    check(!found_valid && !prim_valid && !list_req.ar_valid && !vtx_req.ar_valid,
          "valid output high in reset");
    exp_found.delete();
    exp_items.delete();
    slot_q.delete();
    go_wait.delete();
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int scenes;
    int before_tail;
    int beat_errors;
    mem                = new();
    u_list_port.mem    = mem;
    u_vtx_port.mem     = mem;
    heap_cfg           = '0;
    heap_cfg.heap_base = ADDR_W'(HEAP_BASE);
    ctx_part           = '0;
    ctx_cfg            = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c].table_base = ADDR_W'(TABLE_BASE + longint'(c) * TABLE_STEP);
    end
    scan        = '0;
    scan_valid  = 1'b0;
    scan_open   = 1'b1;
    scan_stop   = 1'b0;
    flush_start = 1'b0;
    flush_group = '0;
    flush_prog  = '0;
    render_ctx = '0;
    scenes     = 12;
    if ($value$plusargs("scenes=%d", scenes)) begin
    end

    apply_reset();
    @(posedge clk);
    check(idle, "not idle after reset");

    // Clean scans: final render, partial renders, varied latency and backpressure
    for (int s = 0; s < scenes; s++) begin
      int max_len;
      int unsigned fence;
      max_len                  = (s % 3 == 0) ? 4 : ((s % 3 == 1) ? 40 : 90);
      u_list_port.max_lat      = (s % 2 == 0) ? 200 : 30;
      u_vtx_port.max_lat       = u_list_port.max_lat;
      u_list_port.min_lat      = (s % 2 == 0) ? 150 : 1;
      u_vtx_port.min_lat       = u_list_port.min_lat;
      u_list_port.ar_ready_pct = (s % 4 == 3) ? 30 : 90;
      u_vtx_port.ar_ready_pct  = u_list_port.ar_ready_pct;
      prim_ready_pct           = (s % 4 == 2) ? 20 : 95;
      found_ready_pct          = (s % 5 == 4) ? 10 : 80;
      build_scene(s % NUM_CTX, max_len);
      run_scan(1'b0, 0, ERR_NONE_INJ);
      fence = $urandom_range(400, 150);
      run_scan(1'b1, fence, ERR_NONE_INJ);
      run_scan(1'b1, $urandom_range(20000), ERR_NONE_INJ);
      // Fence equal to a first sequence number and to an entry inside a list
      for (int t = 0; t < tiles_x * tiles_y; t++) begin
        if (tile_match[t] && $urandom_range(2) == 0) begin
          fence = tile_seq[t][$urandom_range(tile_seq[t].size()-1)];
          if ($urandom_range(1) == 0) begin
            fence = tile_first_seq[t];
          end
        end
      end
      run_scan(1'b1, fence, ERR_NONE_INJ);
    end

    // Scans behind the tail flush, in frames of up to four groups
    for (int s = 0; s < 15; s++) begin
      u_list_port.max_lat      = (s % 2 == 0) ? 200 : 30;
      u_vtx_port.max_lat       = u_list_port.max_lat;
      u_list_port.min_lat      = (s % 2 == 0) ? 150 : 1;
      u_vtx_port.min_lat       = u_list_port.min_lat;
      u_list_port.ar_ready_pct = 90;
      u_vtx_port.ar_ready_pct  = 90;
      prim_ready_pct           = 95;
      found_ready_pct          = (s % 3 == 2) ? 20 : 80;
      if (s % 3 == 0) begin
        build_scene(s % NUM_CTX, 6, $urandom_range(40, 1), $urandom_range(6, 1));
      end else begin
        build_scene(s % NUM_CTX, 6);
      end
      run_flush_scan(flush_mode_e'(s % 5));
    end
    check(fs_passes == 15, "flush scans not all run");

    // Error injection in each class, each followed by a clean scan
    for (int s = 0; s < 6; s++) begin
      u_list_port.max_lat = 60;
      u_vtx_port.max_lat  = 60;
      u_list_port.min_lat = 1;
      u_vtx_port.min_lat  = 1;
      build_scene(s % NUM_CTX, 30);
      run_scan(1'b0, 0, inject_e'(1 + s % 3));
      run_scan(1'b0, 0, ERR_NONE_INJ);
    end

    // A chunk error ahead of the tail, whose read is already in flight or
    // back. The tail must be dropped and the tile end right after the error.
    before_tail = 0;
    for (int s = 0; s < 6; s++) begin
      u_list_port.max_lat = (s % 2 == 0) ? 200 : 20;
      u_vtx_port.max_lat  = u_list_port.max_lat;
      u_list_port.min_lat = (s % 2 == 0) ? 150 : 1;
      u_vtx_port.min_lat  = u_list_port.min_lat;
      build_scene(s % NUM_CTX, 90);
      err_before_tail = 1;
      run_scan(1'b0, 0, ERR_CHUNK_INJ);
      err_before_tail = 0;
      before_tail += (exp_err_cls >= 0);
      run_scan(1'b0, 0, ERR_NONE_INJ);
    end
    check(before_tail >= 4, $sformatf("%0d of 6 scenes had an error ahead of a tail", before_tail));

    // A failed tail read, and a tail read that returns after its tile ended
    // on a failed head, each at the clocks around the end of the head chunk
    run_tail_race(1'b0);
    run_tail_race(1'b1);

    // Lists in flight. With every tile holding a list of several chunks and no
    // backpressure, eight chains and their tails are read at once, more than
    // one read per list.
    for (int s = 0; s < 2; s++) begin
      int cycles;
      int items;
      int multi;
      u_list_port.max_lat      = 200;
      u_vtx_port.max_lat       = 200;
      u_list_port.min_lat      = 200;
      u_vtx_port.min_lat       = 200;
      u_list_port.ar_ready_pct = 100;
      u_vtx_port.ar_ready_pct  = 100;
      u_list_port.r_bubble_pct = 0;
      u_vtx_port.r_bubble_pct  = 0;
      prim_ready_pct           = 100;
      found_ready_pct          = 100;
      go_delay_max             = 0;
      // Scenes are drawn until eight tiles hold lists of several chunks
      do begin
        multi = 0;
        build_scene(s % NUM_CTX, 90);
        for (int t = 0; t < tiles_x * tiles_y; t++) begin
          multi += (tile_match[t] && tile_chunk_addr[t].size() > 1);
        end
      end while (multi < 8);
      chunk_reads_peak = 0;
      items            = count_kept(1'b0, 0);
      cycles           = $time;
      run_scan(1'b0, 0, ERR_NONE_INJ);
      cycles = ($time - cycles) / 2;
      $display("tb_list_reader: %0d entries in %0d clocks, %0d chunk reads in flight at most", items,
               cycles, chunk_reads_peak);
      check(chunk_reads_peak > 8, $sformatf("at most %0d chunk reads in flight", chunk_reads_peak));
    end
    u_list_port.r_bubble_pct = 20;
    u_vtx_port.r_bubble_pct  = 20;
    go_delay_max             = 30;

    // Reset in mid-traffic, then a scan in the first clock after reset
    build_scene(0, 40);
    expect_scan(1'b0, 0, ERR_NONE_INJ, -1, 0, -1);
    done_seen = 1'b0;
    scan.ctx       <= '0;
    scan.partial   <= 1'b0;
    scan.fence_seq <= '0;
    scan.epoch     <= epoch;
    scan.first_valid <= 1'b0;
    scan.skip_valid  <= 1'b0;
    render_ctx     <= '0;
    scan_valid     <= 1'b1;
    do begin
      @(posedge clk);
    end while (!scan_ready);
    scan_valid <= 1'b0;
    repeat (150) @(posedge clk);
    check(!idle, "reset test did not catch the scan in flight");
    apply_reset();
    run_scan(1'b0, 0, ERR_NONE_INJ);

    // An error on one beat of a chunk or record read, OKAY on the others
    beat_errors = 0;
    for (int s = 0; s < 8; s++) begin
      u_list_port.max_lat  = 60;
      u_vtx_port.max_lat   = 60;
      u_list_port.min_lat  = 1;
      u_vtx_port.min_lat   = 1;
      u_list_port.err_beat = s % 2;
      u_vtx_port.err_beat  = s % 2;
      u_list_port.err_resp = (s % 4 < 2) ? RESP_DECERR : RESP_SLVERR;
      u_vtx_port.err_resp  = u_list_port.err_resp;
      build_scene(s % NUM_CTX, 30);
      run_scan(1'b0, 0, (s < 4) ? ERR_CHUNK_INJ : ERR_VERTEX_INJ);
      beat_errors += (exp_err_cls >= 0);
      u_list_port.err_beat = -1;
      u_vtx_port.err_beat  = -1;
      run_scan(1'b0, 0, ERR_NONE_INJ);
    end
    check(beat_errors == 8, $sformatf("%0d of 8 scenes had an error on one beat", beat_errors));

    check(u_list_port.rule_errors == 0 && u_vtx_port.rule_errors == 0, "AXI rule violations");
    $display("tb_list_reader: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_list_reader: FAILED");
    end
    $finish;
  end

endmodule
