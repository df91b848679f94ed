// =============================================================================
// tpz_tile_buffer.sv : two banks of 1R1W slices with client routing
// =============================================================================
`include "tpz_assert.svh"

module tpz_tile_buffer
  import tpz_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Depth and stencil
    input  logic                 ds_rd_valid_i,
    input  tb_rd_t               ds_rd_i,
    output logic   [SLICE_W-1:0] ds_rd_data_o,
    input  logic                 ds_wr_valid_i,
    input  tb_wr_t               ds_wr_i,
    // Blend
    input  logic                 bl_rd_valid_i,
    input  tb_rd_t               bl_rd_i,
    output logic   [SLICE_W-1:0] bl_rd_data_o,
    input  logic                 bl_wr_valid_i,
    input  tb_wr_t               bl_wr_i,
    // Load and store
    input  logic                 ls_rd_valid_i,
    input  tb_rd_t               ls_rd_i,
    output logic   [SLICE_W-1:0] ls_rd_data_o,
    input  logic                 ls_wr_valid_i,
    input  tb_wr_t               ls_wr_i
);

  localparam int unsigned NUM_CLIENTS = 3;

  typedef enum logic [1:0] {
    CLIENT_DS = 2'd0,
    CLIENT_BL = 2'd1,
    CLIENT_LS = 2'd2
  } client_e;

  // ---------------------------------------------------------------------------
  // Request registers
  // ---------------------------------------------------------------------------
  // Requests are registered before the slices, so read data returns two
  // clocks after the request and a write lands one clock after it is issued.
  logic [NUM_CLIENTS-1:0] rd_valid_q;
  tb_rd_t [NUM_CLIENTS-1:0] rd_q;
  logic [NUM_CLIENTS-1:0] wr_valid_q;
  tb_wr_t [NUM_CLIENTS-1:0] wr_q;
  logic [NUM_CLIENTS-1:0][SLICE_IDX_W-1:0] rd_slice_q2;

  logic [NUM_CLIENTS-1:0] rd_valid;
  tb_rd_t [NUM_CLIENTS-1:0] rd;
  logic [NUM_CLIENTS-1:0] wr_valid;
  tb_wr_t [NUM_CLIENTS-1:0] wr;

  assign rd_valid[CLIENT_DS] = ds_rd_valid_i;
  assign rd_valid[CLIENT_BL] = bl_rd_valid_i;
  assign rd_valid[CLIENT_LS] = ls_rd_valid_i;
  assign rd[CLIENT_DS]       = ds_rd_i;
  assign rd[CLIENT_BL]       = bl_rd_i;
  assign rd[CLIENT_LS]       = ls_rd_i;
  assign wr_valid[CLIENT_DS] = ds_wr_valid_i;
  assign wr_valid[CLIENT_BL] = bl_wr_valid_i;
  assign wr_valid[CLIENT_LS] = ls_wr_valid_i;
  assign wr[CLIENT_DS]       = ds_wr_i;
  assign wr[CLIENT_BL]       = bl_wr_i;
  assign wr[CLIENT_LS]       = ls_wr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      wr_valid_q <= '0;
    end else begin
      rd_valid_q <= rd_valid;
      wr_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_q <= rd;
    wr_q <= wr;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      rd_slice_q2[c] <= rd_q[c].slice;
    end
  end

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------
  logic [NUM_SLICES-1:0][SLICE_W-1:0] slice_rd_data;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_slice
    logic                    rd_en;
    logic [SLICE_ADDR_W-1:0] rd_addr;
    logic                    wr_en;
    logic [SLICE_ADDR_W-1:0] wr_addr;
    logic [     SLICE_W-1:0] wr_data;
    logic [     SLICE_W-1:0] wr_mask;

    always_comb begin
      rd_en   = 1'b0;
      rd_addr = '0;
      wr_en   = 1'b0;
      wr_addr = '0;
      wr_data = '0;
      wr_mask = '0;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (rd_valid_q[c] && rd_q[c].slice == SLICE_IDX_W'(k)) begin
          rd_en   = 1'b1;
          rd_addr = rd_q[c].addr;
        end
        if (wr_valid_q[c] && wr_q[c].slice == SLICE_IDX_W'(k)) begin
          wr_en   = 1'b1;
          wr_addr = wr_q[c].addr;
          wr_data = wr_q[c].data;
          wr_mask = wr_q[c].mask;
        end
      end
    end

    tpz_ram_1r1w #(
        .WIDTH(SLICE_W),
        .DEPTH(SLICE_ROWS)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(slice_rd_data[k]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask)
    );
  end

  // ---------------------------------------------------------------------------
  // Read return
  // ---------------------------------------------------------------------------
  assign ds_rd_data_o = slice_rd_data[rd_slice_q2[CLIENT_DS]];
  assign bl_rd_data_o = slice_rd_data[rd_slice_q2[CLIENT_BL]];
  assign ls_rd_data_o = slice_rd_data[rd_slice_q2[CLIENT_LS]];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic logic shared_slice(logic [NUM_CLIENTS-1:0] valid,
                                        logic [NUM_CLIENTS-1:0][SLICE_IDX_W-1:0] slice);
    logic clash;
    clash = 1'b0;
    for (int a = 0; a < NUM_CLIENTS; a++) begin
      for (int b = a + 1; b < NUM_CLIENTS; b++) begin
        if (valid[a] && valid[b] && slice[a] == slice[b]) begin
          clash = 1'b1;
        end
      end
    end
    shared_slice = clash;
  endfunction

  logic [NUM_CLIENTS-1:0][SLICE_IDX_W-1:0] rd_slice;
  logic [NUM_CLIENTS-1:0][SLICE_IDX_W-1:0] wr_slice;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_slice
    assign rd_slice[c] = rd[c].slice;
    assign wr_slice[c] = wr[c].slice;
  end

  `TPZ_ASSERT(a_tb_rd_port_shared, !shared_slice(rd_valid, rd_slice))
  `TPZ_ASSERT(a_tb_wr_port_shared, !shared_slice(wr_valid, wr_slice))
  `TPZ_ASSERT_KNOWN(a_tb_rd_valid_known, rd_valid)
  `TPZ_ASSERT_KNOWN(a_tb_wr_valid_known, wr_valid)
  `TPZ_ASSERT_KNOWN(a_tb_ds_rd_known, ds_rd_i, ds_rd_valid_i)
  `TPZ_ASSERT_KNOWN(a_tb_bl_rd_known, bl_rd_i, bl_rd_valid_i)
  `TPZ_ASSERT_KNOWN(a_tb_ls_rd_known, ls_rd_i, ls_rd_valid_i)
  `TPZ_ASSERT_KNOWN(a_tb_ds_wr_known, ds_wr_i, ds_wr_valid_i)
  `TPZ_ASSERT_KNOWN(a_tb_bl_wr_known, bl_wr_i, bl_wr_valid_i)
  `TPZ_ASSERT_KNOWN(a_tb_ls_wr_known, ls_wr_i, ls_wr_valid_i)

endmodule
