// =============================================================================
// tpz_ldst_tbwr.sv : staging to tile-buffer rows for loads and clears
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst_tbwr
  import tpz_pkg::*;
  import tpz_ldst_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Commands
    input  logic                          cmd_valid_i,
    output logic                          cmd_ready_o,
    input  ld_cmd_t                       cmd_i,
    input  logic                          clr_valid_i,
    output logic                          clr_ready_o,
    input  logic    [          1:0][31:0] clr_i,
    input  logic                          strip_ready_i,
    output logic                          strip_done_o,
    output logic    [  SB_ADDR_W:0]       strip_beats_o,
    // Staging read port
    output logic                          sb_rd_en_o,
    output logic    [SB_ADDR_W-1:0]       sb_rd_addr_o,
    input  logic    [RT_DATA_W-1:0]       sb_rd_data_i,
    // Tile buffer
    output logic                          tb_wr_valid_o,
    output tb_wr_t                        tb_wr_o,
    output logic                          done_o,
    output logic    [   SLOT_W-1:0]       done_slot_o,
    output logic                          busy_o
);

  // Block held in one of the two transpose buffers
  typedef struct packed {
    ld_cmd_e                kind;
    logic [SLOT_W-1:0]      slot;
    logic [SLICE_IDX_W-1:0] first_slice;
    region_t                region;
    logic [SE_W-1:0]        se_log2;
    logic                   e_log2;
    logic [TB_ROW_W-1:0]    row_first;
    logic [TB_ROW_W-1:0]    row_count;
    logic [TB_ROW_W-1:0]    col_first;    // tile row inside the strip
    logic [PX_W-1:0]        w_px;
    logic                   row1_valid;
    logic [1:0][31:0]       clear;
  } block_info_t;

  // ---------------------------------------------------------------------------
  // Fill: staging beats into a transpose buffer
  // ---------------------------------------------------------------------------
  block_t      [         1:0] buf_q;
  block_info_t [         1:0] info_q;
  logic        [         1:0] full_q;
  logic                       fill_ptr_q;
  logic                       write_ptr_q;

  logic        [         2:0] strip_rows_log2;
  logic        [         2:0] block_log2;
  logic        [         2:0] row_beats_log2;
  logic        [    NL_W-1:0] block_q;
  logic        [    NL_W-1:0] block_last;
  logic        [  L_LOG2-1:0] beat_q;
  logic                       reading_q;
  logic        [  L_LOG2-1:0] beat_last;
  logic                       beat_row;
  logic        [  L_LOG2-1:0] beat_col;
  logic                       fill_free;
  logic                       fill_start;
  logic                       fill_step;
  logic                       fill_block_end;
  logic                       fill_strip_end;
  logic                       token;
  logic                       token_take;
  block_info_t                fill_info;

  // Landing of staging data, one clock after the read
  logic                       land_valid_q;
  logic                       land_ptr_q;
  logic        [  L_LOG2-1:0] land_slot_q;
  logic                       land_last_q;
  block_info_t                land_info_q;

  // Write side progress, used to let a fill start under the last rows
  logic        [TB_ROW_W-1:0] wrow_q;
  logic                       write_active;
  logic                       write_tail;

  always_comb begin
    strip_rows_log2 = 3'(cmd_i.w_log2 - 3'(GW_LOG2) + cmd_i.se_log2);
    block_log2      = (strip_rows_log2 < 3'(L_LOG2)) ? strip_rows_log2 : 3'(L_LOG2);
    row_beats_log2  = 3'(cmd_i.w_log2 + cmd_i.se_log2 - 3'(L_LOG2));
    block_last      = NL_W'((1 << (strip_rows_log2 - block_log2)) - 1);
    beat_last       = L_LOG2'((1 << block_log2) - 1);
    beat_row        = 1'(32'(beat_q) >> (block_log2 - 1));
    beat_col        = L_LOG2'(32'(beat_q) & ((1 << (block_log2 - 1)) - 1));
  end

  assign write_active = full_q[write_ptr_q];
  assign write_tail = write_active && (wrow_q + TB_ROW_W'(2) >= info_q[write_ptr_q].row_count);
  assign token = cmd_valid_i && (cmd_i.kind != CMD_STRIP);

  // A strip block may start while the writer is on the last two rows of the
  // same buffer, because its first beat lands after those rows are read.
  // Clears and tokens carry no data and wait for an empty buffer.
  assign fill_free = !full_q[fill_ptr_q] || (write_ptr_q == fill_ptr_q && write_tail);
  assign fill_start = !reading_q && cmd_valid_i && (cmd_i.kind == CMD_STRIP) && strip_ready_i
                   && fill_free && !(land_valid_q && land_ptr_q == fill_ptr_q);
  assign fill_step = reading_q || fill_start;
  assign fill_block_end = fill_step && (beat_q == beat_last);
  assign fill_strip_end = fill_block_end && (block_q == block_last);

  always_comb begin
    fill_info             = '0;
    fill_info.kind        = cmd_i.kind;
    fill_info.slot        = cmd_i.slot;
    fill_info.first_slice = cmd_i.first_slice;
    fill_info.region      = cmd_i.region;
    fill_info.se_log2     = cmd_i.se_log2;
    fill_info.e_log2      = cmd_i.e_log2;
    fill_info.w_px        = cmd_i.w_px;
    fill_info.row1_valid  = cmd_i.row1_valid;
    fill_info.clear       = clr_i;
    if (cmd_i.kind == CMD_STRIP) begin
      fill_info.col_first = TB_ROW_W'(block_q) << block_log2;
      fill_info.row_first = (TB_ROW_W'(cmd_i.strip) << strip_rows_log2) + fill_info.col_first;
      fill_info.row_count = TB_ROW_W'(1) << block_log2;
    end else begin
      fill_info.row_count = (cmd_i.kind == CMD_DONE) ? TB_ROW_W'(1)
        : TB_ROW_W'(1) << (4'(cmd_i.w_log2) + 4'(cmd_i.h_log2) - 4'(L_LOG2) + 4'(cmd_i.se_log2));
    end
  end

  // Tokens go straight into a free buffer
  assign token_take  = token && !reading_q && !full_q[fill_ptr_q] && !land_valid_q
                    && (cmd_i.kind != CMD_CLEAR || clr_valid_i);
  assign cmd_ready_o = token_take || fill_strip_end;
  assign clr_ready_o = token_take && (cmd_i.kind == CMD_CLEAR);

  always_comb begin
    sb_rd_en_o = fill_step;
    sb_rd_addr_o = cmd_i.sb_base
                 + (beat_row ? SB_ADDR_W'(1 << row_beats_log2) : '0)
                 + SB_ADDR_W'(block_beat(block_q, cmd_i.se_log2, beat_col));
  end

  assign strip_done_o  = fill_strip_end;
  assign strip_beats_o = (SB_ADDR_W + 1)'(2) << row_beats_log2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q    <= 1'b0;
      beat_q       <= '0;
      block_q      <= '0;
      fill_ptr_q   <= 1'b0;
      land_valid_q <= 1'b0;
      land_last_q  <= 1'b0;
    end else begin
      land_valid_q <= fill_step;
      land_last_q  <= fill_block_end;
      if (fill_step) begin
        reading_q <= !fill_block_end;
        beat_q    <= fill_block_end ? '0 : beat_q + 1'b1;
      end
      if (fill_block_end) begin
        block_q    <= fill_strip_end ? '0 : block_q + 1'b1;
        fill_ptr_q <= !fill_ptr_q;
      end
      if (token_take) begin
        fill_ptr_q <= !fill_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_step) begin
      land_ptr_q  <= fill_ptr_q;
      land_slot_q <= (L_LOG2'(beat_row) << GW_LOG2) | beat_col;
      land_info_q <= fill_info;
    end
    if (land_valid_q) begin
      buf_q[land_ptr_q][land_slot_q] <= sb_rd_data_i;
    end
    if (land_valid_q && land_last_q) begin
      info_q[land_ptr_q] <= land_info_q;
    end
    if (token_take) begin
      info_q[fill_ptr_q] <= fill_info;
    end
  end

  // ---------------------------------------------------------------------------
  // Write: one tile-buffer row per clock
  // ---------------------------------------------------------------------------
  block_info_t                winfo;
  block_t                     wbuf;
  logic                       write_end;
  logic        [TB_ROW_W-1:0] row;
  logic        [TB_ROW_W-1:0] col_row;
  tb_wr_t                     wr_d;
  logic                       wr_valid_q;
  tb_wr_t                     wr_q;
  logic                       done_q;
  logic        [  SLOT_W-1:0] done_slot_q;

  assign winfo     = info_q[write_ptr_q];
  assign wbuf      = buf_q[write_ptr_q];
  assign write_end = write_active && (wrow_q == winfo.row_count - 1'b1);

  always_comb begin
    int unsigned se;
    int unsigned i;
    int unsigned group;
    int unsigned pixel;
    logic [31:0] mask;
    pixel      = 0;
    se         = 32'(winfo.se_log2);
    i          = 32'(wrow_q);
    col_row    = winfo.col_first + wrow_q;
    group      = 32'(col_row) >> se;
    row        = winfo.row_first + wrow_q;
    mask       = region_mask(winfo.region);
    wr_d       = '0;
    wr_d.slice = winfo.first_slice + SLICE_IDX_W'(row >> SLICE_ADDR_W);
    wr_d.addr  = row[SLICE_ADDR_W-1:0];
    for (int l = 0; l < LANES; l++) begin
      if (winfo.kind == CMD_CLEAR) begin
        wr_d.data[32*l+:32] = winfo.clear[winfo.e_log2&row[0]];
        wr_d.mask[32*l+:32] = mask;
      end else begin
        pixel = group * GROUP_W + lane_col(l);
        if (pixel < 32'(winfo.w_px) && (lane_row(l) == 0 || winfo.row1_valid)) begin
          wr_d.mask[32*l+:32] = mask;
          wr_d.data[32*l+:32] = wbuf[L_LOG2'(beat_slot(i&(LANES-1), l, se))][
              L_LOG2'(beat_word(i&(LANES-1), l, se))] & mask;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q      <= '0;
      write_ptr_q <= 1'b0;
      wrow_q      <= '0;
      wr_valid_q  <= 1'b0;
      done_q      <= 1'b0;
      done_slot_q <= '0;
    end else begin
      wr_valid_q  <= write_active && (winfo.kind != CMD_DONE);
      done_q      <= write_active && (winfo.kind == CMD_DONE);
      done_slot_q <= winfo.slot;
      if (write_active) begin
        wrow_q <= write_end ? '0 : wrow_q + 1'b1;
      end
      if (write_end) begin
        write_ptr_q <= !write_ptr_q;
      end
      for (int b = 0; b < 2; b++) begin
        if ((land_valid_q && land_last_q && land_ptr_q == 1'(b))
            || (token_take && fill_ptr_q == 1'(b))) begin
          full_q[b] <= 1'b1;
        end else if (write_end && write_ptr_q == 1'(b)) begin
          full_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wr_q <= wr_d;
  end

  assign tb_wr_valid_o = wr_valid_q;
  assign tb_wr_o       = wr_q;
  assign done_o        = done_q;
  assign done_slot_o   = done_slot_q;
  assign busy_o        = reading_q || land_valid_q || (full_q != '0) || wr_valid_q || done_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(
      a_tbwr_fill_order,
      land_valid_q && land_last_q |-> !full_q[land_ptr_q] || (write_end && write_ptr_q == land_ptr_q))
  `TPZ_ASSERT(a_tbwr_clear_paired, clr_ready_o |-> clr_valid_i)
  `TPZ_ASSERT_KNOWN(a_tbwr_wr_known, tb_wr_o, tb_wr_valid_o)
  `TPZ_ASSERT_KNOWN(a_tbwr_full_known, full_q)

endmodule
