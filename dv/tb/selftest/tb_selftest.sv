// =============================================================================
// tb_selftest.sv : memory and shader models against their drivers
// =============================================================================
module tb_selftest;

  import tpz_pkg::*;
  import tb_pkg::*;
  import tb_selftest_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint RESET_AT = 4000;
  localparam int unsigned RESET_LEN = 7;
  localparam longint WATCHDOG = 400000;

  logic clk_i = 1'b0;
  logic rst_ni;
  logic narrow_done;
  logic wide_done;
  logic quad_done;

  tb_axi_if #(.DATA_W(128)) axi_narrow ();
  tb_axi_if #(.DATA_W(256)) axi_wide ();

  logic           quad_valid;
  logic           quad_ready;
  shader_issue_t  quad;
  logic           result_valid;
  logic           result_ready;
  shader_return_t result;

  always #(HALF_PERIOD) clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Set-up and reset
  // ---------------------------------------------------------------------------
  initial begin
    tb_config::load();
    tb_config::print();
    void'($value$plusargs("SELFTEST_FAULT=%s", fault));
    if (fault != "") $display("tb_selftest: deliberate fault %s", fault);
    memory = new(tb_config::mem_fill_zero);
    clear_passes();
    pass_targets[0] = 0;
    pass_targets[1] = 1;
    pass_targets[2] = 2;
    pass_targets[3] = MAX_TARGETS;

    // Power-on reset, then one reset in the middle of traffic
    rst_ni = 1'b0;
    repeat (10) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    wait (cycle == RESET_AT);
    #2 rst_ni = 1'b0;
    repeat (RESET_LEN) @(posedge clk_i);
    #2 rst_ni = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Memory models and managers
  // ---------------------------------------------------------------------------
  tb_axi_mem #(
      .DATA_W (128),
      .NAME   ("mem128"),
      .SALT   (1),
      .CLASSES(8'h1f)
  ) u_mem_narrow (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bus   (axi_narrow)
  );

  tb_selftest_axi #(
      .DATA_W (128),
      .NAME   ("axi128"),
      .CLASSES(8'h1f),
      .WINDOW (40'h10_0000_0000),
      .SALT   (101)
  ) u_axi_narrow (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bus   (axi_narrow),
      .done_o(narrow_done)
  );

  tb_axi_mem #(
      .DATA_W (256),
      .NAME   ("mem256"),
      .SALT   (2),
      .CLASSES(8'h60)
  ) u_mem_wide (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bus   (axi_wide)
  );

  tb_selftest_axi #(
      .DATA_W (256),
      .NAME   ("axi256"),
      .CLASSES(8'h60),
      .WINDOW (40'h20_0000_0000),
      .SALT   (102)
  ) u_axi_wide (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .bus   (axi_wide),
      .done_o(wide_done)
  );

  // ---------------------------------------------------------------------------
  // Shader model and quad driver
  // ---------------------------------------------------------------------------
  tb_shader #(
      .SALT       (20),
      .READY_CHECK(1'b0)
  ) u_shader (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .quad_valid_i  (quad_valid),
      .quad_ready_o  (quad_ready),
      .quad_i        (quad),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result)
  );

  tb_selftest_quad #(
      .SALT(200)
  ) u_quad (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .quad_valid_o  (quad_valid),
      .quad_ready_i  (quad_ready),
      .quad_o        (quad),
      .result_valid_i(result_valid),
      .result_ready_o(result_ready),
      .result_i      (result),
      .done_o        (quad_done)
  );

  // ---------------------------------------------------------------------------
  // Closing checks
  // ---------------------------------------------------------------------------
  int unsigned checks = 0;
  int unsigned failed = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      failed++;
      tb_error($sformatf("selftest: %s", what));
    end
  endtask

  task automatic finish(string reason);
    int    fd;
    string status;

    if (reason != "") tb_error(reason);
    check(u_axi_narrow.stat_beats_checked > 0 && u_axi_wide.stat_beats_checked > 0,
          "read data compared");
    check(
        tb_config::mem_reorder ? u_axi_narrow.stat_out_of_order > 0 :
          u_axi_narrow.stat_out_of_order == 0 && u_axi_wide.stat_out_of_order == 0,
        $sformatf(
        "responses out of order: %0d and %0d with MEM_REORDER=%0d",
        u_axi_narrow.stat_out_of_order,
        u_axi_wide.stat_out_of_order,
        tb_config::mem_reorder
        ));
    if (tb_config::err_class >= 0)
      check(u_axi_narrow.stat_errors_seen + u_axi_wide.stat_errors_seen == 1, $sformatf(
            "%0d error responses seen, one injected",
            u_axi_narrow.stat_errors_seen + u_axi_wide.stat_errors_seen
            ));
    else
      check(u_axi_narrow.stat_errors_seen + u_axi_wide.stat_errors_seen == 0,
            "error responses without injection");
    check(u_quad.stat_beats > 0, "shader results received");
    if (tb_config::shader_newest)
      check(u_quad.stat_descending > u_quad.stat_ascending, $sformatf(
            "newest-first order: %0d descending, %0d ascending returns",
            u_quad.stat_descending,
            u_quad.stat_ascending
            ));
    else check(u_quad.stat_descending > 0, "random order returned quads out of issue order");

    status = error_count == 0 ? "PASS" : {"FAIL ", first_error};
    fd = $fopen(join_path(tb_config::scene_dir, "tb_status.txt"), "w");
    if (fd != 0) begin
      $fdisplay(fd, "%s", status);
      $fdisplay(fd, "cycles %0d", cycle);
      $fclose(fd);
    end
    $display("tb_selftest: %0d passed, %0d failed", checks - failed, failed);
    $display("tb_selftest: %s after %0d cycles, %0d errors", status, cycle, error_count);
    if (error_count != 0) $fatal(1, "tb_selftest: %s", status);
    $finish;
  endtask

  initial begin
    wait (cycle > RESET_AT + 20 && narrow_done && wide_done && quad_done);
    repeat (10) @(posedge clk_i);
    finish("");
  end

  always @(posedge clk_i) begin
    if (cycle >= WATCHDOG) finish($sformatf("watchdog at %0d cycles", cycle));
    if (error_count >= 20) finish("too many errors");
  end

endmodule
