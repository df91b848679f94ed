#!/usr/bin/env bash
# =============================================================================
# m41_equiv.sh : equivalence proof of mutant M41 on a reduced tail store
# =============================================================================
# Run from the repository root. The store is built at STORE_LINES=64, and
# each copy's writes are masked with its own wr_room_o, the environment that
# the store's a_store_room assertion states.
# Out-of-range reads become a free value in every clock (setundef -anyseq).
set -euo pipefail
root=$(pwd)
out=$root/build/m41_equiv
mkdir -p "$out"
cd "$out"
old='for (int slot = LW_WB_DEPTH - 1; slot >= 0; slot--) begin'
new='for (int slot = LW_WB_DEPTH + 1; slot >= 0; slot--) begin'
cp "$root/rtl/bin/tpz_lw_store.sv" gold.sv
# Mutate the first search loop only, as the mutant table does
OLD=$old NEW=$new python3 - "$root/rtl/bin/tpz_lw_store.sv" > gate.sv <<'PY'
import os, sys
text = open(sys.argv[1]).read()
assert os.environ["OLD"] in text
text = text.replace(os.environ["OLD"], os.environ["NEW"], 1)
print(text.replace("module tpz_lw_store", "module tpz_lw_store_mutant", 1), end="")
PY
cat > wrap.sv <<'SV'
module store_top
  import tpz_pkg::*;
  import tpz_lw_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           rd_en_i,
    input  logic           rd_want_i,
    input  logic           rd_walk_i,
    input  logic [5:0]     rd_walk_line_i,
    input  logic [5:0]     rd_queue_line_i,
    input  logic           rd_head_i,
    input  logic [5:0]     rd_line_i,
    output lw_line_t       rd_data_o,
    input  logic [5:0]     wr_line_i,
    input  logic           wr_next_load_i,
    input  logic [5:0]     wr_next_line_i,
    output logic           wr_room_o,
    input  logic           wr_en_i,
    input  logic           wr_held_i,
    input  logic           wr_first_i,
    input  lw_line_t       wr_data_i,
    output logic           empty_o
);
`ifdef MUTANT
  tpz_lw_store_mutant #(.STORE_LINES(64)) u (
`else
  tpz_lw_store #(.STORE_LINES(64)) u (
`endif
      .clk_i, .rst_ni, .rd_en_i, .rd_want_i, .rd_walk_i, .rd_walk_line_i, .rd_queue_line_i,
      .rd_head_i, .rd_line_i, .rd_data_o, .wr_line_i, .wr_next_load_i, .wr_next_line_i,
      .wr_room_o, .wr_en_i(wr_en_i && wr_room_o), .wr_held_i, .wr_first_i, .wr_data_i, .empty_o);
endmodule
SV
# The slot numbers are intermediate values that differ when unused
printf 'u.rd_slot\nu.wr_slot\nu.free_slot\n' > blacklist.txt
files="$root/rtl/pkg/tpz_cfg_base_pkg.sv $root/rtl/pkg/tpz_pkg.sv $root/rtl/pkg/tpz_bin_pkg.sv"
files="$files $root/rtl/bin/tpz_lw_pkg.sv $root/rtl/common/tpz_ram_1rw.sv gold.sv gate.sv wrap.sv"
prep="hierarchy -top store_top; proc; flatten; memory -nomap; memory_map; opt_clean; setundef -anyseq"
cat > equiv.ys <<YS
plugin -i slang
read_slang -DSYNTHESIS -I $root/rtl/common --top store_top $files
$prep
rename store_top gold
design -stash gold
read_slang -DSYNTHESIS -I $root/rtl/common --top store_top -DMUTANT $files
$prep
rename store_top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple
equiv_induct -seq 1
equiv_status -assert
YS
timeout 900 yosys -q -l equiv.log equiv.ys
grep -A2 "Executing EQUIV_STATUS" equiv.log | tail -2
