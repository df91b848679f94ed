// =============================================================================
// tb_gate_reset.sv : control outputs after reset from unknown state
// =============================================================================
module tb_gate_reset;
  timeunit 1ns; timeprecision 1ps;

  import tpz_pkg::*;

  localparam int unsigned PERIOD_NS = 3;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned SETTLE_CYCLES = 64;
`ifdef TPZ_WIDE
  localparam int unsigned CONTROL_OUTPUTS = 18;
`else
  localparam int unsigned CONTROL_OUTPUTS = 13;
`endif

  logic                             clk_i;
  logic                             rst_ni;

  // Idle inputs, payloads unknown
  logic                             apb_psel_i;
  logic                             apb_penable_i;
  logic                             apb_pwrite_i;
  logic           [ APB_ADDR_W-1:0] apb_paddr_i;
  logic           [           31:0] apb_pwdata_i;
  logic           [            3:0] apb_pstrb_i;
  logic           [            2:0] apb_pprot_i;
  logic                             tri_valid_i;
  tri_beat_t                        tri_i;
  logic                             page_req_valid_i;
  page_req_t                        page_req_i;
  logic                             page_rsp_ready_i;
  logic                             quad_ready_i;
  logic                             result_valid_i;
  shader_return_t                   result_i;
  logic                             m_axi_awready_i;
  logic                             m_axi_wready_i;
  logic           [   AXI_ID_W-1:0] m_axi_bid_i;
  logic           [            1:0] m_axi_bresp_i;
  logic                             m_axi_bvalid_i;
  logic                             m_axi_arready_i;
  logic           [   AXI_ID_W-1:0] m_axi_rid_i;
  logic           [  HP_DATA_W-1:0] m_axi_rdata_i;
  logic           [            1:0] m_axi_rresp_i;
  logic                             m_axi_rlast_i;
  logic                             m_axi_rvalid_i;
`ifdef TPZ_WIDE
  logic                             m_axi_rt_awready_i;
  logic                             m_axi_rt_wready_i;
  logic           [   AXI_ID_W-1:0] m_axi_rt_bid_i;
  logic           [            1:0] m_axi_rt_bresp_i;
  logic                             m_axi_rt_bvalid_i;
  logic                             m_axi_rt_arready_i;
  logic           [   AXI_ID_W-1:0] m_axi_rt_rid_i;
  logic           [  RT_DATA_W-1:0] m_axi_rt_rdata_i;
  logic           [            1:0] m_axi_rt_rresp_i;
  logic                             m_axi_rt_rlast_i;
  logic                             m_axi_rt_rvalid_i;
`endif

  // Outputs
  logic                             apb_pready_o;
  logic           [           31:0] apb_prdata_o;
  logic                             apb_pslverr_o;
  logic                             irq_o;
  logic                             tri_ready_o;
  logic                             page_req_ready_o;
  logic                             page_rsp_valid_o;
  page_rsp_t                        page_rsp_o;
  logic                             quad_valid_o;
  shader_issue_t                    quad_o;
  logic                             result_ready_o;
  logic           [   AXI_ID_W-1:0] m_axi_awid_o;
  logic           [     ADDR_W-1:0] m_axi_awaddr_o;
  logic           [            7:0] m_axi_awlen_o;
  logic           [            2:0] m_axi_awsize_o;
  logic           [            1:0] m_axi_awburst_o;
  logic                             m_axi_awlock_o;
  logic           [            3:0] m_axi_awcache_o;
  logic           [            2:0] m_axi_awprot_o;
  logic           [            3:0] m_axi_awqos_o;
  logic                             m_axi_awvalid_o;
  logic           [  HP_DATA_W-1:0] m_axi_wdata_o;
  logic           [HP_DATA_W/8-1:0] m_axi_wstrb_o;
  logic                             m_axi_wlast_o;
  logic                             m_axi_wvalid_o;
  logic                             m_axi_bready_o;
  logic           [   AXI_ID_W-1:0] m_axi_arid_o;
  logic           [     ADDR_W-1:0] m_axi_araddr_o;
  logic           [            7:0] m_axi_arlen_o;
  logic           [            2:0] m_axi_arsize_o;
  logic           [            1:0] m_axi_arburst_o;
  logic                             m_axi_arlock_o;
  logic           [            3:0] m_axi_arcache_o;
  logic           [            2:0] m_axi_arprot_o;
  logic           [            3:0] m_axi_arqos_o;
  logic                             m_axi_arvalid_o;
  logic                             m_axi_rready_o;
`ifdef TPZ_WIDE
  logic           [   AXI_ID_W-1:0] m_axi_rt_awid_o;
  logic           [     ADDR_W-1:0] m_axi_rt_awaddr_o;
  logic           [            7:0] m_axi_rt_awlen_o;
  logic           [            2:0] m_axi_rt_awsize_o;
  logic           [            1:0] m_axi_rt_awburst_o;
  logic                             m_axi_rt_awlock_o;
  logic           [            3:0] m_axi_rt_awcache_o;
  logic           [            2:0] m_axi_rt_awprot_o;
  logic           [            3:0] m_axi_rt_awqos_o;
  logic                             m_axi_rt_awvalid_o;
  logic           [  RT_DATA_W-1:0] m_axi_rt_wdata_o;
  logic           [RT_DATA_W/8-1:0] m_axi_rt_wstrb_o;
  logic                             m_axi_rt_wlast_o;
  logic                             m_axi_rt_wvalid_o;
  logic                             m_axi_rt_bready_o;
  logic           [   AXI_ID_W-1:0] m_axi_rt_arid_o;
  logic           [     ADDR_W-1:0] m_axi_rt_araddr_o;
  logic           [            7:0] m_axi_rt_arlen_o;
  logic           [            2:0] m_axi_rt_arsize_o;
  logic           [            1:0] m_axi_rt_arburst_o;
  logic                             m_axi_rt_arlock_o;
  logic           [            3:0] m_axi_rt_arcache_o;
  logic           [            2:0] m_axi_rt_arprot_o;
  logic           [            3:0] m_axi_rt_arqos_o;
  logic                             m_axi_rt_arvalid_o;
  logic                             m_axi_rt_rready_o;
