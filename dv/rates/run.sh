#!/usr/bin/env bash
# =============================================================================
# run.sh : run the rate scenes and print each rate
# =============================================================================
# usage: dv/rates/run.sh [--sim event|verilator] [--build base|wide] [SCENE ...]
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)

sim=event
builds=(base wide)
scenes=()
while [ $# -gt 0 ]; do
  case $1 in
    --sim) sim=$2; shift 2 ;;
    --build) builds=("$2"); shift 2 ;;
    -*) echo "rates: unknown option $1" >&2; exit 2 ;;
    *) scenes+=("$1"); shift ;;
  esac
done
if [ ${#scenes[@]} -eq 0 ]; then
  scenes=(rate_backend rate_backend_lat100 rate_bin_mesh rate_bin_overdraw rate_bin_abab
    rate_bin_abcabc rate_bin_scattered)
fi

logs=$root/build/rates
mkdir -p "$logs"
runs=()
for build in "${builds[@]}"; do
  for scene in "${scenes[@]}"; do
    echo "rates: $scene $build"
    bash "$root/dv/run_scene.sh" --sim "$sim" --build "$build" "$scene" > "$logs/$scene.$build.log" 2>&1
    runs+=("$scene:$build")
  done
done

python3 "$root/dv/rates/rates.py" --root "$root" --logs "$logs" "${runs[@]}"
