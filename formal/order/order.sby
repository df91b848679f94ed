# =============================================================================
# order.sby : ordering buffer retire order, 4 tags and 2 positions
# =============================================================================
[tasks]
bmc: default
cover: default
# Unbounded, by induction over the invariants of the harness
prove

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I . --top tpz_order_formal tpz_cfg_base_pkg.sv tpz_pkg.sv tpz_fifo.sv tpz_ram_1r1w.sv tpz_order_pkg.sv tpz_order_pick.sv tpz_order_retire.sv tpz_order.sv tpz_order_formal.sv
prep -top tpz_order_formal
# Bit-level cells, so colour and plane storage outside the properties is dropped
flatten
memory_map
opt -full
techmap
opt_clean -purge

[files]
$TPZ_ROOT/rtl/common/tpz_assert.svh
$TPZ_ROOT/rtl/pkg/tpz_cfg_base_pkg.sv
$TPZ_ROOT/rtl/pkg/tpz_pkg.sv
$TPZ_ROOT/rtl/common/tpz_fifo.sv
$TPZ_ROOT/rtl/common/tpz_ram_1r1w.sv
$TPZ_ROOT/rtl/render/tpz_order_pkg.sv
$TPZ_ROOT/rtl/render/tpz_order_pick.sv
$TPZ_ROOT/rtl/render/tpz_order_retire.sv
$TPZ_ROOT/rtl/render/tpz_order.sv
$TPZ_ROOT/formal/order/tpz_order_formal.sv
