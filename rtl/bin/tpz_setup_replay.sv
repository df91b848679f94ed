// =============================================================================
// tpz_setup_replay.sv : replay buffer of uncommitted input beats
// =============================================================================
`include "tpz_assert.svh"

module tpz_setup_replay
  import tpz_pkg::*;
#(
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = PTR_W + 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Accepted input beats
    input  logic                   push_i,
    input  tri_beat_t              push_beat_i,
    input  logic      [ CTX_W-1:0] push_ctx_i,
    output logic                   full_o,
    output logic                   marker_held_o,
    // Release of the oldest entry, or of every entry
    input  logic                   commit_i,
    input  logic                   clear_i,
    // Replay
    input  logic                   replay_i,
    input  logic                   cancel_i,
    output logic                   replay_busy_o,
    output logic                   rd_valid_o,
    input  logic                   rd_take_i,
    output tri_beat_t              rd_beat_o,
    output logic      [ CTX_W-1:0] rd_ctx_o,
    // Oldest entry and last committed triangle
    output logic                   oldest_valid_o,
    output logic                   oldest_eop_o,
    output logic      [ SEQ_W-1:0] oldest_seq_o,
    output logic      [ADDR_W-1:0] oldest_attr_o,
    output logic                   last_commit_valid_o,
    output logic      [ SEQ_W-1:0] last_commit_seq_o,
    output logic      [ADDR_W-1:0] last_commit_attr_o
);

  localparam int unsigned BEAT_W = $bits(tri_beat_t) + CTX_W;

  typedef struct packed {
    logic              eop;
    logic [SEQ_W-1:0]  seq;
    logic [ADDR_W-1:0] attr;
  } tag_t;

  localparam int unsigned ENTRY_TAG_W = $bits(tag_t);

  // ===========================================================================
  // Pointers
  // ===========================================================================
  logic [CNT_W-1:0] head_d, head_q;
  logic [CNT_W-1:0] tail_d, tail_q;
  logic [CNT_W-1:0] count;

  assign count  = tail_q - head_q;
  assign head_d = clear_i ? tail_q : head_q + CNT_W'(commit_i);
  assign tail_d = tail_q + CNT_W'(push_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  assign full_o = (count == CNT_W'(DEPTH));

  // The write address of the RAMs loads the pins of 14 macros, so it comes
  // from a copy of the tail pointer and keeps that load off the count and
  // full logic. The copy has no reset, so synthesis does not join it with
  // the pointer; it follows the pointer from the first clock in reset.
  logic [PTR_W-1:0] wr_ptr_q;

  always_ff @(posedge clk_i) begin
    wr_ptr_q <= tail_d[PTR_W-1:0];
  end

  // ===========================================================================
  // Beat storage and replay reads
  // ===========================================================================
  logic [CNT_W-1:0] read_d, read_q;
  logic busy_d, busy_q;
  logic pending_d, pending_q;
  logic              issue;
  logic [BEAT_W-1:0] rd_data;

  assign issue = busy_q && (read_q != tail_q) && (!pending_q || rd_take_i);

  always_comb begin
    read_d    = read_q + CNT_W'(issue);
    busy_d    = busy_q;
    pending_d = issue || (pending_q && !rd_take_i);
    if (busy_q && (read_q == tail_q) && !pending_q) begin
      busy_d = 1'b0;
    end
    if (replay_i) begin
      read_d    = head_d;
      busy_d    = 1'b1;
      pending_d = 1'b0;
    end
    if (cancel_i || clear_i) begin
      busy_d    = 1'b0;
      pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q    <= '0;
      busy_q    <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      read_q    <= read_d;
      busy_q    <= busy_d;
      pending_q <= pending_d;
    end
  end

  tpz_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_beat_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (issue),
      .rd_addr_i(read_q[PTR_W-1:0]),
      .rd_data_o(rd_data),
      .wr_en_i  (push_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i({push_ctx_i, push_beat_i}),
      .wr_mask_i('1)
  );

  assign replay_busy_o = busy_q;
  assign rd_valid_o    = pending_q;
  assign {rd_ctx_o, rd_beat_o} = rd_data;

  // ===========================================================================
  // Oldest entry
  // ===========================================================================
  // The tag RAM is read at the next head every clock. A write to that same
  // address in the same clock is not seen by the read, so it is bypassed.
  tag_t push_tag;
  tag_t tag_rd_data;
  logic bypass_q;
  tag_t bypass_tag_q;
  tag_t oldest;

  assign push_tag.eop  = push_beat_i.eop;
  assign push_tag.seq  = push_beat_i.seq;
  assign push_tag.attr = push_beat_i.attr;

  tpz_ram_1r1w #(
      .WIDTH(ENTRY_TAG_W),
      .DEPTH(DEPTH)
  ) u_tag_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (1'b1),
      .rd_addr_i(head_d[PTR_W-1:0]),
      .rd_data_o(tag_rd_data),
      .wr_en_i  (push_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_tag),
      .wr_mask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= push_i && (tail_q[PTR_W-1:0] == head_d[PTR_W-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      bypass_tag_q <= push_tag;
    end
  end

  assign oldest = bypass_q ? bypass_tag_q : tag_rd_data;

  assign oldest_valid_o = (count != '0);
  assign oldest_eop_o = oldest.eop;
  assign oldest_seq_o = oldest.seq;
  assign oldest_attr_o = oldest.attr;

  // ===========================================================================
  // Last committed triangle and held marker
  // ===========================================================================
  logic              last_valid_q;
  logic [ SEQ_W-1:0] last_seq_q;
  logic [ADDR_W-1:0] last_attr_q;
  logic              marker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      marker_q     <= 1'b0;
    end else begin
      if (clear_i) begin
        last_valid_q <= 1'b0;
      end else if (commit_i) begin
        last_valid_q <= !oldest.eop;
      end
      if (clear_i) begin
        marker_q <= 1'b0;
      end else if (push_i && push_beat_i.eop) begin
        marker_q <= 1'b1;
      end else if (commit_i && oldest.eop) begin
        marker_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_i && !clear_i && !oldest.eop) begin
      last_seq_q  <= oldest.seq;
      last_attr_q <= oldest.attr;
    end
  end

  assign last_commit_valid_o = last_valid_q;
  assign last_commit_seq_o   = last_seq_q;
  assign last_commit_attr_o  = last_attr_q;
  assign marker_held_o       = marker_q;

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TPZ_ASSERT(a_replay_commit_nonempty, commit_i && !clear_i |-> count != '0)
  `TPZ_ASSERT(a_replay_push_not_full, push_i |-> !full_o)
  `TPZ_ASSERT(a_replay_write_pointer, wr_ptr_q == tail_q[PTR_W-1:0])
  `TPZ_ASSERT(a_replay_no_push_in_clear, clear_i |-> !push_i)
  `TPZ_ASSERT(a_replay_count_range, count <= CNT_W'(DEPTH))
  `TPZ_ASSERT(a_replay_no_push_in_replay, busy_q |-> !push_i)
  `TPZ_ASSERT(a_replay_read_window, busy_q |-> (read_q - head_q) <= count)
  `TPZ_ASSERT(a_replay_take_pending, rd_take_i |-> pending_q)
  `TPZ_ASSERT_KNOWN(a_replay_oldest_known, oldest, oldest_valid_o)
  `TPZ_ASSERT_KNOWN(a_replay_last_known, {last_seq_q, last_attr_q}, last_valid_q)
  `TPZ_ASSERT_KNOWN(a_replay_rd_known, rd_data, pending_q)

endmodule
