// =============================================================================
// tb_list_writer_small.sv : list writer testbench at the layout store size
// =============================================================================
`timescale 1ns / 1ps

// The list writer is laid out with a tail store of 512 lines, so the same
// tests run on that size here
module tb_list_writer_small;

  tb_list_writer #(
      .STORE_LINES(512)
  ) u_tb ();

endmodule
