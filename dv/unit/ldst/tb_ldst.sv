// =============================================================================
// tb_ldst.sv : load, store and resolve unit testbench
// =============================================================================
module tb_ldst;

  import tpz_pkg::*;
  import tb_ldst_ref_pkg::*;

  localparam int BEAT = RT_DATA_W / 8;
  localparam int WATCHDOG = 400000;
  localparam longint RT_REGION = 64'h1_0000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  pass_desc_t                desc;
  partition_t                part;
  logic                      ld_valid;
  logic                      ld_ready;
  tile_job_t                 ld_job;
  logic                      ld_done;
  logic        [ SLOT_W-1:0] ld_done_slot;
  logic                      st_valid;
  logic                      st_ready;
  tile_job_t                 st_job;
  logic                      st_done;
  logic        [ SLOT_W-1:0] st_done_slot;
  logic                      idle;
  logic                      tb_rd_valid;
  tb_rd_t                    tb_rd;
  logic        [SLICE_W-1:0] tb_rd_data;
  logic                      tb_wr_valid;
  tb_wr_t                    tb_wr;
  axi_rt_req_t               axi_req;
  axi_rt_rsp_t               axi_rsp;
  err_report_t               err;
  logic        [        6:0] rd_bytes;
  logic        [        6:0] wr_bytes;

  tpz_ldst dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .desc_i        (desc),
      .part_i        (part),
      .ld_valid_i    (ld_valid),
      .ld_ready_o    (ld_ready),
      .ld_job_i      (ld_job),
      .ld_done_o     (ld_done),
      .ld_done_slot_o(ld_done_slot),
      .st_valid_i    (st_valid),
      .st_ready_o    (st_ready),
      .st_job_i      (st_job),
      .st_done_o     (st_done),
      .st_done_slot_o(st_done_slot),
      .idle_o        (idle),
      .tb_rd_valid_o (tb_rd_valid),
      .tb_rd_o       (tb_rd),
      .tb_rd_data_i  (tb_rd_data),
      .tb_wr_valid_o (tb_wr_valid),
      .tb_wr_o       (tb_wr),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .err_o         (err),
      .rd_bytes_o    (rd_bytes),
      .wr_bytes_o    (wr_bytes)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  bit     verbose;
  int     passed;
  int     failed;
  longint cycle;
  longint deadline;

  // Uniform in [0, n)
  function automatic int rnd(int n);
    int unsigned r;
    int unsigned m;
    r = $urandom;
    m = n;
    return int'(r % m);
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > deadline) begin
      $display("FAIL watchdog at cycle %0d, idle %0b", cycle, idle);
      $display("tb_ldst: %0d passed, %0d failed", passed, failed + 1);
      $error("tb_ldst: watchdog");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Tile buffer model
  // ---------------------------------------------------------------------------
  logic [SLICE_W-1:0] tbuf[NUM_SLICES][SLICE_ROWS];
  logic [SLICE_W-1:0] tbuf_exp[NUM_SLICES][SLICE_ROWS];
  logic [SLICE_W-1:0] rd_pipe[TB_RD_LAT];
  int ld_slot_lo, ld_slot_hi;  // slices the load job may write
  int st_slot_lo, st_slot_hi;  // slices the store job may read
  bit ld_active, st_active;

  always @(posedge clk) begin
    if (tb_wr_valid && $test$plusargs("trace_tb")) begin
      $display("TBW %0d: slice %0d addr %0d data %h mask %h", cycle, tb_wr.slice, tb_wr.addr,
               tb_wr.data, tb_wr.mask);
    end
    if (tb_wr_valid) begin
      tbuf[tb_wr.slice][tb_wr.addr] <= (tbuf[tb_wr.slice][tb_wr.addr] & ~tb_wr.mask)
                                     | (tb_wr.data & tb_wr.mask);
      if (rst_n && (!ld_active || int'(tb_wr.slice) < ld_slot_lo
                    || int'(tb_wr.slice) >= ld_slot_hi)) begin
        failed++;
        $display("FAIL tile-buffer write outside the load slot: slice %0d", tb_wr.slice);
      end
    end
    rd_pipe[0] <= tb_rd_valid ? tbuf[tb_rd.slice][tb_rd.addr] : 'x;
    for (int k = 1; k < TB_RD_LAT; k++) begin
      rd_pipe[k] <= rd_pipe[k-1];
    end
    if (rst_n && tb_rd_valid && (!st_active || int'(tb_rd.slice) < st_slot_lo
                        || int'(tb_rd.slice) >= st_slot_hi)) begin
      failed++;
      $display("FAIL tile-buffer read outside the store slot: slice %0d", tb_rd.slice);
    end
  end

  assign tb_rd_data = rd_pipe[TB_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // AXI memory model
  // ---------------------------------------------------------------------------
  byte       mem                                                  [longint];
  byte       mem_exp                                              [longint];
  int        seed_bg;
  int        lat;
  int        ready_pct;
  int        rvalid_pct;
  bit        b_hold;
  longint    err_rd_addr;  // burst address answered with an error
  longint    err_wr_addr;
  axi_resp_e err_resp;

  typedef struct {
    longint addr;
    int     len;
    longint time_ready;
  } burst_t;

  burst_t ar_q   [$];
  burst_t aw_q   [$];
  burst_t b_q    [$];
  int     r_beat;
  int     w_beat;
  bit ar_ready_q, aw_ready_q, w_ready_q;
  bit r_valid_q;
  bit b_valid_q;
  longint rd_beats, wr_beats;
  longint first_r, last_r, first_w, last_w;
  longint rd_sum, wr_sum;
  int          errors_seen;
  err_report_t last_err;

  function automatic byte bg(longint addr);
    int unsigned h;
    h = 32'(addr) ^ 32'(addr >> 32) ^ seed_bg;
    h = h * 32'h9e37_79b1;
    h = h ^ (h >> 15);
    h = h * 32'h85eb_ca6b;
    return byte'(h >> 13);
  endfunction

  function automatic byte mem_get(longint addr);
    return mem.exists(addr) ? mem[addr] : bg(addr);
  endfunction

  function automatic byte exp_get(longint addr);
    return mem_exp.exists(addr) ? mem_exp[addr] : bg(addr);
  endfunction

  function automatic bit burst_ok(longint addr, int len);
    return (addr % BEAT == 0) && ((addr % 4096) + (len + 1) * BEAT <= 4096);
  endfunction

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready_q;
    axi_rsp.aw_ready = aw_ready_q;
    axi_rsp.w_ready  = w_ready_q && (aw_q.size() > 0);
    axi_rsp.r_valid  = r_valid_q;
    axi_rsp.b_valid  = b_valid_q;
    axi_rsp.r.id     = axi_id(CLS_RT_LOAD, '0);
    axi_rsp.b.id     = axi_id(CLS_RT_STORE, '0);
    if (ar_q.size() > 0) begin
      for (int b = 0; b < BEAT; b++) begin
        axi_rsp.r.data[8*b+:8] = mem_get(ar_q[0].addr + longint'(r_beat * BEAT + b));
      end
      axi_rsp.r.last = (r_beat == ar_q[0].len);
      axi_rsp.r.resp = (ar_q[0].addr == err_rd_addr) ? err_resp : RESP_OKAY;
    end
    if (b_q.size() > 0) begin
      axi_rsp.b.resp = (b_q[0].addr == err_wr_addr) ? err_resp : RESP_OKAY;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      r_beat     <= 0;
      w_beat     <= 0;
      r_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      ar_ready_q <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
    end else begin
      ar_ready_q <= (rnd(100)) < ready_pct;
      aw_ready_q <= (rnd(100)) < ready_pct;
      w_ready_q  <= (rnd(100)) < ready_pct;

      // Read address
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t b;
        b.addr = longint'(axi_req.ar.addr);
        b.len = int'(axi_req.ar.len);
        b.time_ready = cycle + lat;
        check(burst_ok(b.addr, b.len) && axi_req.ar.size == 3'($clog2(BEAT
              )) && axi_req.ar.id == axi_id(CLS_RT_LOAD, '0), "read burst shape");
        ar_q.push_back(b);
      end

      // Read data, held until taken
      if (r_valid_q && axi_req.r_ready) begin
        rd_beats++;
        if (first_r < 0) first_r = cycle;
        last_r = cycle;
        if (r_beat == ar_q[0].len) begin
          void'(ar_q.pop_front());
          r_beat <= 0;
        end else begin
          r_beat <= r_beat + 1;
        end
        r_valid_q <= 1'b0;
        if (ar_q.size() > 0 && ar_q[0].time_ready <= cycle && (rnd(100)) < rvalid_pct) begin
          r_valid_q <= 1'b1;
        end
      end else if (!r_valid_q) begin
        if (ar_q.size() > 0 && ar_q[0].time_ready <= cycle && (rnd(100)) < rvalid_pct) begin
          r_valid_q <= 1'b1;
        end
      end

      // Write address and data
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t b;
        b.addr = longint'(axi_req.aw.addr);
        b.len = int'(axi_req.aw.len);
        b.time_ready = 0;
        check(burst_ok(b.addr, b.len) && axi_req.aw.size == 3'($clog2(BEAT
              )) && axi_req.aw.id == axi_id(CLS_RT_STORE, '0), "write burst shape");
        aw_q.push_back(b);
        if (verbose) $display("AW %h len %0d", b.addr, b.len);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        wr_beats++;
        if (first_w < 0) first_w = cycle;
        last_w = cycle;
        for (int b = 0; b < BEAT; b++) begin
          if (axi_req.w.strb[b]) begin
            mem[aw_q[0].addr+longint'(w_beat*BEAT+b)] = axi_req.w.data[8*b+:8];
          end
        end
        check(axi_req.w.last == (w_beat == aw_q[0].len), "write last");
        if (w_beat == aw_q[0].len) begin
          burst_t b;
          b = aw_q.pop_front();
          b.time_ready = cycle + lat;
          b_q.push_back(b);
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // Write response
      // A response may follow the one before it in the next clock
      if (b_valid_q && axi_req.b_ready) begin
        void'(b_q.pop_front());
        b_valid_q <= !b_hold && b_q.size() > 0 && b_q[0].time_ready <= cycle
                  && (rnd(100) < rvalid_pct);
      end else if (!b_valid_q && !b_hold && b_q.size() > 0 && b_q[0].time_ready <= cycle && (rnd(
              100
          )) < rvalid_pct) begin
        b_valid_q <= 1'b1;
      end
    end
  end

  // Counters and error reports
  always @(posedge clk) begin
    if (rst_n) begin
      rd_sum += longint'(rd_bytes);
      wr_sum += longint'(wr_bytes);
      if (err.valid) begin
        errors_seen++;
        last_err = err;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario configuration
  // ---------------------------------------------------------------------------
  int cfg_w, cfg_h;  // frame
  int tile_w, tile_h;
  int samples;
  int att_rows[NUM_ATT];  // tile-buffer rows of each attachment
  bit att_on  [NUM_ATT];

  function automatic int bytes_per_sample(int att);
    if (att < MAX_TARGETS) begin
      return (desc.rt[att].fmt == FMT_RGBA16F) ? 8 : 4;
    end
    case (desc.ds.fmt)
      DS_D16:  return 2;
      DS_S8:   return 1;
      default: return 4;
    endcase
  endfunction

  function automatic int words_per_sample(int att);
    return (att < MAX_TARGETS && desc.rt[att].fmt == FMT_RGBA16F) ? 2 : 1;
  endfunction

  // Largest tile shape that fits one bank, slices per attachment
  function automatic bit make_partition();
    int shapes_w[5] = '{32, 32, 16, 16, 8};
    int shapes_h[5] = '{32, 16, 16, 8, 8};
    tile_shape_e shape_code[5] = '{TILE_32X32, TILE_32X16, TILE_16X16, TILE_16X8, TILE_8X8};
    int total;
    part = '0;
    samples = 1 << desc.samples_log2;
    for (int k = 0; k < 5; k++) begin
      total = 0;
      for (int a = 0; a < NUM_ATT; a++) begin
        att_on[a] = (a < MAX_TARGETS) ? (a < int'(desc.num_targets) && desc.rt[a].fmt != FMT_NONE)
                                      : (desc.ds.fmt != DS_NONE);
        att_rows[a] = att_on[a] ?
            (shapes_w[k] * shapes_h[k] / LANES) * samples * words_per_sample(a) : 0;
        part.att_base[a] = SLICE_CNT_W'(total);
        part.att_slices[a] = SLICE_CNT_W'((att_rows[a] + SLICE_ROWS - 1) / SLICE_ROWS);
        total += (att_rows[a] + SLICE_ROWS - 1) / SLICE_ROWS;
      end
      if (total <= SLICES_PER_BANK) begin
        tile_w = shapes_w[k];
        tile_h = shapes_h[k];
        part.shape = shape_code[k];
        part.tile_w = 6'(tile_w);
        part.tile_h = 6'(tile_h);
        part.tiles_x = TILE_COORD_W'((cfg_w + tile_w - 1) / tile_w);
        part.tiles_y = TILE_COORD_W'((cfg_h + tile_h - 1) / tile_h);
        part.slot_slices = SLICE_CNT_W'(total);
        part.num_slots = 3'((total * 2 <= SLICES_PER_BANK) ? 4 : 2);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int slot_first(int slot);
    return (slot % 2) * SLICES_PER_BANK + (slot / 2) * int'(part.slot_slices);
  endfunction

  // Random descriptor; targets are shed until a tile shape fits
  task automatic random_desc(int max_w, int max_h);
    desc  = '0;
    cfg_w = 1 + rnd(max_w);
    cfg_h = 1 + rnd(max_h);
    if (rnd(3) == 0) cfg_w = 8 * (1 + rnd(max_w / 8));
    desc.width = FRAME_W'(cfg_w);
    desc.height = FRAME_W'(cfg_h);
    desc.samples_log2 = 2'(rnd(MAX_SAMPLES_LOG + 1));
    desc.num_targets = 4'(rnd(MAX_TARGETS + 1));
    for (int t = 0; t < MAX_TARGETS; t++) begin
      rt_desc_t rt;
      rt = '0;
      rt.fmt = color_fmt_e'(1 + rnd(4));
      rt.base = ADDR_W'(RT_REGION * (t + 1) + 64 * (rnd(64)));
      rt.pitch = 24'(((cfg_w * 8 * 8 + 63) / 64 + rnd(3)) * 64);
      rt.load = load_act_e'(rnd(3));
      rt.store = store_act_e'(rnd(3));
      rt.clear = {$urandom, $urandom};
      rt.resolve_base = ADDR_W'(RT_REGION * (t + 1) + 64'h800_0000 + 64 * (rnd(64)));
      rt.resolve_pitch = 24'(((cfg_w * 8 + 63) / 64 + rnd(3)) * 64);
      desc.rt[t] = rt;
    end
    desc.ds.fmt   = ds_fmt_e'(rnd(5));
    desc.ds.base  = ADDR_W'(RT_REGION * 12 + 64 * (rnd(64)));
    desc.ds.pitch = 24'(((cfg_w * 8 * 4 + 63) / 64 + rnd(3)) * 64);
    desc.ds.depth_load    = load_act_e'(rnd(3));
    desc.ds.stencil_load  = load_act_e'(rnd(3));
    desc.ds.depth_store   = (rnd(2)) ? STORE_STORE : STORE_DONTCARE;
    desc.ds.stencil_store = (rnd(2)) ? STORE_STORE : STORE_DONTCARE;
    desc.ds.clear_stencil = 8'($urandom);
    case (rnd(
        6
    ))
      0: desc.ds.clear_depth = 32'h0;
      1: desc.ds.clear_depth = 32'h3f80_0000;
      2: desc.ds.clear_depth = 32'hbf00_0000;
      3: desc.ds.clear_depth = 32'h7fc0_0001;
      default: desc.ds.clear_depth = f32_of_real(real'(rnd(100000)) / 90000.0);
    endcase
    while (!make_partition()) begin
      desc.num_targets = desc.num_targets - 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference load, store and byte count
  // ---------------------------------------------------------------------------
  longint exp_rd, exp_wr;

  function automatic bit [31:0] tb_word(logic [SLICE_W-1:0] store[NUM_SLICES][SLICE_ROWS],
                                        int slice, int row, int lane);
    return store[slice][row][32*lane+:32];
  endfunction

  function automatic longint sample_addr(longint base, int pitch, int x, int y, int s, int bps);
    return base + longint'(y) * longint'(pitch) + longint'((x * samples + s) * bps);
  endfunction

  task automatic locate(int slot, int att, int px, int py, int s, int e, output int slice,
                        output int row, output int lane);
    int group;
    int index;
    pixel_place(px, py, tile_w, group, lane);
    index = (group * samples + s) * words_per_sample(att) + e;
    slice = slot_first(slot) + int'(part.att_base[att]) + index / SLICE_ROWS;
    row   = index % SLICE_ROWS;
  endtask

  function automatic bit [31:0] region_bits(int att, bit depth, bit stencil);
    if (att < MAX_TARGETS) return (depth || stencil) ? 32'hffff_ffff : 32'h0;
    case (desc.ds.fmt)
      DS_D24S8: return (depth ? 32'h00ff_ffff : 0) | (stencil ? 32'hff00_0000 : 0);
      DS_S8:    return stencil ? 32'hffff_ffff : 0;
      default:  return depth ? 32'hffff_ffff : 0;
    endcase
  endfunction

  task automatic ref_load(tile_job_t job);
    int x0, y0, slot;
    slot = int'(job.slot);
    x0   = int'(job.tile_x) * tile_w;
    y0   = int'(job.tile_y) * tile_h;
    for (int a = 0; a < NUM_ATT; a++) begin
      load_act_e dact, sact;
      bit [31:0] clear_mask, load_mask;
      bit [31:0] clear_word[2];
      int bps;
      if (!att_on[a]) continue;
      if (a < MAX_TARGETS) begin
        dact = job.reload ? LOAD_LOAD : desc.rt[a].load;
        sact = dact;
        clear_word[0] = desc.rt[a].clear[31:0];
        clear_word[1] = desc.rt[a].clear[63:32];
      end else begin
        dact = job.reload ? LOAD_LOAD : desc.ds.depth_load;
        sact = job.reload ? LOAD_LOAD : desc.ds.stencil_load;
        case (desc.ds.fmt)
          DS_D16:  clear_word[0] = depth_code(desc.ds.clear_depth, 16);
          DS_D24S8: begin
            clear_word[0] = depth_code(desc.ds.clear_depth, 24);
            clear_word[0][31:24] = desc.ds.clear_stencil;
          end
          DS_D32F: clear_word[0] = desc.ds.clear_depth;
          default: clear_word[0] = {24'h0, desc.ds.clear_stencil};
        endcase
        clear_word[1] = 0;
      end
      clear_mask = region_bits(a, dact == LOAD_CLEAR, sact == LOAD_CLEAR);
      load_mask = region_bits(a, dact == LOAD_LOAD, sact == LOAD_LOAD);
      bps = bytes_per_sample(a);

      // Clear every row of the attachment, all lanes
      if (clear_mask != 0) begin
        for (int r = 0; r < att_rows[a]; r++) begin
          int slice;
          slice = slot_first(slot) + int'(part.att_base[a]) + r / SLICE_ROWS;
          for (int l = 0; l < LANES; l++) begin
            bit [31:0] old;
            old = tbuf_exp[slice][r%SLICE_ROWS][32*l+:32];
            tbuf_exp[slice][r % SLICE_ROWS][32*l +: 32] =
              (old & ~clear_mask) | (clear_word[r % words_per_sample(a)] & clear_mask);
          end
        end
      end

      // Load in-frame samples
      if (load_mask != 0) begin
        for (int py = 0; py < tile_h; py++) begin
          for (int px = 0; px < tile_w; px++) begin
            if (x0 + px >= cfg_w || y0 + py >= cfg_h) continue;
            for (int s = 0; s < samples; s++) begin
              for (int e = 0; e < words_per_sample(a); e++) begin
                int slice, row, lane;
                bit [31:0] word, old;
                longint addr;
                locate(slot, a, px, py, s, e, slice, row, lane);
                addr = sample_addr(
                    a < MAX_TARGETS ? longint'(desc.rt[a].base) : longint'(desc.ds.base),
                    a < MAX_TARGETS ? int'(desc.rt[a].pitch) : int'(desc.ds.pitch),
                    x0 + px,
                    y0 + py,
                    s,
                    bps
                ) + longint'(4 * e);
                word = 0;
                for (int b = 0; b < ((bps > 4) ? 4 : bps); b++) begin
                  word[8*b+:8] = mem_get(addr + b);
                end
                old = tbuf_exp[slice][row][32*lane+:32];
                tbuf_exp[slice][row][32*lane+:32] = (old & ~load_mask) | (word & load_mask);
              end
            end
            exp_rd += longint'(samples * bps);
          end
        end
      end
    end
  endtask

  task automatic ref_store(tile_job_t job);
    int x0, y0, slot;
    slot = int'(job.slot);
    x0   = int'(job.tile_x) * tile_w;
    y0   = int'(job.tile_y) * tile_h;
    for (int a = 0; a < NUM_ATT; a++) begin
      bit store_depth, store_stencil, resolve;
      bit [3:0] strobe;
      int bps;
      if (!att_on[a]) continue;
      bps = bytes_per_sample(a);
      if (a < MAX_TARGETS) begin
        store_depth   = job.partial || desc.rt[a].store != STORE_DONTCARE;
        store_stencil = store_depth;
        resolve       = !job.partial && desc.rt[a].store == STORE_RESOLVE;
        strobe        = 4'hf;
      end else begin
        store_depth   = job.partial || desc.ds.depth_store == STORE_STORE;
        store_stencil = job.partial || desc.ds.stencil_store == STORE_STORE;
        resolve       = 1'b0;
        strobe        = 4'hf;
        if (desc.ds.fmt == DS_D24S8) strobe = {store_stencil, {3{store_depth}}};
        if (desc.ds.fmt == DS_D16 || desc.ds.fmt == DS_D32F) store_stencil = store_depth;
        if (desc.ds.fmt == DS_S8) store_depth = store_stencil;
      end
      if (!store_depth && !store_stencil) continue;
      for (int py = 0; py < tile_h; py++) begin
        for (int px = 0; px < tile_w; px++) begin
          if (x0 + px >= cfg_w || y0 + py >= cfg_h) continue;
          if (resolve) begin
            for (int e = 0; e < words_per_sample(a); e++) begin
              bit [31:0] smp[8];
              bit [31:0] word;
              longint addr;
              for (int s = 0; s < samples; s++) begin
                int slice, row, lane;
                locate(slot, a, px, py, s, e, slice, row, lane);
                smp[s] = tb_word(tbuf_exp, slice, row, lane);
              end
              word = resolve_word(smp, samples, desc.rt[a].fmt);
              addr = longint'(desc.rt[a].resolve_base) + longint'(y0 + py) * longint'(desc.rt[a].resolve_pitch)
                   + longint'((x0 + px) * bps + 4 * e);
              for (int b = 0; b < 4; b++) begin
                mem_exp[addr+b] = word[8*b+:8];
              end
            end
            exp_wr += longint'(bps);
          end else begin
            for (int s = 0; s < samples; s++) begin
              for (int e = 0; e < words_per_sample(a); e++) begin
                int slice, row, lane;
                bit [31:0] word;
                longint addr;
                locate(slot, a, px, py, s, e, slice, row, lane);
                word = tb_word(tbuf_exp, slice, row, lane);
                addr = sample_addr(
                    a < MAX_TARGETS ? longint'(desc.rt[a].base) : longint'(desc.ds.base),
                    a < MAX_TARGETS ? int'(desc.rt[a].pitch) : int'(desc.ds.pitch),
                    x0 + px,
                    y0 + py,
                    s,
                    bps
                ) + longint'(4 * e);
                for (int b = 0; b < ((bps > 4) ? 4 : bps); b++) begin
                  if (bps < 4 || strobe[b]) begin
                    mem_exp[addr+b] = word[8*b+:8];
                    exp_wr++;
                  end
                end
              end
            end
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Job driving and comparison
  // ---------------------------------------------------------------------------
  int ld_dones, st_dones;
  int ld_done_slot_seen, st_done_slot_seen;

  always @(posedge clk) begin
    if (rst_n && ld_done) begin
      ld_dones++;
      ld_done_slot_seen = int'(ld_done_slot);
    end
    if (rst_n && st_done) begin
      st_dones++;
      st_done_slot_seen = int'(st_done_slot);
    end
  end

  task automatic fill_tb_random();
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int r = 0; r < SLICE_ROWS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          tbuf[s][r][32*l+:32] = $urandom;
        end
        tbuf_exp[s][r] = tbuf[s][r];
      end
    end
  endtask

  // Resolve inputs must be finite: RGBA16F and R32F samples are replaced by
  // normal values before a resolve
  task automatic tame_float_targets(int slot);
    for (int a = 0; a < MAX_TARGETS; a++) begin
      if (!att_on[a]) continue;
      if (desc.rt[a].fmt != FMT_RGBA16F && desc.rt[a].fmt != FMT_R32F) continue;
      for (int r = 0; r < att_rows[a]; r++) begin
        int slice;
        slice = slot_first(slot) + int'(part.att_base[a]) + r / SLICE_ROWS;
        for (int l = 0; l < LANES; l++) begin
          bit [31:0] w;
          if (desc.rt[a].fmt == FMT_R32F) begin
            w = {1'($urandom), 8'(100 + rnd(50)), 23'($urandom)};
          end else begin
            w = {
              1'($urandom),
              5'(1 + rnd(29)),
              10'($urandom),
              1'($urandom),
              5'(1 + rnd(29)),
              10'($urandom)
            };
          end
          tbuf[slice][r%SLICE_ROWS][32*l+:32] = w;
          tbuf_exp[slice][r%SLICE_ROWS][32*l+:32] = w;
        end
      end
    end
  endtask

  task automatic compare_tb(string name);
    int bad;
    bad = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int r = 0; r < SLICE_ROWS; r++) begin
        if (tbuf[s][r] !== tbuf_exp[s][r]) begin
          if (bad < 4)
            $display(
                "  tile buffer slice %0d row %0d: got %h want %h", s, r, tbuf[s][r], tbuf_exp[s][r]
            );
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf("%s tile buffer (%0d rows differ)", name, bad));
  endtask

  task automatic compare_mem(string name);
    int bad;
    bad = 0;
    foreach (mem[a]) begin
      if (mem[a] !== exp_get(a)) begin
        if (bad < 4) $display("  memory %h: got %h want %h", a, mem[a], exp_get(a));
        bad++;
      end
    end
    foreach (mem_exp[a]) begin
      if (mem_get(a) !== mem_exp[a]) begin
        if (bad < 4) $display("  memory %h: got %h want %h (unwritten)", a, mem_get(a), mem_exp[a]);
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s memory image (%0d bytes differ)", name, bad));
  endtask

  task automatic wait_idle();
    while (!(idle && ld_valid == 0 && st_valid == 0)) @(posedge clk);
    repeat (3) @(posedge clk);
    check(idle === 1'b1, "idle holds after the jobs");
  endtask

  // Ready is sampled at the falling edge, before the clock edge that
  // completes the transfer
  task automatic send_load(tile_job_t j);
    bit taken;
    ld_valid = 1'b1;
    ld_job   = j;
    taken    = 1'b0;
    while (!taken) begin
      taken = ld_ready;
      @(negedge clk);
    end
    ld_valid = 1'b0;
  endtask

  task automatic send_store(tile_job_t j);
    bit taken;
    st_valid = 1'b1;
    st_job   = j;
    taken    = 1'b0;
    while (!taken) begin
      taken = st_ready;
      @(negedge clk);
    end
    st_valid = 1'b0;
  endtask

  task automatic run_jobs(bit do_load, tile_job_t lj, bit do_store, tile_job_t sj, string name);
    int ld_before, st_before;
    if (verbose) $display("run %s: load %0b %p store %0b %p", name, do_load, lj, do_store, sj);
    ld_before  = ld_dones;
    st_before  = st_dones;
    ld_slot_lo = slot_first(int'(lj.slot));
    ld_slot_hi = ld_slot_lo + int'(part.slot_slices);
    st_slot_lo = slot_first(int'(sj.slot));
    st_slot_hi = st_slot_lo + int'(part.slot_slices);
    ld_active  = do_load;
    st_active  = do_store;
    if (do_store) ref_store(sj);
    if (do_load) ref_load(lj);
    @(negedge clk);
    fork
      begin
        if (do_load) send_load(lj);
      end
      begin
        if (do_store) send_store(sj);
      end
    join
    wait_idle();
    check(ld_dones == ld_before + int'(do_load), $sformatf("%s ld_done count", name));
    check(st_dones == st_before + int'(do_store), $sformatf("%s st_done count", name));
    if (do_load) check(ld_done_slot_seen == int'(lj.slot), $sformatf("%s ld_done slot", name));
    if (do_store) check(st_done_slot_seen == int'(sj.slot), $sformatf("%s st_done slot", name));
    ld_active = 1'b0;
    st_active = 1'b0;
  endtask

  task automatic start_scenario();
    mem.delete();
    mem_exp.delete();
    seed_bg = $urandom;
    exp_rd  = 0;
    exp_wr  = 0;
    rd_sum  = 0;
    wr_sum  = 0;
    fill_tb_random();
    deadline = cycle + WATCHDOG;
  endtask

  task automatic finish_scenario(string name);
    compare_tb(name);
    compare_mem(name);
    check(rd_sum == exp_rd, $sformatf("%s read bytes %0d, expected %0d", name, rd_sum, exp_rd));
    check(wr_sum == exp_wr, $sformatf("%s written bytes %0d, expected %0d", name, wr_sum, exp_wr));
  endtask

  function automatic tile_job_t random_job(int slot);
    tile_job_t j;
    int tiles_x, tiles_y;
    j = '0;
    tiles_x = (cfg_w + tile_w - 1) / tile_w;
    tiles_y = (cfg_h + tile_h - 1) / tile_h;
    j.slot = SLOT_W'(slot);
    j.ctx = CTX_W'($urandom);
    // Edge tiles are chosen half of the time
    j.tile_x = TILE_COORD_W'((rnd(2)) ? tiles_x - 1 : rnd(tiles_x));
    j.tile_y = TILE_COORD_W'((rnd(2)) ? tiles_y - 1 : rnd(tiles_y));
    j.reload = (rnd(4) == 0);
    j.partial = (rnd(4) == 0);
    return j;
  endfunction

  function automatic int random_slot();
    return (part.num_slots == 4) ? int'(rnd(4)) : int'(rnd(2));
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic scenario_random(int index);
    tile_job_t lj, sj;
    int ls, ss;
    string name;
    random_desc(100, 70);
    start_scenario();
    ls = random_slot();
    ss = random_slot();
    while (ss == ls && part.num_slots > 1) ss = random_slot();
    lj = random_job(ls);
    sj = random_job(ss);
    while (sj.tile_x == lj.tile_x && sj.tile_y == lj.tile_y && (cfg_w > tile_w || cfg_h > tile_h)) begin
      sj = random_job(ss);
    end
    tame_float_targets(ss);
    name = $sformatf(
        "random %0d (%0dx%0d, %0dx, %0d targets, ds %0d, tile %0dx%0d)",
        index,
        cfg_w,
        cfg_h,
        samples,
        desc.num_targets,
        desc.ds.fmt,
        tile_w,
        tile_h
    );
    // A load and a store run together only on different tiles, as the
    // sequencer issues them; a one-tile frame runs them in turn
    case (index % 3)
      0: begin
        if (sj.tile_x != lj.tile_x || sj.tile_y != lj.tile_y) begin
          run_jobs(1'b1, lj, 1'b1, sj, name);
        end else begin
          run_jobs(1'b0, lj, 1'b1, sj, name);
          run_jobs(1'b1, lj, 1'b0, sj, name);
        end
      end
      1: begin
        run_jobs(1'b1, lj, 1'b0, sj, name);
        sj = lj;
        tame_float_targets(int'(sj.slot));
        run_jobs(1'b0, lj, 1'b1, sj, name);
      end
      default: run_jobs(1'b0, lj, 1'b1, sj, name);
    endcase
    finish_scenario(name);
  endtask

  // Every colour format and sample count through load and store, and resolve
  task automatic scenario_formats();
    int only_f, only_sl;
    if (!$value$plusargs("only_fmt=%d", only_f)) only_f = 0;
    if (!$value$plusargs("only_sl=%d", only_sl)) only_sl = -1;
    for (int f = 1; f <= 4; f++) begin
      for (int sl = 0; sl <= int'(MAX_SAMPLES_LOG); sl++) begin
        if (only_f != 0 && f != only_f) continue;
        if (only_sl >= 0 && sl != only_sl) continue;
        for (int mode = 0; mode < 2; mode++) begin
          tile_job_t j;
          string name;
          random_desc(70, 50);
          desc.num_targets = 1;
          desc.ds.fmt = DS_NONE;
          desc.samples_log2 = 2'(sl);
          desc.rt[0].fmt = color_fmt_e'(f);
          desc.rt[0].load = LOAD_LOAD;
          desc.rt[0].store = mode ? STORE_RESOLVE : STORE_STORE;
          void'(make_partition());
          start_scenario();
          j = random_job(0);
          j.reload = 1'b0;
          j.partial = 1'b0;
          name = $sformatf("format %0d, %0dx, %s", f, samples, mode ? "resolve" : "store");
          run_jobs(1'b1, j, 1'b0, j, name);
          tame_float_targets(0);
          run_jobs(1'b0, j, 1'b1, j, name);
          finish_scenario(name);
        end
      end
    end
  endtask

  // Depth and stencil formats with split actions
  task automatic scenario_depth();
    for (int f = 1; f <= 4; f++) begin
      for (int mode = 0; mode < 4; mode++) begin
        tile_job_t j;
        string name;
        random_desc(60, 60);
        desc.num_targets = 0;
        desc.ds.fmt = ds_fmt_e'(f);
        desc.ds.depth_load    = (mode == 0) ? LOAD_LOAD : (mode == 1) ? LOAD_CLEAR : LOAD_DONTCARE;
        desc.ds.stencil_load  = (mode == 0) ? LOAD_CLEAR : LOAD_LOAD;
        desc.ds.depth_store   = (mode == 1) ? STORE_STORE : STORE_DONTCARE;
        desc.ds.stencil_store = (mode == 1) ? STORE_DONTCARE : STORE_STORE;
        void'(make_partition());
        start_scenario();
        j = random_job(1);
        j.reload = (mode == 3);
        j.partial = 1'b0;
        name = $sformatf("depth format %0d, mode %0d", f, mode);
        run_jobs(1'b1, j, 1'b0, j, name);
        run_jobs(1'b0, j, 1'b1, j, name);
        finish_scenario(name);
      end
    end
  endtask

  // One-pixel frame
  task automatic scenario_tiny();
    tile_job_t j;
    for (int k = 0; k < 4; k++) begin
      random_desc(1, 1);
      start_scenario();
      j = random_job(random_slot());
      tame_float_targets(int'(j.slot));
      run_jobs(1'b1, j, 1'b0, j, "1x1 frame load");
      tame_float_targets(int'(j.slot));
      run_jobs(1'b0, j, 1'b1, j, "1x1 frame store");
      finish_scenario($sformatf("1x1 frame %0d", k));
    end
  endtask

  // Single-target RGBA8 1x 32x32 tiles for the rate figures
  task automatic rate_desc(load_act_e act);
    desc = '0;
    cfg_w = 256;
    cfg_h = 64;
    desc.width = FRAME_W'(cfg_w);
    desc.height = FRAME_W'(cfg_h);
    desc.num_targets = 1;
    desc.rt[0].fmt = FMT_RGBA8;
    desc.rt[0].base = ADDR_W'(RT_REGION);
    desc.rt[0].pitch = 24'(cfg_w * 4);
    desc.rt[0].load = act;
    desc.rt[0].store = STORE_STORE;
    void'(make_partition());
  endtask

  // Three store jobs with their write responses held, the middle one with no
  // burst. A reload of the first tile waits for its record, a reload of
  // another tile does not, and every record leaves once the responses return
  // back to back.
  task automatic scenario_records();
    tile_job_t job[3];
    tile_job_t other;
    tile_job_t again;
    int done_count;
    bit taken;
    // Four rows per tile, so the held bursts stay below the write limit
    rate_desc(LOAD_DONTCARE);
    cfg_h = 4;
    desc.height = FRAME_W'(cfg_h);
    start_scenario();
    rvalid_pct = 100;
    b_hold = 1'b1;
    st_active = 1'b1;
    st_slot_lo = 0;
    st_slot_hi = NUM_SLICES;
    for (int k = 0; k < 3; k++) begin
      job[k] = '0;
      job[k].slot = SLOT_W'(k % 2);
      job[k].tile_x = TILE_COORD_W'(k);
      desc.rt[0].store = (k == 1) ? STORE_DONTCARE : STORE_STORE;
      ref_store(job[k]);
      done_count = st_dones;
      @(negedge clk);
      send_store(job[k]);
      while (st_dones == done_count) @(negedge clk);
    end
    st_active = 1'b0;
    desc.rt[0].store = STORE_STORE;
    repeat (20) @(negedge clk);
    check(idle === 1'b0, "records held while their write responses are held");

    // A reload of a tile with no record is taken
    other = '0;
    other.slot = 2'd1;
    other.tile_x = TILE_COORD_W'(5);
    other.reload = 1'b1;
    ref_load(other);
    ld_active  = 1'b1;
    ld_slot_lo = slot_first(1);
    ld_slot_hi = ld_slot_lo + int'(part.slot_slices);
    done_count = ld_dones;
    send_load(other);
    while (ld_dones == done_count) @(negedge clk);

    // A reload of the first stored tile waits for its record
    again = job[0];
    again.slot = 2'd1;
    again.reload = 1'b1;
    ref_load(again);
    done_count = ld_dones;
    ld_valid = 1'b1;
    ld_job = again;
    taken = 1'b0;
    for (int k = 0; k < 40; k++) begin
      @(negedge clk);
      taken |= ld_ready;
    end
    check(!taken && ld_dones == done_count, "reload held by the store record of its tile");
    b_hold = 1'b0;
    while (!ld_ready) @(negedge clk);
    @(negedge clk);
    ld_valid = 1'b0;
    wait_idle();
    ld_active = 1'b0;
    rvalid_pct = 80;
    finish_scenario("store records");
  endtask

  task automatic scenario_rates();
    tile_job_t j;
    real rate;
    int saved_lat, saved_ready, saved_rvalid;
    saved_lat = lat;
    saved_ready = ready_pct;
    saved_rvalid = rvalid_pct;
    lat = 200;
    ready_pct = 100;
    rvalid_pct = 100;

    // Store: one tile, then four back to back
    for (int n = 1; n <= 4; n += 3) begin
      rate_desc(LOAD_DONTCARE);
      start_scenario();
      first_w  = -1;
      wr_beats = 0;
      for (int k = 0; k < n; k++) begin
        j = '0;
        j.slot = SLOT_W'(k % 2);
        j.tile_x = TILE_COORD_W'(k);
        ref_store(j);
        st_active  = 1'b1;
        st_slot_lo = 0;
        st_slot_hi = NUM_SLICES;
        @(negedge clk);
        send_store(j);
      end
      wait_idle();
      st_active = 1'b0;
      rate = real'(wr_beats) / real'(last_w - first_w + 1);
      $display(
          "RATE store %0d tile(s) 32x32 RGBA8 1x: %0d beats in %0d clocks, %0.3f beats per clock",
          n, wr_beats, last_w - first_w + 1, rate);
      if (n == 1)
        check(wr_beats == 4096 / BEAT && last_w - first_w + 1 == wr_beats,
              "store of one 32x32 RGBA8 tile at one beat per clock");
      finish_scenario("store rate");
    end

    // Load: four tiles back to back at 200 clocks of latency
    rate_desc(LOAD_LOAD);
    start_scenario();
    first_r  = -1;
    rd_beats = 0;
    for (int k = 0; k < 4; k++) begin
      j = '0;
      j.slot = SLOT_W'(k % 2);
      j.tile_x = TILE_COORD_W'(k);
      ref_load(j);
      ld_active  = 1'b1;
      ld_slot_lo = 0;
      ld_slot_hi = NUM_SLICES;
      @(negedge clk);
      send_load(j);
    end
    wait_idle();
    ld_active = 1'b0;
    rate = real'(rd_beats) / real'(last_r - first_r + 1);
    $display(
        "RATE load 4 tiles 32x32 RGBA8 1x, latency 200: %0d beats in %0d clocks, %0.3f beats per clock",
        rd_beats, last_r - first_r + 1, rate);
    check(rate >= 1.0, "load at one beat per clock with 200 clocks of latency");
    finish_scenario("load rate");

    // Resolve of one 32x16 RGBA8 4x tile, figure only
    rate_desc(LOAD_DONTCARE);
    desc.samples_log2 = 2'd2;
    desc.rt[0].store = STORE_RESOLVE;
    desc.rt[0].resolve_base = ADDR_W'(RT_REGION * 2);
    desc.rt[0].resolve_pitch = 24'(cfg_w * 4);
    void'(make_partition());
    start_scenario();
    j = '0;
    begin
      longint start;
      ref_store(j);
      st_active  = 1'b1;
      st_slot_lo = 0;
      st_slot_hi = NUM_SLICES;
      @(negedge clk);
      start = cycle;
      send_store(j);
      wait_idle();
      st_active = 1'b0;
      $display(
          "RATE resolve one %0dx%0d RGBA8 4x tile: %0d clocks from job to idle, %0.2f clocks per pixel",
          tile_w, tile_h, cycle - start, real'(cycle - start) / real'(tile_w * tile_h));
    end
    finish_scenario("resolve rate");

    lat = saved_lat;
    ready_pct = saved_ready;
    rvalid_pct = saved_rvalid;
  endtask

  // Bus errors on one read burst and one write burst
  task automatic scenario_errors();
    tile_job_t j;
    rate_desc(LOAD_LOAD);
    start_scenario();
    j = '0;
    j.ctx = 1'b1;
    j.tile_x = 2;
    j.tile_y = 1;
    err_resp = RESP_SLVERR;
    err_rd_addr = longint'(desc.rt[0].base) + 37 * longint'(desc.rt[0].pitch) + 2 * 32 * 4;
    err_wr_addr = -1;
    errors_seen = 0;
    run_jobs(1'b1, j, 1'b0, j, "read error");
    check(
        errors_seen == 1 && last_err.cls == CLS_RT_LOAD && last_err.resp == RESP_SLVERR
          && longint'(last_err.addr) == err_rd_addr && last_err.ctx == 1'b1
          && last_err.code == ERR_BUS,
        "read error report");
    err_resp = RESP_DECERR;
    err_rd_addr = -1;
    err_wr_addr = longint'(desc.rt[0].base) + 40 * longint'(desc.rt[0].pitch) + 2 * 32 * 4;
    errors_seen = 0;
    j.ctx = 1'b0;
    run_jobs(1'b0, j, 1'b1, j, "write error");
    check(
        errors_seen == 1 && last_err.cls == CLS_RT_STORE && last_err.resp == RESP_DECERR
          && longint'(last_err.addr) == err_wr_addr && last_err.ctx == 1'b0,
        "write error report");
    err_wr_addr = -1;
    finish_scenario("bus errors");
  endtask

  // Reset in mid-traffic, then a job in the first clock after reset
  task automatic scenario_reset();
    tile_job_t j;
    rate_desc(LOAD_LOAD);
    start_scenario();
    j = '0;
    j.tile_x = 1;
    ld_active = 1'b1;
    st_active = 1'b1;
    ld_slot_lo = 0;
    ld_slot_hi = NUM_SLICES;
    st_slot_lo = 0;
    st_slot_hi = NUM_SLICES;
    @(negedge clk);
    fork
      send_load(j);
      send_store(j);
    join
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(
        ld_ready === 1'b0 && st_ready === 1'b0 && axi_req.b_ready === 1'b0
          && axi_req.r_ready === 1'b0,
        "ready outputs low in reset");
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check(ld_ready === 1'b0 && st_ready === 1'b0,
          "ready outputs low in the first clock after reset");
    check(idle === 1'b1, "idle after reset");

    // Fresh contents, and a store and load presented right away
    start_scenario();
    j.tile_x = 3;
    j.slot   = 0;
    ref_store(j);
    j.slot   = 1;
    j.tile_x = 4;
    ref_load(j);
    ld_slot_lo = slot_first(1);
    ld_slot_hi = ld_slot_lo + int'(part.slot_slices);
    st_slot_lo = slot_first(0);
    st_slot_hi = st_slot_lo + int'(part.slot_slices);
    begin
      tile_job_t sj;
      sj = j;
      sj.slot = 0;
      sj.tile_x = 3;
      fork
        send_load(j);
        send_store(sj);
      join
    end
    wait_idle();
    ld_active = 1'b0;
    st_active = 1'b0;
    finish_scenario("reset and restart");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int count;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("count=%d", count)) count = 30;
    verbose = $test$plusargs("verbose");
    passed = 0;
    failed = 0;
    cycle = 0;
    deadline = WATCHDOG;
    lat = 20;
    ready_pct = 70;
    rvalid_pct = 80;
    b_hold = 1'b0;
    err_rd_addr = -1;
    err_wr_addr = -1;
    err_resp = RESP_SLVERR;
    ld_active = 1'b0;
    st_active = 1'b0;
    ld_valid = 1'b0;
    st_valid = 1'b0;
    ld_job = '0;
    st_job = '0;
    desc = '0;
    part = '0;
    first_r = -1;
    first_w = -1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    check(ld_ready === 1'b0 && st_ready === 1'b0, "ready outputs low in reset");
    rst_n = 1'b1;
    @(posedge clk);
    check(idle === 1'b1, "idle out of reset");

    if (!$test$plusargs("skip_formats")) scenario_formats();
    if ($test$plusargs("formats_only")) count = 0;
    if (count > 0) begin
      scenario_depth();
      scenario_tiny();
    end
    for (int k = 0; k < count; k++) begin
      lat = 1 + rnd(60);
      ready_pct = 40 + rnd(61);
      rvalid_pct = 40 + rnd(61);
      scenario_random(k);
    end
    lat = 20;
    ready_pct = 70;
    scenario_errors();
    scenario_records();
    scenario_reset();
    scenario_rates();

    $display("tb_ldst: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_ldst: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
