// =============================================================================
// tpz_ldst_load.sv : load job walk, read bursts and staging
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst_load
  import tpz_pkg::*;
  import tpz_fp_pkg::*;
  import tpz_ldst_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  pass_desc_t                        desc_i,
    input  partition_t                        part_i,
    input  tile_clip_t                        clip_i,
    // Jobs
    input  logic                              job_valid_i,
    output logic                              job_ready_o,
    input  tile_job_t                         job_i,
    // Commands to the tile-buffer writer
    output logic                              cmd_valid_o,
    input  logic                              cmd_ready_i,
    output ld_cmd_t                           cmd_o,
    output logic                              clr_valid_o,
    input  logic                              clr_ready_i,
    output logic        [          1:0][31:0] clr_o,
    output logic                              strip_ready_o,
    input  logic                              strip_done_i,
    input  logic        [  SB_ADDR_W:0]       strip_beats_i,
    // Staging read port
    input  logic                              sb_rd_en_i,
    input  logic        [SB_ADDR_W-1:0]       sb_rd_addr_i,
    output logic        [RT_DATA_W-1:0]       sb_rd_data_o,
    // Memory
    output logic                              ar_valid_o,
    input  logic                              ar_ready_i,
    output axi_ax_t                           ar_o,
    input  logic                              r_valid_i,
    output logic                              r_ready_o,
    input  axi_rt_r_t                         r_i,
    output err_report_t                       err_o,
    output logic        [          6:0]       rd_bytes_o,
    output logic                              busy_o
);

  localparam int unsigned CMD_DEPTH = RT_READS_MAX;
  localparam int unsigned CLR_DEPTH = 4;
  localparam int unsigned OUT_W = $clog2(RT_READS_MAX + 1);

  localparam logic [31:0] SCALE_D16 = 32'h477f_ff00;  // 65535.0
  localparam logic [31:0] SCALE_D24 = 32'h4b7f_ffff;  // 16777215.0

  typedef enum logic [3:0] {
    F_IDLE,
    F_DECODE,
    F_CLEAR,
    F_ADDR,
    F_ROW1,
    F_STRIP,
    F_AR0,
    F_AR1,
    F_NEXT,
    F_DONE
  } front_state_e;

  // Row burst handed from the address side to the data side
  typedef struct packed {
    logic [SB_ADDR_W-1:0] sb_addr;
    logic [NL_W-1:0]      nl;
    logic [1:0]           first_slot;
    logic [1:0]           bw_log2;
    logic [SEG_W-1:0]     seg_bytes;
    logic [BEAT_LOG2-1:0] offset;
    logic                 strip_end;
  } rdesc_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [ADDR_W-1:0] addr;
  } burst_addr_t;

  // ---------------------------------------------------------------------------
  // Job walk
  // ---------------------------------------------------------------------------
  front_state_e state_d, state_q;
  logic       [SLOT_W-1:0] job_slot_q;
  logic       [ CTX_W-1:0] ctx_q;
  logic                    reload_q;
  tile_geom_t              geom_q;
  logic [3:0] att_d, att_q;
  logic                      is_ds_q;
  logic    [            1:0] s_log2_q;
  logic                      e_log2_q;
  logic    [            1:0] bw_log2_q;
  logic    [SLICE_IDX_W-1:0] first_slice_q;
  logic    [           23:0] pitch_q;
  region_t                   clear_q;
  region_t                   load_q;
  logic [ADDR_W-1:0] row0_d, row0_q;
  logic [ADDR_W-1:0] row1_d, row1_q;
  logic [3:0] strip_d, strip_q;
  logic part_d, part_q;
  row_burst_t                       burst;
  logic       [   ADDR_W-1:0]       row_addr;

  logic                             accept;
  logic                             addr_start;
  logic                             addr_valid;
  logic                             addr_ok_q;
  logic       [   ADDR_W-1:0]       addr_result;
  logic       [ XBYTES_W-1:0]       xbytes;
  att_fmt_t                         fmt_now;
  logic       [          3:0]       regions_now;

  // Depth clear conversion
  logic                             dclear_ok_q;
  logic       [         23:0]       dclear_q;
  logic                             dmul_valid;
  logic       [         31:0]       dmul_result;
  logic                             dmul_issue_q;
  logic                             dmul_busy_q;
  logic                             dmul_d16_q;
  logic       [         31:0]       dmul_depth_q;

  // Current attachment
  logic       [     SE_W-1:0]       se;
  logic       [          2:0]       row_beats_log2;
  logic       [  SB_ADDR_W:0]       row_beats;
  logic       [  SB_ADDR_W:0]       strip_beats;
  logic       [          9:0]       words;
  logic       [     NL_W-1:0]       nl;
  logic       [    SEG_W-1:0]       seg_bytes;
  logic       [    SEG_W-1:0]       seg_bytes_q;
  logic                             in_ar1_q;
  logic       [BEAT_LOG2-1:0]       offset;
  logic                             row1_valid;
  logic                             last_strip;
  logic       [          1:0][31:0] clear_word;

  // Staging space
  logic       [ SB_PTR_W-1:0]       sb_alloc_q;
  logic       [ SB_PTR_W-1:0]       sb_free_q;
  logic       [ SB_PTR_W-1:0]       sb_used;
  logic       [SB_ADDR_W-1:0]       strip_base_q;
  logic                             sb_room;

  // Outputs of the walk
  logic                             cmd_push;
  ld_cmd_t                          cmd_in;
  logic                             cmd_in_ready;
  logic                             clr_push;
  logic                             clr_in_ready;
  logic                             ar_load;
  logic                             ar_can;
  logic                             ar_valid_q;
  axi_ax_t                          ar_q;
  logic       [    OUT_W-1:0]       out_q;
  logic                             rdesc_in_ready;
  logic                             baddr_in_ready;
  rdesc_t                           rdesc_in;

  assign job_ready_o = (state_q == F_IDLE) && !dmul_busy_q;
  assign accept      = job_valid_i && job_ready_o;

  assign fmt_now     = att_format(desc_i, part_i, job_slot_q, att_q);
  assign regions_now = load_regions(desc_i, att_q, reload_q);

  always_comb begin
    se             = SE_W'(s_log2_q) + SE_W'(e_log2_q);
    row_beats_log2 = 3'(geom_q.w_log2 + se - 3'(L_LOG2));
    row_beats      = (SB_ADDR_W + 1)'(1) << row_beats_log2;
    strip_beats    = row_beats << 1;
    words          = 10'(geom_q.w_px) << se;
    nl             = NL_W'((words + 10'(LANES - 1)) >> L_LOG2);
    seg_bytes      = SEG_W'(words) << bw_log2_q;
    offset         = row0_q[BEAT_LOG2-1:0];
    row_addr       = in_ar1_q ? row1_q : row0_q;
    burst          = row_bursts(row_addr, seg_bytes_q, bw_log2_q);
    row1_valid     = (PX_W'({strip_q, 1'b1}) < geom_q.h_px);
    last_strip     = ((PX_W'(strip_q) + PX_W'(1)) << 1 >= geom_q.h_px);
  end

  // Clear words in memory format
  always_comb begin
    clear_word = '0;
    if (is_ds_q) begin
      unique case (desc_i.ds.fmt)
        DS_D16:   clear_word[0] = {16'h0, dclear_q[15:0]};
        DS_D24S8: clear_word[0] = {desc_i.ds.clear_stencil, dclear_q[23:0]};
        DS_D32F:  clear_word[0] = desc_i.ds.clear_depth;
        default:  clear_word[0] = {24'h0, desc_i.ds.clear_stencil};
      endcase
    end else begin
      clear_word = desc_i.rt[att_q[TGT_IDX_W-1:0]].clear;
    end
  end

  assign sb_used = sb_alloc_q - sb_free_q;
  assign sb_room = (sb_used + SB_PTR_W'(strip_beats)) <= SB_PTR_W'(SB_DEPTH);
  assign ar_can  = (!ar_valid_q || ar_ready_i) && (out_q < OUT_W'(RT_READS_MAX))
                && rdesc_in_ready && baddr_in_ready;

  always_comb begin
    cmd_in             = '0;
    cmd_in.slot        = job_slot_q;
    cmd_in.first_slice = first_slice_q;
    cmd_in.se_log2     = se;
    cmd_in.e_log2      = e_log2_q;
    cmd_in.w_log2      = geom_q.w_log2;
    cmd_in.h_log2      = geom_q.h_log2;
    cmd_in.strip       = strip_q;
    cmd_in.sb_base     = sb_alloc_q[SB_ADDR_W-1:0];
    cmd_in.w_px        = geom_q.w_px;
    cmd_in.row1_valid  = row1_valid;
    unique case (state_q)
      F_CLEAR: begin
        cmd_in.kind   = CMD_CLEAR;
        cmd_in.region = clear_q;
      end
      F_STRIP: begin
        cmd_in.kind   = CMD_STRIP;
        cmd_in.region = load_q;
      end
      default: cmd_in.kind = CMD_DONE;
    endcase
  end

  always_comb begin
    rdesc_in.sb_addr    = strip_base_q + (in_ar1_q ? row_beats[SB_ADDR_W-1:0] : '0)
                        + (part_q ? SB_ADDR_W'(burst.nl_first) : '0);
    rdesc_in.nl = part_q ? (nl - burst.nl_first) : burst.split ? burst.nl_first : nl;
    rdesc_in.first_slot = part_q ? 2'd0 : 2'(offset >> (L_LOG2 + 32'(bw_log2_q)));
    rdesc_in.bw_log2 = bw_log2_q;
    rdesc_in.seg_bytes = part_q ? (seg_bytes_q - burst.bytes_a) : burst.bytes_a;
    rdesc_in.offset = part_q ? '0 : offset;
    rdesc_in.strip_end = (part_q || !burst.split) && (in_ar1_q || !row1_valid);
  end

  // Row address steps, each formed from registers alone so the state decode
  // selects the results
  logic [ADDR_W-1:0] row0_plus1;
  logic [ADDR_W-1:0] row0_plus2;
  logic [ADDR_W-1:0] row1_plus2;

  assign row0_plus1 = row0_q + ADDR_W'(pitch_q);
  assign row0_plus2 = row0_q + (ADDR_W'(pitch_q) << 1);
  assign row1_plus2 = row1_q + (ADDR_W'(pitch_q) << 1);

  always_comb begin
    state_d  = state_q;
    att_d    = att_q;
    row0_d   = row0_q;
    row1_d   = row1_q;
    strip_d  = strip_q;
    part_d   = part_q;
    cmd_push = 1'b0;
    clr_push = 1'b0;
    ar_load  = 1'b0;
    unique case (state_q)
      F_IDLE: begin
        if (accept) begin
          att_d   = '0;
          state_d = F_DECODE;
        end
      end
      F_DECODE: begin
        if (!fmt_now.present || regions_now == '0) begin
          state_d = F_NEXT;
        end else if (regions_now[3:2] != '0) begin
          state_d = F_CLEAR;
        end else begin
          state_d = F_ADDR;
        end
      end
      F_CLEAR: begin
        if (cmd_in_ready && clr_in_ready && (!is_ds_q || dclear_ok_q)) begin
          cmd_push = 1'b1;
          clr_push = 1'b1;
          state_d  = (load_q != '0) ? F_ADDR : F_NEXT;
        end
      end
      F_ADDR: begin
        if (addr_ok_q) begin
          state_d = F_ROW1;
        end
      end
      F_ROW1: begin
        row1_d  = row0_plus1;
        strip_d = '0;
        state_d = F_STRIP;
      end
      F_STRIP: begin
        if (cmd_in_ready && sb_room) begin
          cmd_push = 1'b1;
          state_d  = F_AR0;
        end
      end
      F_AR0, F_AR1: begin
        if (ar_can) begin
          ar_load = 1'b1;
          part_d  = !part_q && burst.split;
          if (!part_q && burst.split) begin
            state_d = state_q;
          end else if (state_q == F_AR0 && row1_valid) begin
            state_d = F_AR1;
          end else begin
            strip_d = strip_q + 4'd1;
            row0_d  = row0_plus2;
            row1_d  = row1_plus2;
            state_d = last_strip ? F_NEXT : F_STRIP;
          end
        end
      end
      F_NEXT: begin
        if (att_q == 4'(MAX_TARGETS)) begin
          state_d = F_DONE;
        end else if (att_q + 4'd1 >= desc_i.num_targets) begin
          att_d   = 4'(MAX_TARGETS);
          state_d = F_DECODE;
        end else begin
          att_d   = att_q + 4'd1;
          state_d = F_DECODE;
        end
      end
      F_DONE: begin
        if (cmd_in_ready) begin
          cmd_push = 1'b1;
          state_d  = F_IDLE;
        end
      end
      default: state_d = F_IDLE;
    endcase
  end

  // The row select of the bursts drives 40 address bits, so the second-row
  // state is decoded into a register of its own. The row length only changes
  // at the decode, several clocks before the first burst, so the bursts are
  // split from a registered copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ar1_q <= 1'b0;
    end else begin
      in_ar1_q <= (state_d == F_AR1);
    end
  end

  always_ff @(posedge clk_i) begin
    seg_bytes_q <= seg_bytes;
  end

  // The first-row address may land while a clear is still queued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= F_IDLE;
      att_q     <= '0;
      strip_q   <= '0;
      part_q    <= 1'b0;
      addr_ok_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      att_q     <= att_d;
      strip_q   <= strip_d;
      part_q    <= part_d;
      addr_ok_q <= addr_valid || (addr_ok_q && !addr_start);
    end
  end

  always_ff @(posedge clk_i) begin
    row0_q <= addr_valid ? addr_result : row0_d;
    row1_q <= row1_d;
    if (accept) begin
      job_slot_q <= job_i.slot;
      ctx_q    <= job_i.ctx;
      reload_q <= job_i.reload;
      geom_q   <= tile_place(clip_i, job_i);
    end
    if (state_q == F_DECODE) begin
      is_ds_q       <= fmt_now.is_ds;
      s_log2_q      <= fmt_now.s_log2;
      e_log2_q      <= fmt_now.e_log2;
      bw_log2_q     <= fmt_now.bw_log2;
      first_slice_q <= fmt_now.first_slice;
      pitch_q       <= fmt_now.pitch;
      clear_q       <= regions_now[3:2];
      load_q        <= regions_now[1:0];
    end
    if (cmd_push && state_q == F_STRIP) begin
      strip_base_q <= sb_alloc_q[SB_ADDR_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // First-row address
  // ---------------------------------------------------------------------------

  assign addr_start = (state_q == F_DECODE) && fmt_now.present && (regions_now[1:0] != '0);
  assign xbytes     = XBYTES_W'(geom_q.x0)
                   << (3'(fmt_now.s_log2) + 3'(fmt_now.e_log2) + 3'(fmt_now.bw_log2));

  tpz_ldst_addr u_addr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (addr_start),
      .base_i  (fmt_now.base),
      .pitch_i (fmt_now.pitch),
      .y_i     (geom_q.y0),
      .xbytes_i(xbytes),
      .valid_o (addr_valid),
      .addr_o  (addr_result)
  );

  // ---------------------------------------------------------------------------
  // Depth clear value
  // ---------------------------------------------------------------------------
  // The multiplier starts one clock after the accept, from registered
  // operands, because the descriptor input with its hold padding left no time
  // for the first product stage. A job is accepted only once the previous
  // product has returned, so a late product never serves a later job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dmul_issue_q <= 1'b0;
      dmul_busy_q  <= 1'b0;
    end else begin
      dmul_issue_q <= accept;
      if (accept) begin
        dmul_busy_q <= 1'b1;
      end else if (dmul_valid) begin
        dmul_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      dmul_depth_q <= depth_clamp(desc_i.ds.clear_depth);
      dmul_d16_q   <= (desc_i.ds.fmt == DS_D16);
    end
  end

  tpz_fp_mul u_dclear_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (dmul_issue_q),
      .a_i     (dmul_depth_q),
      .b_i     (dmul_d16_q ? SCALE_D16 : SCALE_D24),
      .valid_o (dmul_valid),
      .result_o(dmul_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dclear_ok_q <= 1'b0;
    end else if (accept) begin
      dclear_ok_q <= 1'b0;
    end else if (dmul_valid) begin
      dclear_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dmul_valid) begin
      dclear_q <= rint24(dmul_result);
    end
  end

  // ---------------------------------------------------------------------------
  // Command queues
  // ---------------------------------------------------------------------------
  logic [$clog2(CMD_DEPTH + 1)-1:0] cmd_count;
  logic [$clog2(CLR_DEPTH + 1)-1:0] clr_count;

  tpz_fifo #(
      .WIDTH($bits(ld_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_in_ready),
      .in_data_i  (cmd_in),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (cmd_o),
      .count_o    (cmd_count)
  );

  tpz_fifo #(
      .WIDTH(64),
      .DEPTH(CLR_DEPTH)
  ) u_clr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (clr_push),
      .in_ready_o (clr_in_ready),
      .in_data_i  (clear_word),
      .out_valid_o(clr_valid_o),
      .out_ready_i(clr_ready_i),
      .out_data_o (clr_o),
      .count_o    (clr_count)
  );

  // ---------------------------------------------------------------------------
  // Read address channel
  // ---------------------------------------------------------------------------
  axi_ax_t     ar_in;
  burst_addr_t baddr_in;

  always_comb begin
    ar_in         = '0;
    ar_in.id      = axi_id(CLS_RT_LOAD, '0);
    ar_in.addr    = part_q ? page_after(row_addr[ADDR_W-1:12]) : burst.addr;
    ar_in.len     = part_q ? burst.len_b : burst.len_a;
    ar_in.size    = 3'(BEAT_LOG2);
    baddr_in.ctx  = ctx_q;
    baddr_in.addr = ar_in.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q <= ar_in;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // ---------------------------------------------------------------------------
  // Burst bookkeeping
  // ---------------------------------------------------------------------------
  logic                                       rdesc_valid;
  rdesc_t                                     rdesc;
  logic                                       baddr_valid;
  burst_addr_t                                baddr;
  logic                                       burst_end;
  logic        [$clog2(RT_READS_MAX + 1)-1:0] rdesc_count;
  logic        [$clog2(RT_READS_MAX + 1)-1:0] baddr_count;

  tpz_fifo #(
      .WIDTH($bits(rdesc_t)),
      .DEPTH(RT_READS_MAX)
  ) u_rdesc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_load),
      .in_ready_o (rdesc_in_ready),
      .in_data_i  (rdesc_in),
      .out_valid_o(rdesc_valid),
      .out_ready_i(burst_end),
      .out_data_o (rdesc),
      .count_o    (rdesc_count)
  );

  tpz_fifo #(
      .WIDTH($bits(burst_addr_t)),
      .DEPTH(RT_READS_MAX)
  ) u_baddr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_load),
      .in_ready_o (baddr_in_ready),
      .in_data_i  (baddr_in),
      .out_valid_o(baddr_valid),
      .out_ready_i(burst_end),
      .out_data_o (baddr),
      .count_o    (baddr_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + OUT_W'(ar_load) - OUT_W'(burst_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data into staging
  // ---------------------------------------------------------------------------
  // A beat of a 2-byte or 1-byte format carries two or four logical beats
  // (one tile-buffer row each); they are unpacked one per clock.
  logic [     NL_W-1:0] beat_q;
  logic [          1:0] slot_q;
  logic                 first_q;  // first bus beat of the burst
  logic                 first_step_q;  // first logical beat of the burst
  logic [    SEG_W-1:0] rem_q;
  logic                 err_seen_q;
  logic [          1:0] slot;
  logic                 r_step;
  logic                 r_take;
  logic                 last_logical;
  logic [          1:0] slot_max;
  logic [RT_DATA_W-1:0] unpacked;
  logic [    SEG_W-1:0] beat_left;
  logic [    SEG_W-1:0] beat_room;
  logic [    SEG_W-1:0] beat_bytes;
  logic                 r_error;

  assign slot         = first_step_q ? rdesc.first_slot : slot_q;
  assign slot_max     = 2'((3'd4 >> rdesc.bw_log2) - 3'd1);
  assign last_logical = (beat_q == rdesc.nl - 1'b1);
  assign r_step       = r_valid_i && rdesc_valid;
  assign r_take       = r_step && (slot == slot_max || last_logical);
  assign r_ready_o    = r_take;
  assign burst_end    = r_step && last_logical;
  assign r_error      = r_take && r_i.resp[1];

  always_comb begin
    unpacked = '0;
    for (int w = 0; w < LANES; w++) begin
      unique case (rdesc.bw_log2)
        2'd0:    unpacked[32*w +: 32] = {24'h0, r_i.data[8*(32'(slot)*LANES + w) +: 8]};
        2'd1:    unpacked[32*w +: 32] = {16'h0, r_i.data[16*(32'(slot[0])*LANES + w) +: 16]};
        default: unpacked[32*w +: 32] = r_i.data[32*w +: 32];
      endcase
    end
    // The first beat of a burst starts at the segment offset
    beat_left  = first_q ? rdesc.seg_bytes : rem_q;
    beat_room  = first_q ? SEG_W'(BEAT_BYTES - 32'(rdesc.offset)) : SEG_W'(BEAT_BYTES);
    beat_bytes = (beat_left < beat_room) ? beat_left : beat_room;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      slot_q       <= '0;
      first_q      <= 1'b1;
      first_step_q <= 1'b1;
      rem_q        <= '0;
      err_seen_q   <= 1'b0;
    end else if (r_step) begin
      beat_q       <= burst_end ? '0 : beat_q + 1'b1;
      first_step_q <= burst_end;
      slot_q       <= r_take ? 2'd0 : slot + 2'd1;
      if (r_take) begin
        first_q <= burst_end;
        rem_q   <= beat_left - beat_bytes;
      end
      err_seen_q <= !burst_end && (err_seen_q || r_error);
    end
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
      .wr_en_i  (r_step),
      .wr_addr_i(rdesc.sb_addr + SB_ADDR_W'(beat_q)),
      .wr_data_i(unpacked),
      .wr_mask_i('1)
  );

  // ---------------------------------------------------------------------------
  // Staging space and arrived strips
  // ---------------------------------------------------------------------------
  logic [SB_ADDR_W:0] arrived_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_alloc_q <= '0;
      sb_free_q  <= '0;
      arrived_q  <= '0;
    end else begin
      if (cmd_push && state_q == F_STRIP) begin
        sb_alloc_q <= sb_alloc_q + SB_PTR_W'(strip_beats);
      end
      if (strip_done_i) begin
        sb_free_q <= sb_free_q + SB_PTR_W'(strip_beats_i);
      end
      arrived_q <= arrived_q + (SB_ADDR_W + 1)'(burst_end && rdesc.strip_end)
                 - (SB_ADDR_W + 1)'(strip_done_i);
    end
  end

  assign strip_ready_o = (arrived_q != '0);

  // ---------------------------------------------------------------------------
  // Errors and byte count
  // ---------------------------------------------------------------------------
  err_report_t err_q;
  logic [6:0] rd_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      rd_bytes_q <= '0;
    end else begin
      err_q.valid <= r_error && !err_seen_q;
      err_q.code  <= ERR_BUS;
      err_q.cls   <= CLS_RT_LOAD;
      err_q.resp  <= r_i.resp;
      err_q.ctx   <= baddr.ctx;
      err_q.addr  <= baddr.addr;
      rd_bytes_q  <= r_take ? 7'(beat_bytes) : '0;
    end
  end

  assign err_o = err_q;
  assign rd_bytes_o = rd_bytes_q;
  assign busy_o     = (state_q != F_IDLE) || (out_q != '0) || ar_valid_q || cmd_valid_o
                   || (sb_alloc_q != sb_free_q);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_ld_clip_settled, accept |-> clip_i == tile_clip(desc_i, part_i))
  `TPZ_ASSERT(a_ld_place, accept |-> tile_place(clip_i, job_i) == tile_geom(desc_i, part_i, job_i))
  `TPZ_ASSERT_HANDSHAKE(a_ld_ar_stable, ar_valid_o, ar_ready_i, ar_o)
  `TPZ_ASSERT(a_ld_ar1_decode, in_ar1_q == (state_q == F_AR1))
  `TPZ_ASSERT(a_ld_seg_settled, ar_load |-> seg_bytes_q == seg_bytes)
  `TPZ_ASSERT(a_ld_r_expected, r_valid_i |-> rdesc_valid)
  `TPZ_ASSERT(a_ld_one_product, dmul_valid |-> dmul_busy_q && !dmul_issue_q)
  `TPZ_ASSERT(a_ld_half_slot, r_step && rdesc.bw_log2 == 2'd1 |-> !slot[1])
  `TPZ_ASSERT(a_ld_r_last, r_take |-> (r_i.last == last_logical))
  `TPZ_ASSERT(a_ld_r_id, r_valid_i |-> r_i.id == axi_id(CLS_RT_LOAD, '0))
  `TPZ_ASSERT(a_ld_out_range, out_q <= OUT_W'(RT_READS_MAX))
  `TPZ_ASSERT(a_ld_sb_range, sb_used <= SB_PTR_W'(SB_DEPTH))
  `TPZ_ASSERT(a_ld_burst_4k,
              ar_load |-> (ar_in.addr[11:0] + 13'((32'(ar_in.len) + 1) << BEAT_LOG2) <= 13'h1000))
  `TPZ_ASSERT(a_ld_baddr_sync, rdesc_valid == baddr_valid)
  `TPZ_ASSERT(a_ld_rdesc_count, rdesc_count == OUT_W'(out_q) && baddr_count == rdesc_count)
  `TPZ_ASSERT(a_ld_clear_count, 32'(clr_count) <= 32'(cmd_count))
  `TPZ_ASSERT_KNOWN(a_ld_state_known, state_q)

endmodule
