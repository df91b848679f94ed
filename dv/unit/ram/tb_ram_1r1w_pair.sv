// =============================================================================
// tb_ram_1r1w_pair.sv : mapped and flop 1R1W wrappers in lockstep
// =============================================================================
module tb_ram_1r1w_pair #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned CYCLES = 4000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] wr_mask;
  logic [ WIDTH-1:0] rd_data_flop;
  logic [ WIDTH-1:0] rd_data_mapped;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  tpz_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .MACROS(1'b0)
  ) u_flop (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data_flop),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask)
  );

  tpz_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_mapped (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data_mapped),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask)
  );

  // The mapped instance takes its default, so a missing define fails here
  initial begin
    if (u_mapped.MACROS != 1'b1) begin
      $error("%m: macro mapping is not selected by default");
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
  logic             mask_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Outputs are sampled before this edge's updates land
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
    if (!mask_known) begin
      passed_o <= 0;
      failed_o <= 0;
    end else begin
      passed_o <= passed_o + passed;
      failed_o <= failed_o + failed;
    end

    if (rd_en) begin
      expected       <= model[rd_addr];
      expected_valid <= mask_known;
    end
    if (wr_en) begin
      model[wr_addr] <= (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    rd_en   = 1'b0;
    wr_en   = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
  endtask

  task automatic drive_random(input bit force_both);
    rd_en   = force_both || ($urandom_range(3) != 0);
    wr_en   = force_both || ($urandom_range(1) != 0);
    wr_addr = random_addr();
    rd_addr = ($urandom_range(3) == 0) ? wr_addr : random_addr();
    wr_data = random_word();
    case ($urandom_range(
        3
    ))
      0:       wr_mask = '1;
      1:       wr_mask = '0;
      default: wr_mask = random_word();
    endcase
  endtask

  initial begin
    bit in_reset;

    done_o         = 1'b0;
    expected_valid = 1'b0;
    mask_known     = 1'b0;
    drive_idle();
    wait (rst_ni === 1'b1);

    // Fill every word so that each read has a known value
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      @(negedge clk_i);
      drive_idle();
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(addr);
      wr_data = random_word();
      wr_mask = '1;
    end
    @(negedge clk_i);
    drive_idle();
    mask_known = 1'b1;

    // Random traffic, paused while reset is asserted
    in_reset   = 1'b0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (!rst_ni) begin
        drive_idle();
        in_reset = 1'b1;
      end else begin
        drive_random(in_reset);
        in_reset = 1'b0;
      end
    end
    @(negedge clk_i);
    drive_idle();
    repeat (2) @(negedge clk_i);
    done_o = 1'b1;
  end

endmodule
