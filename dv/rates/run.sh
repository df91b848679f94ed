#!/usr/bin/env bash
# =============================================================================
# run.sh : run the rate scenes and print each rate
# =============================================================================
# usage: dv/rates/run.sh [--sim event|verilator] [--build base|wide] [SCENE ...]
#        dv/rates/run.sh --flush [--build base|wide] [SCENE ...]
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)

sim=event
builds=(base wide)
scenes=()
flush=0
while [ $# -gt 0 ]; do
  case $1 in
    --sim) sim=$2; shift 2 ;;
    --flush) flush=1; shift ;;
    --build) builds=("$2"); shift 2 ;;
    -*) echo "rates: unknown option $1" >&2; exit 2 ;;
    *) scenes+=("$1"); shift ;;
  esac
done
logs=$root/build/rates
mkdir -p "$logs"

# -----------------------------------------------------------------------------
# Flush start
# -----------------------------------------------------------------------------
# The flush monitor is bound into the core, so these scenes are built from
# the testbench list plus the monitor. The image check is the scene's own.
expand_list() {
  local line
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line//\$\{TPZ_ROOT\}/$root}
    case $line in
      "-f "*) expand_list "${line#-f }" ;;
      ""|"#"*|"//"*) ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

flush_scene() {
  local scene=$1 build=$2 out list code plusargs=()
  out=$root/build/scenes/$scene/$build-flush
  list=$root/build/tb/$build-flush/files.f
  rm -rf "$out"
  mkdir -p "$out" "$(dirname "$list")"
  python3 "$root/dv/model/gen_scene.py" "$root/dv/tests/cases/$scene.json" --build "$build" \
    --out "$out" > "$out/gen.log" 2>&1 || { echo "flush: $scene $build: FAIL scene generator"; return 1; }
  mapfile -t plusargs < <(grep -v '^[[:space:]]*\(#\|$\)' "$out/plusargs.txt" | tr -d '\r')
  expand_list "$root/dv/tb/tb_$build.f" > "$list"
  echo "$root/dv/rates/tpz_flush_monitor.sv" >> "$list"
  (cd "$out" && TPZ_ROOT=$root "$root/tools/sim.sh" "$list" tb_top 1 +SCENE_DIR="$out" +SEED=1 \
    "${plusargs[@]}") > "$out/sim.log" 2>&1
  code=$?
  if [ "$(head -1 "$out/tb_status.txt" 2>/dev/null)" != PASS ] || [ $code -ne 0 ]; then
    echo "flush: $scene $build: FAIL testbench (exit $code, see ${out#$root/}/sim.log)"
    return 1
  fi
  # An assertion failure is reported on the log only, so it fails the scene here
  if grep -q "^ERROR" "$out/sim.log"; then
    echo "flush: $scene $build: FAIL assertion (see ${out#$root/}/sim.log)"
    return 1
  fi
  python3 "$root/dv/model/check_scene.py" "$out" > "$out/check.log" 2>&1 ||
    { echo "flush: $scene $build: FAIL memory image"; return 1; }
  echo "flush: $scene $build: PASS"
}

# Flush scenes run with the event simulator, in each build asked for
flush_runs() {
  local runs=() scene build
  for build in "${builds[@]}"; do
    for scene in "$@"; do
      echo "rates: flush $scene $build"
      flush_scene "$scene" "$build" > "$logs/$scene.$build.flush.log" 2>&1
      runs+=("$scene:$build")
    done
  done
  python3 "$root/dv/rates/rates.py" --root "$root" --logs "$logs" --flush \
    --known "$root/dv/rates/flush_known.txt" "${runs[@]}"
}

flush_scenes=(flush_start flush_first_tile overflow_heap_half flush_start_bottom_row
  overflow_wide_triangle flush_start_standby_reload flush_start_drain flush_start_evicted
  flush_start_store_at_fence flush_start_standby_resident flush_start_oldest_evicted
  flush_start_oldest_above flush_tiles_256 flush_tiles_4096 flush_tiles_8160 flush_tiles_10240 flush_tiles_1080p)
if [ $flush = 1 ]; then
  [ ${#scenes[@]} -gt 0 ] || scenes=("${flush_scenes[@]}")
  flush_runs "${scenes[@]}"
  exit
fi
all=0
[ ${#scenes[@]} -gt 0 ] || all=1

if [ ${#scenes[@]} -eq 0 ]; then
  scenes=(rate_backend rate_backend_lat100 rate_bin_mesh rate_bin_overdraw rate_bin_abab
    rate_bin_abcabc rate_bin_scattered rate_bin_scattered_2040 rate_bin_scattered_4080
    rate_bin_scattered_5120 rate_bin_scattered_8160 rate_bin_scattered_10240 rate_bin_random_10240
    rate_bin_one_bank rate_bin_passes
    rate_one_quad rate_eight_pixel
    rate_shape_base_32x16 rate_shape_base_16x16 rate_shape_base_16x8
    rate_shape_wide_32x16 rate_shape_wide_16x16 rate_shape_wide_16x8 rate_shape_wide_8x8)
fi

runs=()
for build in "${builds[@]}"; do
  for scene in "${scenes[@]}"; do
    # A tile-shape scene runs only in the build whose bank selects its shape
    case $scene in
      rate_shape_base_*) [ "$build" = base ] || continue ;;
      rate_shape_wide_*) [ "$build" = wide ] || continue ;;
    esac
    echo "rates: $scene $build"
    bash "$root/dv/run_scene.sh" --sim "$sim" --build "$build" "$scene" > "$logs/$scene.$build.log" 2>&1
    runs+=("$scene:$build")
  done
done

python3 "$root/dv/rates/rates.py" --root "$root" --logs "$logs" "${runs[@]}"
status=$?
if [ $all = 1 ]; then
  flush_runs "${flush_scenes[@]}" || status=1
fi
exit $status
