#!/usr/bin/env bash
# =============================================================================
# sim.sh : proof properties as concurrent SVA in the unit testbenches
# =============================================================================
# usage: formal/sim.sh [UNIT:BUILD ...]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export TPZ_ROOT=$root
out=$root/build/formal/sim
jobs=${JOBS:-3}
seed=${SEED:-1}

# Unit testbench, property folder and the checker whose count must be nonzero
declare -A proof=([heap]=heap [order]=order [pass_seq]=pass)
declare -A checker=([heap]=tpz_heap_fprops [order]=tpz_order_sva [pass_seq]=tpz_pass_seq_sva)

runs=(heap:base heap:wide order:base order:wide pass_seq:base pass_seq:wide)
if [ $# -gt 0 ]; then
  runs=("$@")
fi

# -----------------------------------------------------------------------------
# One run: the unit's own file list with the property files added
# -----------------------------------------------------------------------------
run_one() {
  local unit=${1%%:*} build=${1#*:}
  local dir=$out/${unit}_$build
  rm -rf "$dir"
  mkdir -p "$dir"
  {
    echo "+incdir+$root/rtl/common"
    echo "+incdir+$root/dv/common"
    echo "$root/rtl/pkg/tpz_cfg_${build}_pkg.sv"
    sed "s|\${TPZ_ROOT}|$root|g" "$root/dv/unit/$unit/files.f" "$root/formal/${proof[$unit]}/sim.f"
  } > "$dir/files.f"
  local start=$(date +%s)
  (cd "$dir" && "$root/tools/sim.sh" "$dir/files.f" "tb_$unit" "$seed") > "$dir/sim.log" 2>&1
  echo $? > "$dir/rc"
  echo $(($(date +%s) - start)) > "$dir/time"
}

mkdir -p "$out"
for entry in "${runs[@]}"; do
  while (( $(jobs -rp | wc -l) >= jobs )); do
    wait -n
  done
  run_one "$entry" &
done
wait

# -----------------------------------------------------------------------------
# One line per run
# -----------------------------------------------------------------------------
# A run passes when the simulator exits cleanly, which it does not after an
# error or a failed assertion, no checker instance printed a message, and the
# checker saw at least one event of every kind that it counts or reaches.
failed=0
printf '%-16s %-6s %-44s %s\n' run result checks seconds
for entry in "${runs[@]}"; do
  unit=${entry%%:*}
  build=${entry#*:}
  dir=$out/${unit}_$build
  log=$dir/sim.log
  rc=$(cat "$dir/rc" 2>/dev/null || echo none)
  secs=$(cat "$dir/time" 2>/dev/null || echo -)
  line=$(grep -m1 "^${checker[$unit]}: checked" "$log" 2>/dev/null)
  checks=${line#*checked }
  result=PASS
  if [ "$rc" != 0 ]; then
    result=FAIL
  elif grep -q -E 'u_fprops|u_order_sva|u_pass_seq_sva' "$log"; then
    result=FAIL
  elif [ -z "$line" ] || grep -q -w 0 <<< "$checks"; then
    result=NOCHECK
  elif grep -q -E "^${checker[$unit]}: reached 0 " "$log"; then
    result=NOCHECK
  fi
  [ "$result" = PASS ] || failed=1
  printf '%-16s %-6s %-44s %s\n' "$unit:$build" "$result" "${checks:--}" "$secs"
  grep -h "^${checker[$unit]}: reached" "$log" | sed 's/^/    /'
  if [ "$result" != PASS ]; then
    grep -E -A1 'u_fprops|u_order_sva|u_pass_seq_sva|FAILED' "$log" | head -6 | sed 's/^/    /'
  fi
done

exit $failed
