# =============================================================================
# pass.sby : pass sequencer, 4 tiles, 8 primitives, 6 pages
# =============================================================================
[tasks]
once_bmc         once
once_cover       once
wait_bmc         twin
wait_cover       twin
# One context with up to 3 triangles, every answer in the next clock
short_bmc        short
short_cover      short
wait_short_bmc   twin_short
wait_short_cover twin_short
# Covers beyond the proof depths, run by hand
short_reach      beyond

[options]
once_bmc: mode bmc
once_bmc: depth 34
once_cover: mode cover
once_cover: depth 30
wait_bmc: mode bmc
wait_bmc: depth 31
wait_cover: mode cover
wait_cover: depth 28
short_bmc: mode bmc
short_bmc: depth 38
short_cover: mode cover
short_cover: depth 38
wait_short_bmc: mode bmc
wait_short_bmc: depth 32
wait_short_cover: mode cover
wait_short_cover: depth 31
short_reach: mode cover
short_reach: depth 80

[engines]
once_bmc: abc bmc3
wait_bmc: abc bmc3
once_cover: smtbmc yices
wait_cover: smtbmc yices
short_bmc: abc bmc3
short_cover: smtbmc yices
wait_short_bmc: abc bmc3
wait_short_cover: smtbmc yices
short_reach: smtbmc yices

[script]
once: read_slang -DSYNTHESIS -DFORMAL -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
twin: read_slang -DSYNTHESIS -DFORMAL -DTPZ_TWIN -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
short: read_slang -DSYNTHESIS -DFORMAL -DTPZ_DEEP -DTPZ_PROMPT -DTPZ_SHORT -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
beyond: read_slang -DSYNTHESIS -DFORMAL -DTPZ_DEEP -DTPZ_BEYOND -DTPZ_PROMPT -DTPZ_SHORT -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
twin_short: read_slang -DSYNTHESIS -DFORMAL -DTPZ_TWIN -DTPZ_PROMPT -DTPZ_SHORT -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
prep -top tpz_pass_formal
# Bit-level cells, so stored-bitmap data outside the properties is dropped
flatten
memory_map
opt -full
techmap
opt_clean -purge

[files]
$TPZ_ROOT/rtl/common/tpz_assert.svh
$TPZ_ROOT/rtl/pkg/tpz_cfg_base_pkg.sv
$TPZ_ROOT/rtl/pkg/tpz_pkg.sv
$TPZ_ROOT/rtl/pass/tpz_pass_pkg.sv
$TPZ_ROOT/rtl/common/tpz_fifo.sv
$TPZ_ROOT/rtl/pass/tpz_pass_clear.sv
$TPZ_ROOT/rtl/pass/tpz_pass_slots.sv
$TPZ_ROOT/rtl/pass/tpz_pass_bitmap.sv
$TPZ_ROOT/rtl/pass/tpz_pass_render.sv
$TPZ_ROOT/rtl/pass/tpz_pass_free.sv
$TPZ_ROOT/rtl/pass/tpz_pass_ctx.sv
$TPZ_ROOT/rtl/pass/tpz_pass_first.sv
$TPZ_ROOT/rtl/pass/tpz_pass_seq.sv
$TPZ_ROOT/formal/pass/tpz_pass_formal.sv
