// =============================================================================
// tpz_ldst_store.sv : store job walk, tile-buffer reads and transpose
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst_store
  import tpz_pkg::*;
  import tpz_ldst_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  pass_desc_t                    desc_i,
    input  partition_t                    part_i,
    input  tile_clip_t                    clip_i,
    // Jobs
    input  logic                          job_valid_i,
    output logic                          job_ready_o,
    input  tile_job_t                     job_i,
    output logic                          done_o,
    output logic       [      SLOT_W-1:0] done_slot_o,
    // Tile buffer
    output logic                          tb_rd_valid_o,
    output tb_rd_t                        tb_rd_o,
    input  logic       [     SLICE_W-1:0] tb_rd_data_i,
    // Resolve
    output logic                          res_start_o,
    output logic                          res_valid_o,
    output row_t                          res_row_o,
    output color_fmt_e                    res_fmt_o,
    output logic       [             1:0] res_s_log2_o,
    output logic                          res_e_log2_o,
    output logic       [             2:0] res_block_log2_o,
    output logic       [             2:0] res_group_o,
    input  logic                          res_ready_i,
    input  logic                          res_idle_i,
    output logic                          res_claim_ok_o,
    input  logic                          res_claim_i,
    input  logic                          res_out_valid_i,
    input  row_t                          res_out_row_i,
    input  logic       [      L_LOG2-1:0] res_out_index_i,
    input  logic                          res_out_last_i,
    // Write-out
    output logic                          wo_valid_o,
    input  logic                          wo_ready_i,
    output wo_cmd_t                       wo_o,
    output logic                          strip_ready_o,
    input  logic                          strip_done_i,
    input  logic       [     SB_ADDR_W:0] strip_beats_i,
    input  logic                          sb_rd_en_i,
    input  logic       [   SB_ADDR_W-1:0] sb_rd_addr_i,
    output logic       [   RT_DATA_W-1:0] sb_rd_data_o,
    // Store records
    output logic                          burst_valid_o,
    output logic       [             2:0] burst_count_o,
    output logic                          rec_valid_o,
    output logic       [       CTX_W-1:0] rec_ctx_o,
    output logic       [TILE_COORD_W-1:0] rec_x_o,
    output logic       [TILE_COORD_W-1:0] rec_y_o,
    output logic                          busy_o
);

  localparam int unsigned WO_DEPTH = 8;
  localparam int unsigned DRAIN_DEPTH = 8;

  typedef enum logic [3:0] {
    S_IDLE,
    S_DECODE,
    S_ADDR,
    S_ROW1,
    S_STRIP,
    S_READ,
    S_DONE
  } store_state_e;

  // Tile-buffer read in flight
  typedef struct packed {
    logic              valid;
    logic              resolve;
    logic              xslot;
    logic [L_LOG2-1:0] index;
    logic              last;
    logic              done;
    logic [SLOT_W-1:0] slot;
    color_fmt_e        fmt;
    logic [1:0]        s_log2;
    logic              e_log2;
    logic [2:0]        block_log2;
    logic [2:0]        group;
  } rd_tag_t;

  // ---------------------------------------------------------------------------
  // Job walk
  // ---------------------------------------------------------------------------
  store_state_e state_d, state_q;
  logic       [      SLOT_W-1:0] slot_q;
  logic       [       CTX_W-1:0] ctx_q;
  logic       [TILE_COORD_W-1:0] tile_x_q;
  logic       [TILE_COORD_W-1:0] tile_y_q;
  logic                          partial_q;
  tile_geom_t                    geom_q;
  logic [3:0] att_d, att_q;
  logic [            1:0] s_log2_q;
  logic                   e_log2_q;
  logic [            1:0] bw_log2_q;
  logic [SLICE_IDX_W-1:0] first_slice_q;
  logic [            3:0] strobe_q;
  logic                   resolve_q;
  logic [ADDR_W-1:0] row0_d, row0_q;
  logic [ADDR_W-1:0] row1_d, row1_q;
  logic [ADDR_W-1:0] next0_d, next0_q;  // rows of the following strip
  logic [ADDR_W-1:0] next1_d, next1_q;
  logic [23:0] pitch_q;
  logic [25:0] pitch3_q;
  logic [ 3:0] att_next;
  logic        strip_ok;
  logic        push_next;
  logic [3:0] strip_d, strip_q;
  logic [TB_ROW_W-1:0] t_d, t_q;
  logic                        xslot_q;

  logic                        accept;
  logic                        res_xslot_q;
  logic                        res_pending;
  logic                        rd_pending;
  att_fmt_t                    fmt_now;
  logic        [          4:0] plan_now;
  logic                        addr_start;
  logic                        addr_valid;
  logic                        addr_ok_q;
  logic        [   ADDR_W-1:0] addr_result;
  logic        [   ADDR_W-1:0] addr_base;
  logic        [         23:0] addr_pitch;
  logic        [ XBYTES_W-1:0] xbytes;

  // Current attachment
  logic        [     SE_W-1:0] se_in;
  logic        [     SE_W-1:0] se_out;
  logic        [          2:0] rows_in_log2;
  logic        [          2:0] block_in_log2;
  logic        [          2:0] rows_out_log2;
  logic        [          2:0] block_out_log2;
  logic        [          2:0] row_beats_log2;
  logic        [  SB_ADDR_W:0] strip_beats;
  logic        [          9:0] words;
  logic        [     NL_W-1:0] nl;
  logic        [    SEG_W-1:0] seg_bytes;
  logic        [    SEG_W-1:0] seg_bytes_q;
  logic        [BEAT_LOG2-1:0] offset;
  logic                        row1_valid;
  logic                        row1_next;
  logic                        last_strip;
  logic                        last_row;
  logic                        block_start;
  logic                        group_start;

  // Staging space and queues
  logic        [ SB_PTR_W-1:0] sb_alloc_q;
  logic        [ SB_PTR_W-1:0] sb_free_q;
  logic        [ SB_PTR_W-1:0] sb_used;
  logic                        sb_room;
  logic                        wo_in_ready;
  logic                        drain_in_ready;
  logic                        strip_push;
  wo_cmd_t                     wo_in;
  drain_info_t                 drain_in;

  // Transpose buffers
  logic        [          1:0] xclaim_q;
  logic        [          1:0] xfull_q;
  logic                        claim_ptr_q;
  logic                        claim_ok;
  logic                        claim;
  logic                        rd_issue;
  rd_tag_t                     tag_in;
  rd_tag_t     [TB_RD_LAT-1:0] tag_q;
  rd_tag_t                     tag_out;

  assign job_ready_o = (state_q == S_IDLE);
  assign accept      = job_valid_i && job_ready_o;
  assign fmt_now     = att_format(desc_i, part_i, slot_q, att_q);
  assign plan_now    = store_plan(desc_i, att_q, partial_q);

  always_comb begin
    se_in          = SE_W'(s_log2_q) + SE_W'(e_log2_q);
    se_out         = resolve_q ? SE_W'(e_log2_q) : se_in;
    rows_in_log2   = 3'(geom_q.w_log2 - 3'(GW_LOG2) + se_in);
    block_in_log2  = (rows_in_log2 < 3'(L_LOG2)) ? rows_in_log2 : 3'(L_LOG2);
    rows_out_log2  = 3'(geom_q.w_log2 - 3'(GW_LOG2) + se_out);
    block_out_log2 = (rows_out_log2 < 3'(L_LOG2)) ? rows_out_log2 : 3'(L_LOG2);
    row_beats_log2 = 3'(geom_q.w_log2 + se_out - 3'(L_LOG2));
    strip_beats    = (SB_ADDR_W + 1)'(2) << row_beats_log2;
    words          = 10'(geom_q.w_px) << se_out;
    nl             = NL_W'((words + 10'(LANES - 1)) >> L_LOG2);
    seg_bytes      = SEG_W'(words) << bw_log2_q;
    offset         = row0_q[BEAT_LOG2-1:0];
    row1_valid     = (PX_W'({strip_q, 1'b1}) < geom_q.h_px);
    row1_next      = ((PX_W'(strip_q) + PX_W'(1)) << 1) + PX_W'(1) < geom_q.h_px;
    last_strip     = ((PX_W'(strip_q) + PX_W'(1)) << 1 >= geom_q.h_px);
    last_row       = (t_q == (TB_ROW_W'(1) << rows_in_log2) - 1'b1);
    block_start    = ((t_q & ((TB_ROW_W'(1) << block_in_log2) - 1'b1)) == '0);
    group_start    = ((t_q & ((TB_ROW_W'(1) << se_in) - 1'b1)) == '0);
  end

  assign sb_used = sb_alloc_q - sb_free_q;
  assign sb_room = (sb_used + SB_PTR_W'(strip_beats)) <= SB_PTR_W'(SB_DEPTH);
  assign strip_ok = sb_room && wo_in_ready && drain_in_ready
                 && (resolve_q || (res_idle_i && !res_pending));
  assign att_next = (att_q + 4'd1 >= desc_i.num_targets) ? 4'(MAX_TARGETS) : att_q + 4'd1;
  // The row length only changes at the decode, at least four clocks before
  // the first strip push, so the bursts are split from a registered copy
  always_ff @(posedge clk_i) begin
    seg_bytes_q <= seg_bytes;
  end

  // The strip push selects 80 address bits, so its state decode is kept in a
  // register of its own
  logic in_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_read_q <= 1'b0;
    end else begin
      in_read_q <= (state_d == S_READ);
    end
  end

  assign push_next = in_read_q;

  // Row address steps. Each sum is formed from registers alone, so the state
  // decode selects the results instead of sitting in front of one shared adder.
  logic [ADDR_W-1:0] row0_plus1;
  logic [ADDR_W-1:0] row0_plus2;
  logic [ADDR_W-1:0] row0_plus3;
  logic [ADDR_W-1:0] next0_plus2;
  logic [ADDR_W-1:0] next1_plus2;

  assign row0_plus1  = row0_q + ADDR_W'(pitch_q);
  assign row0_plus2  = row0_q + (ADDR_W'(pitch_q) << 1);
  assign row0_plus3  = row0_q + ADDR_W'(pitch3_q);
  assign next0_plus2 = next0_q + (ADDR_W'(pitch_q) << 1);
  assign next1_plus2 = next1_q + (ADDR_W'(pitch_q) << 1);

  // Reads of a direct store wait for the resolver to empty, so that
  // transpose blocks are claimed in strip order.
  always_comb begin
    state_d    = state_q;
    att_d      = att_q;
    row0_d     = row0_q;
    row1_d     = row1_q;
    next0_d    = next0_q;
    next1_d    = next1_q;
    strip_d    = strip_q;
    t_d        = t_q;
    strip_push = 1'b0;
    rd_issue   = 1'b0;
    claim      = 1'b0;
    unique case (state_q)
      S_IDLE: begin
        if (accept) begin
          att_d   = '0;
          state_d = S_DECODE;
        end
      end
      S_DECODE: begin
        if (fmt_now.present && plan_now[3:0] != '0) begin
          state_d = S_ADDR;
        end else if (att_q == 4'(MAX_TARGETS)) begin
          state_d = S_DONE;
        end else begin
          att_d = att_next;
        end
      end
      S_ADDR: begin
        if (addr_ok_q) begin
          state_d = S_ROW1;
        end
      end
      S_ROW1: begin
        row1_d  = row0_plus1;
        next0_d = row0_plus2;
        next1_d = row0_plus3;
        strip_d = '0;
        state_d = S_STRIP;
      end
      S_STRIP: begin
        if (strip_ok) begin
          strip_push = 1'b1;
          t_d        = '0;
          state_d    = S_READ;
        end
      end
      S_READ: begin
        if (resolve_q ? (!group_start || res_ready_i) : (!block_start || claim_ok)) begin
          rd_issue = 1'b1;
          claim    = !resolve_q && block_start;
          t_d      = t_q + 1'b1;
          if (last_row) begin
            strip_d = strip_q + 4'd1;
            row0_d  = next0_q;
            row1_d  = next1_q;
            next0_d = next0_plus2;
            next1_d = next1_plus2;
            if (last_strip) begin
              att_d   = att_next;
              state_d = (att_q == 4'(MAX_TARGETS)) ? S_DONE : S_DECODE;
            end else if (strip_ok) begin
              // The next strip is queued in the clock of this strip's last read
              strip_push = 1'b1;
              t_d        = '0;
            end else begin
              state_d = S_STRIP;
            end
          end
        end
      end
      S_DONE: begin
        state_d = S_IDLE;
      end
      default: state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= S_IDLE;
      att_q     <= '0;
      strip_q   <= '0;
      t_q       <= '0;
      xslot_q   <= 1'b0;
      addr_ok_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      att_q     <= att_d;
      strip_q   <= strip_d;
      t_q       <= t_d;
      addr_ok_q <= addr_valid || (addr_ok_q && !addr_start);
      if (claim) begin
        xslot_q <= claim_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row0_q   <= addr_valid ? addr_result : row0_d;
    row1_q   <= row1_d;
    next0_q  <= next0_d;
    next1_q  <= next1_d;
    pitch3_q <= 26'(pitch_q) + (26'(pitch_q) << 1);
    if (accept) begin
      slot_q    <= job_i.slot;
      ctx_q     <= job_i.ctx;
      tile_x_q  <= job_i.tile_x;
      tile_y_q  <= job_i.tile_y;
      partial_q <= job_i.partial;
      geom_q    <= tile_place(clip_i, job_i);
    end
    if (state_q == S_DECODE) begin
      s_log2_q      <= fmt_now.s_log2;
      e_log2_q      <= fmt_now.e_log2;
      bw_log2_q     <= fmt_now.bw_log2;
      first_slice_q <= fmt_now.first_slice;
      strobe_q      <= plan_now[3:0];
      resolve_q     <= plan_now[4];
      pitch_q       <= addr_pitch;
    end
  end

  // ---------------------------------------------------------------------------
  // First-row address
  // ---------------------------------------------------------------------------
  always_comb begin
    addr_base = fmt_now.base;
    addr_pitch = fmt_now.pitch;
    xbytes     = XBYTES_W'(geom_q.x0)
              << (3'(fmt_now.s_log2) + 3'(fmt_now.e_log2) + 3'(fmt_now.bw_log2));
    if (plan_now[4]) begin
      addr_base  = desc_i.rt[att_q[TGT_IDX_W-1:0]].resolve_base;
      addr_pitch = desc_i.rt[att_q[TGT_IDX_W-1:0]].resolve_pitch;
      xbytes     = XBYTES_W'(geom_q.x0) << (3'(fmt_now.e_log2) + 3'(fmt_now.bw_log2));
    end
  end

  assign addr_start = (state_q == S_DECODE) && fmt_now.present && (plan_now[3:0] != '0);

  tpz_ldst_addr u_addr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (addr_start),
      .base_i  (addr_base),
      .pitch_i (addr_pitch),
      .y_i     (geom_q.y0),
      .xbytes_i(xbytes),
      .valid_o (addr_valid),
      .addr_o  (addr_result)
  );

  // ---------------------------------------------------------------------------
  // Strip queues
  // ---------------------------------------------------------------------------
  logic                                      drain_valid;
  drain_info_t                               drain_info;
  logic                                      drain_pop;
  logic        [   $clog2(WO_DEPTH + 1)-1:0] wo_count;
  logic        [$clog2(DRAIN_DEPTH + 1)-1:0] drain_count;

  always_comb begin
    wo_in.sb_base        = sb_alloc_q[SB_ADDR_W-1:0];
    wo_in.row_beats_log2 = row_beats_log2;
    wo_in.row[0]         = row_bursts(push_next ? next0_q : row0_q, seg_bytes_q, bw_log2_q);
    wo_in.row[1]         = row_bursts(push_next ? next1_q : row1_q, seg_bytes_q, bw_log2_q);
    wo_in.row1_valid     = push_next ? row1_next : row1_valid;
    wo_in.nl             = nl;
    wo_in.first_slot     = 2'(offset >> (L_LOG2 + 32'(bw_log2_q)));
    wo_in.bw_log2        = bw_log2_q;
    wo_in.words          = words;
    wo_in.strobe         = strobe_q;
    wo_in.ctx            = ctx_q;
    drain_in.se_log2     = se_out;
    drain_in.w_log2      = geom_q.w_log2;
    drain_in.sb_base     = sb_alloc_q[SB_ADDR_W-1:0];
  end

  tpz_fifo #(
      .WIDTH($bits(wo_cmd_t)),
      .DEPTH(WO_DEPTH)
  ) u_wo_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (strip_push),
      .in_ready_o (wo_in_ready),
      .in_data_i  (wo_in),
      .out_valid_o(wo_valid_o),
      .out_ready_i(wo_ready_i),
      .out_data_o (wo_o),
      .count_o    (wo_count)
  );


  tpz_fifo #(
      .WIDTH($bits(drain_info_t)),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (strip_push),
      .in_ready_o (drain_in_ready),
      .in_data_i  (drain_in),
      .out_valid_o(drain_valid),
      .out_ready_i(drain_pop),
      .out_data_o (drain_info),
      .count_o    (drain_count)
  );

  // ---------------------------------------------------------------------------
  // Tile-buffer reads
  // ---------------------------------------------------------------------------
  logic [TB_ROW_W-1:0] rd_row;

  assign rd_row = (TB_ROW_W'(strip_q) << rows_in_log2) + t_q;

  always_comb begin
    tag_in            = '0;
    tag_in.valid      = rd_issue;
    tag_in.resolve    = resolve_q;
    tag_in.xslot      = claim ? claim_ptr_q : xslot_q;
    tag_in.index      = L_LOG2'(t_q & ((TB_ROW_W'(1) << block_in_log2) - 1'b1));
    tag_in.last       = !resolve_q && (32'(tag_in.index) == (1 << block_in_log2) - 1);
    tag_in.fmt        = desc_i.rt[att_q[TGT_IDX_W-1:0]].fmt;
    tag_in.s_log2     = s_log2_q;
    tag_in.e_log2     = e_log2_q;
    tag_in.block_log2 = block_out_log2;
    tag_in.group      = 3'(t_q >> se_in);
    if (state_q == S_DONE) begin
      tag_in.done = 1'b1;
      tag_in.slot = slot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= tag_in;
      for (int k = 1; k < TB_RD_LAT; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  assign tag_out = tag_q[TB_RD_LAT-1];

  always_comb begin
    res_pending = 1'b0;
    rd_pending  = 1'b0;
    for (int k = 0; k < TB_RD_LAT; k++) begin
      res_pending |= tag_q[k].valid && tag_q[k].resolve;
      rd_pending |= tag_q[k].valid || tag_q[k].done;
    end
  end

  always_comb begin
    tb_rd_valid_o = rd_issue;
    tb_rd_o.slice = first_slice_q + SLICE_IDX_W'(rd_row >> SLICE_ADDR_W);
    tb_rd_o.addr  = rd_row[SLICE_ADDR_W-1:0];
  end

  assign done_o           = tag_out.done;
  assign done_slot_o      = tag_out.slot;

  assign res_start_o      = rd_issue && resolve_q && group_start;
  assign res_valid_o      = tag_out.valid && tag_out.resolve;
  assign res_row_o        = tb_rd_data_i;
  assign res_fmt_o        = tag_out.fmt;
  assign res_s_log2_o     = tag_out.s_log2;
  assign res_e_log2_o     = tag_out.e_log2;
  assign res_block_log2_o = tag_out.block_log2;
  assign res_group_o      = tag_out.group;

  // ---------------------------------------------------------------------------
  // Transpose buffers
  // ---------------------------------------------------------------------------
  block_t [       1:0] xbuf_q;
  logic                fill_valid;
  logic                fill_ptr;
  logic   [L_LOG2-1:0] fill_index;
  logic                fill_last;
  row_t                fill_row;

  logic                drain_ptr_q;
  logic   [L_LOG2-1:0] dbeat_q;
  logic   [  NL_W-1:0] dblock_q;
  logic   [       2:0] drows_log2;
  logic   [       2:0] dblock_log2;
  logic   [  NL_W-1:0] dblock_last;
  logic   [L_LOG2-1:0] dbeat_last;
  logic                drain_active;
  logic                drain_tail;
  logic                drain_end;
  logic                drow;
  logic   [L_LOG2-1:0] dcol;

  always_comb begin
    drows_log2  = 3'(drain_info.w_log2 - 3'(GW_LOG2) + drain_info.se_log2);
    dblock_log2 = (drows_log2 < 3'(L_LOG2)) ? drows_log2 : 3'(L_LOG2);
    dblock_last = NL_W'((1 << (drows_log2 - dblock_log2)) - 1);
    dbeat_last  = L_LOG2'((1 << dblock_log2) - 1);
    drow        = 1'(32'(dbeat_q) >> (dblock_log2 - 1));
    dcol        = L_LOG2'(32'(dbeat_q) & ((1 << (dblock_log2 - 1)) - 1));
  end

  assign drain_active = drain_valid && xfull_q[drain_ptr_q];
  assign drain_tail = drain_active && (32'(dbeat_q) + 2 >= (1 << dblock_log2));
  assign drain_end = drain_active && (dbeat_q == dbeat_last);
  assign drain_pop = drain_end && (dblock_q == dblock_last);

  // A direct block may be claimed while the drain is on the last two beats
  // of the same buffer, because its first row lands after those beats.
  assign claim_ok = !xclaim_q[claim_ptr_q]
                 && (!xfull_q[claim_ptr_q] || (drain_ptr_q == claim_ptr_q && drain_tail));
  assign res_claim_ok_o = !xclaim_q[claim_ptr_q] && !xfull_q[claim_ptr_q];

  always_comb begin
    fill_valid = tag_out.valid && !tag_out.resolve;
    fill_ptr   = tag_out.xslot;
    fill_index = tag_out.index;
    fill_last  = tag_out.last;
    fill_row   = tb_rd_data_i;
    if (res_out_valid_i) begin
      fill_valid = 1'b1;
      fill_ptr   = res_xslot_q;
      fill_index = res_out_index_i;
      fill_last  = res_out_last_i;
      fill_row   = res_out_row_i;
    end
    // The resolver writes its first row in the clock of its claim
    if (res_claim_i) begin
      fill_ptr = claim_ptr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xclaim_q    <= '0;
      xfull_q     <= '0;
      claim_ptr_q <= 1'b0;
      drain_ptr_q <= 1'b0;
      dbeat_q     <= '0;
      dblock_q    <= '0;
    end else begin
      if (claim || res_claim_i) begin
        claim_ptr_q <= !claim_ptr_q;
      end
      for (int b = 0; b < 2; b++) begin
        if ((claim || res_claim_i) && claim_ptr_q == 1'(b)) begin
          xclaim_q[b] <= 1'b1;
        end else if (fill_valid && fill_last && fill_ptr == 1'(b)) begin
          xclaim_q[b] <= 1'b0;
        end
        if (fill_valid && fill_last && fill_ptr == 1'(b)) begin
          xfull_q[b] <= 1'b1;
        end else if (drain_end && drain_ptr_q == 1'(b)) begin
          xfull_q[b] <= 1'b0;
        end
      end
      if (drain_active) begin
        dbeat_q <= drain_end ? '0 : dbeat_q + 1'b1;
      end
      if (drain_end) begin
        drain_ptr_q <= !drain_ptr_q;
        dblock_q    <= drain_pop ? '0 : dblock_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid) begin
      xbuf_q[fill_ptr][fill_index] <= fill_row;
    end
  end

  // Buffer claimed by the resolver for the rest of its block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_xslot_q <= 1'b0;
    end else if (res_claim_i) begin
      res_xslot_q <= claim_ptr_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain into staging
  // ---------------------------------------------------------------------------
  row_t                 dbeat;
  logic [SB_ADDR_W-1:0] dwr_addr;

  always_comb begin
    int unsigned se;
    int unsigned slot;
    se   = 32'(drain_info.se_log2);
    slot = 32'(drow) * GROUP_W + 32'(dcol);
    for (int w = 0; w < LANES; w++) begin
      dbeat[w] = xbuf_q[drain_ptr_q][L_LOG2'(tb_row(slot, w, se))][L_LOG2'(tb_lane(slot, w, se))];
    end
    dwr_addr = drain_info.sb_base
             + (drow ? SB_ADDR_W'(1 << (drain_info.w_log2 + drain_info.se_log2 - 3'(L_LOG2))) : '0)
             + SB_ADDR_W'(block_beat(dblock_q, drain_info.se_log2, dcol));
  end

  tpz_ram_1r1w #(
      .WIDTH(RT_DATA_W),
      .DEPTH(SB_DEPTH)
  ) u_stage (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (sb_rd_en_i),
      .rd_addr_i(sb_rd_addr_i),
      .rd_data_o(sb_rd_data_o),
      .wr_en_i  (drain_active),
      .wr_addr_i(dwr_addr),
      .wr_data_i(dbeat),
      .wr_mask_i('1)
  );

  // ---------------------------------------------------------------------------
  // Staging space and ready strips
  // ---------------------------------------------------------------------------
  logic [SB_ADDR_W:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_alloc_q <= '0;
      sb_free_q  <= '0;
      ready_q    <= '0;
    end else begin
      if (strip_push) begin
        sb_alloc_q <= sb_alloc_q + SB_PTR_W'(strip_beats);
      end
      if (strip_done_i) begin
        sb_free_q <= sb_free_q + SB_PTR_W'(strip_beats_i);
      end
      ready_q <= ready_q + (SB_ADDR_W + 1)'(drain_pop) - (SB_ADDR_W + 1)'(strip_done_i);
    end
  end

  assign strip_ready_o = (ready_q != '0);

  // ---------------------------------------------------------------------------
  // Store record
  // ---------------------------------------------------------------------------
  // Every row of a strip is one burst, or two where it crosses a 4 KB page
  assign burst_valid_o = strip_push;
  assign burst_count_o = 3'd1 + 3'(wo_in.row[0].split)
                       + (wo_in.row1_valid ? 3'd1 + 3'(wo_in.row[1].split) : 3'd0);
  assign rec_valid_o = (state_q == S_DONE);
  assign rec_ctx_o = ctx_q;
  assign rec_x_o = tile_x_q;
  assign rec_y_o = tile_y_q;
  assign busy_o = (state_q != S_IDLE) || rd_pending || (xclaim_q != '0) || (xfull_q != '0)
               || (sb_alloc_q != sb_free_q);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_st_clip_settled, accept |-> clip_i == tile_clip(desc_i, part_i))
  `TPZ_ASSERT(a_st_place, accept |-> tile_place(clip_i, job_i) == tile_geom(desc_i, part_i, job_i))
  `TPZ_ASSERT(a_st_ds_no_resolve, state_q == S_DECODE && fmt_now.is_ds |-> !plan_now[4])
  `TPZ_ASSERT(a_st_read_decode, in_read_q == (state_q == S_READ))
  `TPZ_ASSERT(a_st_seg_settled, strip_push |-> seg_bytes_q == seg_bytes)
  `TPZ_ASSERT(a_st_strip_range, state_q == S_READ |-> 32'(strip_q) < (1 << (geom_q.h_log2 - 1)))
  `TPZ_ASSERT(a_st_drain_before_write, 32'(drain_count) <= 32'(wo_count))
  `TPZ_ASSERT(a_st_claim_once, !(claim && res_claim_i))
  `TPZ_ASSERT(a_st_fill_once, !(res_out_valid_i && tag_out.valid && !tag_out.resolve))
  `TPZ_ASSERT(a_st_res_claim_ok, res_claim_i |-> res_claim_ok_o)
  `TPZ_ASSERT(a_st_drain_info, xfull_q[drain_ptr_q] |-> drain_valid)
  `TPZ_ASSERT(a_st_sb_range, sb_used <= SB_PTR_W'(SB_DEPTH))
  `TPZ_ASSERT(a_st_fill_claimed, fill_valid |-> xclaim_q[fill_ptr] || res_claim_i)
  `TPZ_ASSERT_KNOWN(a_st_rd_known, tb_rd_o, tb_rd_valid_o)
  `TPZ_ASSERT_KNOWN(a_st_state_known, state_q)

endmodule
