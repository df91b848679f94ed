#!/usr/bin/env bash
# =============================================================================
# run.sh : run every proof task, then the properties in simulation
# =============================================================================
# usage: formal/run.sh [PROOF:TASK ...]
# LIMIT sets the wall-clock limit of one task in seconds, JOBS the number of
# tasks run at once (all by default), SIM=0 skips the simulation runs.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export TPZ_ROOT=$root
out=$root/build/formal
limit=${LIMIT:-1800}

# Proof tasks, as sby file and task name
tasks=(
  heap:prove
  heap:cover
  heap:prove_spill
  heap:cover_spill
  order:prove
  order:cover
  pass:once_bmc
  pass:once_cover
  pass:wait_bmc
  pass:wait_cover
  pass:short_bmc
  pass:short_cover
  pass:wait_short_bmc
  pass:wait_short_cover
)
sim=${SIM:-1}
if [ $# -gt 0 ]; then
  tasks=("$@")
  sim=${SIM:-0}
fi
jobs=${JOBS:-${#tasks[@]}}

for tool in sby yosys timeout /usr/bin/time; do
  command -v $tool >/dev/null || { echo "formal: $tool not found"; exit 1; }
done
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Launch the tasks, JOBS at a time, each under the time limit
# -----------------------------------------------------------------------------
# A task that runs out of time is killed and counts as failed. The limit
# runs from the task's own start.
for entry in "${tasks[@]}"; do
  while (( $(jobs -rp | wc -l) >= jobs )); do
    wait -n
  done
  proof=${entry%%:*}
  task=${entry#*:}
  name=${proof}_$task
  rm -rf "$out/$name" "$out/$name".{log,rc,time}
  (
    cd "$root"
    /usr/bin/time -f '%e %U %S' -o "$out/$name.time" \
      timeout --kill-after=10 "$limit" sby -f -d "$out/$name" "formal/$proof/$proof.sby" "$task" \
      > "$out/$name.log" 2>&1
    echo $? > "$out/$name.rc"
  ) &
done
wait

# -----------------------------------------------------------------------------
# One line per task
# -----------------------------------------------------------------------------
# Wall and processor seconds are both given, because on a shared machine the
# wall time says little about the time on 8 free cores.
failed=0
printf '%-20s %-8s %-6s %-22s %6s %6s\n' task result mode depth wall cpu
for entry in "${tasks[@]}"; do
  proof=${entry%%:*}
  task=${entry#*:}
  name=${proof}_$task
  dir=$out/$name
  log=$out/$name.log
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo none)
  read -r wall user system < <(tail -1 "$out/$name.time" 2>/dev/null) || true
  cpu=$(awk -v u="${user:-0}" -v s="${system:-0}" 'BEGIN { printf "%d", u + s }')
  wall=${wall%.*}

  # The solvers of a killed task are not counted, so its processor time is
  # not known
  result=UNKNOWN
  if [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
    result=TIMEOUT
    cpu=-
  elif [ -f "$dir/status" ]; then
    result=$(awk '{print $1; exit}' "$dir/status")
  fi
  mode=$(awk '/^mode /{print $2; exit}' "$dir/config.sby" 2>/dev/null)
  depth=$(awk '/^depth /{print $2; exit}' "$dir/config.sby" 2>/dev/null)
  case $mode in
    bmc)
      detail="bounded, $depth steps"
      ;;
    cover)
      reached=$(grep -E 'Reached cover statement in step' "$log" | sed -E 's/.* at //' | sort -u \
        | wc -l)
      detail="$reached covers by $depth"
      ;;
    prove)
      if grep -q 'successful proof by k-induction' "$log"; then
        detail="unbounded, induction $depth"
      else
        detail="unbounded"
      fi
      ;;
    *)
      detail="-"
      ;;
  esac
  [ "$result" = PASS ] && [ "$rc" = 0 ] || failed=1
  printf '%-20s %-8s %-6s %-22s %6s %6s\n' "$proof:$task" "$result" "${mode:--}" "$detail" \
    "${wall:--}" "$cpu"
  # The step in which each cover statement was first reached, by source line
  if [ "$mode" = cover ]; then
    grep -E 'Reached cover statement in step' "$log" \
      | sed -E 's/.*in step ([0-9]+) at [^:]*: ([^:]*):([0-9]+)\..*/    step \1: \2 line \3/' \
      | sort -u
  fi
  if [ "$result" != PASS ]; then
    grep -E 'failed assertion|Assert failed|unreached cover|ERROR|error:' "$log" | head -5 \
      | sed 's/^/    /'
  fi
done

# -----------------------------------------------------------------------------
# The same properties as concurrent SVA in the unit testbenches
# -----------------------------------------------------------------------------
if [ "$sim" != 0 ]; then
  echo
  bash "$root/formal/sim.sh" || failed=1
fi

exit $failed
