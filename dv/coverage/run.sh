#!/usr/bin/env bash
# =============================================================================
# run.sh : line, branch and cover point coverage, Base build
# =============================================================================
# usage: dv/coverage/run.sh [--strict] [--list FILE]
# Exit 0 when every build, test, merge and figure succeeded, 1 when one did
# not, and 3 under --strict when a figure falls short of its target.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
export TPZ_ROOT=$root
here=$root/dv/coverage
out=$root/build/coverage
list=$here/tests.list
strict=0
jobs=${JOBS:-$(nproc)}
target=90
while [ $# -gt 0 ]; do
  case $1 in
    --strict) strict=1; shift ;;
    --list) list=$2; shift 2 ;;
    *) echo "coverage: unknown option $1" >&2; exit 2 ;;
  esac
done
mkdir -p "$out"
start=$(date +%s)

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique --coverage-line --coverage-user)

# -----------------------------------------------------------------------------
# File lists and builds
# -----------------------------------------------------------------------------
# Flatten a file list, expanding TPZ_ROOT and nested -f lists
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

# Replace FILE with FILE.new only when they differ, to keep its build current
update() {
  if cmp -s "$1.new" "$1"; then rm -f "$1.new"; else mv "$1.new" "$1"; fi
}

# Content hash of a flattened list, its sources, headers and the flags
fingerprint() {
  local line
  {
    echo "${vflags[*]}"
    cat "$1"
    while IFS= read -r line; do
      case $line in
        +incdir+*) ls "${line#+incdir+}"/*.svh 2>/dev/null ;;
        +*) ;;
        *) echo "$line" ;;
      esac
    done < "$1" | xargs md5sum
  } | md5sum
}

# build DIR TOP THREADS: compile DIR/files.f into DIR/obj/VTOP unless current
build() {
  local dir=$1 top=$2 threads=$3 stamp
  stamp=$(fingerprint "$dir/files.f")
  if [ -x "$dir/obj/V$top" ] && [ "$(cat "$dir/stamp" 2>/dev/null)" = "$stamp" ]; then
    return 0
  fi
  rm -rf "$dir/obj" "$dir/stamp"
  if ! verilator "${vflags[@]}" -j "$threads" -f "$dir/files.f" --top-module "$top" \
      -Mdir "$dir/obj" > "$dir/build.log" 2>&1; then
    return 1
  fi
  echo "$stamp" > "$dir/stamp"
}

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A test marked known is on the known-issues list. It runs, and when it fails
# its data is left out of the merge and the run still succeeds.
units=()
scenes=()
tests=()
known=()
while read -r kind name rest; do
  if [ "$kind" = known ]; then
    read -r kind name rest <<< "$name $rest"
    known+=("$kind-$name")
  fi
  case $kind in
    unit)  units+=("$name|$rest"); tests+=("unit-$name") ;;
    scene) scenes+=("$name"); tests+=("scene-$name") ;;
    "") ;;
    *) echo "coverage: bad line in ${list#$root/}: $kind $name $rest"; exit 1 ;;
  esac
done < <(sed 's/#.*//' "$list")
if [ ${#units[@]} -eq 0 ] || [ ${#scenes[@]} -eq 0 ]; then
  echo "coverage: no units or no scenes in ${list#$root/}"
  exit 1
fi

rm -rf "$out/dat" "$out/results" "$out/times.txt"
mkdir -p "$out/dat" "$out/results"

# run_unit NAME SEED [+args]: build and run one unit testbench
run_unit() {
  local name=$1 seed=$2 dir=$out/unit/$1
  shift 2
  mkdir -p "$dir"
  {
    echo "+incdir+$root/rtl/common"
    echo "+incdir+$root/dv/common"
    echo "$root/rtl/pkg/tpz_cfg_base_pkg.sv"
    sed "s|\${TPZ_ROOT}|$root|g" "$root/dv/unit/$name/files.f"
  } > "$dir/files.f.new"
  update "$dir/files.f"
  rm -f "$dir/coverage.dat"
  local begin=$(date +%s)
  if ! build "$dir" "tb_$name" 2; then
    echo "fail build, see ${dir#$root/}/build.log" > "$out/results/unit-$name"
    return
  fi
  (cd "$dir" && "./obj/Vtb_$name" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$dir/coverage.dat" "$@") > "$dir/sim.log" 2>&1
  local code=$?
  echo "unit-$name $(( $(date +%s) - begin )) s" >> "$out/times.txt"
  if [ $code -ne 0 ]; then
    echo "fail simulation (exit $code), see ${dir#$root/}/sim.log" > "$out/results/unit-$name"
  elif [ ! -s "$dir/coverage.dat" ]; then
    echo "fail no coverage data" > "$out/results/unit-$name"
  else
    cp "$dir/coverage.dat" "$out/dat/unit-$name.dat"
    echo pass > "$out/results/unit-$name"
  fi
}

# run_scene NAME: generate one scene, run it on the testbench, check the images
run_scene() {
  local name=$1 dir=$out/scenes/$1 seed code begin
  local -a plusargs
  begin=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! python3 "$root/dv/model/gen_scene.py" "$root/dv/tests/cases/$name.json" \
      --build base --out "$dir" > "$dir/gen.log" 2>&1; then
    echo "fail scene generator, see ${dir#$root/}/gen.log" > "$out/results/scene-$name"
    return
  fi
  mapfile -t plusargs < <(grep -v '^[[:space:]]*\(#\|$\)' "$dir/plusargs.txt" | tr -d '\r')
  seed=$(printf '%s\n' "${plusargs[@]}" | sed -n 's/^+SEED=//p' | head -1)
  seed=${seed:-1}
  (cd "$dir" && "$out/tb/obj/Vtb_top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+error+limit+100 +verilator+coverage+file+"$dir/coverage.dat" \
    +SCENE_DIR="$dir" +SEED="$seed" "${plusargs[@]}") > "$dir/sim.log" 2>&1
  code=$?
  echo "scene-$name $(( $(date +%s) - begin )) s" >> "$out/times.txt"
  if [ $code -ne 0 ] || [ "$(head -1 "$dir/tb_status.txt" 2>/dev/null)" != PASS ]; then
    echo "fail simulation (exit $code), see ${dir#$root/}/sim.log" > "$out/results/scene-$name"
  elif ! python3 "$root/dv/model/check_scene.py" "$dir" > "$dir/check.log" 2>&1; then
    echo "fail memory image, see ${dir#$root/}/check.log" > "$out/results/scene-$name"
  elif [ ! -s "$dir/coverage.dat" ]; then
    echo "fail no coverage data" > "$out/results/scene-$name"
  else
    cp "$dir/coverage.dat" "$out/dat/scene-$name.dat"
    echo pass > "$out/results/scene-$name"
  fi
}

# Wait until fewer than LIMIT background jobs run
throttle() {
  while (( $(jobs -rp | wc -l) >= $1 )); do
    wait -n
  done
}

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
# The top-level testbench is the longest build and the scenes wait for it, so
# it starts first with half the cores, and the unit builds share the rest
# until it is done. Scenes then go first, longest first as listed.
mkdir -p "$out/tb"
{
  expand_list "$root/dv/tb/tb_base.f"
  echo "$here/tb_cover_plan.sv"
} > "$out/tb/files.f.new"
update "$out/tb/files.f"
echo "coverage: building and running ${#units[@]} units and ${#scenes[@]} scenes, $jobs jobs"
tb_threads=$(( jobs / 2 > 1 ? jobs / 2 : 1 ))
rm -f "$out/tb/result"
( begin=$(date +%s)
  build "$out/tb" tb_top "$tb_threads"
  echo $? > "$out/tb/result"
  echo "build-tb_top $(( $(date +%s) - begin )) s" >> "$out/times.txt" ) &

next_unit=0
next_scene=0
while (( next_unit < ${#units[@]} || next_scene < ${#scenes[@]} )); do
  if [ -s "$out/tb/result" ] && (( next_scene < ${#scenes[@]} )); then
    throttle "$jobs"
    name=${scenes[$next_scene]}
    next_scene=$((next_scene + 1))
    if [ "$(cat "$out/tb/result")" = 0 ]; then
      run_scene "$name" &
    else
      echo "fail build, see build/coverage/tb/build.log" > "$out/results/scene-$name"
    fi
  elif (( next_unit < ${#units[@]} )); then
    if [ -s "$out/tb/result" ]; then
      throttle "$jobs"
    else
      throttle $(( 1 + (jobs - tb_threads + 1) / 2 ))
    fi
    IFS='|' read -r name rest <<< "${units[$next_unit]}"
    next_unit=$((next_unit + 1))
    # shellcheck disable=SC2086
    run_unit "$name" $rest &
  else
    wait -n
  fi
done
wait

# -----------------------------------------------------------------------------
# Results, merge and report
# -----------------------------------------------------------------------------
failed=0
passed=0
known_failed=0
for test in "${tests[@]}"; do
  status=$(cat "$out/results/$test" 2>/dev/null || echo "fail no result")
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    [[ " ${known[*]} " == *" $test "* ]] && echo "coverage test $test: KNOWN-PASS, listed as a known issue but passed"
  elif [[ " ${known[*]} " == *" $test "* ]]; then
    echo "coverage test $test: KNOWN-FAIL, $status"
    known_failed=$((known_failed + 1))
  else
    echo "coverage test $test: $status"
    failed=$((failed + 1))
  fi
done
echo "coverage: $passed tests passed, $failed failed, $known_failed known issues failed"

set -- "$out"/dat/*.dat
if [ ! -e "$1" ]; then
  echo "coverage: FAIL, no coverage data written"
  exit 1
fi
if ! verilator_coverage --write "$out/merged.dat" "$@" > "$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "coverage: FAIL, merge"
  exit 1
fi

expand_list "$root/rtl/tpz_base.f" > "$out/rtl_base.f"
python3 "$here/report.py" "$out/merged.dat" --root "$root" \
  --exclusions "$here/exclusions" --filelist "$out/rtl_base.f" \
  --covers "$here/tb_cover_plan.sv" --target "$target" --missed "$out/missed.txt" \
  | tee "$out/report.txt"
code=${PIPESTATUS[0]}

echo "coverage: $# data files merged, missed lines and branches in build/coverage/missed.txt," \
  "$(( $(date +%s) - start )) s"
if [ $failed -ne 0 ] || { [ $code -ne 0 ] && [ $code -ne 3 ]; }; then
  echo "coverage: FAIL"
  exit 1
fi
if [ $code -eq 3 ] && [ $strict = 1 ]; then
  exit 3
fi
exit 0
