// =============================================================================
// tb_shader.sv : shader core model with tag and reset checks
// =============================================================================
`include "tb_assert.svh"

module tb_shader
  import tpz_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned SALT        = 20,
    parameter bit          READY_CHECK = 1'b1
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           quad_valid_i,
    output logic           quad_ready_o,
    input  shader_issue_t  quad_i,
    output logic           result_valid_o,
    input  logic           result_ready_i,
    output shader_return_t result_o
);

  typedef struct {
    logic [TAG_W-1:0]     tag;
    logic [PASS_ID_W-1:0] pass;
    logic [SEQ_W-1:0]     seq;
    logic [FRAME_W-1:0]   x;
    logic [FRAME_W-1:0]   y;
    int unsigned          beats;
    longint               issued;
    longint               ready_cycle;
    longint               order;
  } job_t;

  tb_random    rng;
  job_t        pending               [            $];
  bit          in_flight             [     NUM_TAGS];
  job_t        lane_job              [QUADS_PER_CLK];
  bit          lane_busy             [QUADS_PER_CLK];
  int unsigned lane_beat             [QUADS_PER_CLK];
  longint      last_issue;
  int unsigned ready_hold;
  longint      order_count;

  longint      stat_quads = 0;
  longint      stat_beats = 0;
  longint      stat_out_of_order = 0;
  longint      last_order = 0;

  initial begin
    tb_config::load();
    rng = new(tb_config::seed, SALT);
  end

  // ---------------------------------------------------------------------------
  // Return order
  // ---------------------------------------------------------------------------
  // Newest-first holds every result until the issue stream has paused for
  // SHADER_MIN cycles, then returns the most recent quad first, so
  // neighbouring quads come back reversed. A quad that has waited SHADER_MAX
  // goes first to keep a busy stream from starving it.
  // In the Wide build a result returns on the lane its quad was issued on,
  // which is bit 0 of the tag.
  function automatic bit lane_match(int lane, int index);
    return QUADS_PER_CLK == 1 || int'(pending[index].tag[0]) == lane;
  endfunction

  function automatic int pick(int lane);
    int candidates[$];
    int first;
    int newest;
    if (pending.size() == 0) return -1;
    if (tb_config::shader_newest) begin
      first  = -1;
      newest = -1;
      foreach (pending[i]) begin
        if (!lane_match(lane, i)) continue;
        if (first < 0) first = i;
        newest = i;
      end
      if (first < 0) return -1;
      if (cycle - pending[first].issued >= longint'(tb_config::shader_max)) return first;
      if (cycle - last_issue < longint'(tb_config::shader_min)) return -1;
      return newest;
    end
    foreach (pending[i]) begin
      if (pending[i].ready_cycle <= cycle && lane_match(lane, i)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function automatic int unsigned beats_of(logic [PASS_ID_W-1:0] pass);
    int targets = pass_targets[pass];
    if (targets < 0) begin
      tb_error($sformatf("shader: quad of pass %0d, which the APB program never submitted", pass));
      return 1;
    end
    return targets == 0 ? 1 : targets;
  endfunction

  function automatic shader_result_t result_beat(job_t job, int unsigned target);
    shader_result_t beat;
    shade_t         shade;
    shade = shade_quad(job.pass, job.seq, job.x, job.y, target, tb_config::shade_alpha,
                       tb_config::shade_discard);
    beat.tag = job.tag;
    beat.target = TARGET_W'(target);
    beat.last = target == job.beats - 1;
    beat.discard = shade.discard;
    beat.color = shade.color;
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue and return
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_ready_o   <= 1'b0;
      result_valid_o <= 1'b0;
      result_o       <= '0;
      pending.delete();
      foreach (in_flight[i]) in_flight[i] = 1'b0;
      foreach (lane_busy[i]) lane_busy[i] = 1'b0;
      last_issue  = 0;
      ready_hold  = 3;
      order_count = 0;
      last_order  = 0;
    end else begin
      shader_return_t next;
      job_t           job;
      int             index;

      // Beats taken this clock
      if (result_valid_o && result_ready_i) begin
        for (int lane = 0; lane < QUADS_PER_CLK; lane++) begin
          if (!result_o.valid[lane]) continue;
          stat_beats++;
          lane_beat[lane]++;
          if (lane_beat[lane] == lane_job[lane].beats) begin
            in_flight[lane_job[lane].tag] = 1'b0;
            lane_busy[lane] = 1'b0;
          end
        end
      end

      // Quads issued this clock
      if (quad_valid_i && quad_ready_o) begin
        for (int lane = 0; lane < QUADS_PER_CLK; lane++) begin
          if (!quad_i.valid[lane]) continue;
          if (in_flight[quad_i.quad[lane].tag])
            tb_error($sformatf("shader: tag %0d issued while in flight", quad_i.quad[lane].tag));
          in_flight[quad_i.quad[lane].tag] = 1'b1;
          job.tag = quad_i.quad[lane].tag;
          job.pass = quad_i.quad[lane].pass;
          job.seq = quad_i.quad[lane].seq;
          job.x = quad_i.quad[lane].x;
          job.y = quad_i.quad[lane].y;
          job.beats = beats_of(job.pass);
          job.issued = cycle;
          job.ready_cycle = cycle +
              longint'(rng.range(tb_config::shader_min, tb_config::shader_max));
          job.order = order_count++;
          pending.push_back(job);
          last_issue = cycle;
          stat_quads++;
          if (aim_armed && !aim_released) held_quads++;
        end
      end

      // Next result beat, one quad per lane, targets in order
      if (!result_valid_o || result_ready_i) begin
        next = '0;
        for (int lane = 0; lane < QUADS_PER_CLK; lane++) begin
          if (!lane_busy[lane]) begin
            index = pick(lane);
            if (index < 0) continue;
            lane_job[lane]  = pending[index];
            lane_busy[lane] = 1'b1;
            lane_beat[lane] = 0;
            pending.delete(index);
            if (lane_job[lane].order < last_order) stat_out_of_order++;
            last_order = lane_job[lane].order;
          end
          next.valid[lane] = 1'b1;
          next.res[lane]   = result_beat(lane_job[lane], lane_beat[lane]);
        end
        result_valid_o <= |next.valid;
        result_o       <= next;
      end

      // Ready is held high for the first clocks out of reset, so the clock
      // in which the core leaves reset always sees a ready shader port
      if (ready_hold != 0) begin
        ready_hold--;
        quad_ready_o <= 1'b1;
      end else begin
        quad_ready_o <= !rng.chance(tb_config::shader_bp);
      end
    end
  end

  final begin
    $display("shader: %0d quads, %0d result beats, %0d returned out of order", stat_quads,
             stat_beats, stat_out_of_order);
  end

  // ---------------------------------------------------------------------------
  // Port checks
  // ---------------------------------------------------------------------------
  `TB_CORE_RESET

  `TB_ASSERT_LOW_IN_RESET(quad_valid_in_reset, quad_valid_i)
  `TB_ASSERT_LOW_IN_RESET(result_ready_in_reset, result_ready_i)
  `TB_ASSERT_LOW_IN_RESET(result_valid_in_reset, result_valid_o)

  // Results are never refused once the core is out of reset. One clock of
  // slack is allowed for a registered ready.
  if (READY_CHECK) begin : g_ready_check
    `TB_ASSERT(result_ready_out_of_reset, release_edges == 2'd3 |-> result_ready_i)
  end

  `TB_ASSERT_KNOWN(quad_valid_known, quad_valid_i)
  `TB_ASSERT_KNOWN(result_ready_known, result_ready_i)
  `TB_ASSERT(quad_known, quad_valid_i |-> !$isunknown(quad_i.valid))
  `TB_ASSERT(quad_not_empty, quad_valid_i |-> |quad_i.valid)
  `TB_ASSERT_HOLD(quad_hold, quad_valid_i, quad_ready_o, quad_i)
  `TB_ASSERT_HOLD(result_hold, result_valid_o, result_ready_i, result_o)

  for (genvar lane = 0; lane < QUADS_PER_CLK; lane++) begin : g_lane
    `TB_ASSERT(quad_fields_known,
               quad_valid_i && quad_i.valid[lane] |-> !$isunknown(quad_i.quad[lane]))
    for (genvar other = lane + 1; other < QUADS_PER_CLK; other++) begin : g_other
      `TB_ASSERT(quad_tags_differ,
                 quad_valid_i && quad_i.valid[lane] && quad_i.valid[other] |->
                 quad_i.quad[lane].tag != quad_i.quad[other].tag)
    end
  end

endmodule
