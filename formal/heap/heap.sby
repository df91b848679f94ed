[tasks]
prove_bmc
reach_cover

[options]
prove_bmc: mode bmc
reach_cover: mode cover
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I common --top tpz_heap_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_fifo.sv tpz_ram_1r1w.sv tpz_heap_stack.sv tpz_heap_log.sv tpz_heap_window.sv tpz_heap_axi.sv tpz_heap.sv tpz_heap_fprops.sv tpz_heap_formal.sv
prep -top tpz_heap_formal

[files]
common/tpz_assert.svh rtl/common/tpz_assert.svh
rtl/pkg/tpz_cfg_base_pkg.sv
rtl/pkg/tpz_pkg.sv
rtl/common/tpz_fifo.sv
rtl/common/tpz_ram_1r1w.sv
rtl/bin/tpz_heap_stack.sv
rtl/bin/tpz_heap_log.sv
rtl/bin/tpz_heap_window.sv
rtl/bin/tpz_heap_axi.sv
rtl/bin/tpz_heap.sv
formal/heap/tpz_heap_fprops.sv
formal/heap/tpz_heap_formal.sv
