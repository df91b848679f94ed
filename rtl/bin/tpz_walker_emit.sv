// =============================================================================
// tpz_walker_emit.sv : one bin entry per clock with tile index
// =============================================================================
`include "tpz_assert.svh"

module tpz_walker_emit
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
  import tpz_walker_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  partition_t [NUM_CTX-1:0] ctx_part_i,
    // From the mask queue
    input  logic                     mask_valid_i,
    output logic                     mask_ready_o,
    input  mask_item_t               mask_i,
    // To the list writer
    output logic                     entry_valid_o,
    input  logic                     entry_ready_i,
    output bin_entry_t               entry_o
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned COUNT_W = TILE_COORD_W + 1;

  typedef logic [BLOCK_AREA-1:0] area_mask_t;

  typedef struct packed {
    prim_info_t  info;
    logic        last;
    logic        no_tile;
    tile_coord_t x;
    tile_coord_t y;
  } found_t;

  // ===========================================================================
  // Tile selection
  // ===========================================================================
  // A found tile is held for one step until it is known whether another
  // tile of the same primitive follows, which decides its last flag.
  logic                         held_valid_q;
  logic                         held_final_q;
  found_t                       held_q;
  logic                         rest_valid_q;
  area_mask_t                   rest_q;

  logic                         x1_valid_q;
  logic                         x2_valid_q;
  logic       [  OUT_CNT_W-1:0] out_count;
  logic                         room;
  area_mask_t                   current;
  area_mask_t                   lowest;
  area_mask_t                   remaining;
  logic       [BLOCK_IDX_W-1:0] lowest_index;
  logic                         have_tile;
  logic                         tile_final;
  found_t                       tile;
  found_t                       no_tile;

  logic                         emit;
  found_t                       emitted;
  logic                         consume;
  logic                         hold;
  logic                         hold_final;

  assign room = (OUT_CNT_W + 2)'(out_count) + (OUT_CNT_W + 2)'(x1_valid_q)
                + (OUT_CNT_W + 2)'(x2_valid_q) < (OUT_CNT_W + 2)'(OUT_DEPTH);

  always_comb begin
    current   = rest_valid_q ? rest_q : mask_i.mask;
    lowest    = current & (~current + 1'b1);
    remaining = current & ~lowest;
    have_tile = (current != '0);
    tile_final = mask_i.last && (remaining == '0);

    lowest_index = '0;
    for (int i = BLOCK_AREA - 1; i >= 0; i--) begin
      if (current[i]) begin
        lowest_index = BLOCK_IDX_W'(i);
      end
    end

    tile.info       = mask_i.info;
    tile.last       = 1'b0;
    tile.no_tile    = 1'b0;
    tile.x          = mask_i.x + tile_coord_t'(lowest_index[1:0]);
    tile.y          = mask_i.y + tile_coord_t'(lowest_index[3:2]);

    no_tile         = '0;
    no_tile.info    = mask_i.info;
    no_tile.last    = 1'b1;
    no_tile.no_tile = 1'b1;

    // Decide what leaves this clock and what is held. A held final tile
    // leaves without waiting for the next mask item.
    emit            = 1'b0;
    emitted         = held_q;
    consume         = 1'b0;
    hold            = 1'b0;
    hold_final      = 1'b0;
    if (room && !flush_i) begin
      if (held_valid_q && held_final_q) begin
        emit         = 1'b1;
        emitted.last = 1'b1;
        if (mask_valid_i && have_tile) begin
          consume    = 1'b1;
          hold       = 1'b1;
          hold_final = tile_final;
        end
      end else if (mask_valid_i && held_valid_q) begin
        emit    = 1'b1;
        consume = 1'b1;
        if (have_tile) begin
          emitted.last = 1'b0;
          hold         = 1'b1;
          hold_final   = tile_final;
        end else begin
          emitted.last = 1'b1;
        end
      end else if (mask_valid_i) begin
        consume = 1'b1;
        if (have_tile && tile_final) begin
          emit         = 1'b1;
          emitted      = tile;
          emitted.last = 1'b1;
        end else if (have_tile) begin
          hold = 1'b1;
        end else begin
          emit    = 1'b1;
          emitted = no_tile;
        end
      end
    end
  end

  // The mask item leaves once its last tile, or its empty end, is consumed
  assign mask_ready_o = consume && (remaining == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      rest_valid_q <= 1'b0;
    end else if (flush_i) begin
      held_valid_q <= 1'b0;
      rest_valid_q <= 1'b0;
    end else begin
      if (hold) begin
        held_valid_q <= 1'b1;
      end else if (emit && held_valid_q) begin
        held_valid_q <= 1'b0;
      end
      if (mask_ready_o) begin
        rest_valid_q <= 1'b0;
      end else if (consume) begin
        rest_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold) begin
      held_q       <= tile;
      held_final_q <= hold_final;
    end
    if (consume) begin
      rest_q <= remaining;
    end
  end

  // ===========================================================================
  // Tile index
  // ===========================================================================
  found_t                       x1_q;
  prim_info_t                   x2_info_q;
  logic                         x2_last_q;
  logic                         x2_no_tile_q;
  tile_coord_t                  x2_x_q;
  logic        [TILE_IDX_W-1:0] x2_row_q;
  logic        [   COUNT_W-1:0] tiles_x;
  bin_entry_t                   out_entry;

  assign tiles_x = ctx_part_i[x1_q.info.ctx].tiles_x;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_valid_q <= 1'b0;
      x2_valid_q <= 1'b0;
    end else if (flush_i) begin
      x1_valid_q <= 1'b0;
      x2_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= emit;
      x2_valid_q <= x1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      x1_q <= emitted;
    end
    if (x1_valid_q) begin
      x2_info_q    <= x1_q.info;
      x2_last_q    <= x1_q.last;
      x2_no_tile_q <= x1_q.no_tile;
      x2_x_q       <= x1_q.x;
      x2_row_q     <= TILE_IDX_W'(x1_q.y) * TILE_IDX_W'(tiles_x);
    end
  end

  always_comb begin
    out_entry.eop     = x2_info_q.eop;
    out_entry.last    = x2_last_q;
    out_entry.no_tile = x2_no_tile_q;
    out_entry.ctx     = x2_info_q.ctx;
    out_entry.tile    = x2_no_tile_q ? '0 : x2_row_q + TILE_IDX_W'(x2_x_q);
    out_entry.seq     = x2_info_q.seq;
    out_entry.rec     = x2_info_q.rec;
  end

  logic out_ready;

  tpz_fifo #(
      .WIDTH($bits(bin_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (x2_valid_q && !flush_i),
      .in_ready_o (out_ready),
      .in_data_i  (out_entry),
      .out_valid_o(entry_valid_o),
      .out_ready_i(entry_ready_i),
      .out_data_o (entry_o),
      .count_o    (out_count)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT(a_emit_room, x2_valid_q |-> out_ready)
  `TPZ_ASSERT(a_emit_end_is_last, mask_valid_i && !have_tile |-> mask_i.last)
  `TPZ_ASSERT(a_emit_one_held, hold |-> !held_valid_q || emit)
  `TPZ_ASSERT(a_emit_no_tile_last, entry_valid_o && entry_o.no_tile |-> entry_o.last)
  `TPZ_ASSERT(a_emit_eop_no_tile, entry_valid_o && entry_o.eop |-> entry_o.no_tile)
  `TPZ_ASSERT(a_emit_entry_stable,
              entry_valid_o && !entry_ready_i && !flush_i |=> entry_valid_o && $stable(entry_o))
  `TPZ_ASSERT_KNOWN(a_emit_entry_known, entry_o, entry_valid_o)

endmodule
