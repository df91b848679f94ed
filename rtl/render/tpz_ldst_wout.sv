// =============================================================================
// tpz_ldst_wout.sv : staging to render-target write bursts
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst_wout
  import tpz_pkg::*;
  import tpz_ldst_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Strips
    input  logic                        cmd_valid_i,
    output logic                        cmd_ready_o,
    input  wo_cmd_t                     cmd_i,
    input  logic                        strip_ready_i,
    output logic                        strip_done_o,
    output logic        [  SB_ADDR_W:0] strip_beats_o,
    output logic                        sb_rd_en_o,
    output logic        [SB_ADDR_W-1:0] sb_rd_addr_o,
    input  logic        [RT_DATA_W-1:0] sb_rd_data_i,
    // Memory
    output logic                        aw_valid_o,
    input  logic                        aw_ready_i,
    output axi_ax_t                     aw_o,
    output logic                        w_valid_o,
    input  logic                        w_ready_i,
    output axi_rt_w_t                   w_o,
    input  logic                        b_valid_i,
    output logic                        b_ready_o,
    input  axi_b_t                      b_i,
    output err_report_t                 err_o,
    output logic        [          6:0] wr_bytes_o,
    output logic                        busy_o
);

  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned W_CNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned OUT_W = $clog2(WR_OUT_MAX + 1);

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [ADDR_W-1:0] addr;
  } burst_addr_t;

  // Logical beat in flight from staging to the packer
  typedef struct packed {
    logic            valid;
    logic [1:0]      slot;
    logic [1:0]      bw_log2;
    logic            first;    // first logical beat of its bus beat
    logic            emit;     // last logical beat of its bus beat
    logic            last;     // last beat of the burst
    logic [L_LOG2:0] words;    // in-frame words of this logical beat
    logic [3:0]      strobe;
  } pack_tag_t;

  // ---------------------------------------------------------------------------
  // Strip and row walk
  // ---------------------------------------------------------------------------
  logic                      row_q;
  logic        [   NL_W-1:0] beat_q;
  logic        [        9:0] words_left_q;
  logic        [        1:0] slot;
  logic        [        1:0] slot_q;
  logic        [        1:0] slot_max;
  row_burst_t                row_burst;
  logic                      row_first;
  logic                      b_first;
  logic                      row_last_beat;
  logic                      burst_last_beat;
  logic                      strip_last_beat;
  logic                      step;
  logic                      can_step;
  logic                      aw_load;
  logic                      aw_can;
  logic                      aw_valid_q;
  axi_ax_t                   aw_q;
  axi_ax_t                   aw_in;
  burst_addr_t               baddr_in;
  logic                      baddr_in_ready;
  logic        [  OUT_W-1:0] out_q;
  logic        [W_CNT_W-1:0] w_count;
  pack_tag_t                 tag_q;
  logic        [        9:0] words_left;

  assign row_burst = cmd_i.row[row_q];
  assign row_first = (beat_q == '0);
  assign b_first = row_burst.split && (beat_q == row_burst.nl_first);
  assign row_last_beat = (beat_q == cmd_i.nl - 1'b1);
  assign burst_last_beat = row_last_beat || (row_burst.split && beat_q == row_burst.nl_first - 1'b1);
  assign strip_last_beat = row_last_beat && (row_q || !cmd_i.row1_valid);
  assign slot = row_first ? cmd_i.first_slot : slot_q;
  assign slot_max = 2'((3'd4 >> cmd_i.bw_log2) - 3'd1);
  assign words_left = row_first ? cmd_i.words : words_left_q;

  assign aw_can = (!aw_valid_q || aw_ready_i) && (out_q < OUT_W'(WR_OUT_MAX)) && baddr_in_ready;
  assign can_step = cmd_valid_i && strip_ready_i && (32'(w_count) + 32'(tag_q.valid) < W_DEPTH)
                 && (!(row_first || b_first) || aw_can);
  assign step = can_step;
  assign aw_load = step && (row_first || b_first);

  assign cmd_ready_o = step && strip_last_beat;
  assign strip_done_o = cmd_ready_o;
  assign strip_beats_o = (SB_ADDR_W + 1)'(2) << cmd_i.row_beats_log2;

  assign sb_rd_en_o = step;
  assign sb_rd_addr_o = cmd_i.sb_base
                      + (row_q ? SB_ADDR_W'(1 << cmd_i.row_beats_log2) : '0)
                      + SB_ADDR_W'(beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q        <= 1'b0;
      beat_q       <= '0;
      slot_q       <= '0;
      words_left_q <= '0;
    end else if (step) begin
      beat_q       <= row_last_beat ? '0 : beat_q + 1'b1;
      row_q        <= row_last_beat ? !row_q && !strip_last_beat : row_q;
      slot_q       <= (slot == slot_max) ? 2'd0 : slot + 2'd1;
      words_left_q <= words_left - 10'(LANES);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q.valid   <= step;
      tag_q.slot    <= slot;
      tag_q.bw_log2 <= cmd_i.bw_log2;
      tag_q.first   <= row_first || (slot == '0);
      tag_q.emit    <= burst_last_beat || (slot == slot_max);
      tag_q.last    <= burst_last_beat;
      tag_q.words   <= (words_left > 10'(LANES)) ? (L_LOG2 + 1)'(LANES) : (L_LOG2 + 1)'(words_left);
      tag_q.strobe  <= cmd_i.strobe;
    end
  end

  // ---------------------------------------------------------------------------
  // Write address channel
  // ---------------------------------------------------------------------------
  always_comb begin
    aw_in         = '0;
    aw_in.id      = axi_id(CLS_RT_STORE, '0);
    aw_in.addr    = b_first ? page_after(row_burst.addr[ADDR_W-1:12]) : row_burst.addr;
    aw_in.len     = b_first ? row_burst.len_b : row_burst.len_a;
    aw_in.size    = 3'(BEAT_LOG2);
    baddr_in.ctx  = cmd_i.ctx;
    baddr_in.addr = aw_in.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q <= aw_in;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // ---------------------------------------------------------------------------
  // Packing into bus beats
  // ---------------------------------------------------------------------------
  logic      [RT_DATA_W-1:0] acc_data_q;
  logic      [   STRB_W-1:0] acc_strb_q;
  logic      [RT_DATA_W-1:0] placed_data;
  logic      [   STRB_W-1:0] placed_strb;
  logic      [RT_DATA_W-1:0] beat_data;
  logic      [   STRB_W-1:0] beat_strb;
  logic                      w_push;
  logic                      w_in_ready;
  axi_rt_w_t                 w_in;

  always_comb begin
    placed_data = '0;
    placed_strb = '0;
    for (int w = 0; w < LANES; w++) begin
      if (32'(w) < 32'(tag_q.words)) begin
        unique case (tag_q.bw_log2)
          2'd0: begin
            placed_data[8*(32'(tag_q.slot)*LANES+w)+:8] = sb_rd_data_i[32*w+:8];
            placed_strb[32'(tag_q.slot)*LANES+w]        = 1'b1;
          end
          2'd1: begin
            placed_data[16*(32'(tag_q.slot)*LANES+w)+:16] = sb_rd_data_i[32*w+:16];
            placed_strb[2*(32'(tag_q.slot)*LANES+w)+:2]   = 2'b11;
          end
          default: begin
            placed_data[32*w+:32] = sb_rd_data_i[32*w+:32];
            placed_strb[4*w+:4]   = tag_q.strobe;
          end
        endcase
      end
    end
    beat_data = tag_q.first ? placed_data : (acc_data_q | placed_data);
    beat_strb = tag_q.first ? placed_strb : (acc_strb_q | placed_strb);
    w_push    = tag_q.valid && tag_q.emit;
    w_in.data = beat_data;
    w_in.strb = beat_strb;
    w_in.last = tag_q.last;
  end

  always_ff @(posedge clk_i) begin
    if (tag_q.valid) begin
      acc_data_q <= beat_data;
      acc_strb_q <= beat_strb;
    end
  end

  tpz_fifo #(
      .WIDTH($bits(axi_rt_w_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_push),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_o),
      .count_o    (w_count)
  );

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  logic                    baddr_valid;
  burst_addr_t             baddr;
  logic                    b_take;
  logic        [OUT_W-1:0] baddr_count;

  assign b_ready_o = 1'b1;
  assign b_take    = b_valid_i;

  tpz_fifo #(
      .WIDTH($bits(burst_addr_t)),
      .DEPTH(WR_OUT_MAX)
  ) u_baddr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (baddr_in_ready),
      .in_data_i  (baddr_in),
      .out_valid_o(baddr_valid),
      .out_ready_i(b_take),
      .out_data_o (baddr),
      .count_o    (baddr_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + OUT_W'(aw_load) - OUT_W'(b_take);
    end
  end

  // ---------------------------------------------------------------------------
  // Errors and byte count
  // ---------------------------------------------------------------------------
  err_report_t err_q;
  logic [6:0] wr_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      wr_bytes_q <= '0;
    end else begin
      err_q.valid <= b_take && b_i.resp[1];
      err_q.code  <= ERR_BUS;
      err_q.cls   <= CLS_RT_STORE;
      err_q.resp  <= b_i.resp;
      err_q.ctx   <= baddr.ctx;
      err_q.addr  <= baddr.addr;
      wr_bytes_q  <= (w_valid_o && w_ready_i) ? 7'($countones(w_o.strb)) : '0;
    end
  end

  assign err_o      = err_q;
  assign wr_bytes_o = wr_bytes_q;
  assign busy_o     = cmd_valid_i || tag_q.valid || w_valid_o || aw_valid_q || (out_q != '0);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT_HANDSHAKE(a_wo_aw_stable, aw_valid_o, aw_ready_i, aw_o)
  `TPZ_ASSERT_HANDSHAKE(a_wo_w_stable, w_valid_o, w_ready_i, w_o)
  `TPZ_ASSERT(a_wo_w_room, w_push |-> w_in_ready)
  `TPZ_ASSERT(a_wo_b_expected, b_valid_i |-> baddr_valid)
  `TPZ_ASSERT(a_wo_b_id, b_valid_i |-> b_i.id == axi_id(CLS_RT_STORE, '0))
  `TPZ_ASSERT(a_wo_burst_4k,
              aw_load |-> (aw_in.addr[11:0] + 13'((32'(aw_in.len) + 1) << BEAT_LOG2) <= 13'h1000))
  `TPZ_ASSERT(a_wo_strip_ready, strip_ready_i |-> cmd_valid_i)
  `TPZ_ASSERT(a_wo_out_count, baddr_count == out_q)
  `TPZ_ASSERT(a_wo_split_64, cmd_valid_i && row_burst.split |-> row_burst.bytes_a[5:0] == '0)
  `TPZ_ASSERT_KNOWN(a_wo_w_known, w_o, w_valid_o)

endmodule
