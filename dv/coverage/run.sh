#!/usr/bin/env bash
# =============================================================================
# run.sh : line, branch and cover point coverage of both builds
# =============================================================================
# usage: dv/coverage/run.sh [--list FILE] [--build base|wide] [--report]
# --report merges and reports the data left by earlier runs without running.
# Exit 0 when every build, test, merge and report succeeded and every figure
# met its target, 1 when one of them failed, and 3 on a shortfall.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
export TPZ_ROOT=$root
here=$root/dv/coverage
out=$root/build/coverage
list=$here/tests.list
builds=(base wide)
report_only=0
jobs=${JOBS:-$(nproc)}
target=90
while [ $# -gt 0 ]; do
  case $1 in
    --list) list=$2; shift 2 ;;
    --build) builds=("$2"); shift 2 ;;
    --report) report_only=1; shift ;;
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

# build DIR TOP THREADS [GROUPS]: compile DIR/files.f into DIR/obj/VTOP unless
# current, the C++ in GROUPS files or, by default, one file a thread
build() {
  local dir=$1 top=$2 threads=$3 groups=${4:-$3} stamp
  stamp=$(fingerprint "$dir/files.f")
  if [ -x "$dir/obj/V$top" ] && [ "$(cat "$dir/stamp" 2>/dev/null)" = "$stamp" ]; then
    return 0
  fi
  rm -rf "$dir/obj" "$dir/stamp"
  if ! verilator "${vflags[@]}" -j "$threads" --output-groups "$groups" \
      -f "$dir/files.f" --top-module "$top" \
      -Mdir "$dir/obj" > "$dir/build.log" 2>&1; then
    return 1
  fi
  echo "$stamp" > "$dir/stamp"
}

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A test marked known is on the known-issues list. It runs, and when it fails
# its data is left out of the merge and the run still succeeds. Each test is
# named by kind, name and build, such as scene-first_light-wide.
units=()
scenes=()
tests=()
known=()
while read -r kind name where rest; do
  if [ "$kind" = known ]; then
    read -r kind name where rest <<< "$name $where $rest"
    known_test=1
  else
    known_test=0
  fi
  [ -z "$kind" ] && continue
  case $kind in unit|scene) ;; *)
    echo "coverage: bad line in ${list#$root/}: $kind $name $where $rest"; exit 1 ;;
  esac
  for build in ${where//,/ }; do
    case $build in base|wide) ;; *)
      echo "coverage: bad build $build in ${list#$root/}: $kind $name"; exit 1 ;;
    esac
    [[ " ${builds[*]} " == *" $build "* ]] || continue
    case $kind in
      unit)  units+=("$name|$build|$rest") ;;
      scene) scenes+=("$name|$build") ;;
    esac
    tests+=("$kind-$name-$build")
    [ $known_test = 1 ] && known+=("$kind-$name-$build")
  done
