// =============================================================================
// tb_walker.sv : tile walker test behind setup against the binning model
// =============================================================================
`timescale 1ns / 1ps

module tb_walker;

  tb_bin_env #(
      .WITH_WALKER(1'b1),
      .NAME       ("tb_walker")
  ) u_env ();

endmodule