`endif

`ifdef TPZ_WIDE
  tpz_top_wide u_dut (
      .clk_i              (clk_i),
      .rst_ni          (rst_ni),
      .apb_psel_i         (apb_psel_i),
      .apb_penable_i      (apb_penable_i),
      .apb_pwrite_i       (apb_pwrite_i),
      .apb_paddr_i        (apb_paddr_i),
      .apb_pwdata_i       (apb_pwdata_i),
      .apb_pstrb_i        (apb_pstrb_i),
      .apb_pprot_i        (apb_pprot_i),
      .apb_pready_o       (apb_pready_o),
      .apb_prdata_o       (apb_prdata_o),
      .apb_pslverr_o      (apb_pslverr_o),
      .irq_o              (irq_o),
      .tri_valid_i        (tri_valid_i),
      .tri_ready_o        (tri_ready_o),
      .tri_i              (tri_i),
      .page_req_valid_i(page_req_valid_i),
      .page_req_ready_o(page_req_ready_o),
      .page_req_i         (page_req_i),
      .page_rsp_valid_o(page_rsp_valid_o),
      .page_rsp_ready_i(page_rsp_ready_i),
      .page_rsp_o         (page_rsp_o),
      .quad_valid_o       (quad_valid_o),
      .quad_ready_i       (quad_ready_i),
      .quad_o             (quad_o),
      .result_valid_i     (result_valid_i),
      .result_ready_o     (result_ready_o),
      .result_i           (result_i),
      .m_axi_hp_awid_o    (m_axi_awid_o),
      .m_axi_hp_awaddr_o  (m_axi_awaddr_o),
      .m_axi_hp_awlen_o   (m_axi_awlen_o),
      .m_axi_hp_awsize_o  (m_axi_awsize_o),
      .m_axi_hp_awburst_o (m_axi_awburst_o),
      .m_axi_hp_awlock_o  (m_axi_awlock_o),
      .m_axi_hp_awcache_o (m_axi_awcache_o),
      .m_axi_hp_awprot_o  (m_axi_awprot_o),
      .m_axi_hp_awqos_o   (m_axi_awqos_o),
      .m_axi_hp_awvalid_o (m_axi_awvalid_o),
      .m_axi_hp_awready_i (m_axi_awready_i),
      .m_axi_hp_wdata_o   (m_axi_wdata_o),
      .m_axi_hp_wstrb_o   (m_axi_wstrb_o),
      .m_axi_hp_wlast_o   (m_axi_wlast_o),
      .m_axi_hp_wvalid_o  (m_axi_wvalid_o),
      .m_axi_hp_wready_i  (m_axi_wready_i),
      .m_axi_hp_bid_i     (m_axi_bid_i),
      .m_axi_hp_bresp_i   (m_axi_bresp_i),
      .m_axi_hp_bvalid_i  (m_axi_bvalid_i),
      .m_axi_hp_bready_o  (m_axi_bready_o),
      .m_axi_hp_arid_o    (m_axi_arid_o),
      .m_axi_hp_araddr_o  (m_axi_araddr_o),
      .m_axi_hp_arlen_o   (m_axi_arlen_o),
      .m_axi_hp_arsize_o  (m_axi_arsize_o),
      .m_axi_hp_arburst_o (m_axi_arburst_o),
      .m_axi_hp_arlock_o  (m_axi_arlock_o),
      .m_axi_hp_arcache_o (m_axi_arcache_o),
      .m_axi_hp_arprot_o  (m_axi_arprot_o),
      .m_axi_hp_arqos_o   (m_axi_arqos_o),
      .m_axi_hp_arvalid_o (m_axi_arvalid_o),
      .m_axi_hp_arready_i (m_axi_arready_i),
      .m_axi_hp_rid_i     (m_axi_rid_i),
      .m_axi_hp_rdata_i   (m_axi_rdata_i),
      .m_axi_hp_rresp_i   (m_axi_rresp_i),
      .m_axi_hp_rlast_i   (m_axi_rlast_i),
      .m_axi_hp_rvalid_i  (m_axi_rvalid_i),
      .m_axi_hp_rready_o  (m_axi_rready_o),
      .m_axi_rt_awid_o    (m_axi_rt_awid_o),
      .m_axi_rt_awaddr_o  (m_axi_rt_awaddr_o),
      .m_axi_rt_awlen_o   (m_axi_rt_awlen_o),
      .m_axi_rt_awsize_o  (m_axi_rt_awsize_o),
      .m_axi_rt_awburst_o (m_axi_rt_awburst_o),
      .m_axi_rt_awlock_o  (m_axi_rt_awlock_o),
      .m_axi_rt_awcache_o (m_axi_rt_awcache_o),
      .m_axi_rt_awprot_o  (m_axi_rt_awprot_o),
      .m_axi_rt_awqos_o   (m_axi_rt_awqos_o),
      .m_axi_rt_awvalid_o (m_axi_rt_awvalid_o),
      .m_axi_rt_awready_i (m_axi_rt_awready_i),
      .m_axi_rt_wdata_o   (m_axi_rt_wdata_o),
      .m_axi_rt_wstrb_o   (m_axi_rt_wstrb_o),
      .m_axi_rt_wlast_o   (m_axi_rt_wlast_o),
      .m_axi_rt_wvalid_o  (m_axi_rt_wvalid_o),
      .m_axi_rt_wready_i  (m_axi_rt_wready_i),
      .m_axi_rt_bid_i     (m_axi_rt_bid_i),
      .m_axi_rt_bresp_i   (m_axi_rt_bresp_i),
      .m_axi_rt_bvalid_i  (m_axi_rt_bvalid_i),
      .m_axi_rt_bready_o  (m_axi_rt_bready_o),
      .m_axi_rt_arid_o    (m_axi_rt_arid_o),
      .m_axi_rt_araddr_o  (m_axi_rt_araddr_o),
      .m_axi_rt_arlen_o   (m_axi_rt_arlen_o),
      .m_axi_rt_arsize_o  (m_axi_rt_arsize_o),
      .m_axi_rt_arburst_o (m_axi_rt_arburst_o),
      .m_axi_rt_arlock_o  (m_axi_rt_arlock_o),
      .m_axi_rt_arcache_o (m_axi_rt_arcache_o),
      .m_axi_rt_arprot_o  (m_axi_rt_arprot_o),
      .m_axi_rt_arqos_o   (m_axi_rt_arqos_o),
      .m_axi_rt_arvalid_o (m_axi_rt_arvalid_o),
      .m_axi_rt_arready_i (m_axi_rt_arready_i),
      .m_axi_rt_rid_i     (m_axi_rt_rid_i),
      .m_axi_rt_rdata_i   (m_axi_rt_rdata_i),
      .m_axi_rt_rresp_i   (m_axi_rt_rresp_i),
      .m_axi_rt_rlast_i   (m_axi_rt_rlast_i),
      .m_axi_rt_rvalid_i  (m_axi_rt_rvalid_i),
      .m_axi_rt_rready_o  (m_axi_rt_rready_o)
  );
