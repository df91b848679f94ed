# =============================================================================
# pass.sby : pass sequencer, 4 tiles, 8 primitives, 6 pages
# =============================================================================
[tasks]
once_bmc   once
once_cover once
wait_bmc   twin
wait_cover twin
# End-of-render covers, far beyond the depth of the other tasks, run by hand
once_deep  deep
# The same covers with the environment answering at once, and the proof at
# a depth that holds the end-of-render checks, run by hand
once_deep_prompt prompt
once_bmc_deep once
# The exactly-once proof in the prompt environment, to the step at which the
# end of a final render is first reached, run by hand
once_prompt_bmc prompt
once_prompt_reach prompt
# The end-of-render and second-flush covers at the depth of once_bmc, which
# shows which checks of that proof are reached, run by hand
once_reach deep

[options]
once_bmc: mode bmc
once_bmc: depth 31
once_cover: mode cover
once_cover: depth 30
wait_bmc: mode bmc
wait_bmc: depth 28
wait_cover: mode cover
wait_cover: depth 28
once_deep: mode cover
once_deep: depth 70
once_deep_prompt: mode cover
once_deep_prompt: depth 70
once_bmc_deep: mode bmc
once_bmc_deep: depth 37
once_reach: mode cover
once_reach: depth 31
once_prompt_bmc: mode bmc
once_prompt_bmc: depth 37
once_prompt_reach: mode cover
once_prompt_reach: depth 37

[engines]
once_bmc: smtbmc bitwuzla
wait_bmc: smtbmc bitwuzla
once_cover: smtbmc yices
wait_cover: smtbmc yices
once_deep: smtbmc yices
once_deep_prompt: smtbmc yices
once_bmc_deep: smtbmc bitwuzla
once_reach: smtbmc yices
once_prompt_bmc: smtbmc bitwuzla
once_prompt_reach: smtbmc yices

[script]
once: read_slang -DSYNTHESIS -DFORMAL -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
twin: read_slang -DSYNTHESIS -DFORMAL -DTPZ_TWIN -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
prompt: read_slang -DSYNTHESIS -DFORMAL -DTPZ_DEEP -DTPZ_PROMPT -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
deep: read_slang -DSYNTHESIS -DFORMAL -DTPZ_DEEP -I . --top tpz_pass_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_pass_pkg.sv tpz_fifo.sv tpz_pass_clear.sv tpz_pass_slots.sv tpz_pass_bitmap.sv tpz_pass_render.sv tpz_pass_free.sv tpz_pass_ctx.sv tpz_pass_first.sv tpz_pass_seq.sv tpz_pass_formal.sv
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
