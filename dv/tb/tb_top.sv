// =============================================================================
// tb_top.sv : top-level scene testbench for the Base and Wide builds
// =============================================================================
`include "tb_assert.svh"

// AXI4 manager port of the design onto a tb_axi_if bundle
`define TB_AXI_PORTS(prefix, bus) \
  .``prefix``_awid_o   (bus.awid), \
  .``prefix``_awaddr_o (bus.awaddr), \
  .``prefix``_awlen_o  (bus.awlen), \
  .``prefix``_awsize_o (bus.awsize), \
  .``prefix``_awburst_o(bus.awburst), \
  .``prefix``_awlock_o (bus.awlock), \
  .``prefix``_awcache_o(bus.awcache), \
  .``prefix``_awprot_o (bus.awprot), \
  .``prefix``_awqos_o  (bus.awqos), \
  .``prefix``_awvalid_o(bus.awvalid), \
  .``prefix``_awready_i(bus.awready), \
  .``prefix``_wdata_o  (bus.wdata), \
  .``prefix``_wstrb_o  (bus.wstrb), \
  .``prefix``_wlast_o  (bus.wlast), \
  .``prefix``_wvalid_o (bus.wvalid), \
  .``prefix``_wready_i (bus.wready), \
  .``prefix``_bid_i    (bus.bid), \
  .``prefix``_bresp_i  (bus.bresp), \
  .``prefix``_bvalid_i (bus.bvalid), \
  .``prefix``_bready_o (bus.bready), \
  .``prefix``_arid_o   (bus.arid), \
  .``prefix``_araddr_o (bus.araddr), \
  .``prefix``_arlen_o  (bus.arlen), \
  .``prefix``_arsize_o (bus.arsize), \
  .``prefix``_arburst_o(bus.arburst), \
  .``prefix``_arlock_o (bus.arlock), \
  .``prefix``_arcache_o(bus.arcache), \
  .``prefix``_arprot_o (bus.arprot), \
  .``prefix``_arqos_o  (bus.arqos), \
  .``prefix``_arvalid_o(bus.arvalid), \
  .``prefix``_arready_i(bus.arready), \
  .``prefix``_rid_i    (bus.rid), \
  .``prefix``_rdata_i  (bus.rdata), \
  .``prefix``_rresp_i  (bus.rresp), \
  .``prefix``_rlast_i  (bus.rlast), \
  .``prefix``_rvalid_i (bus.rvalid), \
  .``prefix``_rready_o (bus.rready)

