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
    input  logic                                 row_skip_i,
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
  // R0 issues the read, R1 waits, R2 compares, R3 forms the row, R4 writes
  // ---------------------------------------------------------------------------
  logic r0_valid_q, r1_valid_q, r2_valid_q, r3_valid_q, r4_valid_q;
  logic r0_skip_q, r1_skip_q, r2_skip_q, r3_skip_q;
  ds_row_ctrl_t r0_ctrl_q, r1_ctrl_q, r2_ctrl_q, r3_ctrl_q, r4_ctrl_q;
  row_data_t r0_value_q, r1_value_q, r2_value_q, r3_value_q;
  row_data_t                r3_stored_q;
  logic         [LANES-1:0] r3_stencil_pass_q;
  logic         [LANES-1:0] r3_depth_pass_q;
  logic         [LANES-1:0] r4_pass_q;
  written_row_t             r4_row_q;
  written_row_t             r5_row_q;
  written_row_t             r6_row_q;
  logic                     r4_write_q;
  logic                     r5_write_q;
  logic                     r6_write_q;
  row_data_t                r4_mask_q;

  row_data_t                stored;
  logic         [LANES-1:0] stencil_pass;
  logic         [LANES-1:0] depth_pass;
  logic                     row_writes;
  row_data_t                new_data;
  row_data_t                write_mask;
  logic         [LANES-1:0] pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      r4_valid_q <= 1'b0;
      r0_skip_q  <= 1'b0;
      r1_skip_q  <= 1'b0;
      r2_skip_q  <= 1'b0;
      r3_skip_q  <= 1'b0;
      r4_write_q <= 1'b0;
      r5_write_q <= 1'b0;
      r6_write_q <= 1'b0;
    end else begin
      r0_valid_q <= row_valid_i;
      r1_valid_q <= r0_valid_q;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
      r4_valid_q <= r3_valid_q;
      r0_skip_q  <= row_valid_i && row_skip_i;
      r1_skip_q  <= r0_skip_q;
      r2_skip_q  <= r1_skip_q;
      r3_skip_q  <= r2_skip_q;
      r4_write_q <= row_writes;
      r5_write_q <= r4_write_q;
      r6_write_q <= r5_write_q;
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

  // A row rejected on the depth bounds is neither read nor written
  assign tb_rd_valid_o = r0_valid_q && (|r0_ctrl_q.active) && !r0_skip_q;
  assign tb_rd_o.slice = r0_ctrl_q.slice;
  assign tb_rd_o.addr  = r0_ctrl_q.addr;

  // ---------------------------------------------------------------------------
  // Stencil operations
  // ---------------------------------------------------------------------------
  function automatic logic [7:0] stencil_op(stencil_op_e op, logic [7:0] value,
                                            logic [7:0] ref_value);
    logic [7:0] result;
    unique case (op)
      SOP_KEEP:      result = value;
      SOP_ZERO:      result = 8'h00;
      SOP_REPLACE:   result = ref_value;
      SOP_INCR_SAT:  result = (value == 8'hff) ? 8'hff : value + 8'd1;
      SOP_DECR_SAT:  result = (value == 8'h00) ? 8'h00 : value - 8'd1;
      SOP_INVERT:    result = ~value;
      SOP_INCR_WRAP: result = value + 8'd1;
      default:       result = value - 8'd1;
    endcase
    stencil_op = result;
  endfunction

  // ---------------------------------------------------------------------------
  // Pass settings
  // ---------------------------------------------------------------------------
  // The descriptor holds still for a whole render, so it is taken a clock
  // late to keep the descriptor port off the compares.
  ds_desc_t ds_q;
  logic     depth_on_q;
  logic     stencil_on_q;
  logic     depth_writes_q;
  logic     depth_on;
  logic     stencil_on;
  logic     depth_writes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_q           <= '0;
      depth_on_q     <= 1'b0;
      stencil_on_q   <= 1'b0;
      depth_writes_q <= 1'b0;
    end else begin
      ds_q           <= ds_i;
      depth_on_q     <= ds_i.depth_test && ds_has_depth(ds_i.fmt);
      stencil_on_q   <= ds_i.stencil_test && ds_has_stencil(ds_i.fmt);
      depth_writes_q <= ds_i.depth_test && ds_has_depth(ds_i.fmt) && ds_i.depth_write;
    end
  end

  assign depth_on     = depth_on_q;
  assign stencil_on   = stencil_on_q;
  assign depth_writes = depth_writes_q;

  // ---------------------------------------------------------------------------
  // R3: stencil operation and the row to write
  // ---------------------------------------------------------------------------
  // R2 and R3 each read only the face fields of their own step.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stencil_face_t        face;
      logic          [31:0] word;
      logic          [31:0] depth_mask;
      logic          [31:0] stencil_mask;
      logic          [ 7:0] stencil;
      logic          [ 7:0] stencil_new;
      logic                 active;

      face   = r3_ctrl_q.back_face[lane/4] ? ds_q.back : ds_q.front;
      word   = r3_stored_q[lane];
      active = r3_ctrl_q.active[lane];

      unique case (ds_q.fmt)
        DS_D16: begin
          depth_mask   = 32'h0000_ffff;
          stencil      = 8'h00;
          stencil_mask = 32'h0;
        end
        DS_D24S8: begin
          depth_mask   = 32'h00ff_ffff;
          stencil      = word[31:24];
          stencil_mask = {face.write_mask, 24'h0};
        end
        DS_D32F: begin
          depth_mask   = 32'hffff_ffff;
          stencil      = 8'h00;
          stencil_mask = 32'h0;
        end
        default: begin
          depth_mask   = 32'h0;
          stencil      = word[7:0];
          stencil_mask = {24'h0, face.write_mask};
        end
      endcase

      if (!r3_stencil_pass_q[lane]) begin
        stencil_new = stencil_op(face.fail_op, stencil, face.ref_value);
      end else if (!r3_depth_pass_q[lane]) begin
        stencil_new = stencil_op(face.zfail_op, stencil, face.ref_value);
      end else begin
        stencil_new = stencil_op(face.zpass_op, stencil, face.ref_value);
      end

      pass[lane] = active && r3_stencil_pass_q[lane] && r3_depth_pass_q[lane] && !r3_skip_q;
      write_mask[lane] = ((pass[lane] && depth_writes) ? depth_mask : 32'h0)
                       | ((active && stencil_on && !r3_skip_q) ? stencil_mask : 32'h0);
      new_data[lane]   = (word & ~write_mask[lane])
                       | (r3_value_q[lane] & depth_mask & write_mask[lane])
                       | ({4{stencil_new}} & stencil_mask & write_mask[lane]);
    end
  end

  // A tested row is written whatever its compares give, with the lanes that
  // keep their value masked off, so a forwarded row that wrote nothing still
  // holds the current words of every lane.
  assign row_writes = r3_valid_q && (|r3_ctrl_q.active) && !r3_skip_q
                   && (depth_writes || stencil_on);

  // ---------------------------------------------------------------------------
  // R2: forwarding and compares
  // ---------------------------------------------------------------------------
  // The row read in R0 misses the writes of the four rows ahead of it (the
  // tile buffer shows a write only to reads in later clocks), so the newest of
  // those that write the same row replaces the read data. The row in R3 is
  // still being formed, so it is never compared as a whole. Its words are
  // compared in parts whose sources are registered (the new depth, the word
  // before the write and each stencil operation's result), and R3's own pass
  // bits select among the outcomes.
  logic      [3:0] forward;
  row_data_t       older;
  row_data_t       prior;

  always_comb begin
    forward[0] = row_writes && (r3_ctrl_q.slice == r2_ctrl_q.slice)
              && (r3_ctrl_q.addr == r2_ctrl_q.addr);
    forward[1] = r4_write_q && (r4_row_q.slice == r2_ctrl_q.slice)
              && (r4_row_q.addr == r2_ctrl_q.addr);
    forward[2] = r5_write_q && (r5_row_q.slice == r2_ctrl_q.slice)
              && (r5_row_q.addr == r2_ctrl_q.addr);
    forward[3] = r6_write_q && (r6_row_q.slice == r2_ctrl_q.slice)
              && (r6_row_q.addr == r2_ctrl_q.addr);
    if (forward[1]) begin
      older = r4_row_q.data;
    end else if (forward[2]) begin
      older = r5_row_q.data;
    end else if (forward[3]) begin
      older = r6_row_q.data;
    end else begin
      older = tb_rd_data_i;
    end
    prior  = forward[0] ? r3_stored_q : older;
    stored = forward[0] ? new_data : older;
  end

  // Stencil order of a reference against a stored value, under one face
  function automatic ds_order_t stencil_order(stencil_face_t face, logic [7:0] value);
    ds_order_t order;
    order.unordered = 1'b0;
    order.less      = (face.ref_value & face.read_mask) < (value & face.read_mask);
    order.equal     = (face.ref_value & face.read_mask) == (value & face.read_mask);
    stencil_order   = order;
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stencil_face_t            face;
      stencil_face_t            r3_face;
      logic          [7:0]      r3_stencil;
      logic          [2:0][7:0] r3_result;
      ds_order_t     [2:0]      r3_result_order;
      ds_order_t                r3_stencil_order;
      ds_order_t                prior_order;
      ds_order_t                order;
      ds_order_t                s_order;
      logic                     r3_depth_written;
      logic                     r3_stencil_written;

      face = r2_ctrl_q.back_face[lane/4] ? ds_q.back : ds_q.front;
      r3_face = r3_ctrl_q.back_face[lane/4] ? ds_q.back : ds_q.front;

      // Depth against the row before R3, and against R3's new depth
      r3_depth_written = pass[lane] && depth_writes;
      prior_order = ds_depth_order(ds_q.fmt, r2_value_q[lane], prior[lane]);
      order = (forward[0] && r3_depth_written) ?
          ds_depth_order(ds_q.fmt, r2_value_q[lane], r3_value_q[lane]) : prior_order;

      // Stencil against the row before R3, and against each result R3 can write
      r3_stencil = (ds_q.fmt == DS_S8) ? r3_stored_q[lane][7:0] : r3_stored_q[lane][31:24];
      r3_result[0] = stencil_op(r3_face.fail_op, r3_stencil, r3_face.ref_value);
      r3_result[1] = stencil_op(r3_face.zfail_op, r3_stencil, r3_face.ref_value);
      r3_result[2] = stencil_op(r3_face.zpass_op, r3_stencil, r3_face.ref_value);
      for (int op = 0; op < 3; op++) begin
        r3_result_order[op] = stencil_order(
            face, (r3_stencil & ~r3_face.write_mask) | (r3_result[op] & r3_face.write_mask));
      end
      if (!r3_stencil_pass_q[lane]) begin
        r3_stencil_order = r3_result_order[0];
      end else if (!r3_depth_pass_q[lane]) begin
        r3_stencil_order = r3_result_order[1];
      end else begin
        r3_stencil_order = r3_result_order[2];
      end
      r3_stencil_written = r3_ctrl_q.active[lane] && stencil_on && !r3_skip_q;
      s_order = stencil_order(face, (ds_q.fmt == DS_S8) ? prior[lane][7:0] : prior[lane][31:24]);
      if (forward[0] && r3_stencil_written) begin
        s_order = r3_stencil_order;
      end

      stencil_pass[lane] = !stencil_on || ds_compare(face.func, s_order);
      depth_pass[lane]   = !depth_on || ds_compare(ds_q.depth_func, order);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    r3_ctrl_q         <= r2_ctrl_q;
    r3_value_q        <= r2_value_q;
    r3_stored_q       <= stored;
    r3_stencil_pass_q <= stencil_pass;
    r3_depth_pass_q   <= depth_pass;
    r4_ctrl_q         <= r3_ctrl_q;
    r4_pass_q         <= pass;
    r4_row_q.slice    <= r3_ctrl_q.slice;
    r4_row_q.addr     <= r3_ctrl_q.addr;
    r4_row_q.data     <= new_data;
    r4_mask_q         <= write_mask;
    r5_row_q          <= r4_row_q;
    r6_row_q          <= r5_row_q;
  end

  assign tb_wr_valid_o   = r4_write_q;
  assign tb_wr_o.slice   = r4_row_q.slice;
  assign tb_wr_o.addr    = r4_row_q.addr;
  assign tb_wr_o.data    = r4_row_q.data;
  assign tb_wr_o.mask    = r4_mask_q;

  assign result_valid_o  = r4_valid_q;
  assign result_last_o   = r4_ctrl_q.last;
  assign result_sample_o = r4_ctrl_q.sample;
  assign result_pass_o   = r4_pass_q;

  // Actions, clear values and the memory layout belong to load and store
  logic unused_ds;
  assign unused_ds = ^{ds_q, r4_ctrl_q};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_rmw_write_valid_row, tb_wr_valid_o |-> r4_valid_q)

`ifndef SYNTHESIS
  // The settings taken a clock late equal the descriptor while rows are
  // compared and written
  logic settings_now;
  assign settings_now = (ds_q.fmt == ds_i.fmt) && (ds_q.depth_func == ds_i.depth_func)
                     && (ds_q.front == ds_i.front) && (ds_q.back == ds_i.back)
                     && (depth_on_q == (ds_i.depth_test && ds_has_depth(
      ds_i.fmt
  ))) && (stencil_on_q == (ds_i.stencil_test && ds_has_stencil(
      ds_i.fmt
  ))) && (depth_writes_q == (ds_i.depth_test && ds_has_depth(
      ds_i.fmt
  ) && ds_i.depth_write));
`endif
  `TPZ_ASSERT(a_rmw_settings_steady, r2_valid_q || r3_valid_q |-> settings_now)
  `TPZ_ASSERT_KNOWN(a_rmw_read_data_known, tb_rd_data_i,
                    r2_valid_q && (|r2_ctrl_q.active) && !r2_skip_q)
  `TPZ_ASSERT(a_rmw_skip_no_write, r3_skip_q |-> write_mask == '0 && !row_writes)
  `TPZ_ASSERT(a_rmw_mask_in_write, r3_valid_q && (write_mask != '0) |-> row_writes)
  `TPZ_ASSERT_KNOWN(a_rmw_write_known, tb_wr_o, tb_wr_valid_o)

endmodule
