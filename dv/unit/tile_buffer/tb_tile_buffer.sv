// =============================================================================
// tb_tile_buffer.sv : tile buffer routing, latency and write-mask test
// =============================================================================
`timescale 1ns / 1ps

module tb_tile_buffer;

  import tpz_pkg::*;

  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned HOT_ROWS = 4;

  logic                                       clk;
  logic                                       rst_n;

  logic        [NUM_CLIENTS-1:0]              rd_valid;
  tb_rd_t      [NUM_CLIENTS-1:0]              rd;
  logic        [NUM_CLIENTS-1:0][SLICE_W-1:0] rd_data;
  logic        [NUM_CLIENTS-1:0]              wr_valid;
  tb_wr_t      [NUM_CLIENTS-1:0]              wr;

  int unsigned                                passed;
  int unsigned                                failed;
  int unsigned                                cycles;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  tpz_tile_buffer u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ds_rd_valid_i(rd_valid[0]),
      .ds_rd_i      (rd[0]),
      .ds_rd_data_o (rd_data[0]),
      .ds_wr_valid_i(wr_valid[0]),
      .ds_wr_i      (wr[0]),
      .bl_rd_valid_i(rd_valid[1]),
      .bl_rd_i      (rd[1]),
      .bl_rd_data_o (rd_data[1]),
      .bl_wr_valid_i(wr_valid[1]),
      .bl_wr_i      (wr[1]),
      .ls_rd_valid_i(rd_valid[2]),
      .ls_rd_i      (rd[2]),
      .ls_rd_data_o (rd_data[2]),
      .ls_wr_valid_i(wr_valid[2]),
      .ls_wr_i      (wr[2])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Everything is driven and checked at the falling edge. A read driven at
  // edge n is checked at edge n + TB_RD_LAT and sees every write driven
  // before edge n.
  logic [SLICE_W-1:0] model       [ NUM_SLICES][ SLICE_ROWS];
  logic [SLICE_W-1:0] expect_data [TB_RD_LAT+1][NUM_CLIENTS];
  logic               expect_valid[TB_RD_LAT+1][NUM_CLIENTS];

  function automatic logic [SLICE_W-1:0] random_word();
    logic [SLICE_W-1:0] word;
    for (int i = 0; i < SLICE_W / 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word;
  endfunction

  task automatic check_and_advance();
    for (int d = TB_RD_LAT; d > 0; d--) begin
      expect_data[d]  = expect_data[d-1];
      expect_valid[d] = expect_valid[d-1];
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      expect_valid[0][c] = 1'b0;
      if (expect_valid[TB_RD_LAT][c]) begin
        if (rd_data[c] === expect_data[TB_RD_LAT][c]) begin
          passed++;
        end else begin
          failed++;
          $error("client %0d read data %h, expected %h", c, rd_data[c], expect_data[TB_RD_LAT][c]);
        end
      end
    end
  endtask

  task automatic record_requests();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (rd_valid[c]) begin
        expect_valid[0][c] = 1'b1;
        expect_data[0][c]  = model[rd[c].slice][rd[c].addr];
      end
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (wr_valid[c]) begin
        model[wr[c].slice][wr[c].addr] = (model[wr[c].slice][wr[c].addr] & ~wr[c].mask) |
                                         (wr[c].data & wr[c].mask);
      end
    end
  endtask

  // Three distinct slices, from a small set when hot is set
  task automatic pick_slices(input bit hot, output logic [NUM_CLIENTS-1:0][SLICE_IDX_W-1:0] slices);
    int unsigned range;
    range = hot ? NUM_CLIENTS + 1 : NUM_SLICES;
    slices[0] = SLICE_IDX_W'($urandom_range(range - 1));
    do slices[1] = SLICE_IDX_W'($urandom_range(range - 1)); while (slices[1] == slices[0]);
    do
      slices[2] = SLICE_IDX_W'($urandom_range(range - 1));
    while (slices[2] == slices[0] || slices[2] == slices[1]);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin : stimulus
    logic [NUM_CLIENTS-1:0][SLICE_IDX_W-1:0] rd_slices;
    logic [NUM_CLIENTS-1:0][SLICE_IDX_W-1:0] wr_slices;
    bit hot;

    passed   = 0;
    failed   = 0;
    rd_valid = '0;
    wr_valid = '0;
    rd       = '0;
    wr       = '0;
    for (int d = 0; d <= TB_RD_LAT; d++) begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        expect_valid[d][c] = 1'b0;
      end
    end

    // Start high so the reset has a falling edge
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Fill every row, spread over the three clients
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int a = 0; a < SLICE_ROWS; a++) begin
        @(negedge clk);
        check_and_advance();
        rd_valid = '0;
        wr_valid = '0;
        wr[s%NUM_CLIENTS].slice = SLICE_IDX_W'(s);
        wr[s%NUM_CLIENTS].addr = SLICE_ADDR_W'(a);
        wr[s%NUM_CLIENTS].data = random_word();
        wr[s%NUM_CLIENTS].mask = '1;
        wr_valid[s%NUM_CLIENTS] = 1'b1;
        record_requests();
      end
    end

    // Random traffic, half of it on a few hot rows
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      @(negedge clk);
      check_and_advance();
      hot = (n / 1000) % 2 == 1;
      pick_slices(hot, rd_slices);
      pick_slices(hot, wr_slices);
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        rd_valid[c] = ($urandom_range(3) != 0);
        rd[c].slice = rd_slices[c];
        rd[c].addr =
            SLICE_ADDR_W'(hot ? $urandom_range(HOT_ROWS - 1) : $urandom_range(SLICE_ROWS - 1));
        wr_valid[c] = ($urandom_range(2) != 0);
        wr[c].slice = wr_slices[c];
        wr[c].addr =
            SLICE_ADDR_W'(hot ? $urandom_range(HOT_ROWS - 1) : $urandom_range(SLICE_ROWS - 1));
        wr[c].data = random_word();
        wr[c].mask = random_word();
      end
      record_requests();
    end

    // Write then read the same row in the next clock, and in the same clock
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      @(negedge clk);
      check_and_advance();
      rd_valid = '0;
      wr_valid = '0;
      wr[c] = '{slice: SLICE_IDX_W'(c), addr: SLICE_ADDR_W'(7), data: random_word(), mask: '1};
      wr_valid[c] = 1'b1;
      rd[c] = '{slice: SLICE_IDX_W'(c), addr: SLICE_ADDR_W'(7)};
      rd_valid[c] = 1'b1;
      record_requests();
      @(negedge clk);
      check_and_advance();
      wr_valid = '0;
      record_requests();
    end

    @(negedge clk);
    check_and_advance();
    rd_valid = '0;
    wr_valid = '0;
    repeat (TB_RD_LAT + 1) begin
      @(negedge clk);
      check_and_advance();
    end

    $display("tb_tile_buffer: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $error("tb_tile_buffer FAILED");
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $error("tb_tile_buffer: watchdog expired after %0d cycles", cycles);
        $display("tb_tile_buffer: %0d passed, %0d failed", passed, failed + 1);
        $finish;
      end
    end
  end

endmodule
