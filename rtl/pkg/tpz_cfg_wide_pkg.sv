// =============================================================================
// tpz_cfg_wide_pkg.sv : Wide build configuration
// =============================================================================
package tpz_cfg_pkg;

  localparam bit          WIDE            = 1'b1;
  localparam int unsigned QUADS_PER_CLK   = 2;
  localparam int unsigned LANES           = 8;
  localparam int unsigned TILE_TESTS      = 8;
  localparam int unsigned MAX_TARGETS     = 8;
  localparam int unsigned MAX_SAMPLES_LOG = 3;
  localparam int unsigned BANK_BYTES      = 65536;
  localparam int unsigned RT_DATA_W       = 256;
  localparam int unsigned RT_READS_MAX    = 64;

endpackage
