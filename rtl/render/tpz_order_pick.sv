// =============================================================================
// tpz_order_pick.sv : two-level rotating find-first with registered summaries
// =============================================================================
`include "tpz_assert.svh"

module tpz_order_pick #(
    parameter  int unsigned WIDTH   = 256,
    parameter  int unsigned CLASSES = 1,
    parameter  bit          ROTATE  = 1'b1,
    localparam int unsigned IDX_W   = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // A request may rise at any time and falls only once granted and taken.
    // Class 0 wins over class 1.
    input  logic [CLASSES-1:0][WIDTH-1:0] request_i,
    input  logic                          take_i,
    output logic                          found_o,
    output logic [  WIDTH-1:0]            grant_o,
    output logic [  IDX_W-1:0]            index_o
);

  localparam int unsigned BLOCK = (WIDTH < 16) ? WIDTH : 16;
  localparam int unsigned BLOCKS = WIDTH / BLOCK;
  localparam int unsigned BLOCK_IDX_W = (BLOCK > 1) ? $clog2(BLOCK) : 1;
  localparam int unsigned BLOCKS_IDX_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [BLOCK-1:0] block_below(logic [BLOCK-1:0] value);
    logic [BLOCK-1:0] prefix;
    prefix = value << 1;
    for (int span = 1; span < BLOCK; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    block_below = prefix;
  endfunction

  function automatic logic [BLOCKS-1:0] blocks_below(logic [BLOCKS-1:0] value);
    logic [BLOCKS-1:0] prefix;
    prefix = value << 1;
    for (int span = 1; span < BLOCKS; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    blocks_below = prefix;
  endfunction

  function automatic logic [BLOCK_IDX_W-1:0] block_index(logic [BLOCK-1:0] onehot);
    logic [BLOCK_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < BLOCK; i++) begin
      index = index | (onehot[i] ? BLOCK_IDX_W'(i) : '0);
    end
    block_index = index;
  endfunction

  function automatic logic [BLOCKS_IDX_W-1:0] blocks_index(logic [BLOCKS-1:0] onehot);
    logic [BLOCKS_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < BLOCKS; i++) begin
      index = index | (onehot[i] ? BLOCKS_IDX_W'(i) : '0);
    end
    blocks_index = index;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Per class and block: some request at all, and some request at or above
  // the rotation point. They are written with the grant already removed, so
  // a marked block always holds a request. A new request is seen one clock
  // late, which costs latency but never a pick.
  logic [CLASSES-1:0][BLOCKS-1:0]            any_q;
  logic [CLASSES-1:0][BLOCKS-1:0]            upper_q;
  logic [ BLOCKS-1:0][ BLOCK-1:0]            start_mask_q;

  logic [CLASSES-1:0][BLOCKS-1:0][BLOCK-1:0] request;
  logic [CLASSES-1:0][BLOCKS-1:0]            any_d;
  logic [CLASSES-1:0][BLOCKS-1:0]            upper_d;
  logic [ BLOCKS-1:0][ BLOCK-1:0]            start_mask_d;

  assign request = request_i;

  // ---------------------------------------------------------------------------
  // Level 2: class, wrap and block, all from registers
  // ---------------------------------------------------------------------------
  logic                         take_last_class;
  logic [BLOCKS-1:0]            class_any;
  logic [BLOCKS-1:0]            class_upper;
  logic [BLOCKS-1:0][BLOCK-1:0] class_request;
  logic                         use_upper;
  logic [BLOCKS-1:0]            block_candidates;
  logic [BLOCKS-1:0]            block_grant;
  logic [BLOCKS-1:0]            block_above;

  always_comb begin
    take_last_class  = CLASSES > 1 && any_q[0] == '0;
    class_any        = take_last_class ? any_q[CLASSES-1] : any_q[0];
    class_upper      = take_last_class ? upper_q[CLASSES-1] : upper_q[0];
    class_request    = take_last_class ? request[CLASSES-1] : request[0];

    use_upper        = class_upper != '0;
    block_candidates = use_upper ? class_upper : class_any;
    block_grant      = block_candidates & ~blocks_below(block_candidates);
    block_above      = blocks_below(block_grant);
  end

  assign found_o = any_q != '0;

  // ---------------------------------------------------------------------------
  // Level 1: first request inside every block, in parallel
  // ---------------------------------------------------------------------------
  logic [BLOCKS-1:0][      BLOCK-1:0] local_request;
  logic [BLOCKS-1:0][      BLOCK-1:0] local_above;
  logic [BLOCKS-1:0][      BLOCK-1:0] local_grant;
  logic [BLOCKS-1:0][BLOCK_IDX_W-1:0] local_index;

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      local_request[b] = class_request[b];
      if (use_upper) begin
        local_request[b] = local_request[b] & start_mask_q[b];
      end
      local_above[b] = block_below(local_request[b]);
      local_grant[b] = local_request[b] & ~local_above[b];
      local_index[b] = block_index(local_grant[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      grant_o[b*BLOCK+:BLOCK] = block_grant[b] ? local_grant[b] : '0;
    end
  end

  if (BLOCKS > 1) begin : g_index_blocks
    logic [BLOCKS_IDX_W-1:0] block_number;
    assign block_number = blocks_index(block_grant);
    assign index_o      = {block_number, local_index[block_number]};
  end else begin : g_index_single
    assign index_o = local_index[0];
  end

  // ---------------------------------------------------------------------------
  // Next summaries and rotation point
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      if (!ROTATE) begin
        start_mask_d[b] = '1;
      end else if (!take_i) begin
        start_mask_d[b] = start_mask_q[b];
      end else if (block_above[b]) begin
        start_mask_d[b] = '1;
      end else if (block_grant[b]) begin
        start_mask_d[b] = local_above[b];
      end else begin
        start_mask_d[b] = '0;
      end
    end

    for (int c = 0; c < CLASSES; c++) begin
      for (int b = 0; b < BLOCKS; b++) begin
        logic [BLOCK-1:0] remaining;
        remaining = request[c][b];
        if (take_i && block_grant[b]) begin
          remaining = remaining & ~local_grant[b];
        end
        any_d[c][b]   = remaining != '0;
        upper_d[c][b] = (remaining & start_mask_d[b]) != '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_q   <= '0;
      upper_q <= '0;
    end else begin
      any_q   <= any_d;
      upper_q <= upper_d;
    end
  end

  // Without rotation every search starts at bit 0
  if (ROTATE) begin : g_rotate
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_mask_q <= '1;
      end else begin
        start_mask_q <= start_mask_d;
      end
    end
  end else begin : g_fixed
    assign start_mask_q = '1;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [CLASSES-1:0][BLOCKS-1:0] any_stale;
  logic [CLASSES-1:0][BLOCKS-1:0] upper_stale;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int b = 0; b < BLOCKS; b++) begin
        any_stale[c][b]   = any_q[c][b] && request[c][b] == '0;
        upper_stale[c][b] = upper_q[c][b] && (request[c][b] & start_mask_q[b]) == '0;
      end
    end
  end

  `TPZ_ASSERT(a_pick_summary_any, any_stale == '0)
  `TPZ_ASSERT(a_pick_summary_upper, upper_stale == '0)
  `TPZ_ASSERT(a_pick_grant_onehot, found_o |-> $onehot(grant_o))
  `TPZ_ASSERT(a_pick_grant_requested, found_o |-> (grant_o & ~class_request) == '0)
  `TPZ_ASSERT(a_pick_index, found_o |-> grant_o[index_o])

endmodule
