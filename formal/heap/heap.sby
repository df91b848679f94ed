# =============================================================================
# heap.sby : page ownership at 6 pages, with abort and rebuild
# =============================================================================
[tasks]
bmc
cover
# Unbounded, by k-induction over the invariants of the harness
prove

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I common --top tpz_heap_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_fifo.sv tpz_ram_1r1w.sv tpz_heap_stack.sv tpz_heap_log.sv tpz_heap_window.sv tpz_heap_axi.sv tpz_heap.sv tpz_heap_fprops.sv tpz_heap_formal.sv
prep -top tpz_heap_formal
# Word-level cells, every undriven bit left free
prove: flatten
prove: memory_map
prove: opt -full
prove: setundef -undriven -anyseq
prove: opt_clean -purge

[files]
common/tpz_assert.svh $TPZ_ROOT/rtl/common/tpz_assert.svh
$TPZ_ROOT/rtl/pkg/tpz_cfg_base_pkg.sv
$TPZ_ROOT/rtl/pkg/tpz_pkg.sv
$TPZ_ROOT/rtl/common/tpz_fifo.sv
$TPZ_ROOT/rtl/common/tpz_ram_1r1w.sv
$TPZ_ROOT/rtl/bin/tpz_heap_stack.sv
$TPZ_ROOT/rtl/bin/tpz_heap_log.sv
$TPZ_ROOT/rtl/bin/tpz_heap_window.sv
$TPZ_ROOT/rtl/bin/tpz_heap_axi.sv
$TPZ_ROOT/rtl/bin/tpz_heap.sv
$TPZ_ROOT/formal/heap/tpz_heap_fprops.sv
$TPZ_ROOT/formal/heap/tpz_heap_formal.sv