`else
  tpz_top_base u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_psel_i      (apb_psel_i),
      .apb_penable_i   (apb_penable_i),
      .apb_pwrite_i    (apb_pwrite_i),
      .apb_paddr_i     (apb_paddr_i),
      .apb_pwdata_i    (apb_pwdata_i),
      .apb_pstrb_i     (apb_pstrb_i),
      .apb_pprot_i     (apb_pprot_i),
      .apb_pready_o    (apb_pready_o),
      .apb_prdata_o    (apb_prdata_o),
      .apb_pslverr_o   (apb_pslverr_o),
      .irq_o           (irq_o),
      .tri_valid_i     (tri_valid_i),
      .tri_ready_o     (tri_ready_o),
      .tri_i           (tri_i),
      .page_req_valid_i(page_req_valid_i),
      .page_req_ready_o(page_req_ready_o),
      .page_req_i      (page_req_i),
      .page_rsp_valid_o(page_rsp_valid_o),
      .page_rsp_ready_i(page_rsp_ready_i),
      .page_rsp_o      (page_rsp_o),
      .quad_valid_o    (quad_valid_o),
      .quad_ready_i    (quad_ready_i),
      .quad_o          (quad_o),
      .result_valid_i  (result_valid_i),
      .result_ready_o  (result_ready_o),
      .result_i        (result_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awqos_o   (m_axi_awqos_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arlock_o  (m_axi_arlock_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arqos_o   (m_axi_arqos_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o)
  );
`endif

  // ---------------------------------------------------------------------------
  // Clock and idle inputs
  // ---------------------------------------------------------------------------
  initial begin
    clk_i = 1'b0;
    forever #(PERIOD_NS / 2.0) clk_i = ~clk_i;
  end

  initial begin
    apb_psel_i       = 1'b0;
    apb_penable_i    = 1'b0;
    apb_pwrite_i     = 1'bx;
    apb_paddr_i      = 'x;
    apb_pwdata_i     = 'x;
    apb_pstrb_i      = 'x;
    apb_pprot_i      = 'x;
    tri_valid_i      = 1'b0;
    tri_i            = 'x;
    page_req_valid_i = 1'b0;
    page_req_i       = 'x;
    page_rsp_ready_i = 1'b1;
    quad_ready_i     = 1'b1;
    result_valid_i   = 1'b0;
    result_i         = 'x;
    m_axi_awready_i  = 1'b1;
    m_axi_wready_i   = 1'b1;
    m_axi_bid_i      = 'x;
    m_axi_bresp_i    = 'x;
    m_axi_bvalid_i   = 1'b0;
    m_axi_arready_i  = 1'b1;
    m_axi_rid_i      = 'x;
    m_axi_rdata_i    = 'x;
    m_axi_rresp_i    = 'x;
    m_axi_rlast_i    = 1'bx;
    m_axi_rvalid_i   = 1'b0;
