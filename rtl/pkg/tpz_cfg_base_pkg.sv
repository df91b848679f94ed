// =============================================================================
// tpz_cfg_base_pkg.sv : Base build configuration
// =============================================================================
package tpz_cfg_pkg;

  localparam bit          WIDE            = 1'b0;
  localparam int unsigned QUADS_PER_CLK   = 1;
  localparam int unsigned LANES           = 4;
  localparam int unsigned TILE_TESTS      = 4;
  localparam int unsigned MAX_TARGETS     = 4;
  localparam int unsigned MAX_SAMPLES_LOG = 2;
  localparam int unsigned BANK_BYTES      = 32768;
  localparam int unsigned RT_DATA_W       = 128;
  localparam int unsigned RT_READS_MAX    = 32;

endpackage