done < <(sed 's/#.*//' "$list")
if [ ${#units[@]} -eq 0 ] || [ ${#scenes[@]} -eq 0 ]; then
  echo "coverage: no units or no scenes in ${list#$root/}"
  exit 1
fi

mkdir -p "$out/results"
if [ $report_only = 0 ]; then
  for build in "${builds[@]}"; do
    rm -rf "$out/dat/$build" "$out/results"/*-"$build" "$out/$build/times.txt"
    mkdir -p "$out/dat/$build"
  done
fi

# run_unit NAME BUILD SEED [+args]: build and run one unit testbench
run_unit() {
  local name=$1 build=$2 seed=$3 dir=$out/$2/unit/$1 test=unit-$1-$2
  shift 3
  mkdir -p "$dir"
  {
    echo "+incdir+$root/rtl/common"
    echo "+incdir+$root/dv/common"
    echo "$root/rtl/pkg/tpz_cfg_${build}_pkg.sv"
    sed "s|\${TPZ_ROOT}|$root|g" "$root/dv/unit/$name/files.f"
  } > "$dir/files.f.new"
  update "$dir/files.f"
  rm -f "$dir/coverage.dat"
  local begin=$(date +%s)
  if ! build "$dir" "tb_$name" 2; then
    echo "fail build, see ${dir#$root/}/build.log" > "$out/results/$test"
    return
  fi
  (cd "$dir" && "./obj/Vtb_$name" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$dir/coverage.dat" "$@") > "$dir/sim.log" 2>&1
  local code=$?
  echo "$test $(( $(date +%s) - begin )) s" >> "$out/$build/times.txt"
  if [ $code -ne 0 ]; then
    echo "fail simulation (exit $code), see ${dir#$root/}/sim.log" > "$out/results/$test"
  elif [ ! -s "$dir/coverage.dat" ]; then
    echo "fail no coverage data" > "$out/results/$test"
  else
    cp "$dir/coverage.dat" "$out/dat/$build/$test.dat"
    echo pass > "$out/results/$test"
  fi
}

# run_scene NAME BUILD: generate one scene, run it on the testbench, check the images
run_scene() {
  local name=$1 build=$2 dir=$out/$2/scenes/$1 test=scene-$1-$2 seed code begin
  local -a plusargs
  begin=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! python3 "$root/dv/model/gen_scene.py" "$root/dv/tests/cases/$name.json" \
      --build "$build" --out "$dir" > "$dir/gen.log" 2>&1; then
    echo "fail scene generator, see ${dir#$root/}/gen.log" > "$out/results/$test"
    return
  fi
  mapfile -t plusargs < <(grep -v '^[[:space:]]*\(#\|$\)' "$dir/plusargs.txt" | tr -d '\r')
  seed=$(printf '%s\n' "${plusargs[@]}" | sed -n 's/^+SEED=//p' | head -1)
  seed=${seed:-1}
  (cd "$dir" && "$out/$build/tb/obj/Vtb_top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+error+limit+100 +verilator+coverage+file+"$dir/coverage.dat" \
    +SCENE_DIR="$dir" +SEED="$seed" "${plusargs[@]}") > "$dir/sim.log" 2>&1
  code=$?
  echo "$test $(( $(date +%s) - begin )) s" >> "$out/$build/times.txt"
  if [ $code -ne 0 ] || [ "$(head -1 "$dir/tb_status.txt" 2>/dev/null)" != PASS ]; then
    echo "fail simulation (exit $code), see ${dir#$root/}/sim.log" > "$out/results/$test"
  elif ! python3 "$root/dv/model/check_scene.py" "$dir" > "$dir/check.log" 2>&1; then
    echo "fail memory image, see ${dir#$root/}/check.log" > "$out/results/$test"
  elif [ ! -s "$dir/coverage.dat" ]; then
    echo "fail no coverage data" > "$out/results/$test"
  else
    cp "$dir/coverage.dat" "$out/dat/$build/$test.dat"
    echo pass > "$out/results/$test"
  fi
}

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
# The top-level testbenches are the longest builds and the scenes wait for
# them, so they start first, each compiling on half the jobs. Their C++ is
# allowed four output groups per job, because Verilator's default of one group
# per job put the Wide testbench into two files of some 25 MB, one of which
# took most of the build on one core. A testbench build counts half its jobs
# against JOBS, since its Verilator and link steps run on one core, and the
# unit builds share the rest until they are done. Scenes then go first,
# longest first as listed.
if [ $report_only = 0 ]; then
echo "coverage: building and running ${#units[@]} unit runs and ${#scenes[@]} scene runs" \
  "in ${builds[*]}, $jobs jobs"
tb_jobs=$(( jobs / ${#builds[@]} > 1 ? jobs / ${#builds[@]} : 1 ))
tb_threads=$(( tb_jobs / 2 > 1 ? tb_jobs / 2 : 1 ))
for build in "${builds[@]}"; do
  mkdir -p "$out/$build/tb"
  {
    expand_list "$root/dv/tb/tb_$build.f"
    echo "$here/tb_cover_plan.sv"
  } > "$out/$build/tb/files.f.new"
  update "$out/$build/tb/files.f"
  rm -f "$out/$build/tb/result"
  ( begin=$(date +%s)
    build "$out/$build/tb" tb_top "$tb_jobs" $(( 4 * tb_jobs ))
    echo $? > "$out/$build/tb/result"
    echo "build-tb_top $(( $(date +%s) - begin )) s" >> "$out/$build/times.txt" ) &
done

# Index of the first scene whose testbench build has ended
next_scene() {
  local index name build
  for index in "${!scenes[@]}"; do
    IFS='|' read -r name build <<< "${scenes[$index]}"
    if [ -s "$out/$build/tb/result" ]; then
      echo "$index"
      return
    fi
  done
}

# Cores taken by the running jobs
busy() {
  local count build
  count=$(jobs -rp | wc -l)
  for build in "${builds[@]}"; do
    [ -s "$out/$build/tb/result" ] || count=$((count + tb_threads - 1))
  done
  echo "$count"
}

next_unit=0
while (( next_unit < ${#units[@]} || ${#scenes[@]} > 0 )); do
  if (( $(busy) >= jobs )); then
    wait -n || sleep 1
    continue
  fi
  index=$(next_scene)
  if [ -n "$index" ]; then
    IFS='|' read -r name build <<< "${scenes[$index]}"
    unset "scenes[$index]"
    scenes=("${scenes[@]}")
    if [ "$(cat "$out/$build/tb/result")" = 0 ]; then
      run_scene "$name" "$build" &
    else
      echo "fail build, see build/coverage/$build/tb/build.log" > "$out/results/scene-$name-$build"
    fi
  elif (( next_unit < ${#units[@]} )); then
    IFS='|' read -r name build rest <<< "${units[$next_unit]}"
    next_unit=$((next_unit + 1))
    # shellcheck disable=SC2086
    run_unit "$name" "$build" $rest &
  else
    wait -n || sleep 1
  fi
done
wait
fi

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

reports=()
for build in "${builds[@]}"; do
  set -- "$out/dat/$build"/*.dat
  if [ ! -e "$1" ]; then
    echo "coverage: FAIL, no coverage data written in $build"
    exit 1
  fi
  if ! verilator_coverage --write "$out/$build/merged.dat" "$@" > "$out/$build/merge.log" 2>&1; then
    cat "$out/$build/merge.log"
    echo "coverage: FAIL, merge of $build"
    exit 1
  fi
  expand_list "$root/rtl/tpz_$build.f" > "$out/$build/rtl.f"
  reports+=(--build "$build" "$out/$build/merged.dat" "$out/$build/rtl.f")
done

python3 "$here/report.py" "${reports[@]}" --root "$root" \
  --exclusions "$here/exclusions" --covers "$here/tb_cover_plan.sv" --target "$target" \
  --missed "$out/missed" | tee "$out/report.txt"
code=${PIPESTATUS[0]}

echo "coverage: missed lines and branches in build/coverage/missed.BUILD," \
  "$(( $(date +%s) - start )) s"
if [ $failed -ne 0 ] || { [ $code -ne 0 ] && [ $code -ne 3 ]; }; then
  echo "coverage: FAIL"
  exit 1
fi
if [ $code -eq 3 ]; then
  echo "coverage: FAIL, shortfall"
  exit 3
fi

# A pass needs the report's own verdict, not only its exit status
if ! grep -q -x "coverage target met" "$out/report.txt"; then
  echo "coverage: FAIL, no verdict in the report"
  exit 1
fi
exit 0
