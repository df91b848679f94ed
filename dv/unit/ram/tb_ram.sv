// =============================================================================
// tb_ram.sv : RAM wrapper macro mapping against flop arrays
// =============================================================================
module tb_ram;

  import tpz_pkg::*;
  import tpz_lw_pkg::*;

  // ---------------------------------------------------------------------------
  // Shapes
  // ---------------------------------------------------------------------------
  // 1R1W shapes of the base and wide builds, plus one at the flop limit
  localparam int unsigned NUM_1R1W = 22;
  localparam int unsigned WIDTH_1R1W[NUM_1R1W] = '{
      20,
      128,
      256,
      256,
      286,
      78,
      142,
      201,
      217,
      516,
      8,
      8,
      472,
      1398,
      2302,
      306,
      65,
      128,
      256,
      732,
      1495,
      7
  };
  localparam int unsigned DEPTH_1R1W[NUM_1R1W] = '{
      256,
      256,
      256,
      32,
      128,
      256,
      64,
      256,
      128,
      1024,
      1024,
      512,
      56,
      4,
      4,
      256,
      256,
      128,
      128,
      48,
      48,
      585
  };

  // 1RW shapes of the list writer's tail store, whose sizes do not depend on
  // the build: a bank and the head array at the full store, the same at the
  // 512 lines of the list writer's layout, and one grid of several rows and
  // columns with a spare row, which the store's own shapes do not reach
  localparam int unsigned LAYOUT_STORE_LINES = 512;
  localparam int unsigned STORE_WORD_W = $bits(lw_store_word_t);
  localparam int unsigned NUM_1RW = 5;
  localparam int unsigned WIDTH_1RW[NUM_1RW] = '{STORE_WORD_W, CHUNK_W, STORE_WORD_W, CHUNK_W, 300};
  localparam int unsigned DEPTH_1RW[NUM_1RW] = '{
      LW_STORE_LINES / LW_BANKS,
      LW_STORE_LINES,
      LAYOUT_STORE_LINES / LW_BANKS,
      LAYOUT_STORE_LINES,
      600
  };
  localparam bit MACROS_1RW[NUM_1RW] = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b1};

  // The deepest fill takes 8,192 clocks before its random traffic
  localparam int unsigned CYCLES = 4000;
  localparam int unsigned WATCHDOG = 16000;

  localparam int unsigned RESET_AT = 2600;
  localparam int unsigned RESET_CYCLES = 5;

  logic        clk;
  logic        rst_n;

  logic        done_1r1w  [NUM_1R1W];
  int unsigned passed_1r1w[NUM_1R1W];
  int unsigned failed_1r1w[NUM_1R1W];
  logic        done_1rw   [ NUM_1RW];
  int unsigned passed_1rw [ NUM_1RW];
  int unsigned failed_1rw [ NUM_1RW];

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_1R1W; i++) begin : g_1r1w
    tb_ram_1r1w_pair #(
        .WIDTH (WIDTH_1R1W[i]),
        .DEPTH (DEPTH_1R1W[i]),
        .CYCLES(CYCLES)
    ) u_pair (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (done_1r1w[i]),
        .passed_o(passed_1r1w[i]),
        .failed_o(failed_1r1w[i])
    );
  end

  for (genvar i = 0; i < NUM_1RW; i++) begin : g_1rw
    tb_ram_1rw_pair #(
        .WIDTH        (WIDTH_1RW[i]),
        .DEPTH        (DEPTH_1RW[i]),
        .CYCLES       (CYCLES),
        .EXPECT_MACROS(MACROS_1RW[i])
    ) u_pair (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (done_1rw[i]),
        .passed_o(passed_1rw[i]),
        .failed_o(failed_1rw[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit all_done();
    foreach (done_1r1w[i]) if (done_1r1w[i] !== 1'b1) return 1'b0;
    foreach (done_1rw[i]) if (done_1rw[i] !== 1'b1) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    int unsigned passed;
    int unsigned failed;
    int unsigned cycle;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // One reset in mid-traffic, with an access in the first cycle after it
    cycle = 4;
    while (!all_done() && cycle < WATCHDOG) begin
      @(posedge clk);
      cycle++;
      if (cycle == RESET_AT) #1 rst_n = 1'b0;
      if (cycle == RESET_AT + RESET_CYCLES) #1 rst_n = 1'b1;
    end

    passed = 0;
    failed = 0;
    foreach (passed_1r1w[i]) begin
      passed += passed_1r1w[i];
      failed += failed_1r1w[i];
      if (passed_1r1w[i] == 0) begin
        failed++;
        $error("tb_ram: 1R1W pair %0d made no check", i);
      end
    end
    foreach (passed_1rw[i]) begin
      passed += passed_1rw[i];
      failed += failed_1rw[i];
      if (passed_1rw[i] == 0) begin
        failed++;
        $error("tb_ram: 1RW pair %0d made no check", i);
      end
    end
    if (!all_done()) begin
      failed++;
      $error("tb_ram: watchdog expired after %0d cycles", cycle);
    end

    $display("tb_ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_ram: failed");
    end
    $finish;
  end

endmodule
