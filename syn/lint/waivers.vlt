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

// The count check of a FIFO is constant when the depth is one below a power
// of two; it is kept for the other depths.
lint_off -rule CMPCONST -file "*/rtl/common/tpz_fifo.sv"

// Each descriptor packing function reads only the fields of its own staging
// word, and the partition reads only formats, counts and sample counts.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/regs/tpz_regs_desc_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/regs/tpz_regs_partition.sv"