`ifdef TPZ_WIDE
    m_axi_rt_awready_i = 1'b1;
    m_axi_rt_wready_i  = 1'b1;
    m_axi_rt_bid_i     = 'x;
    m_axi_rt_bresp_i   = 'x;
    m_axi_rt_bvalid_i  = 1'b0;
    m_axi_rt_arready_i = 1'b1;
    m_axi_rt_rid_i     = 'x;
    m_axi_rt_rdata_i   = 'x;
    m_axi_rt_rresp_i   = 'x;
    m_axi_rt_rlast_i   = 1'bx;
    m_axi_rt_rvalid_i  = 1'b0;
`endif
  end

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  logic [CONTROL_OUTPUTS-1:0] control;
  assign control = {
    apb_pready_o,
    apb_pslverr_o,
    irq_o,
    tri_ready_o,
    page_req_ready_o,
    page_rsp_valid_o,
    quad_valid_o,
    result_ready_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
`ifdef TPZ_WIDE
    m_axi_rt_awvalid_o,
    m_axi_rt_wvalid_o,
    m_axi_rt_bready_o,
    m_axi_rt_arvalid_o,
    m_axi_rt_rready_o,
`endif
    m_axi_arvalid_o,
    m_axi_rready_o
  };

  int unsigned unknown_cycles;

  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      unknown_cycles++;
      $error("tb_gate_reset: control outputs %b unknown %s, cycle %0d", control, phase, cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset from unknown state
  // ---------------------------------------------------------------------------
  // The reset input itself starts unknown for one cycle, so nothing in the
  // design can lean on a defined power-up level.
  initial begin
    unknown_cycles = 0;
    rst_ni = 1'bx;
    @(negedge clk_i);
    rst_ni = 1'b0;

    // Asynchronous clear, checked once it has settled for a cycle
    @(negedge clk_i);
    for (int unsigned cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      check_known("in reset", cycle);
      @(negedge clk_i);
    end

    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < SETTLE_CYCLES; cycle++) begin
      @(negedge clk_i);
      check_known("after reset", cycle);
    end

    if (unknown_cycles == 0) begin
      $display(
          "tb_gate_reset: PASS, %0d control outputs known for %0d cycles in reset and %0d after",
          $bits(control), RESET_CYCLES - 1, SETTLE_CYCLES);
    end else begin
      $display("tb_gate_reset: FAIL, control outputs unknown in %0d cycles", unknown_cycles);
    end
    $finish;
  end

endmodule
