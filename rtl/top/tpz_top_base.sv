// =============================================================================
// tpz_top_base.sv : Base build top, one 128-bit AXI4 manager
// =============================================================================
module tpz_top_base
  import tpz_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // APB4 slave
  input  logic                  apb_psel_i,
  input  logic                  apb_penable_i,
  input  logic                  apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0] apb_paddr_i,
  input  logic [31:0]           apb_pwdata_i,
  input  logic [3:0]            apb_pstrb_i,
  input  logic [2:0]            apb_pprot_i,
  output logic                  apb_pready_o,
  output logic [31:0]           apb_prdata_o,
  output logic                  apb_pslverr_o,
  output logic                  irq_o,
  // Triangle input
  input  logic                  tri_valid_i,
  output logic                  tri_ready_o,
  input  tri_beat_t             tri_i,
  // Page port
  input  logic                  page_req_valid_i,
  output logic                  page_req_ready_o,
  input  page_req_t             page_req_i,
  output logic                  page_rsp_valid_o,
  input  logic                  page_rsp_ready_i,
  output page_rsp_t             page_rsp_o,
  // Shader cores
  output logic                  quad_valid_o,
  input  logic                  quad_ready_i,
  output shader_issue_t         quad_o,
  input  logic                  result_valid_i,
  output logic                  result_ready_o,
  input  shader_return_t        result_i,
  // AXI4 manager m_axi
  output logic [AXI_ID_W-1:0]  m_axi_awid_o,
  output logic [ADDR_W-1:0]    m_axi_awaddr_o,
  output logic [7:0]           m_axi_awlen_o,
  output logic [2:0]           m_axi_awsize_o,
  output logic [1:0]           m_axi_awburst_o,
  output logic                 m_axi_awlock_o,
  output logic [3:0]           m_axi_awcache_o,
  output logic [2:0]           m_axi_awprot_o,
  output logic [3:0]           m_axi_awqos_o,
  output logic                 m_axi_awvalid_o,
  input  logic                 m_axi_awready_i,
  output logic [HP_DATA_W-1:0]    m_axi_wdata_o,
  output logic [HP_DATA_W/8-1:0]  m_axi_wstrb_o,
  output logic                 m_axi_wlast_o,
  output logic                 m_axi_wvalid_o,
  input  logic                 m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]  m_axi_bid_i,
  input  logic [1:0]           m_axi_bresp_i,
  input  logic                 m_axi_bvalid_i,
  output logic                 m_axi_bready_o,
  output logic [AXI_ID_W-1:0]  m_axi_arid_o,
  output logic [ADDR_W-1:0]    m_axi_araddr_o,
  output logic [7:0]           m_axi_arlen_o,
  output logic [2:0]           m_axi_arsize_o,
  output logic [1:0]           m_axi_arburst_o,
  output logic                 m_axi_arlock_o,
  output logic [3:0]           m_axi_arcache_o,
  output logic [2:0]           m_axi_arprot_o,
  output logic [3:0]           m_axi_arqos_o,
  output logic                 m_axi_arvalid_o,
  input  logic                 m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]  m_axi_rid_i,
  input  logic [HP_DATA_W-1:0]    m_axi_rdata_i,
  input  logic [1:0]           m_axi_rresp_i,
  input  logic                 m_axi_rlast_i,
  input  logic                 m_axi_rvalid_i,
  output logic                 m_axi_rready_o
);

  axi_hp_req_t hp_req;
  axi_hp_rsp_t hp_rsp;
  axi_rt_req_t rt_req;
  axi_rt_rsp_t rt_rsp;

  tpz_core u_core (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .apb_pprot_i      (apb_pprot_i),
    .apb_pready_o     (apb_pready_o),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .irq_o            (irq_o),
    .tri_valid_i      (tri_valid_i),
    .tri_ready_o      (tri_ready_o),
    .tri_i            (tri_i),
    .page_req_valid_i (page_req_valid_i),
    .page_req_ready_o (page_req_ready_o),
    .page_req_i       (page_req_i),
    .page_rsp_valid_o (page_rsp_valid_o),
    .page_rsp_ready_i (page_rsp_ready_i),
    .page_rsp_o       (page_rsp_o),
    .quad_valid_o     (quad_valid_o),
    .quad_ready_i     (quad_ready_i),
    .quad_o           (quad_o),
    .result_valid_i   (result_valid_i),
    .result_ready_o   (result_ready_o),
    .result_i         (result_i),
    .hp_req_o         (hp_req),
    .hp_rsp_i         (hp_rsp),
    .rt_req_o         (rt_req),
    .rt_rsp_i         (rt_rsp)
  );

  // The Base fabric sends every class through the heap port.
  logic unused_rt_req;

  assign rt_rsp        = '0;
  assign unused_rt_req = ^rt_req;

  // m_axi
  assign m_axi_awid_o     = hp_req.aw.id;
  assign m_axi_awaddr_o   = hp_req.aw.addr;
  assign m_axi_awlen_o    = hp_req.aw.len;
  assign m_axi_awsize_o   = hp_req.aw.size;
  assign m_axi_awburst_o  = AXI_BURST_INCR;
  assign m_axi_awlock_o   = 1'b0;
  assign m_axi_awcache_o  = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot_o   = AXI_PROT_DATA;
  assign m_axi_awqos_o    = axi_qos(axi_class_e'(hp_req.aw.id[AXI_ID_W-1-:AXI_CLASS_W]));
  assign m_axi_awvalid_o  = hp_req.aw_valid;
  assign m_axi_wdata_o    = hp_req.w.data;
  assign m_axi_wstrb_o    = hp_req.w.strb;
  assign m_axi_wlast_o    = hp_req.w.last;
  assign m_axi_wvalid_o   = hp_req.w_valid;
  assign m_axi_bready_o   = hp_req.b_ready;
  assign m_axi_arid_o     = hp_req.ar.id;
  assign m_axi_araddr_o   = hp_req.ar.addr;
  assign m_axi_arlen_o    = hp_req.ar.len;
  assign m_axi_arsize_o   = hp_req.ar.size;
  assign m_axi_arburst_o  = AXI_BURST_INCR;
  assign m_axi_arlock_o   = 1'b0;
  assign m_axi_arcache_o  = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot_o   = AXI_PROT_DATA;
  assign m_axi_arqos_o    = axi_qos(axi_class_e'(hp_req.ar.id[AXI_ID_W-1-:AXI_CLASS_W]));
  assign m_axi_arvalid_o  = hp_req.ar_valid;
  assign m_axi_rready_o   = hp_req.r_ready;

  assign hp_rsp.aw_ready = m_axi_awready_i;
  assign hp_rsp.w_ready  = m_axi_wready_i;
  assign hp_rsp.b_valid  = m_axi_bvalid_i;
  assign hp_rsp.b.id     = m_axi_bid_i;
  assign hp_rsp.b.resp   = axi_resp_e'(m_axi_bresp_i);
  assign hp_rsp.ar_ready = m_axi_arready_i;
  assign hp_rsp.r_valid  = m_axi_rvalid_i;
  assign hp_rsp.r.id     = m_axi_rid_i;
  assign hp_rsp.r.data   = m_axi_rdata_i;
  assign hp_rsp.r.resp   = axi_resp_e'(m_axi_rresp_i);
  assign hp_rsp.r.last   = m_axi_rlast_i;

endmodule
