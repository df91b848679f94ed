#!/usr/bin/env bash
# =============================================================================
# gatesim.sh : Poppy runs of a synthesized build
# =============================================================================
# usage: tools/gatesim.sh BUILD NETLIST OUTDIR [SCENE]
#   Runs the reset check from unknown state, then SCENE (frame_1x1 if unset)
#   against the reference model, on the netlist of BUILD (base or wide).
#   Cells use the kit's models with no timing.
#   GATESIM_TIMEOUT  wall-clock limit of each run in seconds, 3600 if unset
set -uo pipefail
build=$1
netlist=$(realpath "$2")
mkdir -p "$3"
out=$(cd "$3" && pwd)
scene=${4:-frame_1x1}
root=${TPZ_ROOT:?TPZ_ROOT must point to the project}
flow=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}
limit=${GATESIM_TIMEOUT:-3600}
cells=$flow/platforms/asap7/verilog/stdcell

case $build in
  base) defines=() ;;
  wide) defines=(+define+TPZ_WIDE) ;;
  *) echo "gatesim: build must be base or wide" >&2; exit 1 ;;
esac
command -v poppy >/dev/null || { echo "gatesim: missing tool poppy" >&2; exit 1; }
[[ -f $netlist ]] || { echo "gatesim: no netlist $netlist" >&2; exit 1; }
ls "$cells"/*RVT*.v >/dev/null 2>&1 || { echo "gatesim: no cell models in $cells" >&2; exit 1; }

# Packages of the design, cell and macro models, then the netlist
list=$out/files.f
{
  printf '%s\n' "${defines[@]}"
  echo "+incdir+$root/rtl/common"
  echo "$root/rtl/pkg/tpz_cfg_${build}_pkg.sv"
  sed -n 's|^\${TPZ_ROOT}\(.*_pkg\.sv\)$|'"$root"'\1|p' "$root/rtl/tpz_common.f"
  ls "$cells"/*RVT*.v "$cells/empty.v"
  sed -n 's|^\${TPZ_ROOT}\(.*\.v\)$|'"$root"'\1|p' "$root/syn/macros.f"
  echo "$netlist"
} > "$list"

status=0

# Reset from unknown state
start=$(date +%s)
mkdir -p "$out/reset"
(cd "$out/reset" && timeout "$limit" poppy sim -nospecify -f "$list" \
  "$root/dv/tb/tb_gate_reset.sv" --top tb_gate_reset --seed 1) > "$out/reset/sim.log" 2>&1
code=$?
echo "gatesim: reset check exit $code in $(( $(date +%s) - start )) s" | tee "$out/reset/time.rpt"
if (( code == 0 )) && grep -q '^tb_gate_reset: PASS' "$out/reset/sim.log"; then
  echo "gatesim: reset check PASS"
else
  grep -E 'ERROR|Error|tb_gate_reset' "$out/reset/sim.log" | head -10
  echo "gatesim: reset check FAIL"
  status=1
fi

# One top-level scene against the reference model
work=$out/scene/$scene
rm -rf "$work"
mkdir -p "$work"
python3 "$root/dv/model/gen_scene.py" "$root/dv/tests/cases/$scene.json" --build "$build" \
  --out "$work" > "$work/gen.log" 2>&1 || { echo "gatesim: scene generator failed"; exit 1; }
mapfile -t plusargs < <(grep -v '^[[:space:]]*\(#\|$\)' "$work/plusargs.txt" | tr -d '\r')
seed=$(printf '%s\n' "${plusargs[@]}" | sed -n 's/^+SEED=//p' | head -1)
{
  cat "$list"
  sed "s|\${TPZ_ROOT}|$root|g" "$root/dv/tb/tb_files.f"
  echo "$root/dv/tb/tb_top.sv"
} > "$out/scene.f"
start=$(date +%s)
(cd "$work" && timeout "$limit" poppy sim -nospecify -f "$out/scene.f" --top tb_top \
  --seed "${seed:-1}" +SCENE_DIR="$work" "${plusargs[@]}") > "$work/sim.log" 2>&1
code=$?
echo "gatesim: scene $scene exit $code in $(( $(date +%s) - start )) s" | tee "$work/time.rpt"
if (( code == 0 )) && [[ $(head -1 "$work/tb_status.txt" 2>/dev/null) == PASS ]] &&
   python3 "$root/dv/model/check_scene.py" "$work" >> "$work/sim.log" 2>&1; then
  echo "gatesim: scene $scene PASS"
else
  grep -E 'ERROR|Error|tb_top:' "$work/sim.log" | head -10
  echo "gatesim: scene $scene FAIL"
  status=1
fi
exit $status
