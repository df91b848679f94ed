#!/usr/bin/env bash
# =============================================================================
# eqcheck.sh : eqcheck proof of a routed unit against its RTL
# =============================================================================
# usage: tools/eqcheck.sh UNIT OUTDIR
#   OUTDIR is the folder of tools/pnr.sh for the unit. Only exit 0 of the
#   checker is a proof; no answer (2) and every other code fail.
#   PNR_FILELIST  file list of the build, rtl/tpz_base.f if unset
#   PNR_CORES     threads, 3 if unset
#   EQ_WALL       wall-clock budget in seconds, 3600 if unset
#   PNR_PARAMS    parameters of the unit's top as given to tools/pnr.sh, so
#                 that the reference has the sizes of the routed netlist
set -euo pipefail
unit=$1
out=$(cd "$2" && pwd)
root=${TPZ_ROOT:?TPZ_ROOT must point to the project}
flow=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}
filelist=${PNR_FILELIST:-$root/rtl/tpz_base.f}
cores=${PNR_CORES:-3}
wall=${EQ_WALL:-3600}
param_args=()
for param in ${PNR_PARAMS:-}; do
  [[ $param == *=* ]] || { echo "eqcheck: parameter $param is not NAME=VALUE" >&2; exit 1; }
  param_args+=(-G "$param")
done

for tool in gatesyn eqcheck; do
  command -v "$tool" >/dev/null || { echo "eqcheck: missing tool $tool" >&2; exit 1; }
done
routed=$out/flow/results/asap7/$unit/base/6_final.v
[[ -f $routed ]] || { echo "eqcheck: no routed netlist $routed" >&2; exit 1; }
[[ -d $out/synth/stages ]] || { echo "eqcheck: no synthesis stages in $out/synth" >&2; exit 1; }

# Slow-corner libraries, as in synthesis
lib_dir=$flow/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=("$lib_dir"/fakeregfile_*.lib "$lib_dir"/fakeram7_*.lib)
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# The checker runs in its own folder with every input one folder below it,
# as real files, because it refuses links and inputs beside its job
work=$out/eq
rm -rf "$work"
mkdir -p "$work/in"
cp "$routed" "$work/in/routed.v"
cp -r "$out/synth/stages" "$work/in/stages"

# Reference of the RTL
gatesyn ref --top "$unit" "${lib_args[@]}" -D TPZ_MACROS "${param_args[@]}" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" -f "$filelist" \
  > "$work/ref.log" 2>&1 || {
    tail -20 "$work/ref.log" >&2
    echo "eqcheck: reference of $unit failed" >&2
    exit 1
  }

# Undriven and unknown values of the RTL may take any value in the netlist,
# and the job says so when it needs that
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

quoted_libs=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $cores
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
elapsed=$(( $(date +%s) - start ))
echo "eqcheck: $unit status $status in $elapsed s (golden_x $golden_x)${PNR_PARAMS:+ ($PNR_PARAMS)}" \
  | tee "$work/result.rpt"
tail -5 "$work/run.log"
case $status in
  0) exit 0 ;;
  1) echo "eqcheck: $unit routed netlist differs from the RTL" >&2 ;;
  2) echo "eqcheck: $unit no answer, which is a failure" >&2 ;;
  *) echo "eqcheck: $unit check could not run" >&2 ;;
esac
exit 1
