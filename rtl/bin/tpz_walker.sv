// =============================================================================
// tpz_walker.sv : exact edge-versus-tile walker
// =============================================================================
`include "tpz_assert.svh"

module tpz_walker
  import tpz_pkg::*;
  import tpz_bin_pkg::*;
  import tpz_walker_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  partition_t  [NUM_CTX-1:0] ctx_part_i,
    input  logic                      flush_i,
    input  logic                      prim_valid_i,
    output logic                      prim_ready_o,
    input  setup_prim_t               prim_i,
    output logic                      entry_valid_o,
    input  logic                      entry_ready_i,
    output bin_entry_t                entry_o
);

  // ===========================================================================
  // Block walk and block tests
  // ===========================================================================
  logic                          coarse_valid;
  logic                          coarse_ready;
  block_item_t                   coarse_block;
  logic        [QUEUE_CNT_W-1:0] block_count;
  logic                          block_valid;
  logic                          block_ready;
  block_item_t                   block;

  tpz_walker_coarse u_coarse (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .prim_valid_i (prim_valid_i),
      .prim_ready_o (prim_ready_o),
      .prim_i       (prim_i),
      .queue_count_i(block_count),
      .block_valid_o(coarse_valid),
      .block_o      (coarse_block)
  );

  tpz_fifo #(
      .WIDTH($bits(block_item_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_block_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (coarse_valid),
      .in_ready_o (coarse_ready),
      .in_data_i  (coarse_block),
      .out_valid_o(block_valid),
      .out_ready_i(block_ready),
      .out_data_o (block),
      .count_o    (block_count)
  );

  // ===========================================================================
  // Tile tests
  // ===========================================================================
  logic                         fine_valid;
  logic                         fine_ready;
  mask_item_t                   fine_mask;
  logic       [QUEUE_CNT_W-1:0] mask_count;
  logic                         mask_valid;
  logic                         mask_ready;
  mask_item_t                   mask;

  tpz_walker_fine u_fine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .block_valid_i(block_valid),
      .block_ready_o(block_ready),
      .block_i      (block),
      .queue_count_i(mask_count),
      .mask_valid_o (fine_valid),
      .mask_o       (fine_mask)
  );

  tpz_fifo #(
      .WIDTH($bits(mask_item_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_mask_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (fine_valid),
      .in_ready_o (fine_ready),
      .in_data_i  (fine_mask),
      .out_valid_o(mask_valid),
      .out_ready_i(mask_ready),
      .out_data_o (mask),
      .count_o    (mask_count)
  );

  // ===========================================================================
  // Entries
  // ===========================================================================
  tpz_walker_emit u_emit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .ctx_part_i   (ctx_part_i),
      .mask_valid_i (mask_valid),
      .mask_ready_o (mask_ready),
      .mask_i       (mask),
      .entry_valid_o(entry_valid_o),
      .entry_ready_i(entry_ready_i),
      .entry_o      (entry_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT(a_walker_entry_handshake,
              entry_valid_o && !entry_ready_i && !flush_i |=> entry_valid_o && $stable(entry_o))
  `TPZ_ASSERT(a_walker_block_push, coarse_valid |-> coarse_ready)
  `TPZ_ASSERT(a_walker_mask_push, fine_valid |-> fine_ready)
  `TPZ_ASSERT_KNOWN(a_walker_ready_known, prim_ready_o)
  `TPZ_ASSERT_KNOWN(a_walker_entry_valid_known, entry_valid_o)

endmodule
