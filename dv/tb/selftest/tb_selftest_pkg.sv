// =============================================================================
// tb_selftest_pkg.sv : self-test of the memory and shader models
// =============================================================================
package tb_selftest_pkg;

  // Deliberate stimulus faults that the models must report
  string fault = "";

  `include "tb_selftest_op.svh"

endpackage
