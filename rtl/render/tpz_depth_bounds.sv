// =============================================================================
// tpz_depth_bounds.sv : per-tile depth bounds and quad rejection
// =============================================================================
`include "tpz_assert.svh"

module tpz_depth_bounds
  import tpz_pkg::*;
  import tpz_depth_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  ds_desc_t                           ds_i,
    input  logic                               early_i,
    input  logic         [  FRAME_W-1:0]       width_i,
    input  logic         [  FRAME_W-1:0]       height_i,
    input  partition_t                         part_i,
    // Load jobs and their tile-buffer writes
    input  logic                               job_valid_i,
    input  tile_job_t                          job_i,
    input  logic                               load_wr_valid_i,
    input  tb_wr_t                             load_wr_i,
    // Rows in test order with their new depth
    input  logic                               row_valid_i,
    input  ds_row_ctrl_t                       row_i,
    input  logic         [    LANES-1:0][31:0] value_i,
    input  logic         [    LANES-1:0][31:0] key_i,
    input  ds_range_t    [DS_HALVES-1:0]       half_range_i,
    input  logic                               row_nan_i,
    // The same rows two clocks later
    output logic                               row_valid_o,
    output ds_row_ctrl_t                       row_o,
    output logic         [    LANES-1:0][31:0] value_o,
    output logic                               row_skip_o,
    output logic         [          1:0]       rejects_o,
    output logic         [          1:0]       kept_o
);

  typedef logic [LANES-1:0][31:0] row_data_t;

  // ===========================================================================
  // Pass settings
  // ===========================================================================
  // The descriptor holds still for a whole render, so its fields are taken a
  // clock late to keep the render descriptor's fan-out off the compares.
  ds_fmt_e                         fmt_q;
  cmp_func_e                       func_q;
  logic                            early_q;
  logic                            depth_on;
  logic                            depth_writes;
  logic                            func_decides;
  logic                            widen_low;
  logic                            widen_high;
  logic                            track_on;
  logic                            track_high;
  logic            [          1:0] face_keeps;
  ds_bounds_mode_t                 settings_d;
  ds_bounds_mode_t                 settings_q;
  logic            [          1:0] face_keeps_d;
  logic            [DS_HALVES-1:0] stencil_keeps;

  always_comb begin
    logic depth_on_d;
    logic depth_writes_d;
    logic stencil_on_d;
    depth_on_d = ds_i.depth_test && ds_has_depth(ds_i.fmt);
    depth_writes_d = depth_on_d && ds_i.depth_write;
    stencil_on_d = ds_i.stencil_test && ds_has_stencil(ds_i.fmt);
    settings_d.depth_on = depth_on_d;
    settings_d.depth_writes = depth_writes_d;
    settings_d.func_decides = !(ds_i.depth_func inside {CMP_NEVER, CMP_ALWAYS});
    settings_d.widen_low = depth_writes_d
                  && (ds_i.depth_func inside {CMP_LESS, CMP_LEQUAL, CMP_NOTEQUAL, CMP_ALWAYS});
    settings_d.widen_high = depth_writes_d
                  && (ds_i.depth_func inside {CMP_GREATER, CMP_GEQUAL, CMP_NOTEQUAL, CMP_ALWAYS});
    settings_d.track_on = depth_writes_d && !stencil_on_d
                  && (ds_i.depth_func inside {CMP_LESS, CMP_LEQUAL, CMP_GREATER, CMP_GEQUAL});
    settings_d.track_high = ds_i.depth_func inside {CMP_LESS, CMP_LEQUAL};
    // A face keeps its stencil on a depth or stencil failure
    face_keeps_d[0] = !stencil_on_d || (ds_i.front.write_mask == '0)
                   || ((ds_i.front.fail_op == SOP_KEEP) && (ds_i.front.zfail_op == SOP_KEEP));
    face_keeps_d[1] = !stencil_on_d || (ds_i.back.write_mask == '0)
                   || ((ds_i.back.fail_op == SOP_KEEP) && (ds_i.back.zfail_op == SOP_KEEP));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt_q      <= DS_NONE;
      func_q     <= CMP_NEVER;
      early_q    <= 1'b0;
      settings_q <= '0;
      face_keeps <= '0;
    end else begin
      fmt_q      <= ds_i.fmt;
      func_q     <= ds_i.depth_func;
      early_q    <= early_i;
      settings_q <= settings_d;
      face_keeps <= face_keeps_d;
    end
  end

  assign depth_on    = settings_q.depth_on;
  assign depth_writes = settings_q.depth_writes;
  assign func_decides = settings_q.func_decides;
  assign widen_low   = settings_q.widen_low;
  assign widen_high  = settings_q.widen_high;
  assign track_on    = settings_q.track_on;
  assign track_high  = settings_q.track_high;

  // ===========================================================================
  // Bounds per slot
  // ===========================================================================
  // Bounds, candidates and ranges hold order keys of the pass's format, so
  // every comparison after the row input is a plain unsigned one.
  logic      [     NUM_SLOTS-1:0]                     known_q;
  logic      [     NUM_SLOTS-1:0]                     poisoned_q;
  logic      [     NUM_SLOTS-1:0][              31:0] low_q;
  logic      [     NUM_SLOTS-1:0][              31:0] high_q;
  logic      [     NUM_SLOTS-1:0]                     cand_valid_q;
  logic      [     NUM_SLOTS-1:0][              31:0] cand_q;
  logic      [     NUM_SLOTS-1:0][     DS_GROUPS-1:0] covered_q;
  logic      [     NUM_SLOTS-1:0][DS_GROUP_CNT_W-1:0] count_q;
  logic      [     NUM_SLOTS-1:0][DS_GROUP_CNT_W-1:0] target_q;

  // Updates of this clock, used ahead of their own stage
  logic                                               part_valid_q;
  logic                                               row_update;
  logic                                               load_update;
  logic                                               joins;
  logic                                               completes;

  // ===========================================================================
  // Load jobs: empty bounds and the quad groups inside the frame
  // ===========================================================================
  logic                                               job_valid_q;
  tile_job_t                                          job_q;
  logic      [DS_GROUP_CNT_W-1:0]                     job_target;
  logic      [               4:0]                     groups_x;
  logic      [               4:0]                     groups_y;
  logic                                               size_valid_q;
  logic      [        SLOT_W-1:0]                     size_slot_q;
  logic      [               4:0]                     groups_x_q;
  logic      [               4:0]                     groups_y_q;

  always_comb begin
    logic [      2:0] size_log2;
    logic [FRAME_W:0] x0;
    logic [FRAME_W:0] y0;
    logic [FRAME_W:0] right;
    logic [FRAME_W:0] bottom;
    logic [      5:0] width_px;
    logic [      5:0] height_px;
    size_log2 = part_i.tile_w[5] ? 3'd5 : (part_i.tile_w[4] ? 3'd4 : 3'd3);
    x0        = (FRAME_W + 1)'(job_q.tile_x) << size_log2;
    right     = (FRAME_W + 1)'(width_i) - x0;
    width_px  = (right >= (FRAME_W + 1)'(part_i.tile_w)) ? part_i.tile_w : 6'(right);
    size_log2 = part_i.tile_h[5] ? 3'd5 : (part_i.tile_h[4] ? 3'd4 : 3'd3);
    y0        = (FRAME_W + 1)'(job_q.tile_y) << size_log2;
    bottom    = (FRAME_W + 1)'(height_i) - y0;
    height_px = (bottom >= (FRAME_W + 1)'(part_i.tile_h)) ? part_i.tile_h : 6'(bottom);
    groups_x  = 5'((7'(width_px) + 7'(2 * DS_HALVES - 1)) >> DS_HALVES);
    groups_y  = 5'((7'(height_px) + 7'd1) >> 1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q  <= 1'b0;
      job_q        <= '0;
      size_valid_q <= 1'b0;
      size_slot_q  <= '0;
      groups_x_q   <= '0;
      groups_y_q   <= '0;
    end else begin
      job_valid_q  <= job_valid_i;
      size_valid_q <= job_valid_q;
      if (job_valid_i) begin
        job_q <= job_i;
      end
      if (job_valid_q) begin
        size_slot_q <= job_q.slot;
        groups_x_q  <= groups_x;
        groups_y_q  <= groups_y;
      end
    end
  end

  // Quad groups of the tile, a clock after its size
  assign job_target = DS_GROUP_CNT_W'(groups_x_q * groups_y_q);

  // ===========================================================================
  // Load writes: lowest and highest depth written per row
  // ===========================================================================
  logic                   load_valid_q;
  logic      [SLOT_W-1:0] load_slot_q;
  logic      [ LANES-1:0] load_lanes_q;
  row_data_t              load_key_q;
  logic                   merge_valid_q;
  logic      [SLOT_W-1:0] merge_slot_q;
  ds_range_t              merge_range_q;
  logic                   merge_nan_q;

  logic                   load_hit;
  logic      [SLOT_W-1:0] load_slot;

  // Slot whose depth slices hold the written row
  always_comb begin
    logic [SLICE_IDX_W:0] first;
    logic [SLICE_IDX_W:0] last;
    load_hit  = 1'b0;
    load_slot = '0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      first = (SLICE_IDX_W + 1)'(index[0] ? SLICES_PER_BANK : 0)
            + (index[1] ? (SLICE_IDX_W + 1)'(part_i.slot_slices) : '0)
            + (SLICE_IDX_W + 1)'(part_i.att_base[MAX_TARGETS]);
      last = first + (SLICE_IDX_W + 1)'(part_i.att_slices[MAX_TARGETS]);
      if ((index < int'(part_i.num_slots))
          && ((SLICE_IDX_W + 1)'(load_wr_i.slice) >= first)
          && ((SLICE_IDX_W + 1)'(load_wr_i.slice) < last)) begin
        load_hit  = 1'b1;
        load_slot = SLOT_W'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q  <= 1'b0;
      merge_valid_q <= 1'b0;
    end else begin
      load_valid_q  <= load_wr_valid_i && load_hit && ds_has_depth(fmt_q);
      merge_valid_q <= part_valid_q;
    end
  end

  // Bit 0 of a lane's mask is set only by writes of the depth part
  logic [LANES-1:0] load_any_q;
  logic             load_nan_q;

  always_ff @(posedge clk_i) begin
    load_slot_q <= load_slot;
    for (int lane = 0; lane < LANES; lane++) begin
      load_key_q[lane] <= ds_order_key(fmt_q, load_wr_i.data[32*lane+:32]);
    end
    load_nan_q <= 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      load_lanes_q[lane] <= load_wr_i.mask[32*lane];
      load_any_q[lane] <= load_wr_i.mask[32*lane] && !ds_is_nan(fmt_q, load_wr_i.data[32*lane+:32]);
      if (load_wr_i.mask[32*lane] && ds_is_nan(fmt_q, load_wr_i.data[32*lane+:32])) begin
        load_nan_q <= 1'b1;
      end
    end
  end

  // Range of each pair of lanes, of each group of four, then of the row, one
  // merge level per clock
  localparam int unsigned PAIRS = LANES / 2;

  ds_range_t [    PAIRS-1:0] load_pair;
  logic                      pair_valid_q;
  logic      [   SLOT_W-1:0] pair_slot_q;
  ds_range_t [    PAIRS-1:0] pair_range_q;
  logic                      pair_nan_q;
  ds_range_t [DS_HALVES-1:0] load_part;
  logic      [   SLOT_W-1:0] part_slot_q;
  ds_range_t [DS_HALVES-1:0] part_range_q;
  logic                      part_nan_q;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      ds_range_t first;
      ds_range_t second;
      first.any = load_any_q[2*pair];
      first.low = load_key_q[2*pair];
      first.high = load_key_q[2*pair];
      second.any = load_any_q[2*pair+1];
      second.low = load_key_q[2*pair+1];
      second.high = load_key_q[2*pair+1];
      load_pair[pair] = ds_key_range_merge(first, second);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= load_valid_q && (load_lanes_q != '0);
      part_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pair_slot_q  <= load_slot_q;
    pair_range_q <= load_pair;
    pair_nan_q   <= load_nan_q;
  end

  always_comb begin
    for (int h = 0; h < DS_HALVES; h++) begin
      load_part[h] = ds_key_range_merge(pair_range_q[2*h], pair_range_q[2*h+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    part_slot_q  <= pair_slot_q;
    part_range_q <= load_part;
    part_nan_q   <= pair_nan_q;
  end

  ds_range_t load_range;

  always_comb begin
    load_range = part_range_q[0];
    for (int h = 1; h < DS_HALVES; h++) begin
      load_range = ds_key_range_merge(load_range, part_range_q[h]);
    end
  end

  always_ff @(posedge clk_i) begin
    merge_slot_q  <= part_slot_q;
    merge_range_q <= load_range;
    merge_nan_q   <= part_nan_q;
  end

  // Known bounds of the slot widened by the merged row
  ds_range_t merged;

  always_comb begin
    ds_range_t held;
    held.any  = 1'b1;
    held.low  = low_q[merge_slot_q];
    held.high = high_q[merge_slot_q];
    merged    = ds_key_range_merge(held, merge_range_q);
  end

  // ===========================================================================
  // Rows: lowest and highest new depth over the covered lanes
  // ===========================================================================
  logic                         check_valid_q;
  ds_row_ctrl_t                 check_q;
  row_data_t                    check_value_q;
  row_data_t                    check_key_q;
  logic         [    LANES-1:0] check_unordered_q;
  ds_range_t                    check_range_q;
  logic                         check_nan_q;

  ds_range_t                    row_range;
  ds_range_t    [DS_HALVES-1:0] half_range;
  logic                         row_nan;

  // The ranges of each quad come with the row, then over the row
  assign half_range = half_range_i;
  assign row_nan    = row_nan_i;

  always_comb begin
    row_range = half_range[0];
    for (int h = 1; h < DS_HALVES; h++) begin
      row_range = ds_key_range_merge(row_range, half_range[h]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= row_valid_i;
    end
  end

  // Range of each quad over the rows of its test so far
  ds_range_t [DS_HALVES-1:0] visit_in_d;
  ds_range_t [DS_HALVES-1:0] visit_in_q;
  ds_range_t [DS_HALVES-1:0] check_visit_q;

  always_comb begin
    for (int h = 0; h < DS_HALVES; h++) begin
      visit_in_d[h] = (row_i.sample == '0) ? half_range[h] :
          ds_key_range_merge(visit_in_q[h], half_range[h]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      visit_in_q <= visit_in_d;
    end
  end

  always_ff @(posedge clk_i) begin
    check_q       <= row_i;
    check_value_q <= value_i;
    check_key_q   <= key_i;
    for (int lane = 0; lane < LANES; lane++) begin
      check_unordered_q[lane] <= ds_is_unordered(fmt_q, value_i[lane]);
    end
    check_range_q <= row_range;
    check_nan_q   <= row_nan;
    check_visit_q <= visit_in_d;
  end

  // Bounds of the incoming row's tile, taken a clock ahead so that the slot
  // select stays out of the check. A row of the same tile in the check stage
  // passes its update straight on.
  ds_tile_bounds_t view_d;
  ds_tile_bounds_t view_q;
  logic            view_covered_d;
  logic            view_covered_q;
  ds_tile_bounds_t next;
  logic            next_covered_same;
  logic            same_tile;

  always_comb begin
    same_tile         = check_valid_q && (check_q.slot == row_i.slot);
    view_d.known      = known_q[row_i.slot];
    view_d.low        = low_q[row_i.slot];
    view_d.high       = high_q[row_i.slot];
    view_d.cand_valid = cand_valid_q[row_i.slot];
    view_d.cand       = cand_q[row_i.slot];
    view_d.count      = count_q[row_i.slot];
    view_d.target     = target_q[row_i.slot];
    view_covered_d    = covered_q[row_i.slot][row_i.group];
    if (same_tile) begin
      view_d = next;
      if (check_q.group == row_i.group) begin
        view_covered_d = next_covered_same;
      end else if (completes) begin
        view_covered_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    view_q         <= view_d;
    view_covered_q <= view_covered_d;
  end

  // ===========================================================================
  // Check against the bounds of the row's tile
  // ===========================================================================
  // Each comparison below uses one or two of its three fields.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   SLOT_W-1:0] slot;
  logic                 known;
  logic [         31:0] low;
  logic [         31:0] high;
  logic                 low_is_high;
  logic                 high_below_low;
  logic [    LANES-1:0] lane_fails;
  logic [DS_HALVES-1:0] reject_enable;
  logic                 row_skip;

  always_comb begin
    ds_order_t order;
    slot = check_q.slot;
    known = view_q.known;
    low = view_q.low;
    high = view_q.high;
    order = ds_key_order(low, high);
    low_is_high = order.equal;
    order = ds_key_order(high, low);
    high_below_low = order.less;

    for (int h = 0; h < DS_HALVES; h++) begin
      stencil_keeps[h] = face_keeps[check_q.back_face[h]];
      reject_enable[h] = early_q && known && depth_on && func_decides && stencil_keeps[h];
    end

    for (int lane = 0; lane < LANES; lane++) begin
      ds_order_t to_low;
      ds_order_t to_high;
      logic      fails;
      to_low            = ds_key_order(check_key_q[lane], low);
      to_high           = ds_key_order(check_key_q[lane], high);
      to_low.unordered  = check_unordered_q[lane];
      to_high.unordered = check_unordered_q[lane];
      unique case (func_q)
        CMP_LESS, CMP_LEQUAL: fails = !ds_compare(func_q, to_high);
        CMP_GREATER, CMP_GEQUAL: fails = !ds_compare(func_q, to_low);
        CMP_EQUAL: fails = !ds_compare(CMP_GEQUAL, to_low) || !ds_compare(CMP_LEQUAL, to_high);
        CMP_NOTEQUAL: fails = low_is_high && !ds_compare(CMP_NOTEQUAL, to_low);
        default: fails = 1'b0;
      endcase
      lane_fails[lane] = fails && reject_enable[lane/4];
    end

    row_skip = (check_q.active != '0) && ((lane_fails | ~check_q.active) == '1);
  end

  // Quads whose every covered sample failed, over the rows of one test
  logic [DS_HALVES-1:0] quad_fails_d;
  logic [DS_HALVES-1:0] quad_fails_q;
  logic [DS_HALVES-1:0] quad_covered_d;
  logic [DS_HALVES-1:0] quad_covered_q;
  logic [DS_HALVES-1:0] quad_rejected;
  logic [DS_HALVES-1:0] quad_kept;
  logic                 group_full_d;
  logic                 group_full_q;
  logic                 first_row;

  always_comb begin
    first_row = (check_q.sample == '0);
    group_full_d = (first_row ? 1'b1 : group_full_q)
                && ((check_q.active | ~check_q.in_frame) == '1);
    for (int h = 0; h < DS_HALVES; h++) begin
      quad_fails_d[h]   = (first_row ? 1'b1 : quad_fails_q[h])
                       && ((lane_fails[4*h+:4] | ~check_q.active[4*h+:4]) == '1);
      quad_covered_d[h] = (first_row ? 1'b0 : quad_covered_q[h]) || (check_q.active[4*h+:4] != '0);
      quad_rejected[h] = check_q.last && quad_fails_d[h] && quad_covered_d[h];
      quad_kept[h] = check_q.last && reject_enable[h] && !quad_fails_d[h] && quad_covered_d[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_fails_q   <= '0;
      quad_covered_q <= '0;
      group_full_q   <= 1'b0;
    end else if (check_valid_q) begin
      quad_fails_q   <= quad_fails_d;
      quad_covered_q <= quad_covered_d;
      group_full_q   <= group_full_d;
    end
  end


  // ===========================================================================
  // Update by the row: widening, tightening and NaN
  // ===========================================================================
  logic [31:0] row_low;
  logic [31:0] row_high;
  logic [31:0] cand_d;
  logic [31:0] tight;
  logic        kept_any;

  // The quads kept at the end of a test are all of them, one of the two
  // (Wide), or none. Each choice is compared with the candidate and the held
  // side ahead of the rejection, which then only selects.
  localparam int unsigned CHOICES = (DS_HALVES > 1) ? DS_HALVES + 1 : 1;

  ds_range_t [CHOICES-1:0]       choice_range;
  logic      [CHOICES-1:0][31:0] choice_value;
  logic      [CHOICES-1:0]       choice_beats_cand;
  logic      [CHOICES-1:0]       choice_beats_side;
  logic      [CHOICES-1:0]       choice_taken;

  always_comb begin
    ds_order_t        order;
    logic      [31:0] side;

    side = track_high ? high : low;

    // Both quads are merged here, not ahead of the register, to keep the
    // row stage at three merges in the Wide build
    choice_range[0] = check_visit_q[0];
    for (int h = 1; h < DS_HALVES; h++) begin
      choice_range[0] = ds_key_range_merge(choice_range[0], check_visit_q[h]);
    end
    for (int h = 1; h < CHOICES; h++) begin
      // Keeping quad h alone follows the rejection of the other one
      choice_range[h] = check_visit_q[h-1];
    end

    for (int choice = 0; choice < CHOICES; choice++) begin
      choice_value[choice] = track_high ? choice_range[choice].high : choice_range[choice].low;
      if (track_high) begin
        order = ds_key_order(view_q.cand, choice_value[choice]);
      end else begin
        order = ds_key_order(choice_value[choice], view_q.cand);
      end
      choice_beats_cand[choice] = order.less;
      if (track_high) begin
        order = ds_key_order(choice_value[choice], side);
      end else begin
        order = ds_key_order(side, choice_value[choice]);
      end
      choice_beats_side[choice] = order.less;
    end

    choice_taken    = '0;
    choice_taken[0] = (quad_rejected == '0);
    for (int h = 1; h < CHOICES; h++) begin
      choice_taken[h] = (quad_rejected == ~(DS_HALVES'(1) << (h - 1)));
    end
  end

  always_comb begin
    ds_order_t        order;
    ds_order_t        cand_order;
    logic      [31:0] row_value;
    logic             row_beats_cand;
    logic             row_beats_side;
    logic      [31:0] side;
    logic             take_row;

    row_low = low;
    order   = ds_key_order(check_range_q.low, low);
    if (widen_low && check_range_q.any && order.less) begin
      row_low = check_range_q.low;
    end

    row_high = high;
    order = ds_key_order(high, check_range_q.high);
    if (widen_high && check_range_q.any && order.less) begin
      row_high = check_range_q.high;
    end

    // Candidate at the end of a test: highest new depth of its quads that
    // were not rejected under LESS, lowest under GREATER
    kept_any       = 1'b0;
    row_value      = '0;
    row_beats_cand = 1'b0;
    row_beats_side = 1'b0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      if (choice_taken[choice]) begin
        kept_any       = choice_range[choice].any;
        row_value      = choice_value[choice];
        row_beats_cand = choice_beats_cand[choice];
        row_beats_side = choice_beats_side[choice];
      end
    end
    take_row = check_q.last && kept_any && (!view_q.cand_valid || row_beats_cand);
    cand_d = take_row ? row_value : view_q.cand;

    joins = track_on && check_q.last && group_full_d && (quad_rejected == '0) && !view_covered_q;
    completes = joins && ((view_q.count + 1'b1) == view_q.target);

    // The tightened side is never widened under the same function, so both
    // candidates are compared with its held value at once
    side = track_high ? high : low;
    if (track_high) begin
      cand_order = ds_key_order(view_q.cand, side);
    end else begin
      cand_order = ds_key_order(side, view_q.cand);
    end
    tight = (take_row ? row_beats_side : cand_order.less) ? cand_d : side;
  end

  // Bounds after the row, for the registers and for the row behind it
  always_comb begin
    next = view_q;
    next_covered_same = view_covered_q;
    if (row_update) begin
      next.low  = row_low;
      next.high = row_high;
      if (depth_writes && check_nan_q) begin
        next.known = 1'b0;
      end
      if (track_on && check_q.last) begin
        next.cand       = cand_d;
        next.cand_valid = view_q.cand_valid || kept_any;
      end
      if (completes) begin
        if (track_high) begin
          next.high = tight;
        end else begin
          next.low = tight;
        end
        next.count        = '0;
        next.cand_valid   = 1'b0;
        next_covered_same = 1'b0;
      end else if (joins) begin
        next.count        = view_q.count + 1'b1;
        next_covered_same = 1'b1;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Bound registers
  // ===========================================================================

  assign row_update  = check_valid_q && known;
  assign load_update = merge_valid_q && !poisoned_q[merge_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q      <= '0;
      poisoned_q   <= '0;
      low_q        <= '0;
      high_q       <= '0;
      cand_valid_q <= '0;
      cand_q       <= '0;
      covered_q    <= '0;
      count_q      <= '0;
      target_q     <= '0;
    end else begin
      // Rows of a tile in test order
      if (row_update) begin
        known_q[slot]      <= next.known;
        low_q[slot]        <= next.low;
        high_q[slot]       <= next.high;
        cand_valid_q[slot] <= next.cand_valid;
        cand_q[slot]       <= next.cand;
        count_q[slot]      <= next.count;
        if (depth_writes && check_nan_q) begin
          poisoned_q[slot] <= 1'b1;
        end
        if (completes) begin
          covered_q[slot] <= '0;
        end else if (joins) begin
          covered_q[slot][check_q.group] <= 1'b1;
        end
      end

      // Depth values written by a load job
      if (load_update) begin
        if (merge_nan_q) begin
          known_q[merge_slot_q]    <= 1'b0;
          poisoned_q[merge_slot_q] <= 1'b1;
        end else if (!known_q[merge_slot_q]) begin
          known_q[merge_slot_q] <= 1'b1;
          low_q[merge_slot_q]   <= merge_range_q.low;
          high_q[merge_slot_q]  <= merge_range_q.high;
        end else begin
          low_q[merge_slot_q]  <= merged.low;
          high_q[merge_slot_q] <= merged.high;
        end
      end

      // A new load job starts its tile with unknown bounds
      if (job_valid_i) begin
        known_q[job_i.slot]      <= 1'b0;
        poisoned_q[job_i.slot]   <= 1'b0;
        cand_valid_q[job_i.slot] <= 1'b0;
        covered_q[job_i.slot]    <= '0;
        count_q[job_i.slot]      <= '0;
      end
      if (size_valid_q) begin
        target_q[size_slot_q] <= job_target;
      end
    end
  end

  // ===========================================================================
  // Output rows
  // ===========================================================================
  logic               out_valid_q;
  ds_row_ctrl_t       out_q;
  row_data_t          out_value_q;
  logic               out_skip_q;
  logic         [1:0] rejects_q;
  logic         [1:0] kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_skip_q  <= 1'b0;
      rejects_q   <= '0;
      kept_q      <= '0;
    end else begin
      out_valid_q <= check_valid_q;
      out_skip_q  <= check_valid_q && row_skip;
      rejects_q   <= check_valid_q ? 2'($countones(quad_rejected)) : 2'd0;
      kept_q      <= check_valid_q ? 2'($countones(quad_kept)) : 2'd0;
    end
  end

  always_ff @(posedge clk_i) begin
    out_q       <= check_q;
    out_value_q <= check_value_q;
  end

  assign row_valid_o = out_valid_q;
  assign row_o       = out_q;
  assign value_o     = out_value_q;
  assign row_skip_o  = out_skip_q;
  assign rejects_o   = rejects_q;
  assign kept_o      = kept_q;

  // Only the depth, stencil and frame fields of the descriptor are read
  logic unused_inputs;
  assign unused_inputs = ^{ds_i, part_i, load_wr_i.addr, job_q, merged.any};

  // ===========================================================================
  // Checks and cover points
  // ===========================================================================
  // A tile's rows and its load writes never meet, and a job never starts on a
  // tile whose rows are still in this stage
  `TPZ_ASSERT(a_bounds_load_or_rows, row_update && load_update |-> slot != merge_slot_q)
  `TPZ_ASSERT(a_bounds_job_or_load, job_valid_i && load_update |-> job_i.slot != merge_slot_q)
  `TPZ_ASSERT(a_bounds_job_or_rows, job_valid_i && check_valid_q |-> job_i.slot != slot)
  `TPZ_ASSERT(a_bounds_count_range,
              row_update && track_on |-> (view_q.count < view_q.target) || (view_q.target == '0))
  `TPZ_ASSERT(a_bounds_view_load, row_valid_i && load_update |-> row_i.slot != merge_slot_q)
  `TPZ_ASSERT(a_bounds_view_job, row_valid_i && job_valid_i |-> row_i.slot != job_i.slot)
  `TPZ_ASSERT(a_bounds_view_target, row_valid_i && job_valid_q |-> row_i.slot != job_q.slot)
  `TPZ_ASSERT(a_bounds_view_size, row_valid_i && size_valid_q |-> row_i.slot != size_slot_q)
  `TPZ_ASSERT(a_bounds_known_ordered, row_update |-> !high_below_low)
  `TPZ_ASSERT(a_bounds_skip_rejects_only_early, out_skip_q |-> early_q)
  `TPZ_ASSERT_KNOWN(a_bounds_out_known, out_skip_q, out_valid_q)

  `TPZ_COVER(c_bounds_quad_rejected, check_valid_q && (quad_rejected != '0))
  `TPZ_COVER(c_bounds_quad_kept, check_valid_q && (quad_kept != '0))
  `TPZ_COVER(c_bounds_tightened, row_update && completes)

endmodule
