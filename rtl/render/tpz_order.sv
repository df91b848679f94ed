// =============================================================================
// tpz_order.sv : ordering buffer, shader issue and ordered retire
// =============================================================================
`include "tpz_assert.svh"

module tpz_order
  import tpz_pkg::*;
  import tpz_order_pkg::*;
#(
    parameter int unsigned TAGS      = NUM_TAGS,
    parameter int unsigned POSITIONS = 1 << QUAD_POS_W
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pass_desc_t                                    desc_i,
    input  partition_t                                    part_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [    PASS_ID_W-1:0]            render_pass_i,
    // Quads from early depth
    input  logic                                          issue_valid_i,
    output logic                                          issue_ready_o,
    input  quad_beat_t                                    issue_i,
    // Shader cores
    output logic                                          quad_valid_o,
    input  logic                                          quad_ready_i,
    output shader_issue_t                                 quad_o,
    input  logic                                          result_valid_i,
    output logic                                          result_ready_o,
    input  shader_return_t                                result_i,
    // Retire to late depth and blend
    output logic                                          retire_valid_o,
    input  logic                                          retire_ready_i,
    output retire_beat_t                                  retire_o,
    input  logic           [QUADS_PER_CLK-1:0]            wb_done_i,
    input  logic           [QUADS_PER_CLK-1:0][TAG_W-1:0] wb_done_tag_i,
    // Slot drain
    output logic                                          drained_o,
    output logic           [       SLOT_W-1:0]            drained_slot_o,
    output logic                                          idle_o
);

  localparam int unsigned GROUPS = TAGS / ORD_LANES;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned LANE_POSITIONS = POSITIONS / ORD_LANES;
  localparam int unsigned TAIL_DEPTH = NUM_SLOTS * LANE_POSITIONS;
  localparam int unsigned TAIL_ADDR_W = $clog2(TAIL_DEPTH);
  localparam int unsigned RESULT_DEPTH = GROUPS * MAX_TARGETS;
  localparam int unsigned RESULT_ADDR_W = $clog2(RESULT_DEPTH);
  localparam int unsigned PENDING_W = $clog2(TAGS + 1);
  localparam int unsigned ISSUE_COUNT_W = $clog2(ORD_ISSUE_DEPTH + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(QUADS_PER_CLK + 1);
  localparam int unsigned FREE_COUNT_MAX = 3;
  localparam int unsigned FREE_COUNT_W = 2;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUPS + 1);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // In the Wide build lane l holds the quads at positions with pos mod 2 = l,
  // so every per-lane table sees at most one access of each kind per clock.
  function automatic int lane_of(logic [QUAD_POS_W-1:0] pos);
    lane_of = int'(pos) % ORD_LANES;
  endfunction

  function automatic logic [TAIL_ADDR_W-1:0] tail_addr(logic [SLOT_W-1:0] slot,
                                                       logic [QUAD_POS_W-1:0] pos);
    tail_addr = TAIL_ADDR_W'(int'(slot) * LANE_POSITIONS
                            + (int'(pos) / ORD_LANES) % LANE_POSITIONS);
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(logic [GROUP_W-1:0] group, int lane);
    tag_of = TAG_W'(int'(group) * ORD_LANES + lane);
  endfunction

  function automatic logic [GROUP_W-1:0] group_of(logic [TAG_W-1:0] tag);
    group_of = GROUP_W'(int'(tag) / ORD_LANES);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                                    alive_q;

  // Per tag
  logic [       TAGS-1:0]                  busy_q;
  logic [       TAGS-1:0]                  head_q;
  logic [       TAGS-1:0]                  complete_q;
  logic [       TAGS-1:0]                  picked_q;
  logic [       TAGS-1:0]                  has_next_q;
  logic [       TAGS-1:0][      TAG_W-1:0] next_q;
  logic [       TAGS-1:0][ORD_BEATS_W-1:0] beats_q;
  logic [       TAGS-1:0][     SLOT_W-1:0] tag_slot_q;
  logic [       TAGS-1:0][ QUAD_POS_W-1:0] tag_pos_q;

  // Per position: a quad is in flight there while its bit is set, and the
  // youngest one is held in the tail RAM
  logic [  ORD_LANES-1:0][ TAIL_DEPTH-1:0] tail_valid_q;

  // Per slot
  logic [  NUM_SLOTS-1:0][  PENDING_W-1:0] pending_q;
  logic [  NUM_SLOTS-1:0]                  end_seen_q;

  logic [ORD_BEATS_W-1:0]                  beats_per_quad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q          <= 1'b0;
      beats_per_quad_q <= ORD_BEATS_W'(1);
    end else begin
      alive_q <= 1'b1;
      beats_per_quad_q <= (desc_i.num_targets == '0) ? ORD_BEATS_W'(1)
                                                     : ORD_BEATS_W'(desc_i.num_targets);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  // The beat is registered before the lane select, because its input paths
  // carry hold padding and in the Wide build the select behind them did not
  // fit the clock. A held beat has no tag yet, so it is counted against the
  // free groups, with the group taken in the last clock, before another beat
  // is accepted.
  logic                          in_valid_q;
  quad_beat_t                    in_beat_q;
  logic                          in_take;
  logic                          in_needs_group;
  logic                          issue_fire;
  logic       [FREE_COUNT_W-1:0] free_groups_q;
  logic                          group_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (issue_fire) begin
      in_valid_q <= 1'b1;
    end else if (in_take) begin
      in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      in_beat_q <= issue_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue stage 0: allocate a tag group, read the tail
  // ---------------------------------------------------------------------------
  logic                      in_tile_end;
  logic  [    ORD_LANES-1:0] in_lane_valid;
  quad_t [    ORD_LANES-1:0] in_lane_quad;
  logic  [       GROUPS-1:0] group_free;
  logic                      alloc_found;
  logic  [       GROUPS-1:0] alloc_grant;
  logic  [      GROUP_W-1:0] alloc_group;
  logic                      issue_quads;
  logic  [ISSUE_COUNT_W-1:0] issue_count;

  logic                      i1_valid_q;
  logic  [      GROUP_W-1:0] i1_group_q;
  logic  [    ORD_LANES-1:0] i1_lane_valid_q;
  quad_t [    ORD_LANES-1:0] i1_quad_q;

  assign in_tile_end = in_beat_q.valid[0] && in_beat_q.quad[0].tile_end;

  always_comb begin
    in_lane_valid = '0;
    for (int l = 0; l < ORD_LANES; l++) begin
      in_lane_quad[l] = in_beat_q.quad[0];
      for (int q = 0; q < QUADS_PER_CLK; q++) begin
        if (in_beat_q.valid[q] && !in_tile_end && lane_of(in_beat_q.quad[q].pos) == l) begin
          in_lane_valid[l] = 1'b1;
          in_lane_quad[l]  = in_beat_q.quad[q];
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      group_free[k] = ~|busy_q[k*ORD_LANES+:ORD_LANES];
    end
  end

  // A freed group is offered one clock after its last write-back
  tpz_order_pick #(
      .WIDTH  (GROUPS),
      .CLASSES(1),
      .ROTATE (1'b0)
  ) u_alloc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(group_free),
      .take_i   (issue_quads),
      .found_o  (alloc_found),
      .grant_o  (alloc_grant),
      .index_o  (alloc_group)
  );

  // The shader queue has room for everything in flight behind it
  assign in_take = in_valid_q && alive_q && alloc_found &&
                   (32'(issue_count) + 32'(i1_valid_q) < ORD_ISSUE_DEPTH);
  assign in_needs_group = in_valid_q && (in_lane_valid != '0);
  assign issue_quads = in_take && (in_lane_valid != '0);

  assign group_room = 32'(free_groups_q) > 32'(i1_valid_q) + 32'(in_needs_group);
  assign issue_ready_o = alive_q && (!in_valid_q || in_take) && group_room;
  assign issue_fire = issue_valid_i && issue_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q <= 1'b0;
    end else begin
      i1_valid_q <= issue_quads;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_quads) begin
      i1_group_q      <= alloc_group;
      i1_lane_valid_q <= in_lane_valid;
      i1_quad_q       <= in_lane_quad;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue stage 1: link behind the youngest quad at the position
  // ---------------------------------------------------------------------------
  logic [ORD_LANES-1:0]                  i1_live;
  logic [ORD_LANES-1:0][      TAG_W-1:0] i1_tag;
  logic [ORD_LANES-1:0][TAIL_ADDR_W-1:0] i1_addr;
  logic [ORD_LANES-1:0][      TAG_W-1:0] tail_rd_data;
  logic [ORD_LANES-1:0][      TAG_W-1:0] prev_tag;
  logic [ORD_LANES-1:0]                  prev_valid;
  logic [ORD_LANES-1:0]                  prev_done;
  logic [ORD_LANES-1:0]                  link;

  // The previous stage-1 write is not yet visible in the tail RAM
  logic [ORD_LANES-1:0]                  fwd_valid_q;
  logic [ORD_LANES-1:0][TAIL_ADDR_W-1:0] fwd_addr_q;
  logic [ORD_LANES-1:0][      TAG_W-1:0] fwd_tag_q;

  always_comb begin
    for (int l = 0; l < ORD_LANES; l++) begin
      i1_live[l] = i1_valid_q && i1_lane_valid_q[l];
      i1_tag[l] = tag_of(i1_group_q, l);
      i1_addr[l] = tail_addr(i1_quad_q[l].slot, i1_quad_q[l].pos);
      prev_tag[l]   = (fwd_valid_q[l] && fwd_addr_q[l] == i1_addr[l]) ? fwd_tag_q[l]
                                                                      : tail_rd_data[l];
      prev_valid[l] = tail_valid_q[l][i1_addr[l]];
      // An older quad whose write-back completes now is no longer waited on
      prev_done[l] = 1'b0;
      for (int w = 0; w < QUADS_PER_CLK; w++) begin
        prev_done[l] = prev_done[l] | (wb_done_i[w] && wb_done_tag_i[w] == prev_tag[l]);
      end
      link[l] = i1_live[l] && prev_valid[l] && !prev_done[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= '0;
    end else begin
      fwd_valid_q <= i1_live;
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_addr_q <= i1_addr;
    fwd_tag_q  <= i1_tag;
  end

  for (genvar l = 0; l < ORD_LANES; l++) begin : g_tail
    tpz_ram_1r1w #(
        .WIDTH(TAG_W),
        .DEPTH(TAIL_DEPTH)
    ) u_tail (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (issue_quads && in_lane_valid[l]),
        .rd_addr_i(tail_addr(in_lane_quad[l].slot, in_lane_quad[l].pos)),
        .rd_data_o(tail_rd_data[l]),
        .wr_en_i  (i1_live[l]),
        .wr_addr_i(i1_addr[l]),
        .wr_data_i(i1_tag[l]),
        .wr_mask_i('1)
    );
  end

  // ---------------------------------------------------------------------------
  // Shader issue queue
  // ---------------------------------------------------------------------------
  shader_issue_t shader_in;
  logic          shader_in_ready;

  always_comb begin
    shader_in = '0;
    for (int l = 0; l < ORD_LANES; l++) begin
      shader_in.valid[l]     = i1_live[l];
      shader_in.quad[l].tag  = i1_tag[l];
      shader_in.quad[l].pass = render_pass_i;
      shader_in.quad[l].seq  = i1_quad_q[l].seq;
      shader_in.quad[l].attr = i1_quad_q[l].attr;
      shader_in.quad[l].x    = i1_quad_q[l].x;
      shader_in.quad[l].y    = i1_quad_q[l].y;
      for (int p = 0; p < 4; p++) begin
        shader_in.quad[l].pix_mask[p] = |i1_quad_q[l].cov[p];
      end
    end
  end

  tpz_fifo #(
      .WIDTH($bits(shader_issue_t)),
      .DEPTH(ORD_ISSUE_DEPTH)
  ) u_shader_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (i1_valid_q),
      .in_ready_o (shader_in_ready),
      .in_data_i  (shader_in),
      .out_valid_o(quad_valid_o),
      .out_ready_i(quad_ready_i),
      .out_data_o (quad_o),
      .count_o    (issue_count)
  );

  // ---------------------------------------------------------------------------
  // Per-tag stores
  // ---------------------------------------------------------------------------
  logic           [   ORD_LANES-1:0] res_valid_q;
  shader_result_t [   ORD_LANES-1:0] res_q;
  logic           [   ORD_LANES-1:0] store_rd_en;
  logic           [     GROUP_W-1:0] store_rd_group;
  logic           [ORD_TARGET_W-1:0] store_rd_target;
  order_meta_t    [   ORD_LANES-1:0] meta_rd_data;
  order_result_t  [   ORD_LANES-1:0] result_rd_data;

  // In the Wide build a result must come back on the lane of its quad
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= '0;
    end else begin
      res_valid_q <= (result_valid_i && result_ready_o) ? result_i.valid : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    res_q <= result_i.res;
  end

  for (genvar l = 0; l < ORD_LANES; l++) begin : g_store
    order_meta_t   meta_wr;
    order_result_t result_wr;

    always_comb begin
      meta_wr.slot      = i1_quad_q[l].slot;
      meta_wr.pos       = i1_quad_q[l].pos;
      meta_wr.cov       = i1_quad_q[l].cov;
      meta_wr.back_face = i1_quad_q[l].back_face;
      meta_wr.plane     = i1_quad_q[l].plane;
      meta_wr.x         = i1_quad_q[l].x;
      meta_wr.y         = i1_quad_q[l].y;
      result_wr.discard = res_q[l].discard;
      result_wr.color   = res_q[l].color;
    end

    tpz_ram_1r1w #(
        .WIDTH($bits(order_meta_t)),
        .DEPTH(GROUPS)
    ) u_meta (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (store_rd_en[l]),
        .rd_addr_i(store_rd_group),
        .rd_data_o(meta_rd_data[l]),
        .wr_en_i  (i1_live[l]),
        .wr_addr_i(i1_group_q),
        .wr_data_i(meta_wr),
        .wr_mask_i('1)
    );

    tpz_ram_1r1w #(
        .WIDTH($bits(order_result_t)),
        .DEPTH(RESULT_DEPTH)
    ) u_result (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .rd_en_i(store_rd_en[l]),
        .rd_addr_i(RESULT_ADDR_W'(int'(store_rd_group) * MAX_TARGETS + int'(store_rd_target))),
        .rd_data_o(result_rd_data[l]),
        .wr_en_i(res_valid_q[l]),
        .wr_addr_i(RESULT_ADDR_W'(int'(group_of(
            res_q[l].tag
        )) * MAX_TARGETS + int'(res_q[l].target) % MAX_TARGETS)),
        .wr_data_i(result_wr),
        .wr_mask_i('1)
    );
  end

  // ---------------------------------------------------------------------------
  // Retire
  // ---------------------------------------------------------------------------
  logic [TAGS-1:0] ready;
  logic            pick;
  logic [TAGS-1:0] pick_tags;
  logic            retire_empty;

  assign ready = busy_q & head_q & complete_q & ~picked_q;

  tpz_order_retire #(
      .TAGS(TAGS)
  ) u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beats_i       (beats_per_quad_q),
      .ready_i       (ready),
      .busy_i        (busy_q),
      .pick_o        (pick),
      .pick_tags_o   (pick_tags),
      .rd_en_o       (store_rd_en),
      .rd_group_o    (store_rd_group),
      .rd_target_o   (store_rd_target),
      .meta_i        (meta_rd_data),
      .result_i      (result_rd_data),
      .retire_valid_o(retire_valid_o),
      .retire_ready_i(retire_ready_i),
      .retire_o      (retire_o),
      .empty_o       (retire_empty)
  );

  // ---------------------------------------------------------------------------
  // Tag state update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      head_q       <= '0;
      complete_q   <= '0;
      picked_q     <= '0;
      has_next_q   <= '0;
      beats_q      <= '0;
      tail_valid_q <= '0;
    end else begin
      // Allocation, from the one-hot grant so no index decode is needed
      for (int k = 0; k < GROUPS; k++) begin
        for (int l = 0; l < ORD_LANES; l++) begin
          if (issue_quads && in_lane_valid[l] && alloc_grant[k]) begin
            busy_q[k*ORD_LANES+l] <= 1'b1;
          end
        end
      end

      // Results. A result comes back on the lane of its tag, so each tag
      // compares against that lane alone and counts its own beats, with no
      // select of the counter by tag.
      for (int t = 0; t < TAGS; t++) begin
        if (res_valid_q[t%ORD_LANES] && res_q[t%ORD_LANES].tag == TAG_W'(t)) begin
          beats_q[t]    <= beats_q[t] + 1'b1;
          complete_q[t] <= (beats_q[t] + 1'b1) == beats_per_quad_q;
        end
      end

      // Retire picks
      for (int t = 0; t < TAGS; t++) begin
        if (pick && pick_tags[t]) begin
          picked_q[t] <= 1'b1;
        end
      end

      // Write-back done: hand the position to the next quad or close it
      for (int w = 0; w < QUADS_PER_CLK; w++) begin
        if (wb_done_i[w]) begin
          busy_q[wb_done_tag_i[w]] <= 1'b0;
          if (has_next_q[wb_done_tag_i[w]]) begin
            head_q[next_q[wb_done_tag_i[w]]] <= 1'b1;
          end else begin
            tail_valid_q[lane_of(tag_pos_q[wb_done_tag_i[w]])][
                tail_addr(tag_slot_q[wb_done_tag_i[w]], tag_pos_q[wb_done_tag_i[w]])] <= 1'b0;
          end
        end
      end

      // New quads, after the clears so a new tail wins
      for (int l = 0; l < ORD_LANES; l++) begin
        if (i1_live[l]) begin
          head_q[i1_tag[l]]           <= !link[l];
          complete_q[i1_tag[l]]       <= 1'b0;
          beats_q[i1_tag[l]]          <= '0;
          picked_q[i1_tag[l]]         <= 1'b0;
          has_next_q[i1_tag[l]]       <= 1'b0;
          tail_valid_q[l][i1_addr[l]] <= 1'b1;
          if (link[l]) begin
            has_next_q[prev_tag[l]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < ORD_LANES; l++) begin
      if (i1_live[l]) begin
        tag_slot_q[i1_tag[l]] <= i1_quad_q[l].slot;
        tag_pos_q[i1_tag[l]]  <= i1_quad_q[l].pos;
        if (link[l]) begin
          next_q[prev_tag[l]] <= i1_tag[l];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free group count
  // ---------------------------------------------------------------------------
  // Free groups at the last clock, saturating at 3. It is taken from the
  // registered busy flags alone, so no write-back input reaches it, and it
  // lags the frees by one clock, which only delays an issue.
  logic [GROUP_COUNT_W-1:0] free_total;
  logic [ FREE_COUNT_W-1:0] free_groups;

  assign free_total = GROUP_COUNT_W'($countones(group_free));
  assign free_groups = (32'(free_total) > FREE_COUNT_MAX) ? FREE_COUNT_W'(FREE_COUNT_MAX)
                                                         : FREE_COUNT_W'(free_total);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_groups_q <= '0;
    end else begin
      free_groups_q <= free_groups;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot drain
  // ---------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0][LANE_COUNT_W-1:0] slot_added;
  logic [NUM_SLOTS-1:0][LANE_COUNT_W-1:0] slot_removed;
  logic [NUM_SLOTS-1:0]                   drain_ready;
  logic                                   drained_q;
  logic [   SLOT_W-1:0]                   drained_slot_q;
  logic                                   drain_found;
  logic [   SLOT_W-1:0]                   drain_slot;

  // Quads are counted in stage 1, off the input path and still ahead of
  // their tile end
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_added[s]   = '0;
      slot_removed[s] = '0;
      for (int l = 0; l < ORD_LANES; l++) begin
        if (i1_live[l] && i1_quad_q[l].slot == SLOT_W'(s)) begin
          slot_added[s] = slot_added[s] + 1'b1;
        end
      end
      for (int w = 0; w < QUADS_PER_CLK; w++) begin
        if (wb_done_i[w] && tag_slot_q[wb_done_tag_i[w]] == SLOT_W'(s)) begin
          slot_removed[s] = slot_removed[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      drain_ready[s] = end_seen_q[s] && (pending_q[s] == '0);
    end
    drain_found = 1'b0;
    drain_slot  = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (drain_ready[s]) begin
        drain_found = 1'b1;
        drain_slot  = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      end_seen_q     <= '0;
      drained_q      <= 1'b0;
      drained_slot_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        pending_q[s] <= pending_q[s] + PENDING_W'(slot_added[s]) - PENDING_W'(slot_removed[s]);
      end

      if (drain_found) begin
        end_seen_q[drain_slot] <= 1'b0;
      end
      if (in_take && in_tile_end) begin
        end_seen_q[in_beat_q.quad[0].slot] <= 1'b1;
      end
      drained_q      <= drain_found;
      drained_slot_q <= drain_slot;
    end
  end

  assign drained_o = drained_q;
  assign drained_slot_o = drained_slot_q;
  assign result_ready_o = alive_q;
  assign idle_o         = alive_q && (busy_q == '0) && !in_valid_q && !i1_valid_q && !quad_valid_o &&
                          retire_empty && (end_seen_q == '0) && !drained_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [QUADS_PER_CLK-1:0] issue_lane_clash;
  logic [    ORD_LANES-1:0] res_bad;
  logic [QUADS_PER_CLK-1:0] wb_bad;
  logic [         TAGS-1:0] pick_bad;
  logic                     quad_after_end;
  logic                     input_tile_end;
  logic [    NUM_SLOTS-1:0] pending_short;

  assign input_tile_end = issue_i.valid[0] && issue_i.quad[0].tile_end;

  always_comb begin
    issue_lane_clash = '0;
    for (int q = 1; q < QUADS_PER_CLK; q++) begin
      issue_lane_clash[q] = issue_i.valid[q] && issue_i.valid[0] &&
          lane_of(issue_i.quad[q].pos) == lane_of(issue_i.quad[0].pos);
    end
    for (int l = 0; l < ORD_LANES; l++) begin
      res_bad[l] = res_valid_q[l] &&
                   (int'(res_q[l].tag) % ORD_LANES != l || int'(res_q[l].tag) >= TAGS ||
                    !busy_q[res_q[l].tag] || complete_q[res_q[l].tag] ||
                    ORD_BEATS_W'(res_q[l].target) >= beats_per_quad_q);
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pending_short[s] = 32'(pending_q[s]) + 32'(slot_added[s]) < 32'(slot_removed[s]);
    end
    quad_after_end = 1'b0;
    for (int l = 0; l < ORD_LANES; l++) begin
      quad_after_end = quad_after_end | (in_lane_valid[l] && end_seen_q[in_lane_quad[l].slot]);
    end
    pick_bad = pick ? (pick_tags & ~(head_q & complete_q)) : '0;
    for (int w = 0; w < QUADS_PER_CLK; w++) begin
      wb_bad[w] = wb_done_i[w] &&
                  (int'(wb_done_tag_i[w]) >= TAGS || !picked_q[wb_done_tag_i[w]] ||
                   !busy_q[wb_done_tag_i[w]]);
    end
  end

  `TPZ_ASSERT(a_order_issue_lanes, issue_valid_i |-> issue_lane_clash == '0)
  `TPZ_ASSERT(a_order_tile_end_alone, issue_valid_i && input_tile_end |-> issue_i.valid == 1)
  `TPZ_ASSERT(a_order_tile_end_once, in_take && in_tile_end |-> !end_seen_q[in_beat_q.quad[0].slot])
  `TPZ_ASSERT(a_order_no_quad_after_end, issue_quads |-> !quad_after_end)
  `TPZ_ASSERT(a_order_result_tag, res_bad == '0)
  `TPZ_ASSERT(a_order_wb_tag, wb_bad == '0)
  `TPZ_ASSERT(a_order_pending_count, pending_short == '0)
  `TPZ_ASSERT(a_order_targets, desc_i.num_targets <= 4'(MAX_TARGETS))
  `TPZ_ASSERT(a_order_shader_room, i1_valid_q |-> shader_in_ready)
  `TPZ_ASSERT(a_order_group_held, 32'($countones(group_free)) >= 32'(in_needs_group))
  `TPZ_ASSERT(a_order_retire_head, pick_bad == '0)
  `TPZ_ASSERT_HANDSHAKE(a_order_issue_stable, issue_valid_i, issue_ready_o, issue_i)
  `TPZ_ASSERT_HANDSHAKE(a_order_quad_stable, quad_valid_o, quad_ready_i, quad_o)
  `TPZ_ASSERT_KNOWN(a_order_issue_known, issue_i, issue_valid_i)
  `TPZ_ASSERT_KNOWN(a_order_result_known, result_i.valid, result_valid_i)
  `TPZ_ASSERT_KNOWN(a_order_wb_known, wb_done_i)
  `TPZ_ASSERT_KNOWN(a_order_ready_known, {issue_ready_o, result_ready_o, quad_valid_o,
                                          retire_valid_o, drained_o})

endmodule
