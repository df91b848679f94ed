// =============================================================================
// tb_ram_1rw_pair.sv : mapped and flop 1RW wrappers in lockstep
// =============================================================================
module tb_ram_1rw_pair #(
    parameter  int unsigned WIDTH         = 64,
    parameter  int unsigned DEPTH         = 256,
    parameter  int unsigned CYCLES        = 4000,
    parameter  bit          EXPECT_MACROS = 1'b1,
    localparam int unsigned ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  // Keep each pair out of the top-level C++ function, because inlining all of
  // them made the C++ build take six minutes
  /* verilator no_inline_module */

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data_flop;
  logic [ WIDTH-1:0] rd_data_mapped;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  tpz_ram_1rw #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .MACROS(1'b0)
  ) u_flop (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en),
      .we_i     (we),
      .addr_i   (addr),
      .wr_data_i(wr_data),
      .rd_data_o(rd_data_flop)
  );

  tpz_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_mapped (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en),
      .we_i     (we),
      .addr_i   (addr),
      .wr_data_i(wr_data),
      .rd_data_o(rd_data_mapped)
  );

  // The mapped instance takes its default, so a missing define fails here,
  // and a shape that falls back to flops would compare flops with flops
  initial begin
    if (u_mapped.MACROS != 1'b1) begin
      $error("%m: macro mapping is not selected by default");
    end
    if (u_mapped.USE_MACROS != EXPECT_MACROS) begin
      $error("%m: %0dx%0d mapped to %s, expected %s", DEPTH, WIDTH,
             u_mapped.USE_MACROS ? "macros" : "flops", EXPECT_MACROS ? "macros" : "flops");
    end
  end

  initial begin
    if (u_mapped.USE_MACROS) begin
      $display("%m: %0dx%0d as %0d x %0d tiles of %0dx%0d", DEPTH, WIDTH, u_mapped.ROWS,
               u_mapped.COLS, u_mapped.TILE_DEPTH, u_mapped.TILE_WIDTH);
    end else begin
      $display("%m: %0dx%0d as flops", DEPTH, WIDTH);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] model          [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  logic             filled;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // Outputs are sampled before this edge's updates land. The read data must
  // also hold through writes and idle clocks until the next read.
  always @(posedge clk_i) begin
    int unsigned passed;
    int unsigned failed;

    passed = 0;
    failed = 0;
    if (expected_valid) begin
      if (rd_data_flop === expected) begin
        passed++;
      end else begin
        failed++;
        $error("%m: flop read %h, expected %h", rd_data_flop, expected);
      end
      if (rd_data_mapped === expected) begin
        passed++;
      end else begin
        failed++;
        $error("%m: mapped read %h, expected %h", rd_data_mapped, expected);
      end
    end
    if (!filled) begin
      passed_o <= 0;
      failed_o <= 0;
    end else begin
      passed_o <= passed_o + passed;
      failed_o <= failed_o + failed;
    end

    if (en && we) begin
      model[addr] <= wr_data;
    end
    if (en && !we) begin
      expected       <= model[addr];
      expected_valid <= filled;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    en      = 1'b0;
    we      = 1'b0;
    addr    = '0;
    wr_data = '0;
  endtask

  // A quarter of the accesses reuse the last address, for reads just after a
  // write of the same word
  task automatic drive_random(input bit force_access, input logic [ADDR_W-1:0] last_addr);
    en      = force_access || ($urandom_range(3) != 0);
    we      = ($urandom_range(1) != 0);
    addr    = ($urandom_range(3) == 0) ? last_addr : ADDR_W'($urandom_range(DEPTH - 1));
    wr_data = random_word();
  endtask

  initial begin
    bit                       in_reset;
    logic        [ADDR_W-1:0] last_addr;
    int unsigned              word;

    done_o         = 1'b0;
    expected_valid = 1'b0;
    filled         = 1'b0;
    drive_idle();
    wait (rst_ni === 1'b1);

    // Fill every word so that each read has a known value, paused in reset
    word = 0;
    while (word < DEPTH) begin
      @(negedge clk_i);
      drive_idle();
      if (rst_ni) begin
        en      = 1'b1;
        we      = 1'b1;
        addr    = ADDR_W'(word);
        wr_data = random_word();
        word++;
      end
    end
    @(negedge clk_i);
    drive_idle();
    filled    = 1'b1;

    // Random traffic, paused in reset and resumed in the first clock after it
    in_reset  = 1'b0;
    last_addr = '0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (!rst_ni) begin
        drive_idle();
        in_reset = 1'b1;
      end else begin
        drive_random(in_reset, last_addr);
        last_addr = addr;
        in_reset  = 1'b0;
      end
    end
    @(negedge clk_i);
    drive_idle();
    repeat (2) @(negedge clk_i);
    done_o = 1'b1;
  end

endmodule