module tb_top;

  import tpz_pkg::*;
  import tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned ERROR_LIMIT = 20;

  // ---------------------------------------------------------------------------
  // Clock, reset and signals
  // ---------------------------------------------------------------------------
  logic                            clk_i = 1'b0;
  logic                            rst_ni;

  logic                            apb_psel;
  logic                            apb_penable;
  logic                            apb_pwrite;
  logic           [APB_ADDR_W-1:0] apb_paddr;
  logic           [          31:0] apb_pwdata;
  logic           [           3:0] apb_pstrb;
  logic           [           2:0] apb_pprot;
  logic                            apb_pready;
  logic           [          31:0] apb_prdata;
  logic                            apb_pslverr;
  logic                            irq;
  logic                            program_done;

  logic                            tri_valid;
  logic                            tri_ready;
  tri_beat_t                       tri_beat;
  logic                            page_req_valid;
  logic                            page_req_ready;
  page_req_t                       page_req;
  logic                            page_rsp_valid;
  logic                            page_rsp_ready;
  page_rsp_t                       page_rsp;
  logic                            geometry_done;

  logic                            quad_valid;
  logic                            quad_ready;
  shader_issue_t                   quad;
  logic                            result_valid;
  logic                            result_ready;
  shader_return_t                  result;

  always #(HALF_PERIOD) clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    tb_config::load();
    tb_config::print();
    memory = new(tb_config::mem_fill_zero);
    if (memory.load(join_path(tb_config::scene_dir, "mem_init.txt")) >= 0)
      $display("memory: mem_init.txt loaded");
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
`ifdef TPZ_WIDE
  tb_axi_if #(.DATA_W(HP_DATA_W)) axi_hp ();
  tb_axi_if #(.DATA_W(RT_DATA_W)) axi_rt ();

  tpz_top_wide u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_pwrite_i    (apb_pwrite),
      .apb_paddr_i     (apb_paddr),
      .apb_pwdata_i    (apb_pwdata),
      .apb_pstrb_i     (apb_pstrb),
      .apb_pprot_i     (apb_pprot),
      .apb_pready_o    (apb_pready),
      .apb_prdata_o    (apb_prdata),
      .apb_pslverr_o   (apb_pslverr),
      .irq_o           (irq),
      .tri_valid_i     (tri_valid),
      .tri_ready_o     (tri_ready),
      .tri_i           (tri_beat),
      .page_req_valid_i(page_req_valid),
      .page_req_ready_o(page_req_ready),
      .page_req_i      (page_req),
      .page_rsp_valid_o(page_rsp_valid),
      .page_rsp_ready_i(page_rsp_ready),
      .page_rsp_o      (page_rsp),
      .quad_valid_o    (quad_valid),
      .quad_ready_i    (quad_ready),
      .quad_o          (quad),
      .result_valid_i  (result_valid),
      .result_ready_o  (result_ready),
      .result_i        (result),
      `TB_AXI_PORTS(m_axi_hp, axi_hp),
      `TB_AXI_PORTS(m_axi_rt, axi_rt)
  );

  tb_axi_mem #(
      .DATA_W (HP_DATA_W),
      .NAME   ("m_axi_hp"),
      .SALT   (1),
      .CLASSES(8'h1f)
  ) u_mem_hp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bus   (axi_hp)
  );

  tb_axi_mem #(
      .DATA_W (RT_DATA_W),
      .NAME   ("m_axi_rt"),
      .SALT   (2),
      .CLASSES(8'h60)
  ) u_mem_rt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bus   (axi_rt)
  );
`else
  tb_axi_if #(.DATA_W(HP_DATA_W)) axi ();

  tpz_top_base u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_pwrite_i    (apb_pwrite),
      .apb_paddr_i     (apb_paddr),
      .apb_pwdata_i    (apb_pwdata),
      .apb_pstrb_i     (apb_pstrb),
      .apb_pprot_i     (apb_pprot),
      .apb_pready_o    (apb_pready),
      .apb_prdata_o    (apb_prdata),
      .apb_pslverr_o   (apb_pslverr),
      .irq_o           (irq),
      .tri_valid_i     (tri_valid),
      .tri_ready_o     (tri_ready),
      .tri_i           (tri_beat),
      .page_req_valid_i(page_req_valid),
      .page_req_ready_o(page_req_ready),
      .page_req_i      (page_req),
      .page_rsp_valid_o(page_rsp_valid),
      .page_rsp_ready_i(page_rsp_ready),
      .page_rsp_o      (page_rsp),
      .quad_valid_o    (quad_valid),
      .quad_ready_i    (quad_ready),
      .quad_o          (quad),
      .result_valid_i  (result_valid),
      .result_ready_o  (result_ready),
      .result_i        (result),
      `TB_AXI_PORTS(m_axi, axi)
  );

  tb_axi_mem #(
      .DATA_W(HP_DATA_W),
      .NAME  ("m_axi"),
      .SALT  (1)
  ) u_mem (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bus   (axi)
  );
`endif

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  tb_apb_driver u_apb (
      .clk_i    (clk_i),
      .rst_no   (rst_ni),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .pstrb_o  (apb_pstrb),
      .pprot_o  (apb_pprot),
      .pready_i (apb_pready),
      .prdata_i (apb_prdata),
      .pslverr_i(apb_pslverr),
      .irq_i    (irq),
      .done_o   (program_done)
  );

  tb_geom u_geom (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tri_valid_o     (tri_valid),
      .tri_ready_i     (tri_ready),
      .tri_o           (tri_beat),
      .page_req_valid_o(page_req_valid),
      .page_req_ready_i(page_req_ready),
      .page_req_o      (page_req),
      .page_rsp_valid_i(page_rsp_valid),
      .page_rsp_ready_o(page_rsp_ready),
      .page_rsp_i      (page_rsp),
      .program_done_o  (geometry_done)
  );

  tb_shader u_shader (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .quad_valid_i  (quad_valid),
      .quad_ready_o  (quad_ready),
      .quad_i        (quad),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result)
  );

  // ---------------------------------------------------------------------------
  // Rate windows
  // ---------------------------------------------------------------------------
`ifdef TPZ_WIDE
  `define TB_RATE_BUS axi_rt
`else
  `define TB_RATE_BUS axi
