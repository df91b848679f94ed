// =============================================================================
// tpz_lw_alloc.sv : store flags, tail-cache tags, victim slots and filter
// =============================================================================
`include "tpz_assert.svh"

module tpz_lw_alloc
  import tpz_pkg::*;
  import tpz_lw_pkg::*;
#(
    parameter int unsigned STORE_LINES = LW_STORE_LINES,
    localparam int unsigned STORE_W = $clog2(STORE_LINES)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            enable_i,
    input  logic                                            pipe_flush_i,
    input  logic                                            epoch_change_i,
    // Entries from the walker
    input  logic                                            in_valid_i,
    output logic                                            in_ready_o,
    input  bin_entry_t                                      in_i,
    // Look-ahead queue
    output logic                                            q_valid_o,
    input  logic                                            q_ready_i,
    output lw_item_t                                        q_item_o,
    // Tile-table reads
    output logic                                            rd_valid_o,
    input  logic                                            rd_ready_i,
    output lw_read_t                                        rd_o,
    input  logic                                            refill_pop_i,
    // Evictions, line state read from the eviction copy
    input  logic                                            evict_room_i,
    output logic                                            ev_rd_en_o,
    output logic       [    LW_CACHE_W-1:0]                 ev_rd_line_o,
    output logic                                            ev_valid_o,
    output logic       [   LW_VICTIM_W-1:0]                 ev_slot_o,
    output logic       [         CTX_W-1:0]                 ev_ctx_o,
    output logic       [    TILE_IDX_W-1:0]                 ev_tile_o,
    // Append and write-back events
    input  logic                                            done_valid_i,
    input  logic       [     LW_LINE_W-1:0]                 done_line_i,
    input  logic                                            unpin_valid_i,
    input  logic       [   LW_VICTIM_W-1:0]                 unpin_slot_i,
    input  logic                                            release_valid_i,
    input  logic       [   LW_VICTIM_W-1:0]                 release_slot_i,
    // Line tags for the flush and resident walkers
    output logic       [LW_CACHE_LINES-1:0]                 line_valid_o,
    output logic       [LW_CACHE_LINES-1:0]                 line_filled_o,
    output logic       [LW_CACHE_LINES-1:0][     CTX_W-1:0] line_ctx_o,
    output logic       [LW_CACHE_LINES-1:0][TILE_IDX_W-1:0] line_tile_o,
    output logic       [   STORE_LINES-1:0]                 store_live_o,
    output logic       [         CTX_W-1:0]                 store_ctx_o,
    output logic                                            victims_idle_o
);

  localparam int unsigned PIN_W = $clog2(LW_QUEUE_DEPTH + 8);
  localparam int unsigned WRITES_W = 6;
  localparam int unsigned REFILL_W = $clog2(LW_REFILLS + 1);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [LW_CACHE_LINES-1:0]                   valid_q;
  logic [LW_CACHE_LINES-1:0]                   filled_q;
  logic [LW_CACHE_LINES-1:0]                   ref_q;
  logic [LW_CACHE_LINES-1:0][       CTX_W-1:0] tag_ctx_q;
  logic [LW_CACHE_LINES-1:0][  TILE_IDX_W-1:0] tag_tile_q;
  logic [LW_CACHE_LINES-1:0][LW_PENDING_W-1:0] pending_q;
  logic [LW_CACHE_LINES-1:0]                   hand_mask_q;
  logic [LW_CACHE_LINES-1:0]                   pickable_q;
  logic                                        victim_ok_q;
  logic [    LW_CACHE_W-1:0]                   victim_q;

  logic                                        vi_ok_q;
  logic [    LW_CACHE_W-1:0]                   vi_line_q;
  logic                                        vi_evict_q;
  logic [         CTX_W-1:0]                   vi_ctx_q;
  logic [    TILE_IDX_W-1:0]                   vi_tile_q;
  logic                                        vi_slot_hit_q;
  logic [   LW_VICTIM_W-1:0]                   vi_slot_q;
  logic                                        vi_slot_full_q;

  logic [    LW_VICTIMS-1:0]                   vs_valid_q;
  logic [    LW_VICTIMS-1:0][       CTX_W-1:0] vs_ctx_q;
  logic [    LW_VICTIMS-1:0][  TILE_IDX_W-1:0] vs_tile_q;
  logic [    LW_VICTIMS-1:0][       PIN_W-1:0] vs_pins_q;
  logic [    LW_VICTIMS-1:0][    WRITES_W-1:0] vs_writes_q;
  logic                                        free_ok_q;
  logic [   LW_VICTIM_W-1:0]                   free_slot_q;

  logic [LW_FILTER_BITS-1:0]                   filter_q;
  logic [   STORE_LINES-1:0]                   taken_q;
  logic [   STORE_LINES-1:0]                   stored_q;
  logic [         CTX_W-1:0]                   store_ctx_q;
  logic [      REFILL_W-1:0]                   refills_q;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  function automatic logic [LW_LINE_W-1:0] cache_line(logic [LW_CACHE_W-1:0] index);
    cache_line = LW_LINE_W'(STORE_LINES) + LW_LINE_W'(index);
  endfunction
  logic                   is_tile;
  logic                   hit;
  logic [ LW_CACHE_W-1:0] hit_line;
  logic                   evict;
  logic [      CTX_W-1:0] old_ctx;
  logic [ TILE_IDX_W-1:0] old_tile;
  logic                   old_slot_hit;
  logic [LW_VICTIM_W-1:0] old_slot;
  logic                   new_slot_hit;
  logic [LW_VICTIM_W-1:0] new_slot;
  logic                   in_filter;
  logic                   need_read;
  logic                   evict_ok;
  logic                   miss_ok;
  logic                   accept;
  logic                   take_miss;
  logic [LW_VICTIM_W-1:0] evict_slot;

  // Tiles below the store size have a line of their own, the rest share the
  // tail cache
  logic                   is_store;
  logic                   is_cache;
  logic                   store_hit;

  assign is_tile   = !in_i.eop && !in_i.no_tile;
  assign is_store  = is_tile && (in_i.tile < TILE_IDX_W'(STORE_LINES));
  assign is_cache  = is_tile && !is_store;
  assign store_hit = taken_q[in_i.tile[STORE_W-1:0]];

  // A tile holds at most one line and one victim slot, so the line and slot
  // numbers are the OR of the matching indices
  logic [LW_CACHE_LINES-1:0] match;
  logic [    LW_VICTIMS-1:0] new_match;

  always_comb begin
    hit_line = '0;
    for (int line = 0; line < LW_CACHE_LINES; line++) begin
      match[line] = is_cache && valid_q[line] && tag_ctx_q[line] == in_i.ctx
                 && tag_tile_q[line] == in_i.tile;
      if (match[line]) begin
        hit_line = hit_line | LW_CACHE_W'(line);
      end
    end
  end

  assign hit = (match != '0);

  always_comb begin
    new_slot = '0;
    for (int slot = 0; slot < LW_VICTIMS; slot++) begin
      new_match[slot] = vs_valid_q[slot] && vs_ctx_q[slot] == in_i.ctx
                     && vs_tile_q[slot] == in_i.tile;
      if (new_match[slot]) begin
        new_slot = new_slot | LW_VICTIM_W'(slot);
      end
    end
  end

  assign new_slot_hit = (new_match != '0);

  // The victim line and its slot come from the registered look-ahead
  assign evict = vi_evict_q;
  assign old_ctx = vi_ctx_q;
  assign old_tile = vi_tile_q;
  assign old_slot_hit = vi_slot_hit_q;
  assign old_slot = vi_slot_q;

  // The filter tells a tile never evicted in this epoch from one whose state
  // may be in memory. Tiles that share the low index bits read the table.
  assign in_filter = filter_q[in_i.tile[LW_FILTER_W-1:0]];
  assign need_read = !new_slot_hit && in_filter;
  assign evict_slot = old_slot_hit ? old_slot : free_slot_q;
  assign evict_ok = !evict || (evict_room_i && (old_slot_hit ? !vi_slot_full_q : free_ok_q));
  assign miss_ok    = vi_ok_q && evict_ok
                   && (!need_read || (rd_ready_i && (refills_q != REFILL_W'(LW_REFILLS))));
  assign accept     = in_valid_i && enable_i && !pipe_flush_i && q_ready_i
                   && (!is_cache || hit || miss_ok);
  assign take_miss = accept && is_cache && !hit;

  assign in_ready_o = accept;
  assign q_valid_o = in_valid_i && enable_i && !pipe_flush_i && (!is_cache || hit || miss_ok);

  always_comb begin
    q_item_o         = '0;
    q_item_o.eop     = in_i.eop;
    q_item_o.last    = in_i.last;
    q_item_o.no_tile = in_i.no_tile || in_i.eop;
    q_item_o.ctx     = in_i.ctx;
    q_item_o.seq     = in_i.seq;
    q_item_o.rec     = in_i.rec;
    q_item_o.line    = cache_line(hit ? hit_line : vi_line_q);
    q_item_o.victim  = new_slot;
    if (is_store) begin
      q_item_o.line = LW_LINE_W'(in_i.tile[STORE_W-1:0]);
      q_item_o.fill = store_hit ? FILL_NONE : FILL_EMPTY;
    end else if (!is_tile || hit) begin
      q_item_o.fill = FILL_NONE;
    end else if (new_slot_hit) begin
      q_item_o.fill = FILL_VICTIM;
    end else if (in_filter) begin
      q_item_o.fill = FILL_MEM;
    end else begin
      q_item_o.fill = FILL_EMPTY;
    end
  end

  assign rd_valid_o   = take_miss && need_read;
  assign rd_o.ctx     = in_i.ctx;
  assign rd_o.tile    = in_i.tile;
  assign ev_rd_en_o   = take_miss && evict;
  assign ev_rd_line_o = vi_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_o <= 1'b0;
      ev_slot_o  <= '0;
      ev_ctx_o   <= '0;
      ev_tile_o  <= '0;
    end else begin
      ev_valid_o <= take_miss && evict;
      ev_slot_o  <= evict_slot;
      ev_ctx_o   <= old_ctx;
      ev_tile_o  <= old_tile;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim line choice
  // ---------------------------------------------------------------------------
  // A line is picked two clocks before a miss can take it. The pick leaves out
  // the two lines already on their way and reads no lookup of the entry, so
  // the tag compare and the pick stay in separate paths. The lines it may
  // take are registered a clock ahead, without the lines that an entry claims
  // in that clock, and a line freed in that clock waits one clock more.
  logic [LW_CACHE_LINES-1:0] idle_line;
  logic [LW_CACHE_LINES-1:0] claimed;
  logic [LW_CACHE_LINES-1:0] candidate;
  logic [LW_CACHE_LINES-1:0] preferred;

  // Lowest set bit, by a tree of two-way choices
  function automatic logic [LW_CACHE_W:0] first_set(logic [LW_CACHE_LINES-1:0] bits);
    logic [LW_CACHE_LINES-1:0]                 found;
    logic [LW_CACHE_LINES-1:0][LW_CACHE_W-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < LW_CACHE_W; level++) begin
      for (int node = 0; node < (LW_CACHE_LINES >> (level + 1)); node++) begin
        index[node]        = found[2*node] ? index[2*node] : index[2*node+1];
        index[node][level] = !found[2*node];
        found[node]        = found[2*node] || found[2*node+1];
      end
    end
    first_set = {found[0], index[0]};
  endfunction

  always_comb begin
    claimed = '0;
    if (vi_ok_q) begin
      claimed[vi_line_q] = 1'b1;
    end
    claimed[victim_q] = 1'b1;
    if (accept && hit) begin
      claimed = claimed | match;
    end
    for (int line = 0; line < LW_CACHE_LINES; line++) begin
      idle_line[line] = !valid_q[line] || (filled_q[line] && pending_q[line] == '0);
    end
    candidate           = pickable_q;
    candidate[victim_q] = 1'b0;
    preferred           = candidate & ~(valid_q & ref_q);
  end

  // The first line at or after the hand, else the first line
  logic [LW_CACHE_W:0] pick_preferred_late;
  logic [LW_CACHE_W:0] pick_preferred_early;
  logic [LW_CACHE_W:0] pick_any_late;
  logic [LW_CACHE_W:0] pick_any_early;
  logic [LW_CACHE_W:0] pick_preferred;
  logic [LW_CACHE_W:0] pick_any;

  assign pick_preferred_late = first_set(preferred & hand_mask_q);
  assign pick_preferred_early = first_set(preferred);
  assign pick_any_late = first_set(candidate & hand_mask_q);
  assign pick_any_early = first_set(candidate);
  assign pick_preferred = pick_preferred_late[LW_CACHE_W] ? pick_preferred_late
                                                          : pick_preferred_early;
  assign pick_any = pick_any_late[LW_CACHE_W] ? pick_any_late : pick_any_early;

  // ---------------------------------------------------------------------------
  // Victim tag and slot look-ahead
  // ---------------------------------------------------------------------------
  // The picked line's tag is searched among the victim slots here, a clock
  // before use. Within that clock the line can only be lost to a hit, and its
  // slot only to a release or unpin, since no miss can name the tile of a
  // valid line. Those are forwarded.
  logic                   next_evict;
  logic [      CTX_W-1:0] next_ctx;
  logic [ TILE_IDX_W-1:0] next_tile;
  logic [ LW_VICTIMS-1:0] next_match;
  logic [LW_VICTIM_W-1:0] next_slot;
  logic [ LW_VICTIMS-1:0] slot_drained;
  logic [ LW_VICTIMS-1:0] slot_full;

  assign next_evict = valid_q[victim_q] && !epoch_change_i;
  assign next_ctx   = tag_ctx_q[victim_q];
  assign next_tile  = tag_tile_q[victim_q];

  always_comb begin
    next_slot = '0;
    for (int slot = 0; slot < LW_VICTIMS; slot++) begin
      slot_drained[slot] =
          (vs_pins_q[slot] == PIN_W'(unpin_valid_i && unpin_slot_i == LW_VICTIM_W'(slot)))
          && (vs_writes_q[slot]
              == WRITES_W'(release_valid_i && release_slot_i == LW_VICTIM_W'(slot)));
      slot_full[slot] = (vs_writes_q[slot] == '1);
      next_match[slot] = vs_valid_q[slot] && vs_ctx_q[slot] == next_ctx
                      && vs_tile_q[slot] == next_tile;
      if (next_match[slot]) begin
        next_slot = next_slot | LW_VICTIM_W'(slot);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Victim slot choice
  // ---------------------------------------------------------------------------
  // Both picks are made from the registered slot flags, and the miss only
  // selects between them, so the lookup does not run into the search
  logic                   taking_free;
  logic [ LW_VICTIMS-1:0] slot_open;
  logic [ LW_VICTIMS-1:0] slot_other;
  logic [   LW_CACHE_W:0] open_first;
  logic [   LW_CACHE_W:0] other_first;
  logic                   free_next_ok;
  logic [LW_VICTIM_W-1:0] free_next;

  assign taking_free = take_miss && evict && !old_slot_hit;

  always_comb begin
    for (int slot = 0; slot < LW_VICTIMS; slot++) begin
      slot_open[slot]  = !vs_valid_q[slot];
      slot_other[slot] = !vs_valid_q[slot] && !(free_slot_q == LW_VICTIM_W'(slot));
    end
  end

  assign open_first   = first_set(LW_CACHE_LINES'(slot_open));
  assign other_first  = first_set(LW_CACHE_LINES'(slot_other));
  assign free_next_ok = taking_free ? other_first[LW_CACHE_W] : open_first[LW_CACHE_W];
  assign free_next    = taking_free ? LW_VICTIM_W'(other_first) : LW_VICTIM_W'(open_first);

  // ---------------------------------------------------------------------------
  // Updates
  // ---------------------------------------------------------------------------
  logic                      done_cache;
  logic [    LW_CACHE_W-1:0] done_index;
  logic [LW_CACHE_LINES-1:0] written_now;
  logic [   STORE_LINES-1:0] stored_now;

  assign done_cache = done_valid_i && (done_line_i >= LW_LINE_W'(STORE_LINES));
  assign done_index = LW_CACHE_W'(done_line_i - LW_LINE_W'(STORE_LINES));

  always_comb begin
    written_now = '0;
    stored_now  = '0;
    if (done_cache) begin
      written_now[done_index] = 1'b1;
    end else if (done_valid_i) begin
      stored_now[done_line_i[STORE_W-1:0]] = 1'b1;
    end
  end

  // Counter steps. The count plus one and minus one are formed from the
  // register alone, and the lookup's late up and down flags only select among
  // them, so no adder follows the tag compare. A count is zero after its step
  // if it is zero and holds, is one and steps down, or is all ones and steps
  // up.
  function automatic logic [LW_PENDING_W-1:0] step(logic [LW_PENDING_W-1:0] count, logic up,
                                                   logic down);
    step = count;
    if (up && !down) begin
      step = count + 1'b1;
    end else if (down && !up) begin
      step = count - 1'b1;
    end
  endfunction

  function automatic logic zero_after(logic [LW_PENDING_W-1:0] count, logic up, logic down);
    zero_after = (count == '0);
    if (up && !down) begin
      zero_after = (count == '1);
    end else if (down && !up) begin
      zero_after = (count == LW_PENDING_W'(1));
    end
  endfunction

  function automatic logic writes_zero_after(logic [WRITES_W-1:0] count, logic up, logic down);
    writes_zero_after = (count == '0);
    if (up && !down) begin
      writes_zero_after = (count == '1);
    end else if (down && !up) begin
      writes_zero_after = (count == WRITES_W'(1));
    end
  endfunction

  function automatic logic [WRITES_W-1:0] step_writes(logic [WRITES_W-1:0] count, logic up,
                                                      logic down);
    step_writes = count;
    if (up && !down) begin
      step_writes = count + 1'b1;
    end else if (down && !up) begin
      step_writes = count - 1'b1;
    end
  endfunction

  logic [LW_CACHE_LINES-1:0]               pend_up;
  logic [LW_CACHE_LINES-1:0]               pend_down;
  logic [    LW_VICTIMS-1:0]               pin_up;
  logic [    LW_VICTIMS-1:0]               pin_down;
  logic [    LW_VICTIMS-1:0]               write_up;
  logic [    LW_VICTIMS-1:0]               write_down;
  logic [    LW_VICTIMS-1:0]               pins_zero;
  logic [    LW_VICTIMS-1:0]               writes_zero;

  // Both outcomes of the write count are formed before the miss is known,
  // and take_miss selects between them last. Stepped by write_up, the plus
  // and minus one were shared as one adder behind the tag compare.
  logic [    LW_VICTIMS-1:0]               write_if_miss;
  logic [    LW_VICTIMS-1:0][WRITES_W-1:0] writes_miss;
  logic [    LW_VICTIMS-1:0][WRITES_W-1:0] writes_hold;
  logic [    LW_VICTIMS-1:0][WRITES_W-1:0] writes_next;

  always_comb begin
    for (int line = 0; line < LW_CACHE_LINES; line++) begin
      pend_up[line]   = accept && is_cache && (hit ? match[line] : vi_line_q == LW_CACHE_W'(line));
      pend_down[line] = done_cache && done_index == LW_CACHE_W'(line);
    end
    for (int slot = 0; slot < LW_VICTIMS; slot++) begin
      pin_up[slot]        = take_miss && new_slot_hit && new_slot == LW_VICTIM_W'(slot);
      pin_down[slot]      = unpin_valid_i && unpin_slot_i == LW_VICTIM_W'(slot);
      write_up[slot]      = take_miss && evict && evict_slot == LW_VICTIM_W'(slot);
      write_down[slot]    = release_valid_i && release_slot_i == LW_VICTIM_W'(slot);
      pins_zero[slot]     = zero_after(vs_pins_q[slot], pin_up[slot], pin_down[slot]);
      writes_zero[slot]   = writes_zero_after(vs_writes_q[slot], write_up[slot], write_down[slot]);
      write_if_miss[slot] = evict && evict_slot == LW_VICTIM_W'(slot);
      writes_miss[slot]   = step_writes(vs_writes_q[slot], write_if_miss[slot], write_down[slot]);
      writes_hold[slot]   = step_writes(vs_writes_q[slot], 1'b0, write_down[slot]);
      writes_next[slot]   = take_miss ? writes_miss[slot] : writes_hold[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      filled_q       <= '0;
      ref_q          <= '0;
      tag_ctx_q      <= '0;
      tag_tile_q     <= '0;
      pending_q      <= '0;
      hand_mask_q    <= '1;
      pickable_q     <= '0;
      victim_ok_q    <= 1'b0;
      victim_q       <= '0;
      vi_ok_q        <= 1'b0;
      vi_line_q      <= '0;
      vi_evict_q     <= 1'b0;
      vi_ctx_q       <= '0;
      vi_tile_q      <= '0;
      vi_slot_hit_q  <= 1'b0;
      vi_slot_q      <= '0;
      vi_slot_full_q <= 1'b0;
      vs_valid_q     <= '0;
      vs_ctx_q       <= '0;
      vs_tile_q      <= '0;
      vs_pins_q      <= '0;
      vs_writes_q    <= '0;
      free_ok_q      <= 1'b0;
      free_slot_q    <= '0;
      filter_q       <= '0;
      refills_q      <= '0;
      taken_q        <= '0;
      stored_q       <= '0;
      store_ctx_q    <= '0;
    end else begin
      // Victim choice, ref bits are swept when no line is left unreferenced
      // The found flags come from the candidate sets, not from the rotated
      // search, which keeps the hand out of the ref-bit clear
      pickable_q  <= idle_line & ~claimed;
      victim_ok_q <= (candidate != '0);
      victim_q    <= (preferred != '0) ? pick_preferred[LW_CACHE_W-1:0]
                                       : pick_any[LW_CACHE_W-1:0];
      if (preferred == '0) begin
        ref_q <= '0;
      end
      if (take_miss) begin
        for (int line = 0; line < LW_CACHE_LINES; line++) begin
          hand_mask_q[line] <= (LW_CACHE_W'(line) > vi_line_q);
        end
      end

      // Look-ahead of the picked line, lost if an entry hits it in this clock
      vi_ok_q        <= victim_ok_q && idle_line[victim_q] && !(accept && hit && match[victim_q]);
      vi_line_q      <= victim_q;
      vi_evict_q     <= next_evict;
      vi_ctx_q       <= next_ctx;
      vi_tile_q      <= next_tile;
      vi_slot_hit_q  <= ((next_match & ~slot_drained) != '0);
      vi_slot_q      <= next_slot;
      vi_slot_full_q <= ((next_match & slot_full) != '0);

      free_ok_q      <= free_next_ok;
      if (free_next_ok) begin
        free_slot_q <= free_next;
      end

      // Lines
      for (int line = 0; line < LW_CACHE_LINES; line++) begin
        pending_q[line] <= step(pending_q[line], pend_up[line], pend_down[line]);
      end
      for (int line = 0; line < LW_CACHE_LINES; line++) begin
        if (accept && is_tile && match[line]) begin
          ref_q[line] <= 1'b1;
        end
      end
      if (take_miss) begin
        valid_q[vi_line_q]    <= 1'b1;
        filled_q[vi_line_q]   <= 1'b0;
        ref_q[vi_line_q]      <= 1'b1;
        tag_ctx_q[vi_line_q]  <= in_i.ctx;
        tag_tile_q[vi_line_q] <= in_i.tile;
      end
      if (done_cache) begin
        filled_q[done_index] <= 1'b1;
      end

      // Store lines
      if (accept && is_store) begin
        taken_q[in_i.tile[STORE_W-1:0]] <= 1'b1;
        store_ctx_q                     <= in_i.ctx;
      end
      stored_q <= stored_q | stored_now;

      // Victim slots
      for (int slot = 0; slot < LW_VICTIMS; slot++) begin
        vs_pins_q[slot]   <= step(vs_pins_q[slot], pin_up[slot], pin_down[slot]);
        vs_writes_q[slot] <= writes_next[slot];
        if (write_up[slot]) begin
          vs_valid_q[slot] <= 1'b1;
          vs_ctx_q[slot]   <= old_ctx;
          vs_tile_q[slot]  <= old_tile;
        end else if (pins_zero[slot] && writes_zero[slot]) begin
          vs_valid_q[slot] <= 1'b0;
        end
      end

      // Filter and refill credit
      if (take_miss && evict) begin
        filter_q[old_tile[LW_FILTER_W-1:0]] <= 1'b1;
      end
      refills_q <= refills_q + REFILL_W'(take_miss && need_read) - REFILL_W'(refill_pop_i);

      // A discarded pipeline leaves no pending entry or pin, and a line whose
      // first entry was discarded holds no state. The append loop still writes
      // back in the clock of the flush, and that entry may commit the last
      // triangle below the fence, so its line is kept.
      if (pipe_flush_i) begin
        pending_q <= '0;
        vs_pins_q <= '0;
        refills_q <= '0;
        valid_q   <= valid_q & (filled_q | written_now);
        taken_q   <= taken_q & (stored_q | stored_now);
      end
      if (epoch_change_i) begin
        valid_q  <= '0;
        filter_q <= '0;
        taken_q  <= '0;
        stored_q <= '0;
      end
    end
  end

  assign line_valid_o   = valid_q;
  assign line_filled_o  = filled_q;
  assign line_ctx_o     = tag_ctx_q;
  assign line_tile_o    = tag_tile_q;
  assign victims_idle_o = (vs_valid_q == '0);
  assign store_live_o   = stored_q;
  assign store_ctx_o    = store_ctx_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_alloc_victim_idle, take_miss |-> pending_q[vi_line_q] == '0)
  `TPZ_ASSERT(
      a_alloc_pick_found,
      (pick_preferred[LW_CACHE_W] == (preferred != '0)) && (pick_any[LW_CACHE_W] == (candidate != '0)))
  `TPZ_ASSERT(a_alloc_victim_filled, take_miss && evict |-> filled_q[vi_line_q])
  `TPZ_ASSERT(a_alloc_victim_apart, vi_ok_q |-> victim_q != vi_line_q)
  `TPZ_ASSERT(a_alloc_one_line_per_tile, $onehot0(match))
  `TPZ_ASSERT(a_alloc_one_slot_match, $onehot0(new_match) && $onehot0(next_match))
  `TPZ_ASSERT(a_alloc_one_slot_per_tile,
              take_miss && evict && old_slot_hit |-> !(new_slot_hit && new_slot == old_slot))
  `TPZ_ASSERT(a_alloc_done_pending, done_cache |-> pending_q[done_index] != '0)
  `TPZ_ASSERT(a_alloc_store_taken,
              done_valid_i && !done_cache |-> taken_q[done_line_i[STORE_W-1:0]])
  // The store belongs to the binning context from one epoch change to the next
  `TPZ_ASSERT(a_alloc_store_one_ctx,
              accept && is_store && (taken_q != '0) |-> in_i.ctx == store_ctx_q)
  `TPZ_ASSERT(a_alloc_stored_taken, (stored_q & ~taken_q) == '0)
  `TPZ_ASSERT(a_alloc_epoch_idle, epoch_change_i |-> pending_q == '0)
  `TPZ_ASSERT(a_alloc_flush_keeps_written,
              pipe_flush_i && done_cache && !epoch_change_i |=> valid_q[$past(done_index)])
  `TPZ_ASSERT(a_alloc_flush_keeps_stored,
              pipe_flush_i && done_valid_i && !done_cache && !epoch_change_i |=> taken_q[$past
              (done_line_i[STORE_W-1:0])])

`ifndef SYNTHESIS
  // Look-ahead against a search of the current tags and slots
  logic                   check_slot_hit;
  logic [LW_VICTIM_W-1:0] check_slot;

  always_comb begin
    check_slot_hit = 1'b0;
    check_slot     = '0;
    for (int slot = 0; slot < LW_VICTIMS; slot++) begin
      if (vs_valid_q[slot] && vs_ctx_q[slot] == tag_ctx_q[vi_line_q]
          && vs_tile_q[slot] == tag_tile_q[vi_line_q]) begin
        check_slot_hit = 1'b1;
        check_slot     = LW_VICTIM_W'(slot);
      end
    end
  end

  `TPZ_ASSERT(a_alloc_ahead_line, take_miss |-> evict == valid_q[vi_line_q])
  `TPZ_ASSERT(
      a_alloc_ahead_tag,
      take_miss && evict |-> old_ctx == tag_ctx_q[vi_line_q] && old_tile == tag_tile_q[vi_line_q])
  `TPZ_ASSERT(
      a_alloc_ahead_slot,
      take_miss && evict |-> old_slot_hit == check_slot_hit && (!old_slot_hit || old_slot == check_slot))
`endif

endmodule
