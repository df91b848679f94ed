// =============================================================================
// tb_setup.sv : setup test for culling, clipping, replay and commits
// =============================================================================
`timescale 1ns / 1ps

module tb_setup;

  tb_bin_env #(
      .WITH_WALKER(1'b0),
      .NAME       ("tb_setup")
  ) u_env ();

endmodule
