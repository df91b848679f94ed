// =============================================================================
// tpz_ldst_resolve.sv : box resolve of one quad group at a time
// =============================================================================
`include "tpz_assert.svh"

module tpz_ldst_resolve
  import tpz_pkg::*;
  import tpz_fp_pkg::*;
  import tpz_ldst_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Sample rows of one group, sample-major, reserved by in_start_i when
    // their reads are issued
    input  logic                    in_start_i,
    input  logic                    in_valid_i,
    input  row_t                    in_row_i,
    input  color_fmt_e              in_fmt_i,
    input  logic       [       1:0] in_s_log2_i,
    input  logic                    in_e_log2_i,
    input  logic       [       2:0] in_block_log2_i,
    input  logic       [       2:0] in_group_i,       // group inside its strip
    output logic                    in_ready_o,
    // Resolved rows into the transpose buffers
    input  logic                    out_ready_i,
    input  logic                    claim_ok_i,
    output logic                    claim_o,
    output logic                    out_valid_o,
    output row_t                    out_row_o,
    output logic       [L_LOG2-1:0] out_index_o,
    output logic                    out_last_o,
    output logic                    out_end_o,
    output logic                    idle_o
);

  localparam int unsigned RAW_ROWS = 2 * MAX_SAMPLES;
  localparam int unsigned RAW_IDX_W = $clog2(RAW_ROWS);
  localparam int unsigned OP_LAT = 1 + FP_ADD_LAT;

  localparam logic [31:0] SCALE_8 = 32'h437f_0000;  // 255.0
  localparam logic [31:0] SCALE_10 = 32'h447f_c000;  // 1023.0
  localparam logic [31:0] SCALE_2 = 32'h4040_0000;  // 3.0

  typedef enum logic [2:0] {
    P_SUM1,
    P_SUM2,
    P_SUM3,
    P_AVG,
    P_SCALE,
    P_OUT
  } phase_e;

  typedef struct packed {
    color_fmt_e fmt;
    logic [1:0] s_log2;
    logic       e_log2;
    logic [2:0] block_log2;
    logic [2:0] group;
  } res_cfg_t;

  typedef struct packed {
    logic       valid;
    logic       mul;
    logic [1:0] ch;
    logic [1:0] m;
  } dest_t;

  // Adds and multiplies share one write-back delay line
  if (FP_ADD_LAT != FP_MUL_LAT) begin : g_lat_check
    $error("tpz_ldst_resolve needs equal add and multiply latencies");
  end

  // ---------------------------------------------------------------------------
  // Conversions
  // ---------------------------------------------------------------------------
  // Nearest binary32 to v / (2^n - 1): the quotient is v repeated, so the
  // significand is read from the repeated code and rounded up on its guard
  // bit, the tail being never zero.
  function automatic logic [31:0] unorm_to_f32(logic [9:0] code, int unsigned bits);
    logic [39:0] pattern;
    logic [23:0] window;
    int unsigned lead;
    logic [22:0] rounded;
    if (code == '0) begin
      unorm_to_f32 = 32'h0;
    end else if (code == 10'((1 << bits) - 1)) begin
      unorm_to_f32 = FP_ONE;
    end else begin
      pattern = '0;
      for (int k = 0; k < 40; k++) begin
        pattern[39-k] = code[bits-1-(k%bits)];
      end
      lead = 0;
      for (int k = bits - 1; k >= 0; k--) begin
        if (code[k] && lead == 0) begin
          lead = bits - k;
        end
      end
      window = 24'((pattern << lead) >> 16);
      rounded = window[23:1] + 23'(window[0]);
      unorm_to_f32 = {1'b0, 8'(127 - lead), rounded};
    end
  endfunction

  function automatic logic [31:0] half_to_f32(logic [15:0] half);
    if (half[14:10] == '0) begin
      half_to_f32 = {half[15], 31'h0};
    end else if (half[14:10] == 5'h1f) begin
      half_to_f32 = (half[9:0] == '0) ? {half[15], 8'hff, 23'h0} : FP_QNAN;
    end else begin
      half_to_f32 = {half[15], 8'(32'(half[14:10]) + 112), half[9:0], 13'h0};
    end
  endfunction

  function automatic logic [15:0] f32_to_half(logic [31:0] value);
    logic [11:0] rounded;
    logic        up;
    int          exponent;
    if (value[30:23] == '0) begin
      f32_to_half = {value[31], 15'h0};
    end else if (value[30:23] == 8'hff) begin
      f32_to_half = (value[22:0] == '0) ? {value[31], 15'h7c00} : 16'h7e00;
    end else begin
      up       = value[12] && ((value[11:0] != '0) || value[13]);
      rounded  = {1'b0, 1'b1, value[22:13]} + 12'(up);
      exponent = 32'(value[30:23]) - 127 + 32'(rounded[11]);
      if (exponent >= 16) begin
        f32_to_half = {value[31], 15'h7c00};
      end else if (exponent < -14) begin
        f32_to_half = {value[31], 15'h0};
      end else begin
        f32_to_half = {value[31], 5'(exponent + 15), rounded[11] ? rounded[10:1] : rounded[9:0]};
      end
    end
  endfunction

  function automatic logic [RAW_IDX_W-1:0] row_of(logic [1:0] m, logic e, logic e_log2, logic odd);
    row_of = RAW_IDX_W'(((2 * 32'(m) + 32'(odd)) << e_log2) + 32'(e));
  endfunction

  // Channel ch of one stored word as binary32
  // The RGB10A2 select reads a zero-extended word, so the alpha position of
  // the 10-bit select stays inside it.
  function automatic logic [31:0] channel_in(logic [31:0] word, color_fmt_e fmt, logic [1:0] ch);
    logic [39:0] word_ext;
    word_ext = 40'(word);
    unique case (fmt)
      FMT_RGBA8: channel_in = unorm_to_f32(10'(word[8*ch+:8]), 8);
      FMT_RGB10A2:
      channel_in = (ch == 2'd3) ? unorm_to_f32(10'(word[31:30]), 2) :
          unorm_to_f32(word_ext[10*ch+:10], 10);
      FMT_RGBA16F: channel_in = half_to_f32(word[16*ch[0]+:16]);
      default: channel_in = word;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Sample rows
  // ---------------------------------------------------------------------------
  row_t     [RAW_ROWS-1:0] raw_q;
  res_cfg_t                in_cfg_q;
  res_cfg_t                cfg_q;
  logic     [         3:0] in_count_q;
  logic                    raw_busy_q;
  logic                    raw_full_q;
  logic                    raw_release;
  logic                    group_start;
  logic     [         3:0] in_rows_last;

  assign in_ready_o = !raw_busy_q;
  assign in_rows_last = 4'((1 << ((in_count_q == '0) ? (3'(in_s_log2_i) + 3'(in_e_log2_i))
                                                    : (3'(in_cfg_q.s_log2) + 3'(in_cfg_q.e_log2)))) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      raw_busy_q <= 1'b0;
      raw_full_q <= 1'b0;
    end else begin
      if (in_start_i) begin
        raw_busy_q <= 1'b1;
      end
      if (in_valid_i) begin
        in_count_q <= (in_count_q == in_rows_last) ? '0 : in_count_q + 1'b1;
        if (in_count_q == in_rows_last) begin
          raw_full_q <= 1'b1;
        end
      end
      if (group_start) begin
        raw_full_q <= 1'b0;
      end
      if (raw_release && !in_start_i) begin
        raw_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      raw_q[in_count_q] <= in_row_i;
      if (in_count_q == '0) begin
        in_cfg_q.fmt        <= in_fmt_i;
        in_cfg_q.s_log2     <= in_s_log2_i;
        in_cfg_q.e_log2     <= in_e_log2_i;
        in_cfg_q.block_log2 <= in_block_log2_i;
        in_cfg_q.group      <= in_group_i;
      end
    end
    if (group_start) begin
      cfg_q <= in_cfg_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Operation sequence
  // ---------------------------------------------------------------------------
  logic                        run_q;
  phase_e                      phase_q;
  logic   [          1:0]      m_q;
  logic   [          1:0]      ch_q;
  logic                        e_q;
  logic   [          3:0][3:0] pv_q;  // partial value present, per channel and slot
  logic   [          1:0]      ch_last;
  logic   [          1:0]      m_last;
  logic                        unorm;
  logic                        ready;
  logic                        issue;
  logic                        op_last;
  phase_e                      phase_next;
  logic                        out_busy;
  logic   [RAW_IDX_W-1:0]      row_a_q;
  logic   [RAW_IDX_W-1:0]      row_b_q;

  always_comb begin
    unique case (cfg_q.fmt)
      FMT_RGBA8, FMT_RGB10A2: ch_last = 2'd3;
      FMT_RGBA16F:            ch_last = 2'd1;
      default:                ch_last = 2'd0;
    endcase
    unorm = (cfg_q.fmt == FMT_RGBA8) || (cfg_q.fmt == FMT_RGB10A2);
    unique case (phase_q)
      P_SUM1:  m_last = 2'((1 << cfg_q.s_log2) / 2 - 1);
      P_SUM2:  m_last = 2'((1 << cfg_q.s_log2) / 4 - 1);
      default: m_last = 2'd0;
    endcase
    op_last = (ch_q == ch_last) && (m_q == m_last);

    unique case (phase_q)
      P_SUM1:  ready = 1'b1;
      P_SUM2:  ready = pv_q[ch_q][{m_q[0], 1'b0}] && pv_q[ch_q][{m_q[0], 1'b1}];
      P_SUM3:  ready = pv_q[ch_q][0] && pv_q[ch_q][1];
      P_AVG:   ready = (cfg_q.s_log2 == '0) || pv_q[ch_q][0];
      P_SCALE: ready = pv_q[ch_q][0];
      default: ready = pv_q[0][0] && pv_q[1][0] && pv_q[2][0] && pv_q[3][0] && !out_busy;
    endcase
    unique case (phase_q)
      P_SUM1:  phase_next = (cfg_q.s_log2 >= 2'd2) ? P_SUM2 : P_AVG;
      P_SUM2:  phase_next = (cfg_q.s_log2 == 2'd3) ? P_SUM3 : P_AVG;
      P_SUM3:  phase_next = P_AVG;
      P_AVG:   phase_next = unorm ? P_SCALE : P_OUT;
      P_SCALE: phase_next = P_OUT;
      default: phase_next = (cfg_q.s_log2 == '0) ? P_AVG : P_SUM1;
    endcase
  end

  assign issue = run_q && ready;
  assign group_start = raw_full_q && (!run_q || (issue && phase_q == P_OUT && e_q == cfg_q.e_log2));
  assign raw_release = issue && op_last && (e_q == cfg_q.e_log2)
                    && ((phase_q == P_SUM1) || (phase_q == P_AVG && cfg_q.s_log2 == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      phase_q <= P_SUM1;
      m_q     <= '0;
      ch_q    <= '0;
      e_q     <= 1'b0;
      row_a_q <= '0;
      row_b_q <= '0;
    end else if (group_start) begin
      run_q   <= 1'b1;
      phase_q <= (in_cfg_q.s_log2 == '0) ? P_AVG : P_SUM1;
      m_q     <= '0;
      ch_q    <= '0;
      e_q     <= 1'b0;
      row_a_q <= row_of(2'd0, 1'b0, in_cfg_q.e_log2, 1'b0);
      row_b_q <= row_of(2'd0, 1'b0, in_cfg_q.e_log2, 1'b1);
    end else if (issue) begin
      if (phase_q == P_OUT) begin
        ch_q    <= '0;
        m_q     <= '0;
        phase_q <= phase_next;
        e_q     <= !e_q;
        run_q   <= (e_q != cfg_q.e_log2);
        row_a_q <= row_of(2'd0, !e_q, cfg_q.e_log2, 1'b0);
        row_b_q <= row_of(2'd0, !e_q, cfg_q.e_log2, 1'b1);
      end else if (op_last) begin
        ch_q    <= '0;
        m_q     <= '0;
        phase_q <= phase_next;
        row_a_q <= row_of(2'd0, e_q, cfg_q.e_log2, 1'b0);
        row_b_q <= row_of(2'd0, e_q, cfg_q.e_log2, 1'b1);
      end else if (ch_q == ch_last) begin
        ch_q    <= '0;
        m_q     <= m_q + 1'b1;
        row_a_q <= row_of(m_q + 2'd1, e_q, cfg_q.e_log2, 1'b0);
        row_b_q <= row_of(m_q + 2'd1, e_q, cfg_q.e_log2, 1'b1);
      end else begin
        ch_q <= ch_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand selection, one stage ahead of the units
  // ---------------------------------------------------------------------------
  logic  [       3:0][ 3:0][LANES-1:0][31:0] psum_q;
  logic                                      op_valid_q;
  logic                                      op_mul_q;
  logic  [ LANES-1:0][31:0]                  op_a_q;
  logic  [ LANES-1:0][31:0]                  op_b_q;
  dest_t [OP_LAT-1:0]                        dest_q;
  logic  [      31:0]                        avg_scale;
  logic  [      31:0]                        unorm_scale;

  always_comb begin
    unique case (cfg_q.s_log2)
      2'd0:    avg_scale = 32'h3f80_0000;
      2'd1:    avg_scale = 32'h3f00_0000;
      2'd2:    avg_scale = 32'h3e80_0000;
      default: avg_scale = 32'h3e00_0000;
    endcase
    if (cfg_q.fmt == FMT_RGBA8) begin
      unorm_scale = SCALE_8;
    end else if (ch_q == 2'd3) begin
      unorm_scale = SCALE_2;
    end else begin
      unorm_scale = SCALE_10;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      dest_q     <= '0;
    end else begin
      op_valid_q      <= issue && (phase_q != P_OUT);
      dest_q[0].valid <= issue && (phase_q != P_OUT);
      dest_q[0].mul   <= (phase_q == P_AVG) || (phase_q == P_SCALE);
      dest_q[0].ch    <= ch_q;
      dest_q[0].m     <= (phase_q == P_SUM1 || phase_q == P_SUM2) ? m_q : 2'd0;
      for (int k = 1; k < OP_LAT; k++) begin
        dest_q[k] <= dest_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    op_mul_q <= (phase_q == P_AVG) || (phase_q == P_SCALE);
    for (int l = 0; l < LANES; l++) begin
      unique case (phase_q)
        P_SUM1: begin
          op_a_q[l] <= channel_in(raw_q[row_a_q][l], cfg_q.fmt, ch_q);
          op_b_q[l] <= channel_in(raw_q[row_b_q][l], cfg_q.fmt, ch_q);
        end
        P_SUM2: begin
          op_a_q[l] <= psum_q[ch_q][{m_q[0], 1'b0}][l];
          op_b_q[l] <= psum_q[ch_q][{m_q[0], 1'b1}][l];
        end
        P_SUM3: begin
          op_a_q[l] <= psum_q[ch_q][0][l];
          op_b_q[l] <= psum_q[ch_q][1][l];
        end
        P_AVG: begin
          op_a_q[l] <= (cfg_q.s_log2 == '0) ? channel_in(
              raw_q[4'(e_q)][l], cfg_q.fmt, ch_q
          ) : psum_q[ch_q][0][l];
          op_b_q[l] <= avg_scale;
        end
        default: begin
          op_a_q[l] <= depth_clamp(psum_q[ch_q][0][l]);
          op_b_q[l] <= unorm_scale;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Binary32 units, one adder and one multiplier per lane
  // ---------------------------------------------------------------------------
  logic [LANES-1:0]       add_valid;
  logic [LANES-1:0]       mul_valid;
  logic [LANES-1:0][31:0] add_result;
  logic [LANES-1:0][31:0] mul_result;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    tpz_fp_add u_add (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (op_valid_q && !op_mul_q),
        .a_i     (op_a_q[l]),
        .b_i     (op_b_q[l]),
        .valid_o (add_valid[l]),
        .result_o(add_result[l])
    );

    tpz_fp_mul u_mul (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (op_valid_q && op_mul_q),
        .a_i     (op_a_q[l]),
        .b_i     (op_b_q[l]),
        .valid_o (mul_valid[l]),
        .result_o(mul_result[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Write-back and presence bits
  // ---------------------------------------------------------------------------
  dest_t wb;
  logic clear_pv;
  logic [1:0] clear_ch;
  logic [1:0] clear_m;

  assign wb       = dest_q[OP_LAT-1];
  assign clear_pv = issue && (phase_q != P_OUT);
  assign clear_ch = ch_q;
  assign clear_m  = (phase_q == P_SUM1 || phase_q == P_SUM2) ? m_q : 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pv_q <= '0;
    end else begin
      if (clear_pv) begin
        pv_q[clear_ch][clear_m] <= 1'b0;
      end
      if (wb.valid) begin
        pv_q[wb.ch][wb.m] <= 1'b1;
      end
      // Channels the format lacks read as present
      for (int c = 0; c < 4; c++) begin
        if (run_q && 2'(c) > ch_last) begin
          pv_q[c][0] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb.valid) begin
      for (int l = 0; l < LANES; l++) begin
        psum_q[wb.ch][wb.m][l] <= wb.mul ? mul_result[l] : add_result[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output rows
  // ---------------------------------------------------------------------------
  logic              out_valid_q;
  row_t              out_row_q;
  logic [L_LOG2-1:0] out_index_q;
  logic              out_last_q;
  logic              out_end_q;
  row_t              packed_row;
  logic              out_take;

  always_comb begin
    logic [3:0][23:0] code;
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 4; c++) begin
        code[c] = rint24(psum_q[c][0][l]);
      end
      unique case (cfg_q.fmt)
        FMT_RGBA8:   packed_row[l] = {code[3][7:0], code[2][7:0], code[1][7:0], code[0][7:0]};
        FMT_RGB10A2: packed_row[l] = {code[3][1:0], code[2][9:0], code[1][9:0], code[0][9:0]};
        FMT_RGBA16F: packed_row[l] = {f32_to_half(psum_q[1][0][l]), f32_to_half(psum_q[0][0][l])};
        default:     packed_row[l] = psum_q[0][0][l];
      endcase
    end
  end

  assign out_index_o = out_index_q;
  assign out_last_o  = out_last_q;
  assign out_end_o   = out_end_q;
  assign claim_o     = out_valid_q && out_ready_i && (out_index_o == '0) && claim_ok_i;
  assign out_take    = out_valid_q && out_ready_i && ((out_index_o != '0) || claim_ok_i);
  assign out_valid_o = out_take;
  assign out_row_o   = out_row_q;
  assign out_busy    = out_valid_q && !out_take;

  // Row of the single-sample image inside its transpose block
  logic [3:0] out_row_index;

  assign out_row_index = (4'(cfg_q.group) << cfg_q.e_log2) + 4'(e_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (issue && phase_q == P_OUT) begin
      out_valid_q <= 1'b1;
    end else if (out_take) begin
      out_valid_q <= 1'b0;
    end
  end

  // The load is issue in P_OUT written out without the channel select, to
  // keep ch_q off the wide enable.
  logic out_load;

  assign out_load = run_q && phase_q == P_OUT && pv_q[0][0] && pv_q[1][0] && pv_q[2][0]
                 && pv_q[3][0] && !out_busy;

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_row_q <= packed_row;
      out_end_q <= (e_q == cfg_q.e_log2);
      out_index_q <= L_LOG2'(32'(out_row_index) & ((1 << cfg_q.block_log2) - 1));
      out_last_q  <= (32'(out_row_index) & ((1 << cfg_q.block_log2) - 1))
                  == (1 << cfg_q.block_log2) - 1;
    end
  end

  always_comb begin
    idle_o = !raw_busy_q && !run_q && !out_valid_q && !op_valid_q;
    for (int k = 0; k < OP_LAT; k++) begin
      idle_o &= !dest_q[k].valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_res_in_room, in_start_i |-> !raw_busy_q)
  `TPZ_ASSERT(a_res_in_reserved, in_valid_i |-> raw_busy_q && !raw_full_q)
  `TPZ_ASSERT(
      a_res_wb_unit,
      wb.valid |-> (wb.mul ? (mul_valid == '1 && add_valid == '0) : (add_valid == '1 && mul_valid == '0)))
  `TPZ_ASSERT(a_res_sum2_pairs, run_q && phase_q == P_SUM2 |-> m_q <= 2'd1)
  `TPZ_ASSERT(
      a_res_raw_rows,
      run_q && phase_q == P_SUM1 |-> ((((2 * 32'(m_q) + 1) << cfg_q.e_log2) + 32'(e_q)) < RAW_ROWS))
  `TPZ_ASSERT(a_res_wb_only, !wb.valid |-> (add_valid == '0 && mul_valid == '0))
  `TPZ_ASSERT(a_res_row_a, run_q |-> row_a_q == row_of(m_q, e_q, cfg_q.e_log2, 1'b0))
  `TPZ_ASSERT(a_res_row_b, run_q |-> row_b_q == row_of(m_q, e_q, cfg_q.e_log2, 1'b1))
  `TPZ_ASSERT(a_res_out_load, out_load == (issue && phase_q == P_OUT))
  `TPZ_ASSERT(a_res_no_overwrite, issue && phase_q == P_OUT |-> !out_valid_q || out_take)
  `TPZ_ASSERT_KNOWN(a_res_out_known, out_row_o, out_valid_o)

endmodule
