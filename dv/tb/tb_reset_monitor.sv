// =============================================================================
// tb_reset_monitor.sv : port traffic at each reset and after it
// =============================================================================
`include "tb_assert.svh"

module tb_reset_monitor
  import tpz_pkg::*;
  import tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pready_i,
    input logic tri_valid_i,
    input logic page_req_valid_i,
    input logic page_req_ready_i,
    input logic page_rsp_valid_i,
    input logic page_rsp_ready_i,
    input logic quad_valid_i,
    input logic quad_ready_i,
    input logic [1:0] quad_count_i,
    input logic result_valid_i,
    input logic result_ready_i,
    input logic [1:0] result_last_i,
    input logic [1:0] arvalid_i,
    input logic [1:0] arready_i,
    input logic [1:0] rvalid_i,
    input logic [1:0] rready_i,
    input logic [1:0] rlast_i,
    input logic [1:0] awvalid_i,
    input logic [1:0] awready_i,
    input logic [1:0] bvalid_i,
    input logic [1:0] bready_i
);

  localparam int unsigned PORTS = 2;
`ifdef TPZ_WIDE
  localparam int unsigned MANAGERS = 2;
`else
  localparam int unsigned MANAGERS = 1;
`endif

  int     log_fd = 0;
  bit     powered = 1'b0;

  // Open transfers, counted on the handshakes
  longint page_open;
  longint quads_open;
  longint reads_open     [PORTS];
  longint writes_open    [PORTS];
  bit     apb_waiting;

  // ---------------------------------------------------------------------------
  // Log
  // ---------------------------------------------------------------------------
  // reset_log.txt: RESET cycle apb tri page shader axi_read axi_write
  // every_read every_write, the ports with a transfer open or waiting when
  // rst_ni fell, and FIRST cycle apb tri page shader, the inputs presented in
  // the first clock out of reset. every_read and every_write need a transfer
  // open on each manager port of the build.
  function automatic void log_line(string line);
    if (log_fd == 0) begin
      log_fd = $fopen(join_path(tb_config::scene_dir, "reset_log.txt"), "w");
      if (log_fd == 0) begin
        tb_error("reset monitor: cannot write reset_log.txt");
        return;
      end
    end
    $fdisplay(log_fd, "%s", line);
    $fflush(log_fd);
  endfunction

  // ---------------------------------------------------------------------------
  // Open transfers
  // ---------------------------------------------------------------------------
  // The power-on reset is not logged, as nothing is open before it.
  always @(negedge rst_ni) begin
    bit page_busy;
    bit read_busy;
    bit write_busy;
    bit every_read;
    bit every_write;
    page_busy   = page_req_valid_i || page_open > 0;
    read_busy   = 1'b0;
    write_busy  = 1'b0;
    every_read  = 1'b1;
    every_write = 1'b1;

    // Any manager port, and every manager port of the build
    for (int port = 0; port < MANAGERS; port++) begin
      read_busy |= reads_open[port] > 0;
      write_busy |= writes_open[port] > 0;
      every_read &= reads_open[port] > 0;
      every_write &= writes_open[port] > 0;
    end
    if (powered) begin
      log_line($sformatf(
               "RESET %0d %0d %0d %0d %0d %0d %0d %0d %0d",
               cycle,
               apb_waiting,
               tri_valid_i,
               page_busy,
               quads_open > 0,
               read_busy,
               write_busy,
               every_read,
               every_write
               ));
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_open   <= 0;
      quads_open  <= 0;
      apb_waiting <= 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        reads_open[port]  <= 0;
        writes_open[port] <= 0;
      end
    end else begin
      powered     <= 1'b1;
      apb_waiting <= apb_psel_i && !(apb_penable_i && apb_pready_i);

      page_open   <= page_open + longint'(page_req_valid_i && page_req_ready_i) -
          longint'(page_rsp_valid_i && page_rsp_ready_i);

      quads_open <= quads_open + (quad_valid_i && quad_ready_i ? longint'(quad_count_i) : 0) -
          (result_valid_i && result_ready_i ? longint'(result_last_i) : 0);

      for (int port = 0; port < PORTS; port++) begin
        reads_open[port] <= reads_open[port] + longint'(arvalid_i[port] && arready_i[port]) -
            longint'(rvalid_i[port] && rready_i[port] && rlast_i[port]);
        writes_open[port] <= writes_open[port] + longint'(awvalid_i[port] && awready_i[port]) -
            longint'(bvalid_i[port] && bready_i[port]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First clock out of reset
  // ---------------------------------------------------------------------------
  `TB_CORE_RESET

  always @(posedge clk_i) begin
    if (powered && rst_ni && release_edges == 2'd2) begin
      log_line($sformatf(
               "FIRST %0d %0d %0d %0d %0d",
               cycle,
               apb_psel_i,
               tri_valid_i,
               page_req_valid_i,
               quad_ready_i
               ));
    end
  end

  final begin
    if (log_fd != 0) $fclose(log_fd);
  end

endmodule