`endif

  tb_rate_monitor u_rate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tri_valid_i (tri_valid),
      .tri_ready_i (tri_ready),
      .tri_i       (tri_beat),
      .quad_valid_i(quad_valid),
      .quad_ready_i(quad_ready),
      .quad_i      (quad),
      .awvalid_i   (`TB_RATE_BUS.awvalid),
      .awready_i   (`TB_RATE_BUS.awready),
      .awid_i      (`TB_RATE_BUS.awid),
      .wvalid_i    (`TB_RATE_BUS.wvalid),
      .wready_i    (`TB_RATE_BUS.wready),
      .wlast_i     (`TB_RATE_BUS.wlast),
      .bvalid_i    (`TB_RATE_BUS.bvalid),
      .bready_i    (`TB_RATE_BUS.bready),
      .bid_i       (`TB_RATE_BUS.bid)
  );

  `undef TB_RATE_BUS

  // ---------------------------------------------------------------------------
  // Traffic at each reset
  // ---------------------------------------------------------------------------
  logic [1:0] quad_count;
  logic [1:0] result_lasts;

  always_comb begin
    quad_count   = '0;
    result_lasts = '0;
    for (int lane = 0; lane < QUADS_PER_CLK; lane++) begin
      quad_count += 2'(quad.valid[lane]);
      result_lasts += 2'(result.valid[lane] && result.res[lane].last);
    end
  end

`ifdef TPZ_WIDE
  `define TB_RESET_PAIR(field) {axi_rt.field, axi_hp.field}
`else
  `define TB_RESET_PAIR(field) {1'b0, axi.field}
`endif

  tb_reset_monitor u_reset (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_pready_i    (apb_pready),
      .tri_valid_i     (tri_valid),
      .page_req_valid_i(page_req_valid),
      .page_req_ready_i(page_req_ready),
      .page_rsp_valid_i(page_rsp_valid),
      .page_rsp_ready_i(page_rsp_ready),
      .quad_valid_i    (quad_valid),
      .quad_ready_i    (quad_ready),
      .quad_count_i    (quad_count),
      .result_valid_i  (result_valid),
      .result_ready_i  (result_ready),
      .result_last_i   (result_lasts),
      .arvalid_i       (`TB_RESET_PAIR(arvalid)),
      .arready_i       (`TB_RESET_PAIR(arready)),
      .rvalid_i        (`TB_RESET_PAIR(rvalid)),
      .rready_i        (`TB_RESET_PAIR(rready)),
      .rlast_i         (`TB_RESET_PAIR(rlast)),
      .awvalid_i       (`TB_RESET_PAIR(awvalid)),
      .awready_i       (`TB_RESET_PAIR(awready)),
      .bvalid_i        (`TB_RESET_PAIR(bvalid)),
      .bready_i        (`TB_RESET_PAIR(bready))
  );

  `undef TB_RESET_PAIR

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task automatic finish_test(string reason);
    int    fd;
    int    words;
    string status;

    words = memory.dump(join_path(tb_config::scene_dir, "dump.txt"),
                        join_path(tb_config::scene_dir, "mem_out.txt"));
    if (words >= 0) $display("memory: %0d words dumped to mem_out.txt", words);
    if (reason == "" && error_count > 0) reason = first_error;
    status = reason == "" ? "PASS" : {"FAIL ", reason};

    fd = $fopen(join_path(tb_config::scene_dir, "tb_status.txt"), "w");
    if (fd != 0) begin
      $fdisplay(fd, "%s", status);
      $fdisplay(fd, "cycles %0d", cycle);
      $fclose(fd);
    end else begin
      $display("cannot write tb_status.txt");
      status = "FAIL cannot write tb_status.txt";
    end

    $display("tb_top: %s after %0d cycles, %0d errors", status, cycle, error_count);
    if (status != "PASS") $fatal(1, "tb_top: %s", status);
    $finish;
  endtask

  // The driver clears program_done at time zero, and a random start state can
  // set it before that, so the end is taken only from a rising edge seen after
  // the first clock.
  initial begin
    @(posedge clk_i);
    wait (program_done === 1'b0);
    wait (program_done === 1'b1);
    @(posedge clk_i);
    if (cycle < 10) finish_test($sformatf("program ended after %0d cycles", cycle));
    if (!geometry_done) $display("tb_top: geometry program not finished at END");
    finish_test("");
  end

  always @(posedge clk_i) begin
    if (cycle >= tb_config::watchdog) finish_test($sformatf("watchdog at %0d cycles", cycle));
    if (error_count >= ERROR_LIMIT)
      finish_test($sformatf("%0d errors, first: %s", error_count, first_error));
  end

endmodule
