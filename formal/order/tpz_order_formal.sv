// =============================================================================
// tpz_order_formal.sv : retire order harness, 4 tags, 2 positions
// =============================================================================
module tpz_order_formal
  import tpz_pkg::*;
  import tpz_order_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       issue_valid_i,
    input logic       issue_pos_i,
    input logic       quad_ready_i,
    input logic       result_valid_i,
    input logic [1:0] result_tag_i,
    input logic       retire_ready_i,
    input logic       wb_valid_i,
    input logic [1:0] wb_tag_i
);

  localparam int unsigned TAGS = 4;
  localparam int unsigned POSITIONS = 2;
  localparam int unsigned COUNT_W = 4;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                                        issue_ready;
  quad_beat_t                                  issue;
  logic                                        quad_valid;
  shader_issue_t                               quad;
  logic                                        result_ready;
  shader_return_t                              result;
  logic                                        retire_valid;
  retire_beat_t                                retire;
  logic                                        drained;
  logic           [   SLOT_W-1:0]              drained_slot;
  logic                                        idle;

  // Per position, quads issued and quads written back, modulo 16
  logic           [POSITIONS-1:0][COUNT_W-1:0] issued_q;
  logic           [POSITIONS-1:0][COUNT_W-1:0] done_q;

  always_comb begin
    issue                = '0;
    issue.valid[0]       = 1'b1;
    issue.quad[0].pos    = QUAD_POS_W'(issue_pos_i);
    issue.quad[0].seq    = SEQ_W'(issued_q[issue_pos_i]);
    issue.quad[0].attr   = ADDR_W'(issue_pos_i);
    issue.quad[0].cov[0] = '1;
    result               = '0;
    result.valid[0]      = 1'b1;
    result.res[0].tag    = TAG_W'(result_tag_i);
    result.res[0].last   = 1'b1;
  end

  tpz_order #(
      .TAGS     (TAGS),
      .POSITIONS(POSITIONS)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_i        ('0),
      .part_i        ('0),
      .render_pass_i ('0),
      .issue_valid_i (issue_valid_i),
      .issue_ready_o (issue_ready),
      .issue_i       (issue),
      .quad_valid_o  (quad_valid),
      .quad_ready_i  (quad_ready_i),
      .quad_o        (quad),
      .result_valid_i(result_valid_i),
      .result_ready_o(result_ready),
      .result_i      (result),
      .retire_valid_o(retire_valid),
      .retire_ready_i(retire_ready_i),
      .retire_o      (retire),
      .wb_done_i     (wb_valid_i),
      .wb_done_tag_i (TAG_W'(wb_tag_i)),
      .drained_o     (drained),
      .drained_slot_o(drained_slot),
      .idle_o        (idle)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic                         init_q = 1'b1;
  logic                         held_valid_q;
  logic                         held_pos_q;
  logic [TAGS-1:0]              awaiting_q;  // issued to the shader, no result yet
  logic [TAGS-1:0]              retired_q;  // retired, no write-back yet
  logic [TAGS-1:0][COUNT_W-1:0] ticket_q;
  logic [TAGS-1:0]              tag_pos_q;

  logic                         issue_fire;
  logic                         quad_fire;
  logic                         result_fire;
  logic                         retire_fire;
  logic [     1:0]              quad_tag;
  logic [     1:0]              retire_tag;

  assign issue_fire  = issue_valid_i && issue_ready;
  assign quad_fire   = quad_valid && quad_ready_i && quad.valid[0];
  assign result_fire = result_valid_i && result_ready;
  assign retire_fire = retire_valid && retire_ready_i && retire.valid[0];
  assign quad_tag    = quad.quad[0].tag[1:0];
  assign retire_tag  = retire.quad[0].tag[1:0];

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      awaiting_q   <= '0;
      retired_q    <= '0;
      issued_q     <= '0;
      done_q       <= '0;
    end else begin
      held_valid_q <= issue_valid_i && !issue_ready;
      held_pos_q   <= issue_pos_i;
      if (issue_fire) begin
        issued_q[issue_pos_i] <= issued_q[issue_pos_i] + 1'b1;
      end
      if (quad_fire) begin
        awaiting_q[quad_tag] <= 1'b1;
        ticket_q[quad_tag]   <= COUNT_W'(quad.quad[0].seq);
        tag_pos_q[quad_tag]  <= quad.quad[0].attr[0];
      end
      if (result_fire) begin
        awaiting_q[result_tag_i] <= 1'b0;
      end
      if (retire_fire && retire.quad[0].last) begin
        retired_q[retire_tag] <= 1'b1;
      end
      if (wb_valid_i) begin
        retired_q[wb_tag_i]         <= 1'b0;
        done_q[tag_pos_q[wb_tag_i]] <= done_q[tag_pos_q[wb_tag_i]] + 1'b1;
      end
    end
  end

  // Reset first, then never again
  always_comb begin
    assume (rst_ni == !init_q);
    // A beat stays up, unchanged, until taken
    if (held_valid_q) begin
      assume (issue_valid_i && issue_pos_i == held_pos_q);
    end
    // Results only for quads the shader holds, write-back only after retire
    if (result_valid_i) begin
      assume (awaiting_q[result_tag_i]);
    end
    if (wb_valid_i) begin
      assume (retired_q[wb_tag_i] && !(retire_fire && retire_tag == wb_tag_i));
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // These tie the design's per-tag state, its queues and the per-position
  // chains to the tickets, so that the retire-order assertions below hold
  // from any state that satisfies them. Each one is asserted, never assumed.
  localparam int unsigned QUEUE_DEPTH = 3;

  typedef logic [COUNT_W-1:0] ticket_t;

  // Ticket of every tag, taken when the tag leaves issue stage 1
  ticket_t [TAGS-1:0] ghost_seq_q;

  always_ff @(posedge clk_i) begin
    if (u_order.i1_live[0]) begin
      ghost_seq_q[u_order.i1_tag[0][1:0]] <= ticket_t'(u_order.i1_quad_q[0].seq);
    end
  end

  // Stage of each tag
  logic          [TAGS-1:0]                       in_i1;
  logic          [TAGS-1:0][QUEUE_DEPTH-1:0]      in_issue_queue;
  logic          [TAGS-1:0]                       in_result;
  logic          [TAGS-1:0]                       in_pick;
  logic          [TAGS-1:0]                       in_beat;
  logic          [TAGS-1:0]                       in_read;
  logic          [TAGS-1:0][QUEUE_DEPTH-1:0]      in_retire_queue;
  logic          [TAGS-1:0]                       linked;
  logic          [TAGS-1:0]                       picked;
  logic          [TAGS-1:0][                 3:0] stage_count;
  logic          [TAGS-1:0]                       tag_pos;
  ticket_t       [POSITIONS-1:0]                  linked_count;
  ticket_t       [POSITIONS-1:0]                  chain_length;
  logic          [POSITIONS-1:0][            2:0] tags_at;
  logic          [POSITIONS-1:0][            2:0] youngest_at;

  // Queue entries in order from the head
  shader_issue_t [QUEUE_DEPTH-1:0]                issue_entry;
  logic          [QUEUE_DEPTH-1:0]                issue_entry_live;
  retire_t       [QUEUE_DEPTH-1:0]                retire_entry;
  logic          [QUEUE_DEPTH-1:0]                retire_entry_flag;
  logic          [QUEUE_DEPTH-1:0]                retire_entry_live;
  order_meta_t   [TAGS-1:0]                       meta_word;
  logic          [TAG_W-1:0]                      tail_word     [POSITIONS];

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      int index;
      index = (int'(u_order.u_shader_queue.rd_ptr_q) + i) % QUEUE_DEPTH;
      issue_entry[i] = shader_issue_t'(u_order.u_shader_queue.mem_q[index]);
      issue_entry_live[i] = i < int'(u_order.u_shader_queue.count_q);
      index = (int'(u_order.u_retire.g_lane[0].u_queue.rd_ptr_q) + i) % QUEUE_DEPTH;
      {retire_entry_flag[i], retire_entry[i]} = u_order.u_retire.g_lane[0].u_queue.mem_q[index];
      retire_entry_live[i] = i < int'(u_order.u_retire.g_lane[0].u_queue.count_q);
    end
    for (int t = 0; t < TAGS; t++) begin
      meta_word[t] = order_meta_t'(u_order.g_store[0].u_meta.g_flop.g_slice[0].mem_q[t]);
    end
    for (int p = 0; p < POSITIONS; p++) begin
      tail_word[p] = u_order.g_tail[0].u_tail.g_flop.g_slice[0].mem_q[p];
    end

    for (int t = 0; t < TAGS; t++) begin
      in_i1[t] = u_order.i1_live[0] && u_order.i1_tag[0] == TAG_W'(t);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        in_issue_queue[t][i] = issue_entry_live[i] && issue_entry[i].quad[0].tag == TAG_W'(t);
        in_retire_queue[t][i] = retire_entry_live[i] && retire_entry[i].tag == TAG_W'(t);
      end
      in_result[t] = u_order.res_valid_q[0] && u_order.res_q[0].tag == TAG_W'(t);
      in_pick[t] = u_order.u_retire.pick_valid_q && u_order.u_retire.pick_group_q == 2'(t);
      in_beat[t] = u_order.u_retire.seq_active_q && u_order.u_retire.seq_group_q == 2'(t);
      in_read[t] = u_order.u_retire.rd_valid_q && u_order.u_retire.rd_group_q == 2'(t);
      picked[t] = in_pick[t] || in_beat[t] || in_read[t] || (in_retire_queue[t] != '0)
               || retired_q[t];
      stage_count[t] = 4'(in_i1[t]) + 4'($countones(in_issue_queue[t])) + 4'(awaiting_q[t])
                     + 4'(in_result[t]) + 4'(u_order.complete_q[t] && !u_order.picked_q[t])
                     + 4'(in_pick[t]) + 4'(in_beat[t]) + 4'(in_read[t])
                     + 4'($countones(in_retire_queue[t])) + 4'(retired_q[t]);
      linked[t] = u_order.busy_q[t] && !in_i1[t];
      tag_pos[t] = u_order.tag_pos_q[t][0];
    end

    for (int p = 0; p < POSITIONS; p++) begin
      linked_count[p] = issued_q[p]
                      - ticket_t'(u_order.i1_live[0] && u_order.i1_quad_q[0].pos[0] == p)
                      - ticket_t'(u_order.in_valid_q && u_order.in_beat_q.quad[0].pos[0] == p);
      chain_length[p] = linked_count[p] - done_q[p];
      tags_at[p] = '0;
      youngest_at[p] = '0;
      for (int t = 0; t < TAGS; t++) begin
        if (linked[t] && tag_pos[t] == p) begin
          tags_at[p] = tags_at[p] + 1'b1;
          if (ghost_seq_q[t] + 1'b1 == linked_count[p]) youngest_at[p] = youngest_at[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Fixed harness values and the queue pointers
      assert (u_order.beats_per_quad_q == 1);
      assert (u_order.end_seen_q == '0);
      assert (u_order.u_shader_queue.count_q <= QUEUE_DEPTH);
      assert (u_order.u_shader_queue.rd_ptr_q < QUEUE_DEPTH);
      assert (int'(u_order.u_shader_queue.wr_ptr_q) ==
              (int'(u_order.u_shader_queue.rd_ptr_q) + int'(u_order.u_shader_queue.count_q))
              % QUEUE_DEPTH);
      if (u_order.u_shader_queue.count_q != '0) begin
        assert (u_order.u_shader_queue.head_q ==
                u_order.u_shader_queue.mem_q[u_order.u_shader_queue.rd_ptr_q]);
      end
      assert (u_order.u_retire.g_lane[0].u_queue.count_q <= QUEUE_DEPTH);
      assert (u_order.u_retire.g_lane[0].u_queue.rd_ptr_q < QUEUE_DEPTH);
      assert (int'(u_order.u_retire.g_lane[0].u_queue.wr_ptr_q) ==
              (int'(u_order.u_retire.g_lane[0].u_queue.rd_ptr_q)
               + int'(u_order.u_retire.g_lane[0].u_queue.count_q)) % QUEUE_DEPTH);
      if (u_order.u_retire.g_lane[0].u_queue.count_q != '0) begin
        assert (u_order.u_retire.g_lane[0].u_queue.head_q ==
                u_order.u_retire.g_lane[0].u_queue.mem_q[
                    u_order.u_retire.g_lane[0].u_queue.rd_ptr_q]);
      end
      assert (32'(u_order.issue_count) + 32'(u_order.i1_valid_q) <= QUEUE_DEPTH);
      assert (32'(u_order.u_retire.queue_count) + 32'(u_order.u_retire.rd_valid_q)
              <= QUEUE_DEPTH);

      // The free group count lags by one clock and one allocation at most,
      // and a held beat always has a free group
      assert (32'($countones(u_order.group_free)) + 32'(u_order.i1_valid_q)
              >= 32'(u_order.free_groups_q));
      assert (32'($countones(u_order.group_free)) >= 32'(u_order.in_needs_group));

      // Pick summaries agree with the requests they were taken from
      if (u_order.u_alloc.any_q != '0) assert (u_order.group_free != '0);
      if (u_order.u_retire.u_pick.any_q != '0) assert (u_order.ready != '0);
      if (u_order.u_retire.u_pick.upper_q != '0) begin
        assert ((u_order.ready & u_order.u_retire.u_pick.start_mask_q) != '0);
      end

      if (u_order.res_valid_q[0]) assert (u_order.res_q[0].tag < TAGS);

      // The issue register holds the quad numbered after stage 1's
      if (u_order.in_valid_q) begin
        assert (u_order.in_beat_q.valid[0]);
        assert (!u_order.in_beat_q.quad[0].tile_end);
        assert (u_order.in_beat_q.quad[0].slot == '0);
        assert (u_order.in_beat_q.quad[0].pos < POSITIONS);
        assert (u_order.in_beat_q.quad[0].attr == ADDR_W'(u_order.in_beat_q.quad[0].pos));
        assert (ticket_t'(u_order.in_beat_q.quad[0].seq) ==
                linked_count[u_order.in_beat_q.quad[0].pos[0]]
                + ticket_t'(u_order.i1_live[0]
                            && u_order.i1_quad_q[0].pos == u_order.in_beat_q.quad[0].pos));
      end

      // Issue stage 1 holds the quad numbered next at its position
      if (u_order.i1_valid_q) begin
        assert (u_order.i1_lane_valid_q[0]);
        assert (u_order.i1_quad_q[0].slot == '0);
        assert (u_order.i1_quad_q[0].pos < POSITIONS);
        assert (u_order.i1_quad_q[0].attr == ADDR_W'(u_order.i1_quad_q[0].pos));
        assert (ticket_t'(u_order.i1_quad_q[0].seq) ==
                linked_count[u_order.i1_quad_q[0].pos[0]]);
        assert (u_order.busy_q[u_order.i1_group_q]);
      end

      // Every busy tag is in exactly one stage, and a free tag in none
      for (int t = 0; t < TAGS; t++) begin
        assert (stage_count[t] == 4'(u_order.busy_q[t]));
        if (!linked[t]) begin
          assert (!u_order.complete_q[t] || u_order.picked_q[t]);
        end
        if (linked[t]) begin
          assert (u_order.tag_slot_q[t] == '0);
          assert (u_order.tag_pos_q[t] < POSITIONS);
          assert (meta_word[t].pos == u_order.tag_pos_q[t]);
          assert (meta_word[t].slot == '0);
          assert (u_order.picked_q[t] == picked[t]);
          if (u_order.complete_q[t]) assert (u_order.beats_q[t] == 1);
          if (!u_order.complete_q[t]) assert (u_order.beats_q[t] == 0);
          if (picked[t]) assert (u_order.complete_q[t] && u_order.head_q[t]);
          if (awaiting_q[t] || in_result[t] || in_issue_queue[t] != '0) begin
            assert (!u_order.complete_q[t] && !u_order.picked_q[t]);
          end
          if (in_issue_queue[t] == '0) begin
            assert (ticket_q[t] == ghost_seq_q[t]);
            assert (tag_pos_q[t] == tag_pos[t]);
          end

          // Chain of its position
          assert (ticket_t'(ghost_seq_q[t] - done_q[tag_pos[t]]) < chain_length[tag_pos[t]]);
          assert (u_order.head_q[t] == (ghost_seq_q[t] == done_q[tag_pos[t]]));
          assert (u_order.has_next_q[t] == (ghost_seq_q[t] + 1'b1 != linked_count[tag_pos[t]]));
          if (u_order.has_next_q[t]) begin
            assert (linked[u_order.next_q[t][1:0]]);
            assert (u_order.next_q[t] < TAGS);
            assert (tag_pos[u_order.next_q[t][1:0]] == tag_pos[t]);
            assert (ghost_seq_q[u_order.next_q[t][1:0]] == ghost_seq_q[t] + 1'b1);
          end else begin
            assert (tail_word[tag_pos[t]] == TAG_W'(t));
          end
          for (int u = 0; u < TAGS; u++) begin
            if (u != t && linked[u] && tag_pos[u] == tag_pos[t]) begin
              assert (ghost_seq_q[u] != ghost_seq_q[t]);
            end
          end
        end
      end

      // Tail flags and chain lengths
      for (int p = 0; p < POSITIONS; p++) begin
        assert (3'(chain_length[p]) == tags_at[p]);
        assert (chain_length[p] <= TAGS);
        assert (u_order.tail_valid_q[0][p] == (chain_length[p] != '0));
        assert (youngest_at[p] == 3'(chain_length[p] != '0));
      end
      for (int a = POSITIONS; a < 8; a++) begin
        assert (!u_order.tail_valid_q[0][a]);
      end
      if (u_order.fwd_valid_q[0]) begin
        assert (u_order.fwd_addr_q[0] < POSITIONS);
        assert (tail_word[u_order.fwd_addr_q[0][0]] == u_order.fwd_tag_q[0]);
      end
      if (u_order.i1_live[0] && u_order.prev_valid[0]) begin
        assert (u_order.prev_tag[0] == tail_word[u_order.i1_quad_q[0].pos[0]]);
      end

      // Issue queue entries carry their tag's ticket and position
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (issue_entry_live[i]) begin
          assert (issue_entry[i].valid[0]);
          assert (issue_entry[i].quad[0].tag < TAGS);
          assert (ticket_t'(issue_entry[i].quad[0].seq) ==
                  ghost_seq_q[issue_entry[i].quad[0].tag[1:0]]);
          assert (issue_entry[i].quad[0].attr[0] == tag_pos[issue_entry[i].quad[0].tag[1:0]]);
        end
      end

      // Retire path
      if (u_order.u_retire.pick_valid_q) assert (u_order.u_retire.pick_mask_q == 1'b1);
      if (u_order.u_retire.seq_active_q) begin
        assert (u_order.u_retire.seq_mask_q == 1'b1);
        assert (u_order.u_retire.seq_target_q == '0);
      end
      if (u_order.u_retire.rd_valid_q) begin
        assert (u_order.u_retire.rd_mask_q == 1'b1);
        assert (u_order.u_retire.rd_last_q);
        assert (u_order.meta_rd_data[0].pos == u_order.tag_pos_q[u_order.u_retire.rd_group_q]);
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (retire_entry_live[i]) begin
          assert (retire_entry_flag[i]);
          assert (retire_entry[i].last);
          assert (retire_entry[i].tag < TAGS);
          assert (retire_entry[i].pos == u_order.tag_pos_q[retire_entry[i].tag[1:0]]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A quad retires only as the oldest quad at its position that has not
  // written back, so retire order at each position follows issue order.
  always_comb begin
    if (rst_ni && retire_fire) begin
      assert (ticket_q[retire_tag] == done_q[tag_pos_q[retire_tag]]);
      assert (!awaiting_q[retire_tag] && !retired_q[retire_tag]);
      assert (retire.quad[0].pos[0] == tag_pos_q[retire_tag]);
    end
  end

  // Cover: a younger quad's result is in before the older quad at its
  // position has written back
  logic [TAGS-1:0] early_q;

  always_ff @(posedge clk_i) begin
    if (result_fire) begin
      early_q[result_tag_i] <= ticket_q[result_tag_i] != done_q[tag_pos_q[result_tag_i]];
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (retire_fire && early_q[retire_tag] && ticket_q[retire_tag] == COUNT_W'(1));
    end
  end

endmodule
