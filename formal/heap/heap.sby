# =============================================================================
# heap.sby : page ownership at 6 pages, with abort and rebuild
# =============================================================================
[tasks]
bmc: full
cover: full
# Unbounded, by k-induction over the invariants of the harness
prove: full induct
# The same with a fill watermark of one page, so that the six pages spill and
# fill stack line 0
prove_spill: spill induct
cover_spill: spill

[options]
prove: mode prove
prove: depth 2
prove_spill: mode prove
prove_spill: depth 2
cover_spill: mode cover
cover_spill: depth 20
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
prove_spill: smtbmc bitwuzla
cover_spill: smtbmc yices
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
full: read_slang -DSYNTHESIS -DFORMAL -I common --top tpz_heap_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_fifo.sv tpz_ram_1r1w.sv tpz_heap_stack.sv tpz_heap_log.sv tpz_heap_window.sv tpz_heap_axi.sv tpz_heap.sv tpz_heap_fprops.sv tpz_heap_formal.sv
spill: read_slang -DSYNTHESIS -DFORMAL -I common -G FILL_BELOW=1 --top tpz_heap_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_fifo.sv tpz_ram_1r1w.sv tpz_heap_stack.sv tpz_heap_log.sv tpz_heap_window.sv tpz_heap_axi.sv tpz_heap.sv tpz_heap_fprops.sv tpz_heap_formal.sv
prep -top tpz_heap_formal
# Word-level cells, every undriven bit left free
induct: flatten
induct: memory_map
induct: opt -full
induct: setundef -undriven -anyseq
induct: opt_clean -purge
cover_spill: flatten
cover_spill: memory_map
cover_spill: opt -full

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
