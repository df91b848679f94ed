#!/usr/bin/env bash
# =============================================================================
# pnr.sh : gatesyn and laypnr run of one unit
# =============================================================================
# usage: tools/pnr.sh UNIT OUTDIR
#   PNR_FILELIST  file list of the build, rtl/tpz_base.f if unset
#   PNR_CORES     threads of each tool, 3 if unset
#   PNR_TIMEOUT   wall-clock limit of the layout in seconds, 7200 if unset
#   PNR_PARAMS    parameters of the unit's top, NAME=VALUE separated by
#                 spaces, for a unit laid out at reduced size; eqcheck.sh
#                 takes the same
set -euo pipefail
unit=$1
out=$2
root=${TPZ_ROOT:?TPZ_ROOT must point to the project}
flow=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}
filelist=${PNR_FILELIST:-$root/rtl/tpz_base.f}
cores=${PNR_CORES:-3}
limit=${PNR_TIMEOUT:-7200}
param_args=()
for param in ${PNR_PARAMS:-}; do
  [[ $param == *=* ]] || { echo "pnr: parameter $param is not NAME=VALUE" >&2; exit 1; }
  param_args+=(-G "$param")
done

[[ -f $flow/Makefile ]] || { echo "pnr: no flow scripts at $flow (set FLOW_HOME)" >&2; exit 1; }
for tool in gatesyn laypnr; do
  command -v "$tool" >/dev/null || { echo "pnr: missing tool $tool" >&2; exit 1; }
done

# Slow-corner libraries, standard cells first for the time unit
lib_dir=$flow/platforms/asap7/lib/NLDM
lib_args=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  lib_args+=(--lib "$lib_dir/asap7sc7p5t_$group")
done
for lib in "$lib_dir"/fakeregfile_*.lib "$lib_dir"/fakeram7_*.lib; do
  lib_args+=(--lib "$lib")
done

# Units synthesized without the guards that keep unknown values as the RTL
# shows them. The list writer's guarded rewrites are ones that gatesyn's own
# self-check could only simulate, and its routed netlist with them gave
# eqcheck no answer within an hour. The netlist is only laid out and proved
# in two states, never simulated from unknown values.
unit_args=()
case $unit in
  tpz_list_writer) unit_args+=(--unknowns ignore) ;;
esac

mkdir -p "$out/synth"
out=$(cd "$out" && pwd)
rm -rf "$out/synth/stages" "$out/flow"

# Synthesis of the unit alone, with the stages that guide the equivalence check
start=$(date +%s)
gatesyn --run-record "$out/synth/run.json" \
  --top "$unit" "${lib_args[@]}" --threads "$cores" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$root/syn/constraints.sdc" --same-polarity \
  --stages "$out/synth/stages" -D TPZ_MACROS "${param_args[@]}" "${unit_args[@]}" \
  -o "$out/synth/$unit.v" -f "$filelist" > "$out/synth/synth.log" 2>&1 || {
    tail -20 "$out/synth/synth.log" >&2
    echo "pnr: synthesis of $unit failed" >&2
    exit 1
  }
echo "pnr: $unit synthesized in $(( $(date +%s) - start )) s${PNR_PARAMS:+ with $PNR_PARAMS}"

# Stock flow on the layout tool, from the netlist to the final report
start=$(date +%s)
status=0
timeout "$limit" make -f "$flow/Makefile" \
  DESIGN_CONFIG="$root/syn/pnr/config.mk" \
  FLOW_HOME="$flow" WORK_HOME="$out/flow" \
  PNR_UNIT="$unit" PNR_NETLIST="$out/synth/$unit.v" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
  finish > "$out/layout.log" 2>&1 || status=$?
echo "pnr: $unit layout ran $(( $(date +%s) - start )) s with status $status${PNR_PARAMS:+ ($PNR_PARAMS)}" \
  | tee "$out/time.rpt"
if (( status != 0 )); then
  tail -30 "$out/layout.log" >&2
  exit 1
fi
