// =============================================================================
// tpz_depth_rmw.sv : depth and stencil read, test and write
// =============================================================================
`include "tpz_assert.svh"

module tpz_depth_rmw
  import tpz_pkg::*;
  import tpz_depth_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  ds_desc_t                             ds_i,
    // Row with its new depth per lane
    input  logic                                 row_valid_i,
    input  ds_row_ctrl_t                         row_i,
    input  logic         [      LANES-1:0][31:0] value_i,
    // Tile buffer
    output logic                                 tb_rd_valid_o,
    output tb_rd_t                               tb_rd_o,
    input  logic         [    SLICE_W-1:0]       tb_rd_data_i,
    output logic                                 tb_wr_valid_o,
    output tb_wr_t                               tb_wr_o,
    // Lanes that passed, one row per clock
    output logic                                 result_valid_o,
    output logic                                 result_last_o,
    output logic         [DS_SAMPLE_W-1:0]       result_sample_o,
    output logic         [      LANES-1:0]       result_pass_o
);

  typedef logic [LANES-1:0][31:0] row_data_t;

  typedef struct packed {
    logic [SLICE_IDX_W-1:0]  slice;
    logic [SLICE_ADDR_W-1:0] addr;
    row_data_t               data;
  } written_row_t;

  // ---------------------------------------------------------------------------
  // R0 issues the read, R1 waits, R2 tests, R3 writes
  // ---------------------------------------------------------------------------
  logic r0_valid_q, r1_valid_q, r2_valid_q, r3_valid_q;
  ds_row_ctrl_t r0_ctrl_q, r1_ctrl_q, r2_ctrl_q, r3_ctrl_q;
  row_data_t r0_value_q, r1_value_q, r2_value_q;
  logic [LANES-1:0] r3_pass_q;
  written_row_t r3_row_q, r4_row_q, r5_row_q;
  logic r3_write_q, r4_write_q, r5_write_q;
  row_data_t             r3_mask_q;

  row_data_t             stored;
  row_data_t             new_data;
  row_data_t             write_mask;
  logic      [LANES-1:0] pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      r3_write_q <= 1'b0;
      r4_write_q <= 1'b0;
      r5_write_q <= 1'b0;
    end else begin
      r0_valid_q <= row_valid_i;
      r1_valid_q <= r0_valid_q;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
      r3_write_q <= r2_valid_q && (|write_mask);
      r4_write_q <= r3_write_q;
      r5_write_q <= r4_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    r0_ctrl_q  <= row_i;
    r0_value_q <= value_i;
    r1_ctrl_q  <= r0_ctrl_q;
    r1_value_q <= r0_value_q;
    r2_ctrl_q  <= r1_ctrl_q;
    r2_value_q <= r1_value_q;
  end

  assign tb_rd_valid_o = r0_valid_q && (|r0_ctrl_q.active);
  assign tb_rd_o.slice = r0_ctrl_q.slice;
  assign tb_rd_o.addr  = r0_ctrl_q.addr;

  // ---------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------
  // The row read in R0 misses the writes of the three rows ahead of it (the
  // tile buffer shows a write only to reads in later clocks), so the newest of
  // those that wrote the same row replaces the read data.

  logic [2:0] forward;

  always_comb begin
    forward[0] = r3_write_q && (r3_row_q.slice == r2_ctrl_q.slice) && (r3_row_q.addr == r2_ctrl_q.addr);
    forward[1] = r4_write_q && (r4_row_q.slice == r2_ctrl_q.slice) && (r4_row_q.addr == r2_ctrl_q.addr);
    forward[2] = r5_write_q && (r5_row_q.slice == r2_ctrl_q.slice) && (r5_row_q.addr == r2_ctrl_q.addr);
    if (forward[0]) begin
      stored = r3_row_q.data;
    end else if (forward[1]) begin
      stored = r4_row_q.data;
    end else if (forward[2]) begin
      stored = r5_row_q.data;
    end else begin
      stored = tb_rd_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Tests and stencil operations
  // ---------------------------------------------------------------------------
  function automatic logic compare(cmp_func_e func, logic less, logic equal, logic unordered);
    if (unordered) begin
      return func inside {CMP_NOTEQUAL, CMP_ALWAYS};
    end
    unique case (func)
      CMP_NEVER:    return 1'b0;
      CMP_LESS:     return less;
      CMP_EQUAL:    return equal;
      CMP_LEQUAL:   return less || equal;
      CMP_GREATER:  return !less && !equal;
      CMP_NOTEQUAL: return !equal;
      CMP_GEQUAL:   return !less;
      default:      return 1'b1;
    endcase
  endfunction

  // Binary32 order with subnormals as zero and -0 equal to +0
  function automatic logic [1:0] float_order(logic [31:0] a, logic [31:0] b);
    logic [30:0] a_mag, b_mag;
    logic a_neg, b_neg, less, equal;
    a_mag = (a[30:23] == '0) ? '0 : a[30:0];
    b_mag = (b[30:23] == '0) ? '0 : b[30:0];
    a_neg = a[31] && (a_mag != '0);
    b_neg = b[31] && (b_mag != '0);
    equal = (a_neg == b_neg) && (a_mag == b_mag);
    if (a_neg != b_neg) begin
      less = a_neg;
    end else if (a_neg) begin
      less = a_mag > b_mag;
    end else begin
      less = a_mag < b_mag;
    end
    return {less, equal};
  endfunction

  function automatic logic [7:0] stencil_op(stencil_op_e op, logic [7:0] value,
                                            logic [7:0] ref_value);
    unique case (op)
      SOP_KEEP:      return value;
      SOP_ZERO:      return 8'h00;
      SOP_REPLACE:   return ref_value;
      SOP_INCR_SAT:  return (value == 8'hff) ? 8'hff : value + 8'd1;
      SOP_DECR_SAT:  return (value == 8'h00) ? 8'h00 : value - 8'd1;
      SOP_INVERT:    return ~value;
      SOP_INCR_WRAP: return value + 8'd1;
      default:       return value - 8'd1;
    endcase
  endfunction

  logic has_depth, has_stencil, depth_on, stencil_on, depth_writes;

  always_comb begin
    has_depth    = ds_has_depth(ds_i.fmt);
    has_stencil  = ds_has_stencil(ds_i.fmt);
    depth_on     = ds_i.depth_test && has_depth;
    stencil_on   = ds_i.stencil_test && has_stencil;
    depth_writes = depth_on && ds_i.depth_write;

    for (int lane = 0; lane < LANES; lane++) begin
      stencil_face_t        face;
      logic          [31:0] word;
      logic          [31:0] value;
      logic          [31:0] depth_mask;
      logic          [31:0] stencil_mask;
      logic          [ 7:0] stencil;
      logic          [ 7:0] stencil_new;
      logic          [ 1:0] order;
      logic                 unordered;
      logic                 stencil_pass;
      logic                 depth_pass;
      logic                 active;

      face   = r2_ctrl_q.back_face[lane/4] ? ds_i.back : ds_i.front;
      word   = stored[lane];
      value  = r2_value_q[lane];
      active = r2_ctrl_q.active[lane];

      // Stored fields by format
      unique case (ds_i.fmt)
        DS_D16: begin
          order        = {value[15:0] < word[15:0], value[15:0] == word[15:0]};
          unordered    = 1'b0;
          depth_mask   = 32'h0000_ffff;
          stencil      = 8'h00;
          stencil_mask = 32'h0;
        end
        DS_D24S8: begin
          order        = {value[23:0] < word[23:0], value[23:0] == word[23:0]};
          unordered    = 1'b0;
          depth_mask   = 32'h00ff_ffff;
          stencil      = word[31:24];
          stencil_mask = {face.write_mask, 24'h0};
        end
        DS_D32F: begin
          order        = float_order(value, word);
          unordered    = tpz_fp_pkg::fp_is_nan(value[30:0]) || tpz_fp_pkg::fp_is_nan(word[30:0]);
          depth_mask   = 32'hffff_ffff;
          stencil      = 8'h00;
          stencil_mask = 32'h0;
        end
        default: begin
          order        = 2'b00;
          unordered    = 1'b0;
          depth_mask   = 32'h0;
          stencil      = word[7:0];
          stencil_mask = {24'h0, face.write_mask};
        end
      endcase

      stencil_pass = !stencil_on || compare(
        face.func,
        (face.ref_value & face.read_mask) < (stencil & face.read_mask),
        (face.ref_value & face.read_mask) == (stencil & face.read_mask),
        1'b0
      );
      depth_pass = !depth_on || compare(ds_i.depth_func, order[1], order[0], unordered);

      if (!stencil_pass) begin
        stencil_new = stencil_op(face.fail_op, stencil, face.ref_value);
      end else if (!depth_pass) begin
        stencil_new = stencil_op(face.zfail_op, stencil, face.ref_value);
      end else begin
        stencil_new = stencil_op(face.zpass_op, stencil, face.ref_value);
      end

      pass[lane] = active && stencil_pass && depth_pass;
      write_mask[lane] = ((pass[lane] && depth_writes) ? depth_mask : 32'h0)
                       | ((active && stencil_on) ? stencil_mask : 32'h0);
      new_data[lane]   = (word & ~write_mask[lane])
                       | (value & depth_mask & write_mask[lane])
                       | ({4{stencil_new}} & stencil_mask & write_mask[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    r3_ctrl_q      <= r2_ctrl_q;
    r3_pass_q      <= pass;
    r3_row_q.slice <= r2_ctrl_q.slice;
    r3_row_q.addr  <= r2_ctrl_q.addr;
    r3_row_q.data  <= new_data;
    r3_mask_q      <= write_mask;
    r4_row_q.slice <= r3_row_q.slice;
    r4_row_q.addr  <= r3_row_q.addr;
    r4_row_q.data  <= r3_row_q.data;
    r5_row_q.slice <= r4_row_q.slice;
    r5_row_q.addr  <= r4_row_q.addr;
    r5_row_q.data  <= r4_row_q.data;
  end

  assign tb_wr_valid_o = r3_write_q;
  assign tb_wr_o.slice = r3_row_q.slice;
  assign tb_wr_o.addr = r3_row_q.addr;
  assign tb_wr_o.data = r3_row_q.data;
  assign tb_wr_o.mask = r3_mask_q;

  assign result_valid_o = r3_valid_q;
  assign result_last_o = r3_ctrl_q.last;
  assign result_sample_o = r3_ctrl_q.sample;
  assign result_pass_o = r3_pass_q;

  // Actions, clear values and the memory layout belong to load and store
  logic unused_ds;
  assign unused_ds = ^{ds_i, r3_ctrl_q};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_rmw_write_valid_row, tb_wr_valid_o |-> r3_valid_q)
  `TPZ_ASSERT_KNOWN(a_rmw_read_data_known, tb_rd_data_i, r2_valid_q && (|r2_ctrl_q.active))
  `TPZ_ASSERT_KNOWN(a_rmw_write_known, tb_wr_o, tb_wr_valid_o)

endmodule
