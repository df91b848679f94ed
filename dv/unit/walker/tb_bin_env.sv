// =============================================================================
// tb_bin_env.sv : setup and walker harness, drivers and checkers
// =============================================================================
`timescale 1ns / 1ps

module tb_bin_env #(
    parameter bit    WITH_WALKER = 1'b1,
    parameter string NAME        = "tb_walker"
);

  import tpz_pkg::*;
  import tpz_bin_pkg::*;
  import tb_bin_model_pkg::*;

  localparam int unsigned WATCHDOG = 6_000_000;
  localparam int unsigned STALL_LIMIT = 400_000;
  localparam int unsigned REPLAY_DEPTH = 256;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                      clk;
  logic                      rst_n;
  logic                      tri_valid;
  logic                      tri_ready;
  tri_beat_t                 tri_beat;
  pass_desc_t  [NUM_CTX-1:0] ctx_desc;
  partition_t  [NUM_CTX-1:0] ctx_part;
  logic        [  CTX_W-1:0] bin_ctx;
  logic                      bin_enable;
  logic                      fence;
  logic                      replay;
  logic                      abort;
  logic                      eop_accepted;
  logic                      drained;
  logic                      oldest_valid;
  logic                      oldest_eop;
  logic        [  SEQ_W-1:0] oldest_seq;
  logic        [ ADDR_W-1:0] oldest_attr;
  logic                      last_valid;
  logic        [  SEQ_W-1:0] last_seq;
  logic        [ ADDR_W-1:0] last_attr;
  logic                      commit;
  logic                      prim_valid;
  logic                      prim_ready;
  setup_prim_t               prim;
  logic                      tri_accepted;
  logic                      entry_valid;
  logic                      entry_ready;
  bin_entry_t                entry;
  logic                      tb_prim_ready;

  tpz_setup u_setup (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tri_valid_i        (tri_valid),
      .tri_ready_o        (tri_ready),
      .tri_i              (tri_beat),
      .ctx_desc_i         (ctx_desc),
      .ctx_part_i         (ctx_part),
      .bin_ctx_i          (bin_ctx),
      .bin_enable_i       (bin_enable),
      .fence_i            (fence),
      .replay_i           (replay),
      .bin_drop_i         (abort),
      .eop_accepted_o     (eop_accepted),
      .drained_o          (drained),
      .oldest_valid_o     (oldest_valid),
      .oldest_eop_o       (oldest_eop),
      .oldest_seq_o       (oldest_seq),
      .oldest_attr_o      (oldest_attr),
      .last_commit_valid_o(last_valid),
      .last_commit_seq_o  (last_seq),
      .last_commit_attr_o (last_attr),
      .commit_i           (commit),
      .prim_valid_o       (prim_valid),
      .prim_ready_i       (prim_ready),
      .prim_o             (prim),
      .tri_accepted_o     (tri_accepted)
  );

  if (WITH_WALKER) begin : g_walker
    tpz_walker u_walker (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .ctx_part_i   (ctx_part),
        .flush_i      (fence),
        .prim_valid_i (prim_valid),
        .prim_ready_o (prim_ready),
        .prim_i       (prim),
        .entry_valid_o(entry_valid),
        .entry_ready_i(entry_ready),
        .entry_o      (entry)
    );
  end else begin : g_no_walker
    assign prim_ready  = tb_prim_ready;
    assign entry_valid = 1'b0;
    assign entry       = '0;
  end

  // ===========================================================================
  // Clock, counters and results
  // ===========================================================================
  int unsigned passed;
  int unsigned failed;
  longint      cycle;
  longint      last_progress;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG || (cycle - last_progress) > STALL_LIMIT) begin
      $display("%s: %0d passed, %0d failed", NAME, passed, failed + 1);
      $display("%s: stalled with %0d beats, %0d committed, %0d at setup, %0d at the walker", NAME,
               expected.size(), commit_ptr, prim_ptr, entry_ptr);
      $display("%s: tri_valid %0d tri_ready %0d prim_valid %0d prim_ready %0d entry_valid %0d",
               NAME, tri_valid, tri_ready, prim_valid, prim_ready, entry_valid);
      $error("%s: watchdog expired at cycle %0d", NAME, cycle);
      $finish;
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) begin
        $display("%s: FAIL at cycle %0d: %s", NAME, cycle, what);
      end
    end
  endfunction

  // ===========================================================================
  // Pass settings
  // ===========================================================================
  bin_cfg_t cfg[NUM_CTX];

  task automatic set_cfg(int ctx, bin_cfg_t c);
    pass_desc_t d;
    partition_t p;
    d             = '0;
    d.width       = FRAME_W'(c.width);
    d.height      = FRAME_W'(c.height);
    d.cull        = c.cull;
    d.scissor_en  = c.scissor_en;
    d.scissor_x0  = FRAME_W'(c.sx0);
    d.scissor_x1  = FRAME_W'(c.sx1);
    d.scissor_y0  = FRAME_W'(c.sy0);
    d.scissor_y1  = FRAME_W'(c.sy1);
    p             = '0;
    p.shape       = c.shape;
    p.tile_w      = 6'(shape_w(c.shape));
    p.tile_h      = 6'(shape_h(c.shape));
    p.tiles_x     = (TILE_COORD_W + 1)'(unsigned'(tiles_across(c)));
    p.tiles_y     = (TILE_COORD_W + 1)'(unsigned'(tiles_down(c)));
    ctx_desc[ctx] = d;
    ctx_part[ctx] = p;
    cfg[ctx]      = c;
  endtask

  // ===========================================================================
  // Model state
  // ===========================================================================
  bin_prim_t expected           [$];
  int        commit_ptr;
  int        prim_ptr;
  int        entry_ptr;
  bit        model_last_valid;
  int        model_last_seq;
  longint    model_last_attr;
  int        collected          [$];
  bit        seen_tiles         [int];
  bit        collect_eop;
  longint    commit_due         [$];
  int        commit_delay_max;
  bit        hold_commits;
  bit        hold_marker;
  int        ready_percent;
  bit        abort_active;
  int        dropped;
  int        accepted_triangles;
  int        tri_accepted_count;
  int        sent_before_reset;

  function automatic void model_reset();
    expected.delete();
    commit_ptr       = 0;
    prim_ptr         = 0;
    entry_ptr        = 0;
    model_last_valid = 1'b0;
    collected.delete();
    commit_due.delete();
  endfunction

  function automatic bit same_tiles(int seen[$], int want[$]);
    int a[$];
    int b[$];
    a = seen;
    b = want;
    a.sort();
    b.sort();
    if (a.size() != b.size()) begin
      return 1'b0;
    end
    foreach (a[i]) begin
      if (a[i] != b[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Tiles sent but not expected, and expected but not sent
  function automatic void show_difference(int seen[$], bin_prim_t want);
    bit    wanted [int];
    bit    got [int];
    string extra;
    string missing;
    foreach (want.tiles[i]) wanted[want.tiles[i]] = 1'b1;
    foreach (seen[i]) got[seen[i]] = 1'b1;
    extra   = "";
    missing = "";
    foreach (seen[i]) if (!wanted.exists(seen[i])) extra = {extra, $sformatf(" %0d", seen[i])};
    foreach (want.tiles[i]) begin
      if (!got.exists(want.tiles[i])) missing = {missing, $sformatf(" %0d", want.tiles[i])};
    end
    if (failed < 10) begin
      $display("%s: seq %0d range %0d..%0d x %0d..%0d shape %s width %0d", NAME, want.seq, want.tx0,
               want.tx1, want.ty0, want.ty1, cfg[want.ctx].shape.name(), cfg[want.ctx].width);
      for (int k = 0; k < 3; k++) begin
        $display("  edge %0d: a %0d b %0d at (%0d, %0d)", k, want.a[k], want.b[k], want.xa[k],
                 want.ya[k]);
      end
      $display("  extra:%s", extra.substr(0, (extra.len() > 200) ? 199 : extra.len() - 1));
      $display("  missing:%s", missing.substr(0, (missing.len() > 200) ? 199 : missing.len() - 1));
    end
  endfunction

  // Setup output against the model
  function automatic void check_prim(setup_prim_t got, bin_prim_t want);
    string where;
    bit    ok;
    where = $sformatf("prim seq %0d", want.seq);
    ok = (got.eop == want.eop) && (got.ctx == CTX_W'(want.ctx))
         && (got.seq == SEQ_W'(want.seq)) && (got.rec == REC_W'(want.attr >> 5));
    check(ok, {where, ": eop, ctx, seq or rec"});
    if (want.eop) begin
      return;
    end
    check(got.culled == want.culled, $sformatf(
          "%s: culled %0d, expected %0d", where, got.culled, want.culled));
    if (want.culled || got.culled) begin
      return;
    end
    check(
        got.tile_x0 == TILE_COORD_W'(want.tx0) && got.tile_x1 == TILE_COORD_W'(want.tx1)
          && got.tile_y0 == TILE_COORD_W'(want.ty0) && got.tile_y1 == TILE_COORD_W'(want.ty1),
        $sformatf(
        "%s: tile range %0d..%0d x %0d..%0d, expected %0d..%0d x %0d..%0d",
        where,
        got.tile_x0,
        got.tile_x1,
        got.tile_y0,
        got.tile_y1,
        want.tx0,
        want.tx1,
        want.ty0,
        want.ty1
        ));
    for (int k = 0; k < 3; k++) begin
      walk_model_t w;
      w = walk_model(want, k, cfg[want.ctx]);
      check(longint'(got.edges[k].start) == w.start, $sformatf(
            "%s edge %0d: start %0d, expected %0d", where, k, longint'(got.edges[k].start), w.start
            ));
      check(
          longint'(got.edges[k].step_x) == w.step_x
            && longint'(got.edges[k].step_y) == w.step_y
            && longint'(got.edges[k].step_x3) == w.step_x3,
          $sformatf(
          "%s edge %0d: steps %0d %0d %0d, expected %0d %0d %0d",
          where,
          k,
          longint'(got.edges[k].step_x),
          longint'(got.edges[k].step_y),
          longint'(got.edges[k].step_x3),
          w.step_x,
          w.step_y,
          w.step_x3
          ));
      check(
          longint'(got.edges[k].block_max) == w.block_max
            && longint'(got.edges[k].block_min) == w.block_min,
          $sformatf(
          "%s edge %0d: block %0d %0d, expected %0d %0d",
          where,
          k,
          longint'(got.edges[k].block_max),
          longint'(got.edges[k].block_min),
          w.block_max,
          w.block_min
          ));
    end
  endfunction

  // ===========================================================================
  // Monitor: one process so every check sees the state before the edge
  // ===========================================================================
  longint first_entry_cycle;
  longint last_entry_cycle;
  int     entries_seen;
  int     prims_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!tri_ready, "tri_ready high in reset");
      check(!prim_valid, "prim_valid high in reset");
      if (WITH_WALKER) begin
        check(!prim_ready, "walker prim_ready high in reset");
        check(!entry_valid, "entry_valid high in reset");
      end
      commit <= 1'b0;
    end else begin
      // Oldest entry and last committed triangle
      check(oldest_valid == (commit_ptr < expected.size()), "oldest_valid");
      if (oldest_valid && commit_ptr < expected.size()) begin
        check(
            oldest_eop == expected[commit_ptr].eop
              && oldest_seq == SEQ_W'(expected[commit_ptr].seq)
              && oldest_attr == ADDR_W'(expected[commit_ptr].attr),
            $sformatf(
            "oldest entry: eop %0d seq %0d, expected eop %0d seq %0d",
            oldest_eop,
            oldest_seq,
            expected[commit_ptr].eop,
            expected[commit_ptr].seq
            ));
      end
      check(last_valid == model_last_valid, "last_commit_valid");
      if (last_valid && model_last_valid) begin
        check(last_seq == SEQ_W'(model_last_seq) && last_attr == ADDR_W'(model_last_attr),
              "last_commit seq and attr");
      end
      if (tri_accepted) begin
        tri_accepted_count++;
      end

      // Commit issued in the previous clock
      if (commit) begin
        if (expected[commit_ptr].eop) begin
          model_last_valid = 1'b0;
        end else begin
          model_last_valid = 1'b1;
          model_last_seq   = expected[commit_ptr].seq;
          model_last_attr  = expected[commit_ptr].attr;
        end
        // A committed beat is never replayed, so its tile list can go
        expected[commit_ptr].tiles.delete();
        commit_ptr++;
        last_progress = cycle;
      end

      // Next commit, never in a fence clock
      commit <= 1'b0;
      if (fence || abort) begin
        commit_due.delete();
      end else if (commit_due.size() != 0 && commit_due[0] <= cycle && !hold_commits
                   && !(hold_marker && commit_ptr < expected.size()
                        && expected[commit_ptr].eop)) begin
        void'(commit_due.pop_front());
        commit <= 1'b1;
      end

      // Input
      if (tri_valid && tri_ready) begin
        check(!fence && !replay, "beat taken in a fence or replay clock");
        if (abort) begin
          dropped++;
        end else begin
          expected.push_back(bin_model(tri_beat, int'(bin_ctx), cfg[bin_ctx], WITH_WALKER));
        end
        if (!tri_beat.eop) begin
          accepted_triangles++;
        end
        last_progress = cycle;
      end

      // Setup output
      if (prim_valid && prim_ready && !fence && !abort) begin
        if (prim_ptr >= expected.size()) begin
          check(1'b0, "setup output with nothing expected");
        end else begin
          check_prim(prim, expected[prim_ptr]);
          prim_ptr++;
          if (!WITH_WALKER) begin
            commit_due.push_back(cycle + longint'($urandom_range(commit_delay_max)));
          end
        end
      end

      // Walker output
      if (WITH_WALKER && entry_valid && entry_ready && !fence && !abort) begin
        if (entry_ptr >= expected.size()) begin
          check(1'b0, "entry with nothing expected");
        end else begin
          if (entries_seen == 0) begin
            first_entry_cycle = cycle;
          end
          entries_seen++;
          last_entry_cycle = cycle;
          check(
              entry.seq == SEQ_W'(expected[entry_ptr].seq)
                && entry.ctx == CTX_W'(expected[entry_ptr].ctx)
                && entry.rec == REC_W'(expected[entry_ptr].attr >> 5)
                && entry.eop == expected[entry_ptr].eop,
              $sformatf(
              "entry of seq %0d: seq %0d ctx %0d eop %0d",
              expected[entry_ptr].seq,
              entry.seq,
              entry.ctx,
              entry.eop
              ));
          if (entry.no_tile) begin
            check(entry.last && collected.size() == 0, "no_tile item must stand alone");
          end else begin
            check(!entry.eop, "eop item without no_tile");
            check(!seen_tiles.exists(int'(entry.tile)), "tile sent twice");
            seen_tiles[int'(entry.tile)] = 1'b1;
            collected.push_back(int'(entry.tile));
          end
          if (entry.last) begin
            if (expected[entry_ptr].eop || expected[entry_ptr].culled) begin
              check(entry.no_tile && collected.size() == 0, $sformatf(
                    "seq %0d culled or marker, got tiles", expected[entry_ptr].seq));
            end else begin
              if (!same_tiles(collected, expected[entry_ptr].tiles)) begin
                show_difference(collected, expected[entry_ptr]);
              end
              check(same_tiles(collected, expected[entry_ptr].tiles), $sformatf(
                    "seq %0d: %0d tiles, expected %0d",
                    expected[entry_ptr].seq,
                    collected.size(),
                    expected[entry_ptr].tiles.size()
                    ));
            end
            collected.delete();
            seen_tiles.delete();
            entry_ptr++;
            prims_done++;
            commit_due.push_back(cycle + longint'($urandom_range(commit_delay_max)));
          end
        end
      end

      // A fence drops everything behind the replay buffer
      if (fence) begin
        prim_ptr  = commit_ptr;
        entry_ptr = commit_ptr;
        collected.delete();
        seen_tiles.delete();
      end
      if (abort) begin
        commit_ptr = expected.size();
        prim_ptr = expected.size();
        entry_ptr = expected.size();
        model_last_valid = 1'b0;
        collected.delete();
        seen_tiles.delete();
      end
    end
  end

  // Backpressure
  always @(posedge clk) begin
    entry_ready   <= ($urandom_range(99) < ready_percent);
    tb_prim_ready <= ($urandom_range(99) < ready_percent);
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int gap_percent;

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  // Ready as it stands before the next rising edge. Every input of the
  // design changes on the rising edge, so the falling edge sees the same value
  // whatever order the simulator resumes processes in after the edge.
  logic ready_seen;

  always @(negedge clk) begin
    ready_seen = tri_ready;
  end

  // Presents one beat and waits for it to be taken. The beat is presented
  // from a falling edge, so a task that returns on a rising edge and a task
  // called right after it never meet in one time step.
  int sent;

  task automatic send(tri_beat_t beat);
    @(negedge clk);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      tri_valid <= 1'b0;
      @(negedge clk);
    end
    tri_valid <= 1'b1;
    tri_beat  <= beat;
    forever begin
      @(posedge clk);
      if (ready_seen) begin
        break;
      end
      @(negedge clk);
    end
    tri_valid <= 1'b0;
    sent++;
  endtask

  // Presents one beat for at most a number of clocks. A beat not taken stays
  // presented.
  task automatic send_try(tri_beat_t beat, int clocks, output bit taken);
    @(negedge clk);
    tri_valid <= 1'b1;
    tri_beat  <= beat;
    taken = 1'b0;
    for (int i = 0; i < clocks && !taken; i++) begin
      @(posedge clk);
      taken = ready_seen;
      @(negedge clk);
    end
    if (taken) begin
      tri_valid <= 1'b0;
      sent++;
    end
  endtask

  function automatic logic [ADDR_W-1:0] random_attr();
    return {$urandom(), 8'(0)} & ~ADDR_W'(31) | {ADDR_W'($urandom_range(255)), 5'(0)};
  endfunction

  function automatic tri_beat_t marker(int seq);
    tri_beat_t b;
    b      = '0;
    b.eop  = 1'b1;
    b.seq  = SEQ_W'(seq);
    b.attr = random_attr();
    return b;
  endfunction

  function automatic int coord_limit(longint value);
    if (value > 32'sh7fffff) return 32'sh7fffff;
    if (value < -32'sh800000) return -32'sh800000;
    return int'(value);
  endfunction

  function automatic int span(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  // Triangle of a given kind in 1/256-pixel units
  function automatic tri_beat_t make_tri(bin_cfg_t c, int kind, int seq);
    tri_beat_t b;
    int tw, th, cx, cy, r, fw, fh;
    longint x[3], y[3];
    tw = shape_w(c.shape) * 256;
    th = shape_h(c.shape) * 256;
    fw = c.width * 256;
    fh = c.height * 256;
    case (kind)
      0: begin
        // Inside one tile
        cx = span(0, tiles_across(c) - 1) * tw;
        cy = span(0, tiles_down(c) - 1) * th;
        for (int i = 0; i < 3; i++) begin
          x[i] = cx + span(0, tw - 1);
          y[i] = cy + span(0, th - 1);
        end
      end
      1, 2: begin
        r  = (kind == 1) ? 2 * tw : 12 * tw;
        cx = span(-tw, fw + tw);
        cy = span(-th, fh + th);
        for (int i = 0; i < 3; i++) begin
          x[i] = cx + span(-r, r);
          y[i] = cy + span(-r, r);
        end
      end
      3: begin
        // Anywhere around the frame
        for (int i = 0; i < 3; i++) begin
          x[i] = span(-fw / 4 - 4096, fw + fw / 4 + 4096);
          y[i] = span(-fh / 4 - 4096, fh + fh / 4 + 4096);
        end
      end
      4: begin
        // Whole coordinate range
        for (int i = 0; i < 3; i++) begin
          x[i] = span(-32'sh800000, 32'sh7fffff);
          y[i] = span(-32'sh800000, 32'sh7fffff);
        end
      end
      5: begin
        // Sliver between two distant points
        x[0] = span(-fw / 2, fw + fw / 2);
        y[0] = span(-fh / 2, fh + fh / 2);
        x[1] = span(-fw / 2, fw + fw / 2);
        y[1] = span(-fh / 2, fh + fh / 2);
        r    = span(0, 3);
        x[2] = (x[0] + x[1]) / 2 + span(-r * 256, r * 256);
        y[2] = (y[0] + y[1]) / 2 + span(-r * 256, r * 256);
      end
      6: begin
        // Zero area
        x[0] = span(0, fw);
        y[0] = span(0, fh);
        x[1] = x[0] + span(-4096, 4096);
        y[1] = y[0] + span(-4096, 4096);
        x[2] = (span(0, 1) == 0) ? x[0] : 2 * x[1] - x[0];
        y[2] = (x[2] == x[0]) ? y[0] : 2 * y[1] - y[0];
      end
      7: begin
        // Vertices on tile corners, so edges pass exactly through corners
        cx = span(-1, tiles_across(c) + 1);
        cy = span(-1, tiles_down(c) + 1);
        for (int i = 0; i < 3; i++) begin
          x[i] = longint'(cx + span(-3, 3)) * tw;
          y[i] = longint'(cy + span(-3, 3)) * th;
        end
      end
      default: begin
        // Near the right or bottom frame edge
        cx = fw + span(-2 * tw, 2 * tw);
        cy = fh + span(-2 * th, 2 * th);
        for (int i = 0; i < 3; i++) begin
          x[i] = (span(0, 1) == 0) ? cx + span(-3 * tw, tw) : span(-tw, fw + tw);
          y[i] = (span(0, 1) == 0) ? cy + span(-3 * th, th) : span(-th, fh + th);
        end
      end
    endcase
    b      = '0;
    b.seq  = SEQ_W'(seq);
    b.attr = random_attr();
    for (int i = 0; i < 3; i++) begin
      b.v[i].x = COORD_W'(coord_limit(x[i]));
      b.v[i].y = COORD_W'(coord_limit(y[i]));
      b.v[i].z = $urandom();
    end
    return b;
  endfunction

  // Triangle kept only when its tile range and tile count stay within bounds
  function automatic tri_beat_t pick_tri(bin_cfg_t c, int kind, int seq, int max_range,
                                         int max_tiles);
    tri_beat_t b;
    bin_prim_t p;
    longint    range;
    for (int attempt = 0; attempt < 200; attempt++) begin
      b     = make_tri(c, kind, seq);
      p     = bin_model(b, 0, c, 1'b0);
      range = longint'(p.tx1 - p.tx0 + 1) * (p.ty1 - p.ty0 + 1);
      if (p.culled || !WITH_WALKER || range <= max_tiles) begin
        return b;
      end
      if (range <= max_range) begin
        p = bin_model(b, 0, c, 1'b1);
        if (p.tiles.size() <= max_tiles) begin
          return b;
        end
      end
    end
    return make_tri(c, 0, seq);
  endfunction

  function automatic bin_cfg_t random_cfg(int width, int height, tile_shape_e shape, bit scissor);
    bin_cfg_t c;
    c.width      = width;
    c.height     = height;
    c.shape      = shape;
    c.scissor_en = scissor;
    c.sx0        = span(0, width);
    c.sx1        = span(0, width + 40);
    c.sy0        = span(0, height);
    c.sy1        = span(0, height + 40);
    if (scissor && span(0, 3) != 0) begin
      c.sx1 = c.sx0 + span(1, width);
      c.sy1 = c.sy0 + span(1, height);
    end
    c.cull = cull_mode_e'(span(0, 2));
    return c;
  endfunction

  // One pass: configuration, beats, marker, then bin_enable dropped
  int pass_count;

  task automatic run_pass(bin_cfg_t c, tri_beat_t beats[$]);
    int ctx;
    ctx = pass_count % NUM_CTX;
    pass_count++;
    set_cfg(ctx, c);
    bin_ctx    <= CTX_W'(ctx);
    bin_enable <= 1'b1;
    foreach (beats[i]) begin
      send(beats[i]);
    end
    send(marker(beats.size() == 0 ? 0 : int'(beats[beats.size()-1].seq) + 1));
    @(posedge clk);
    check(!tri_ready, "input taken again right after the marker");
    bin_enable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic random_pass(bin_cfg_t c, int count, int max_range, int max_tiles, int kind_lo,
                             int kind_hi);
    tri_beat_t beats[$];
    int        seq;
    seq = span(0, 3);
    for (int i = 0; i < count; i++) begin
      beats.push_back(pick_tri(c, span(kind_lo, kind_hi), seq, max_range, max_tiles));
      seq += span(1, 3);
    end
    run_pass(c, beats);
  endtask

  // Waits until every beat so far has been committed
  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((commit_ptr < expected.size() || !drained) && guard < STALL_LIMIT) begin
      @(posedge clk);
      guard++;
    end
    check(guard < STALL_LIMIT, "pipeline never went idle");
  endtask

  // Fence, check what the sequencer would read, then replay
  int fences;

  task automatic fence_and_replay(int wait_max);
    int guard;
    fences++;
    fence <= 1'b1;
    @(posedge clk);
    fence <= 1'b0;
    guard = 0;
    while (!drained && guard < 100) begin
      @(posedge clk);
      guard++;
    end
    check(drained, "setup not drained after a fence");
    wait_clocks(span(0, wait_max));
    check(!tri_ready, "input taken between fence and replay");
    replay <= 1'b1;
    @(posedge clk);
    replay <= 1'b0;
  endtask

  // Random fences while traffic runs
  bit fence_enable;
  int fence_percent_x10;

  initial begin
    fence  = 1'b0;
    replay = 1'b0;
    forever begin
      @(posedge clk);
      if (fence_enable && rst_n && $urandom_range(999) < fence_percent_x10) begin
        fence_and_replay(30);
      end
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic apply_reset(int clocks);
    rst_n <= 1'b0;
    wait_clocks(clocks);
    model_reset();
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Shared phases
  // ===========================================================================
  task automatic phase_shapes(int per_shape, int max_range, int max_tiles);
    tile_shape_e shapes[5] = '{TILE_32X32, TILE_32X16, TILE_16X16, TILE_16X8, TILE_8X8};
    foreach (shapes[s]) begin
      random_pass(random_cfg(span(1, 700), span(1, 500), shapes[s], 1'b0), per_shape, max_range,
                  max_tiles, 0, 8);
      random_pass(random_cfg(span(1, 300), span(1, 300), shapes[s], 1'b1), per_shape / 2, max_range,
                  max_tiles, 0, 8);
    end
  endtask

  task automatic phase_frames(int per_frame, int max_range, int max_tiles);
    tile_shape_e shapes[5] = '{TILE_32X32, TILE_32X16, TILE_16X16, TILE_16X8, TILE_8X8};
    foreach (shapes[s]) begin
      // 1x1, the largest frame, and sizes that are not a tile multiple
      random_pass(random_cfg(1, 1, shapes[s], 1'b0), per_frame / 4, max_range, max_tiles, 0, 8);
      random_pass(random_cfg(16384, 16384, shapes[s], 1'b0), per_frame, max_range, max_tiles, 0, 8);
      random_pass(random_cfg(16384 - span(1, 31), 16384 - span(1, 31), shapes[s], 1'b0),
                  per_frame / 2, max_range, max_tiles, 3, 8);
      random_pass(random_cfg(
                  span(33, 99) * 8 + span(1, 7), span(20, 90) * 8 + span(1, 7), shapes[s], 1'b0),
                  per_frame, max_range, max_tiles, 0, 8);
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    rst_n              = 1'b1;
    tri_valid          = 1'b0;
    tri_beat           = '0;
    bin_ctx            = '0;
    bin_enable         = 1'b0;
    abort              = 1'b0;
    commit             = 1'b0;
    cycle              = 0;
    last_progress      = 0;
    passed             = 0;
    failed             = 0;
    ready_percent      = 100;
    gap_percent        = 0;
    commit_delay_max   = 8;
    hold_commits       = 1'b0;
    hold_marker        = 1'b0;
    fence_enable       = 1'b0;
    fence_percent_x10  = 0;
    pass_count         = 0;
    entries_seen       = 0;
    prims_done         = 0;
    fences             = 0;
    sent               = 0;
    sent_before_reset  = 0;
    dropped            = 0;
    accepted_triangles = 0;
    tri_accepted_count = 0;
    ctx_desc           = '0;
    ctx_part           = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      set_cfg(i, random_cfg(64, 64, TILE_32X32, 1'b0));
    end
    model_reset();
    // A falling edge, so the asynchronous reset acts before the first clock
    #0.2 rst_n = 1'b0;
    wait_clocks(5);
    rst_n = 1'b1;

    if (WITH_WALKER) begin
      walker_program();
    end else begin
      setup_program();
    end

    wait_idle();
    tri_valid <= 1'b0;
    wait_clocks(20);
    check(entry_valid == 1'b0 && prim_valid == 1'b0, "outputs idle at the end");
    check(tri_accepted_count == accepted_triangles, "tri_accepted pulses");
    check(sent == expected.size() + dropped, $sformatf(
          "beats sent %0d, seen taken %0d", sent, expected.size() + dropped));
    $display("%s: %0d passes, %0d beats, %0d fences, %0d cycles", NAME, pass_count,
             sent + sent_before_reset, fences, cycle);
    $display("%s: %0d passed, %0d failed", NAME, passed, failed);
    if (failed != 0 || passed == 0) begin
      $error("%s failed", NAME);
    end
    $finish;
  end

  // ===========================================================================
  // Walker program
  // ===========================================================================
  task automatic measure_single_tile(tile_shape_e shape, int count);
    tri_beat_t beats         [$];
    bin_cfg_t  c;
    int        seq;
    longint    start_cycle;
    longint    start_entries;
    int        done;
    real       rate;
    c      = random_cfg(1920, 1080, shape, 1'b0);
    c.cull = CULL_NONE;
    seq    = 0;
    for (int i = 0; i < count; i++) begin
      tri_beat_t b;
      bin_prim_t p;
      do begin
        b = make_tri(c, 0, seq);
        p = bin_model(b, 0, c, 1'b1);
      end while (p.culled);
      beats.push_back(b);
      seq++;
    end
    wait_idle();
    ready_percent = 100;
    gap_percent   = 0;
    start_entries = prims_done;
    start_cycle   = cycle;
    run_pass(c, beats);
    wait_idle();
    // Triangles completed by the walker from the first beat to the last entry
    done = prims_done - int'(start_entries) - 1;
    rate = real'(done) / real'(last_entry_cycle - start_cycle);
    $display("%s: single-tile rate %s %0.3f triangles per clock (%0d in %0d clocks)", NAME,
             c.shape.name(), rate, done, last_entry_cycle - start_cycle);
    check(done == count, "every single-tile triangle completed");
    check(rate >= 0.9, $sformatf("single-tile rate %0.3f below 0.9", rate));
  endtask

  task automatic phase(string what);
    $display("%s: cycle %0d: %s", NAME, cycle, what);
  endtask

  task automatic walker_program();
    phase("shapes and frames at full rate");
    ready_percent = 100;
    gap_percent   = 0;
    phase_shapes(60, 4096, 3000);
    phase_frames(24, 70000, 6000);

    phase("backpressure and input gaps");
    ready_percent    = 60;
    gap_percent      = 20;
    commit_delay_max = 30;
    phase_shapes(30, 4096, 2000);

    phase("large triangles");
    ready_percent = 90;
    gap_percent   = 0;
    random_pass(random_cfg(16384, 16384, TILE_8X8, 1'b0), 12, 300000, 20000, 5, 5);
    random_pass(random_cfg(4000, 3000, TILE_16X8, 1'b0), 12, 100000, 30000, 3, 4);
    random_pass(random_cfg(16384, 16384, TILE_32X32, 1'b0), 6, 300000, 60000, 3, 4);

    phase("fences under traffic");
    wait_idle();
    fence_enable      = 1'b1;
    fence_percent_x10 = 8;
    ready_percent     = 70;
    phase_shapes(20, 2000, 600);
    fence_enable = 1'b0;
    wait_idle();

    phase("single-tile rate");
    measure_single_tile(TILE_32X32, 2000);
    measure_single_tile(TILE_8X8, 2000);
  endtask

  // ===========================================================================
  // Setup program
  // ===========================================================================
  task automatic setup_program();
    tri_beat_t beats     [$];
    bin_cfg_t  c;
    int        guard;
    int        mark;
    bit        taken;
    tri_beat_t last_beat;

    // Culling, scissor and clipping at every shape with backpressure
    ready_percent    = 70;
    gap_percent      = 10;
    commit_delay_max = 20;
    phase_shapes(80, 1 << 30, 0);
    phase_frames(30, 1 << 30, 0);

    // Every cull mode on the same triangles
    for (int m = 0; m < 3; m++) begin
      c      = random_cfg(640, 480, TILE_16X16, 1'b0);
      c.cull = cull_mode_e'(m);
      beats.delete();
      for (int i = 0; i < 60; i++) begin
        beats.push_back(make_tri(c, 2, 2 * i));
      end
      run_pass(c, beats);
    end

    // Full replay buffer: nothing commits until input has stalled
    wait_idle();
    hold_commits = 1'b1;
    gap_percent = 0;
    c = random_cfg(800, 600, TILE_32X16, 1'b0);
    set_cfg(pass_count % NUM_CTX, c);
    bin_ctx    <= CTX_W'(pass_count % NUM_CTX);
    bin_enable <= 1'b1;
    pass_count++;
    mark  = expected.size();
    taken = 1'b1;
    for (int i = 0; i < REPLAY_DEPTH + 40 && taken; i++) begin
      last_beat = make_tri(c, 1, i);
      send_try(last_beat, 60, taken);
    end
    check(!taken && expected.size() - mark == REPLAY_DEPTH, $sformatf(
          "replay buffer took %0d beats, expected %0d", expected.size() - mark, REPLAY_DEPTH));
    check(!tri_ready, "input ready with the replay buffer full");
    // A fence and replay with the buffer full
    tri_valid <= 1'b0;
    fence_and_replay(10);
    wait_clocks(40);
    hold_commits = 1'b0;
    send(last_beat);
    for (int i = int'(last_beat.seq) + 1; i < REPLAY_DEPTH + 40; i++) begin
      send(make_tri(c, 1, i));
    end
    send(marker(REPLAY_DEPTH + 40));
    @(posedge clk);
    bin_enable <= 1'b0;
    @(posedge clk);

    // Fence with nothing uncommitted: N is the last committed plus one
    wait_idle();
    c = random_cfg(300, 200, TILE_8X8, 1'b0);
    set_cfg(pass_count % NUM_CTX, c);
    bin_ctx    <= CTX_W'(pass_count % NUM_CTX);
    bin_enable <= 1'b1;
    pass_count++;
    for (int i = 0; i < 10; i++) begin
      send(make_tri(c, 1, 3 * i));
    end
    wait_idle();
    check(!oldest_valid && last_valid && last_seq == SEQ_W'(27),
          "empty buffer at fence: oldest invalid, last committed seq 27");
    fence_and_replay(5);
    for (int i = 10; i < 20; i++) begin
      send(make_tri(c, 1, 3 * i));
    end
    send(marker(60));
    @(posedge clk);
    bin_enable <= 1'b0;
    @(posedge clk);

    // Fence with the marker as the oldest entry, then the next pass
    wait_idle();
    hold_marker = 1'b1;
    c = random_cfg(500, 400, TILE_16X8, 1'b1);
    beats.delete();
    for (int i = 0; i < 30; i++) begin
      beats.push_back(make_tri(c, 2, i));
    end
    run_pass(c, beats);
    guard = 0;
    while (!(oldest_valid && oldest_eop) && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    wait_clocks(10);
    check(oldest_valid && oldest_eop && last_valid && last_seq == SEQ_W'(29),
          "marker oldest at the fence, last committed seq 29");
    fence_and_replay(5);
    wait_clocks(30);
    check(oldest_valid && oldest_eop, "marker oldest again after the replay");

    // The next pass is presented but must wait for the marker
    c = random_cfg(200, 100, TILE_32X32, 1'b0);
    set_cfg(pass_count % NUM_CTX, c);
    bin_ctx    <= CTX_W'(pass_count % NUM_CTX);
    bin_enable <= 1'b1;
    pass_count++;
    mark = expected.size();
    last_beat = make_tri(c, 1, 0);
    send_try(last_beat, 30, taken);
    check(!taken && expected.size() == mark, "next pass taken while the marker is uncommitted");
    hold_marker = 1'b0;
    send(last_beat);
    for (int i = 1; i < 20; i++) begin
      send(make_tri(c, 1, i));
    end
    send(marker(20));
    @(posedge clk);
    bin_enable <= 1'b0;
    @(posedge clk);

    // Marker rule: bin_enable held high after a marker keeps input stopped
    wait_idle();
    c = random_cfg(100, 100, TILE_16X16, 1'b0);
    set_cfg(pass_count % NUM_CTX, c);
    bin_ctx    <= CTX_W'(pass_count % NUM_CTX);
    bin_enable <= 1'b1;
    pass_count++;
    send(make_tri(c, 1, 0));
    send(marker(1));
    wait_idle();
    mark = expected.size();
    send_try(make_tri(c, 1, 0), 20, taken);
    check(!taken && expected.size() == mark, "beat taken after a marker without bin_enable low");
    tri_valid  <= 1'b0;
    bin_enable <= 1'b0;
    @(posedge clk);

    // Abort: buffer dropped, input taken and dropped up to the marker
    wait_idle();
    hold_commits = 1'b1;
    c = random_cfg(256, 256, TILE_16X16, 1'b0);
    set_cfg(pass_count % NUM_CTX, c);
    bin_ctx    <= CTX_W'(pass_count % NUM_CTX);
    bin_enable <= 1'b1;
    pass_count++;
    for (int i = 0; i < 12; i++) begin
      send(make_tri(c, 1, i));
    end
    wait_clocks(30);
    abort <= 1'b1;
    @(posedge clk);
    mark = dropped;
    for (int i = 12; i < 20; i++) begin
      send(make_tri(c, 1, i));
    end
    send(marker(20));
    @(posedge clk);
    check(dropped - mark == 9, "beats dropped during the abort");
    check(!oldest_valid && !last_valid, "abort empties the replay buffer");
    abort <= 1'b0;
    hold_commits = 1'b0;
    bin_enable <= 1'b0;
    wait_clocks(3);

    // Fences under random traffic
    fence_enable      = 1'b1;
    fence_percent_x10 = 10;
    ready_percent     = 60;
    phase_shapes(30, 1 << 30, 0);
    fence_enable = 1'b0;

    // Reset in mid-traffic, and a beat in the first clock after it
    c = random_cfg(640, 480, TILE_32X32, 1'b0);
    set_cfg(pass_count % NUM_CTX, c);
    bin_ctx    <= CTX_W'(pass_count % NUM_CTX);
    bin_enable <= 1'b1;
    pass_count++;
    for (int i = 0; i < 30; i++) begin
      send(make_tri(c, 1, i));
    end
    tri_valid <= 1'b1;
    tri_beat  <= make_tri(c, 1, 40);
    apply_reset(3);
    sent_before_reset  = sent;
    sent               = 0;
    dropped            = 0;
    accepted_triangles = 0;
    tri_accepted_count = 0;
    forever begin
      @(posedge clk);
      if (ready_seen) begin
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    tri_valid <= 1'b0;
    sent++;
    @(posedge clk);
    check(expected.size() == 1, "first beat after reset taken once");
    send(marker(41));
    @(posedge clk);
    bin_enable <= 1'b0;
    @(posedge clk);
    random_pass(random_cfg(320, 240, TILE_16X8, 1'b1), 40, 1 << 30, 0, 0, 8);
  endtask

endmodule
