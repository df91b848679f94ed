// =============================================================================
// tb_selftest_quad.sv : quad issue driver and result checker
// =============================================================================
`include "tb_assert.svh"

module tb_selftest_quad
  import tpz_pkg::*;
  import tb_pkg::*;
  import tb_selftest_pkg::*;
#(
    parameter int unsigned QUADS = 3000,
    parameter int unsigned SALT  = 200
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    output logic           quad_valid_o,
    input  logic           quad_ready_i,
    output shader_issue_t  quad_o,
    input  logic           result_valid_i,
    output logic           result_ready_o,
    input  shader_return_t result_i,
    output logic           done_o
);

  `TB_CORE_RESET

  localparam int unsigned BURST = 8;
  localparam int unsigned FAULT_AT = 50;

  typedef struct {
    logic [PASS_ID_W-1:0] pass;
    logic [SEQ_W-1:0]     seq;
    logic [FRAME_W-1:0]   x;
    logic [FRAME_W-1:0]   y;
    int unsigned          beats;
    int unsigned          next_target;
    logic [3:0]           discard;
    longint               index;
    longint               issued;
  } quad_state_t;

  tb_random                rng;
  logic        [TAG_W-1:0] free_tags           [       $];
  bit                      busy                [NUM_TAGS];
  quad_state_t             state               [NUM_TAGS];
  longint                  issued = 0;
  int unsigned             in_flight = 0;
  int unsigned             burst_left = BURST;
  longint                  last_first = -1;
  int                      log_fd;

  longint                  stat_beats = 0;
  longint                  stat_ascending = 0;
  longint                  stat_descending = 0;

  initial begin
    tb_config::load();
    rng    = new(tb_config::seed, SALT);
    log_fd = $fopen(join_path(tb_config::scene_dir, "shade_log.txt"), "w");
    if (log_fd == 0) tb_error("cannot write shade_log.txt");
    else $fdisplay(log_fd, "modes %0d %0d", tb_config::shade_alpha, tb_config::shade_discard);
  end

  function automatic int unsigned beats_of(logic [PASS_ID_W-1:0] pass);
    return pass_targets[pass] <= 0 ? 1 : pass_targets[pass];
  endfunction

  // Newest-first order shows when quads leave in bursts, each after the
  // previous burst has returned.
  function automatic bit may_issue();
    if (issued >= QUADS || free_tags.size() == 0) return 1'b0;
    if (tb_config::shader_newest) return burst_left > 0 || in_flight == 0;
    return rng.chance(60);
  endfunction

  // Like the design, the driver stays idle until its reset synchronizer
  // would release it.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_valid_o   <= 1'b0;
      quad_o         <= '0;
      result_ready_o <= 1'b0;
      free_tags.delete();
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        free_tags.push_back(TAG_W'(tag));
        busy[tag] = 1'b0;
      end
      in_flight  = 0;
      burst_left = BURST;
      last_first = -1;
    end else if (!core_reset) begin
      shader_issue_t next;
      int            tag;
      int            pick;

      // Results
      if (result_valid_i && result_ready_o) begin
        for (int lane = 0; lane < QUADS_PER_CLK; lane++) begin
          shader_result_t beat;
          if (!result_i.valid[lane]) continue;
          beat = result_i.res[lane];
          tag  = beat.tag;
          stat_beats++;
          if (!busy[tag]) begin
            tb_error($sformatf("selftest: result for tag %0d not in flight", tag));
            continue;
          end
          if (beat.target != state[tag].next_target)
            tb_error($sformatf(
                     "selftest: tag %0d target %0d, expected %0d",
                     tag,
                     beat.target,
                     state[tag].next_target
                     ));
          if (beat.last != (state[tag].next_target == state[tag].beats - 1))
            tb_error($sformatf(
                     "selftest: tag %0d last %0d on target %0d of %0d",
                     tag,
                     beat.last,
                     beat.target,
                     state[tag].beats
                     ));
          if (state[tag].next_target == 0) begin
            state[tag].discard = beat.discard;
            if (cycle - state[tag].issued < longint'(tb_config::shader_min))
              tb_error($sformatf(
                       "selftest: tag %0d returned after %0d cycles", tag, cycle - state[tag].issued
                       ));
            if (state[tag].index < last_first) stat_descending++;
            else stat_ascending++;
            last_first = state[tag].index;
          end else if (beat.discard != state[tag].discard) begin
            tb_error($sformatf("selftest: tag %0d discard changed between beats", tag));
          end
          if (log_fd != 0) begin
            $fwrite(log_fd, "%02h %06h %04h %04h %0d %01h", state[tag].pass, state[tag].seq,
                    state[tag].x, state[tag].y, beat.target, beat.discard);
            for (int p = 0; p < 4; p++)
            for (int c = 0; c < 4; c++) $fwrite(log_fd, " %08h", beat.color[p][c]);
            $fwrite(log_fd, "\n");
          end
          state[tag].next_target++;
          if (beat.last) begin
            busy[tag] = 1'b0;
            free_tags.push_back(TAG_W'(tag));
            in_flight--;
          end
        end
      end

      // Issue handshake
      if (quad_valid_o && quad_ready_i) begin
        for (int lane = 0; lane < QUADS_PER_CLK; lane++) begin
          if (!quad_o.valid[lane]) continue;
          tag = quad_o.quad[lane].tag;
          state[tag].issued = cycle;
        end
      end

      // Next issue beat
      if (!quad_valid_o || quad_ready_i) begin
        next = '0;
        for (int lane = 0; lane < QUADS_PER_CLK; lane++) begin
          if (!may_issue()) break;
          pick = rng.range(0, free_tags.size() - 1);
          tag  = free_tags[pick];
          free_tags.delete(pick);

          // Deliberate fault: reuse a tag that is still in flight
          if (fault == "dup_tag" && issued == FAULT_AT && in_flight > 0) begin
            free_tags.push_back(TAG_W'(tag));
            do tag = rng.range(0, NUM_TAGS - 1); while (!busy[tag]);
          end

          busy[tag]                = 1'b1;
          state[tag].pass          = PASS_ID_W'(rng.range(0, 3));
          state[tag].seq           = SEQ_W'(rng.next());
          state[tag].x             = FRAME_W'(rng.range(0, 8191) * 2);
          state[tag].y             = FRAME_W'(rng.range(0, 8191) * 2);
          state[tag].beats         = beats_of(state[tag].pass);
          state[tag].next_target   = 0;
          state[tag].index         = issued;
          next.valid[lane]         = 1'b1;
          next.quad[lane].tag      = TAG_W'(tag);
          next.quad[lane].pass     = state[tag].pass;
          next.quad[lane].seq      = state[tag].seq;
          next.quad[lane].attr     = ADDR_W'(rng.next()) << 5;
          next.quad[lane].x        = state[tag].x;
          next.quad[lane].y        = state[tag].y;
          next.quad[lane].pix_mask = 4'(rng.range(1, 15));
          issued++;
          in_flight++;
          if (tb_config::shader_newest) begin
            if (burst_left == 0) burst_left = BURST;
            burst_left--;
          end
        end
        quad_valid_o <= |next.valid;
        quad_o       <= next;
      end

      result_ready_o <= rng.chance(80);
    end
  end

  assign done_o = issued >= QUADS && in_flight == 0 && !quad_valid_o;

  final begin
    if (log_fd != 0) $fclose(log_fd);
  end

endmodule
