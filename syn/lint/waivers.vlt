// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// Both build configurations define the package tpz_cfg_pkg, so the file names
// cannot match the package name.
lint_off -rule DECLFILENAME -file "*/rtl/pkg/tpz_cfg_*_pkg.sv"

// The shared packages define the whole interface; a build uses a subset.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*.sv"

// Assertions use the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
