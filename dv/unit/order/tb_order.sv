// =============================================================================
// tb_order.sv : ordering buffer retire order, drain and backpressure test
// =============================================================================
`timescale 1ns / 1ps

module tb_order;

  import tpz_pkg::*;

  localparam int unsigned L = QUADS_PER_CLK;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned POSITIONS = 1 << QUAD_POS_W;
  // One clock more than before the issue register, which holds the tile end
  // for a clock when it arrives with the last write-back
  localparam int unsigned DRAIN_LAT = 4;

  typedef enum int {
    RET_RANDOM,
    RET_NEWEST,
    RET_FIXED,
    RET_HOLD
  } ret_mode_e;

  typedef struct {
    int     tag;
    int     id;
    longint due;
    int     next_target;
  } ret_entry_t;

  typedef struct {
    int     tag;
    longint due;
  } wb_entry_t;

  logic                                      clk;
  logic                                      rst_n;

  pass_desc_t                                desc;
  partition_t                                part;
  logic           [PASS_ID_W-1:0]            render_pass;
  logic                                      issue_valid;
  logic                                      issue_ready;
  quad_beat_t                                issue;
  logic                                      quad_valid;
  logic                                      quad_ready;
  shader_issue_t                             quad;
  logic                                      result_valid;
  logic                                      result_ready;
  shader_return_t                            result;
  logic                                      retire_valid;
  logic                                      retire_ready;
  retire_beat_t                              retire;
  logic           [        L-1:0]            wb_done;
  logic           [        L-1:0][TAG_W-1:0] wb_done_tag;
  logic                                      drained;
  logic           [   SLOT_W-1:0]            drained_slot;
  logic                                      idle;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  tpz_order u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .desc_i        (desc),
      .part_i        (part),
      .render_pass_i (render_pass),
      .issue_valid_i (issue_valid),
      .issue_ready_o (issue_ready),
      .issue_i       (issue),
      .quad_valid_o  (quad_valid),
      .quad_ready_i  (quad_ready),
      .quad_o        (quad),
      .result_valid_i(result_valid),
      .result_ready_o(result_ready),
      .result_i      (result),
      .retire_valid_o(retire_valid),
      .retire_ready_i(retire_ready),
      .retire_o      (retire),
      .wb_done_i     (wb_done),
      .wb_done_tag_i (wb_done_tag),
      .drained_o     (drained),
      .drained_slot_o(drained_slot),
      .idle_o        (idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;
  longint cycle;

  // Phase knobs, set by the sequence below
  int quads_left;  // quads still to send in this phase
  int end_percent;  // chance of a tile end per beat
  int position_span;  // positions are drawn from 0 .. span-1
  bit scan_positions;  // positions in raster order instead
  ret_mode_e ret_mode;
  int ret_latency_max;
  int issue_percent;
  int quad_ready_percent;
  int retire_ready_percent;
  int wb_delay_max;
  int single_percent;  // Wide: beats holding one quad only
  int beats_per_quad;

  // Model of the quads in flight
  int next_id;
  int scan_next;
  quad_t id_quad[int];
  int id_ticket[int];
  int tag_id[NUM_TAGS];
  int tag_target[NUM_TAGS];
  int issued_at[NUM_SLOTS][POSITIONS];
  int done_at[NUM_SLOTS][POSITIONS];
  int pending[NUM_SLOTS];
  bit end_sent[NUM_SLOTS];
  longint drain_since[NUM_SLOTS];
  int in_flight;
  int accepted_quads;
  int retired_quads;

  ret_entry_t ret_q[L][$];
  int ret_pick[L];
  wb_entry_t wb_q[$];
  int wb_pick[L];
  bit beat_pending;

  // Order property inputs, settled at the falling edge
  logic [L-1:0] order_ok;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] h;
    h = value;
    h = h ^ (h >> 16);
    h = h * 32'h7feb352d;
    h = h ^ (h >> 15);
    h = h * 32'h846ca68b;
    h = h ^ (h >> 16);
    return h;
  endfunction

  function automatic logic [31:0] color_word(int id, int target, int pixel, int channel);
    return mix(32'(id) * 32'h9e3779b9 ^ 32'(target << 24) ^ 32'(pixel << 20) ^ 32'(channel << 16));
  endfunction

  function automatic logic [3:0] discard_bits(int id);
    return mix(32'(id) ^ 32'h0d15ca4d) [3:0];
  endfunction

  task automatic fail(string message);
    failed++;
    $error("tb_order: %s (cycle %0d)", message, cycle);
  endtask

  task automatic clear_model();
    id_quad.delete();
    id_ticket.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_id[t]     = -1;
      tag_target[t] = 0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int p = 0; p < POSITIONS; p++) begin
        issued_at[s][p] = 0;
        done_at[s][p]   = 0;
      end
      pending[s]     = 0;
      end_sent[s]    = 1'b0;
      drain_since[s] = -1;
    end
    for (int l = 0; l < L; l++) begin
      ret_q[l].delete();
      ret_pick[l] = -1;
      wb_pick[l]  = -1;
    end
    wb_q.delete();
    in_flight    = 0;
    beat_pending = 1'b0;
    scan_next    = 0;
  endtask

  function automatic quad_t random_quad(int slot, int pos);
    quad_t q;
    q            = '0;
    q.slot       = SLOT_W'(slot);
    q.pos        = QUAD_POS_W'(pos);
    q.x          = FRAME_W'($urandom);
    q.y          = FRAME_W'($urandom);
    q.back_face  = 1'($urandom);
    q.attr       = ADDR_W'({$urandom, $urandom});
    q.plane.z0   = $urandom;
    q.plane.dzdx = $urandom;
    q.plane.dzdy = $urandom;
    q.plane.x0   = COORD_W'($urandom);
    q.plane.y0   = COORD_W'($urandom);
    for (int p = 0; p < 4; p++) begin
      q.cov[p] = MAX_SAMPLES'($urandom);
    end
    if (q.cov == '0) begin
      q.cov[0][0] = 1'b1;
    end
    q.seq = SEQ_W'(next_id);
    next_id++;
    return q;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers, at the falling edge
  // ---------------------------------------------------------------------------
  task automatic drive_issue();
    int open_slots[$];
    int slot;
    int pos;
    if (beat_pending) begin
      return;
    end
    issue_valid = 1'b0;
    if (!rst_n || quads_left <= 0 || $urandom_range(99) >= issue_percent) begin
      return;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!end_sent[s]) begin
        open_slots.push_back(s);
      end
    end
    if (open_slots.size() == 0) begin
      return;
    end
    slot  = open_slots[$urandom_range(open_slots.size()-1)];
    issue = '0;
    if ($urandom_range(99) < end_percent) begin
      issue.valid[0]         = 1'b1;
      issue.quad[0].tile_end = 1'b1;
      issue.quad[0].slot     = SLOT_W'(slot);
    end else begin
      if (scan_positions) begin
        pos       = scan_next;
        scan_next = (scan_next + L) % POSITIONS;
      end else begin
        pos = $urandom_range(position_span - 1);
      end
      pos = pos - pos % L;
      if (L == 1) begin
        issue.valid[0] = 1'b1;
        issue.quad[0]  = random_quad(slot, pos);
      end else begin
        int first;
        int order;
        first = 0;
        order = $urandom_range(1);
        if ($urandom_range(99) < single_percent) begin
          first = $urandom_range(1);
          issue.valid[order] = 1'b1;
          issue.quad[order] = random_quad(slot, pos + first);
        end else begin
          issue.valid         = '1;
          issue.quad[order]   = random_quad(slot, pos);
          issue.quad[1-order] = random_quad(slot, pos + 1);
        end
      end
      quads_left = quads_left - $countones(issue.valid);
    end
    issue_valid  = 1'b1;
    beat_pending = 1'b1;
  endtask

  task automatic drive_results();
    result       = '0;
    result_valid = 1'b0;
    for (int l = 0; l < L; l++) begin
      ret_pick[l] = -1;
      if (ret_mode == RET_HOLD) begin
        continue;
      end
      for (int i = 0; i < ret_q[l].size(); i++) begin
        if (ret_q[l][i].due <= cycle) begin
          if (ret_mode == RET_NEWEST || ret_pick[l] < 0 ||
              (ret_mode == RET_RANDOM && $urandom_range(
                  3
              ) == 0)) begin
            ret_pick[l] = i;
          end
        end
      end
      if (ret_pick[l] >= 0) begin
        ret_entry_t e;
        int         target;
        e                     = ret_q[l][ret_pick[l]];
        target                = e.next_target;
        result.valid[l]       = 1'b1;
        result.res[l].tag     = TAG_W'(e.tag);
        result.res[l].target  = TARGET_W'(target);
        result.res[l].last    = (target == beats_per_quad - 1);
        result.res[l].discard = discard_bits(e.id);
        for (int p = 0; p < 4; p++) begin
          for (int c = 0; c < 4; c++) begin
            result.res[l].color[p][c] = color_word(e.id, target, p, c);
          end
        end
        result_valid = 1'b1;
      end
    end
  endtask

  task automatic drive_wb();
    wb_done     = '0;
    wb_done_tag = '0;
    for (int l = 0; l < L; l++) begin
      wb_pick[l] = -1;
    end
    begin
      int l;
      l = 0;
      for (int i = 0; i < wb_q.size() && l < L; i++) begin
        if (wb_q[i].due <= cycle) begin
          wb_pick[l]     = i;
          wb_done[l]     = 1'b1;
          wb_done_tag[l] = TAG_W'(wb_q[i].tag);
          l++;
        end
      end
    end
  endtask

  task automatic settle_order_property();
    for (int l = 0; l < L; l++) begin
      order_ok[l] = 1'b1;
      if (retire_valid === 1'b1 && retire.valid[l] === 1'b1) begin
        int id;
        id = tag_id[retire.quad[l].tag];
        if (id < 0 || !id_quad.exists(id)) begin
          order_ok[l] = 1'b0;
        end else begin
          order_ok[l] = id_ticket[id] == done_at[id_quad[id].slot][id_quad[id].pos];
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      drive_issue();
      drive_results();
      drive_wb();
      quad_ready   = ($urandom_range(99) < quad_ready_percent);
      retire_ready = ($urandom_range(99) < retire_ready_percent);
    end else begin
      issue_valid  = 1'b0;
      result_valid = 1'b0;
      wb_done      = '0;
      quad_ready   = 1'b0;
      retire_ready = 1'b0;
    end
    settle_order_property();
  end

  // ---------------------------------------------------------------------------
  // Monitor, at the rising edge with the values the design samples
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (issue_ready !== 1'b0 || result_ready !== 1'b0) begin
        fail("ready high in reset");
      end
    end else begin
      monitor_retire();
      monitor_wb();
      monitor_results();
      monitor_quads();
      monitor_issue();
      monitor_drain();
    end
  end

  task automatic monitor_issue();
    if (!(issue_valid && issue_ready)) begin
      return;
    end
    beat_pending = 1'b0;
    if (issue.valid[0] && issue.quad[0].tile_end) begin
      end_sent[issue.quad[0].slot] = 1'b1;
      return;
    end
    for (int q = 0; q < L; q++) begin
      if (issue.valid[q]) begin
        int id;
        id            = int'(issue.quad[q].seq);
        id_quad[id]   = issue.quad[q];
        id_ticket[id] = issued_at[issue.quad[q].slot][issue.quad[q].pos];
        issued_at[issue.quad[q].slot][issue.quad[q].pos]++;
        pending[issue.quad[q].slot]++;
        in_flight++;
        accepted_quads++;
      end
    end
  endtask

  task automatic monitor_quads();
    if (!(quad_valid && quad_ready)) begin
      return;
    end
    for (int l = 0; l < L; l++) begin
      if (quad.valid[l]) begin
        int    id;
        int    tag;
        quad_t q;
        tag = int'(quad.quad[l].tag);
        id  = int'(quad.quad[l].seq);
        if (tag % L != l) begin
          fail($sformatf("tag %0d issued on lane %0d", tag, l));
        end
        if (tag_id[tag] >= 0) begin
          fail($sformatf("tag %0d issued while in use", tag));
        end
        if (!id_quad.exists(id)) begin
          fail($sformatf("unknown quad %0d issued", id));
          continue;
        end
        q = id_quad[id];
        if (quad.quad[l].x != q.x || quad.quad[l].y != q.y || quad.quad[l].attr != q.attr ||
            quad.quad[l].pass != render_pass) begin
          fail($sformatf("quad %0d issued with wrong fields", id));
        end
        for (int p = 0; p < 4; p++) begin
          if (quad.quad[l].pix_mask[p] != |q.cov[p]) begin
            fail($sformatf("quad %0d pixel mask wrong", id));
          end
        end
        tag_id[tag]     = id;
        tag_target[tag] = 0;
        ret_q[l].push_back('{tag: tag, id: id, next_target: 0,
                           due:
                           cycle
                           + (
                           (
                           ret_mode == RET_FIXED
                           ) ?
                           ret_latency_max
                           : $urandom_range(
                               ret_latency_max, 1
                           )
                           )
                           });
        passed++;
      end
    end
  endtask

  task automatic monitor_results();
    if (!(result_valid && result_ready)) begin
      return;
    end
    for (int l = L - 1; l >= 0; l--) begin
      if (ret_pick[l] >= 0) begin
        ret_q[l][ret_pick[l]].next_target++;
        if (ret_q[l][ret_pick[l]].next_target == beats_per_quad) begin
          ret_q[l].delete(ret_pick[l]);
        end
      end
    end
  endtask

  task automatic monitor_retire();
    if (!(retire_valid && retire_ready)) begin
      return;
    end
    for (int l = 0; l < L; l++) begin
      retire_t r;
      int      id;
      quad_t   q;
      if (!retire.valid[l]) begin
        continue;
      end
      r  = retire.quad[l];
      id = tag_id[r.tag];
      if (id < 0) begin
        fail($sformatf("retire of free tag %0d", r.tag));
        continue;
      end
      q = id_quad[id];
      if (int'(r.target) != tag_target[r.tag]) begin
        fail($sformatf("quad %0d retired target %0d, expected %0d", id, r.target, tag_target[r.tag]
             ));
      end
      if (r.last != (int'(r.target) == beats_per_quad - 1)) begin
        fail($sformatf("quad %0d last flag wrong", id));
      end
      if (r.slot != q.slot || r.pos != q.pos || r.cov != q.cov || r.x != q.x || r.y != q.y ||
          r.back_face != q.back_face || r.plane != q.plane || r.tile_end) begin
        fail($sformatf("quad %0d retired with wrong fields", id));
      end
      if (r.discard != discard_bits(id)) begin
        fail($sformatf("quad %0d discard bits wrong", id));
      end
      for (int p = 0; p < 4; p++) begin
        for (int c = 0; c < 4; c++) begin
          if (r.color[p][c] !== color_word(id, int'(r.target), p, c)) begin
            fail($sformatf("quad %0d target %0d colour wrong", id, r.target));
          end
        end
      end
      if (r.target == 0) begin
        if (id_ticket[id] != done_at[q.slot][q.pos]) begin
          fail($sformatf(
               "quad %0d at slot %0d position %0d retired as number %0d with %0d done",
               id,
               q.slot,
               q.pos,
               id_ticket[id],
               done_at[q.slot][q.pos]
               ));
        end else begin
          passed++;
        end
      end
      tag_target[r.tag]++;
      if (r.last) begin
        wb_q.push_back('{tag: int'(r.tag), due: cycle + $urandom_range(wb_delay_max)});
        retired_quads++;
      end
    end
  endtask

  task automatic monitor_wb();
    for (int l = L - 1; l >= 0; l--) begin
      if (wb_pick[l] >= 0) begin
        int    tag;
        int    id;
        quad_t q;
        tag = wb_q[wb_pick[l]].tag;
        id  = tag_id[tag];
        q   = id_quad[id];
        done_at[q.slot][q.pos]++;
        pending[q.slot]--;
        in_flight--;
        tag_id[tag] = -1;
        id_quad.delete(id);
        id_ticket.delete(id);
        wb_q.delete(wb_pick[l]);
        wb_pick[l] = -1;
      end
    end
  endtask

  task automatic monitor_drain();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (end_sent[s] && pending[s] == 0) begin
        if (drain_since[s] < 0) begin
          drain_since[s] = cycle;
        end else if (cycle - drain_since[s] > DRAIN_LAT) begin
          fail(
              $sformatf(
              "slot %0d not drained %0d cycles after its last write-back", s, cycle - drain_since[s]
              ));
          drain_since[s] = cycle;
        end
      end
    end
    if (drained) begin
      if (!end_sent[drained_slot] || pending[drained_slot] != 0) begin
        fail($sformatf("slot %0d drained early (%0d pending)", drained_slot, pending[drained_slot]
             ));
      end else begin
        passed++;
      end
      end_sent[drained_slot]    = 1'b0;
      drain_since[drained_slot] = -1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Order property, also checked formally to a bound
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < L; l++) begin : g_order_property
    a_position_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && retire_ready && retire.valid[l] && retire.quad[l].target == '0
      |-> order_ok[l])
    else $error("tb_order: retire order property failed on lane %0d", l);
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic wait_quiet(string phase);
    int guard;
    guard = 0;
    quads_left = 0;
    while (!(idle && in_flight == 0 && !beat_pending && wb_q.size() == 0) && guard < 50000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 50000) begin
      fail($sformatf("%s: not idle after 50000 cycles (%0d in flight)", phase, in_flight));
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (end_sent[s]) begin
        fail($sformatf("%s: slot %0d never drained", phase, s));
      end
    end
    $display("tb_order: %s done at cycle %0d, %0d quads retired", phase, cycle, retired_quads);
  endtask

  task automatic set_defaults();
    end_percent          = 3;
    position_span        = 4 * L;
    scan_positions       = 1'b0;
    ret_mode             = RET_RANDOM;
    ret_latency_max      = 400;
    issue_percent        = 80;
    quad_ready_percent   = 80;
    retire_ready_percent = 70;
    wb_delay_max         = 20;
    single_percent       = 25;
  endtask

  task automatic set_targets(int targets);
    desc.num_targets = 4'(targets);
    beats_per_quad   = (targets == 0) ? 1 : targets;
  endtask

  task automatic run_phase(string phase, int quads);
    quads_left = quads;
    while (quads_left > 0) begin
      @(negedge clk);
    end
    wait_quiet(phase);
  endtask

  initial begin : sequence_main
    longint start_cycle;
    int     start_quads;
    int     start_retired;
    int     stall_cycles;
    real    rate;

    passed         = 0;
    failed         = 0;
    cycle          = 0;
    next_id        = 0;
    accepted_quads = 0;
    retired_quads  = 0;
    desc           = '0;
    part           = '0;
    render_pass    = PASS_ID_W'(8'h5a);
    issue_valid    = 1'b0;
    issue          = '0;
    result_valid   = 1'b0;
    result         = '0;
    wb_done        = '0;
    wb_done_tag    = '0;
    quad_ready     = 1'b0;
    retire_ready   = 1'b0;
    quads_left     = 0;
    order_ok       = '1;
    set_defaults();
    set_targets(1);
    clear_model();

    // Reset, then traffic from the first clock after it
    // Start high so the reset has a falling edge
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Random return order, many collisions, delayed write-back
    set_targets(2);
    run_phase("random", 3000);

    set_targets(MAX_TARGETS);
    wb_delay_max = 150;
    run_phase("slow write-back", 800);

    // Newest first, back to back at one position
    set_defaults();
    set_targets(0);
    ret_mode        = RET_NEWEST;
    ret_latency_max = 30;
    position_span   = L;
    end_percent     = 1;
    run_phase("newest first", 1500);

    // All tags in flight, results held
    set_defaults();
    set_targets(1);
    ret_mode           = RET_HOLD;
    issue_percent      = 100;
    single_percent     = 0;
    end_percent        = 0;
    quad_ready_percent = 100;
    position_span      = POSITIONS;
    quads_left         = 100000;
    stall_cycles       = 0;
    while (stall_cycles < 50) begin
      @(negedge clk);
      stall_cycles = issue_ready ? 0 : stall_cycles + 1;
    end
    if (in_flight != NUM_TAGS) begin
      fail($sformatf("issue stalled with %0d quads in flight, expected %0d", in_flight, NUM_TAGS));
    end else begin
      passed++;
    end
    $display("tb_order: issue stalled with %0d quads in flight", in_flight);
    ret_mode = RET_RANDOM;
    ret_latency_max = 50;
    quads_left = 0;
    wait_quiet("full tags");

    // Throughput: raster order, fixed latency, no backpressure
    set_defaults();
    set_targets(1);
    ret_mode             = RET_FIXED;
    ret_latency_max      = 40;
    issue_percent        = 100;
    quad_ready_percent   = 100;
    retire_ready_percent = 100;
    wb_delay_max         = 4;
    single_percent       = 0;
    end_percent          = 0;
    scan_positions       = 1'b1;
    quads_left           = 6000 * L;
    repeat (1000) @(negedge clk);
    start_cycle   = cycle;
    start_quads   = accepted_quads;
    start_retired = retired_quads;
    repeat (2000) @(negedge clk);
    rate = real'(accepted_quads - start_quads) / real'(cycle - start_cycle);
    $display("tb_order: steady issue rate %0.3f quads per clock (build peak %0d)", rate, L);
    if (rate < 0.95 * L) begin
      fail($sformatf("issue rate %0.3f below %0.2f", rate, 0.95 * L));
    end else begin
      passed++;
    end
    rate = real'(retired_quads - start_retired) / real'(cycle - start_cycle);
    $display("tb_order: steady retire rate %0.3f quads per clock (build peak %0d)", rate, L);
    if (rate < 0.95 * L) begin
      fail($sformatf("retire rate %0.3f below %0.2f", rate, 0.95 * L));
    end else begin
      passed++;
    end
    wait_quiet("throughput");

    // Reset in the middle of traffic
    set_defaults();
    set_targets(2);
    quads_left = 100000;
    repeat (700) @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_phase("after reset", 1000);

    $display("tb_order: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $error("tb_order FAILED");
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("tb_order: watchdog expired after %0d cycles", cycle);
      $display("tb_order: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
