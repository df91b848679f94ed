#!/usr/bin/env bash
# =============================================================================
# run_scene.sh : run one scene, or the testbench model self-test
# =============================================================================
# usage: dv/run_scene.sh [--build base|wide] [--sim event|verilator] [--seed N] SCENE
#        dv/run_scene.sh --selftest [--build base|wide] [--sim event|verilator]
# SCENE is dv/tests/cases/NAME.json, a folder of stimulus files, or either by NAME.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export TPZ_ROOT=$root

build=base
sim=verilator
seed=""
selftest=0
scene=""
while [ $# -gt 0 ]; do
  case $1 in
    --build) build=$2; shift 2 ;;
    --sim) sim=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --selftest) selftest=1; shift ;;
    -*) echo "run_scene: unknown option $1" >&2; exit 2 ;;
    *) scene=$1; shift ;;
  esac
done
case $build in base|wide) ;; *) echo "run_scene: build must be base or wide" >&2; exit 2 ;; esac
case $sim in event|verilator) ;; *) echo "run_scene: sim must be event or verilator" >&2; exit 2 ;; esac

# -----------------------------------------------------------------------------
# File lists and simulators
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

# Source files and headers a flattened list depends on
list_inputs() {
  local line
  while IFS= read -r line; do
    case $line in
      +incdir+*) ls "${line#+incdir+}"/*.svh 2>/dev/null ;;
      +*) ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

# compile_verilator LIST TOP DIR: build DIR/obj/VTOP unless it is up to date
compile_verilator() {
  local list=$1 top=$2 dir=$3 stamp
  stamp=$( { cat "$list"; list_inputs "$list" | xargs stat -c '%n %Y' ; } | md5sum)
  if [ -x "$dir/obj/V$top" ] && [ "$(cat "$dir/stamp" 2>/dev/null)" = "$stamp" ]; then
    return 0
  fi
  echo "run_scene: building $top for Verilator in ${dir#$root/}"
  rm -rf "$dir/obj"
  if ! verilator --binary --timing --assert -j 8 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      -f "$list" --top-module "$top" -Mdir "$dir/obj" > "$dir/build.log" 2>&1; then
    tail -30 "$dir/build.log"
    return 1
  fi
  echo "$stamp" > "$dir/stamp"
}

# simulate LIST TOP WORKDIR LOG SEED [+args]: compile if needed and run
simulate() {
  local list=$1 top=$2 work=$3 log=$4 seed=$5
  shift 5
  mkdir -p "$work"
  case $sim in
    event)
      (cd "$work" && "$root/tools/sim.sh" "$list" "$top" "$seed" "$@") > "$log" 2>&1
      ;;
    verilator)
      compile_verilator "$list" "$top" "$work" > "$log" 2>&1 || { tail -30 "$log"; return 1; }
      (cd "$work" && "./obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
        +verilator+error+limit+100 "$@") >> "$log" 2>&1
      ;;
  esac
}

# -----------------------------------------------------------------------------
# Model self-test
# -----------------------------------------------------------------------------
if [ $selftest = 1 ]; then
  work=$root/build/tb/selftest/$build/$sim
  mkdir -p "$work"
  list=$work/files.f
  {
    echo "+incdir+$root/rtl/common"
    echo "$root/rtl/pkg/tpz_cfg_${build}_pkg.sv"
    echo "$root/rtl/pkg/tpz_pkg.sv"
    expand_list "$root/dv/tb/selftest/files.f"
  } > "$list"

  # name|plusargs|message a deliberate fault must produce (empty for a clean run)
  runs=(
    "reorder|+MEM_LAT=40 +MEM_REORDER=1 +ERR_CLASS=3 +ERR_NTH=5 +ERR_RESP=3 +SHADE_DISCARD=1|"
    "in_order|+MEM_LAT=20 +MEM_BP=30 +SHADER_ORDER=newest +SHADER_MIN=20 +SHADE_ALPHA=0 +ERR_CLASS=5 +ERR_NTH=3 +ERR_RESP=2|"
    "interleave|+MEM_LAT=5 +MEM_REORDER=1 +MEM_INTERLEAVE=1 +MEM_FILL=zero +SHADER_MAX=8 +SHADER_BP=50|"
    "fault_4k|+MEM_LAT=10 +SELFTEST_FAULT=axi_4k|inside_4k"
    "fault_wlast|+MEM_LAT=10 +SELFTEST_FAULT=axi_wlast|WLAST"
    "fault_hold|+MEM_LAT=10 +SELFTEST_FAULT=axi_hold|aw_hold"
    "fault_tag|+MEM_LAT=10 +SELFTEST_FAULT=dup_tag|issued while in flight"
  )
  passed=0
  failed=0
  seed=${seed:-1}
  for entry in "${runs[@]}"; do
    IFS='|' read -r name args expect <<< "$entry"
    dir=$work/$name
    rm -rf "$dir"
    mkdir -p "$dir"
    # shellcheck disable=SC2086
    simulate "$list" tb_selftest "$work" "$dir/sim.log" "$seed" +SCENE_DIR="$dir" +SEED="$seed" $args
    code=$?
    if [ -z "$expect" ]; then
      if [ $code -eq 0 ] && [ "$(head -1 "$dir/tb_status.txt" 2>/dev/null)" = PASS ] &&
         python3 "$root/dv/tb/selftest/check_shade.py" "$dir/shade_log.txt" >> "$dir/sim.log" 2>&1; then
        result=PASS
      else
        result="FAIL (exit $code, see ${dir#$root/}/sim.log)"
      fi
    else
      if [ $code -ne 0 ] && grep -q "ERROR.*$expect" "$dir/sim.log"; then
        result="PASS (fault reported)"
      else
        result="FAIL (fault not reported, exit $code)"
      fi
    fi
    echo "selftest $build $sim $name: $result"
    case $result in PASS*) passed=$((passed + 1)) ;; *) failed=$((failed + 1)) ;; esac
  done
  echo "selftest: $passed passed, $failed failed"
  [ $failed -eq 0 ]
  exit
fi

# -----------------------------------------------------------------------------
# Scene
# -----------------------------------------------------------------------------
[ -n "$scene" ] || { echo "run_scene: no scene given" >&2; exit 2; }
cases=$root/dv/tests/cases
if [ -f "$scene" ] || [ -d "$scene" ]; then
  source_path=$(cd "$(dirname "$scene")" && pwd)/$(basename "$scene")
elif [ -f "$cases/$scene.json" ]; then
  source_path=$cases/$scene.json
elif [ -d "$cases/$scene" ]; then
  source_path=$cases/$scene
else
  echo "run_scene: scene $scene not found" >&2
  exit 2
fi
name=$(basename "$source_path" .json)
out=$root/build/scenes/$name/$build
rm -rf "$out"
mkdir -p "$out"

fail() {
  echo "run_scene: $name $build $sim: FAIL $*"
  exit 1
}

if [ -d "$source_path" ]; then
  cp "$source_path"/* "$out"/ || fail "cannot copy $source_path"
else
  python3 "$root/dv/model/gen_scene.py" "$source_path" --build "$build" --out "$out" \
    > "$out/gen.log" 2>&1 || { tail -20 "$out/gen.log"; fail "scene generator"; }
fi
[ -f "$out/plusargs.txt" ] || fail "no plusargs.txt"

# Plusargs of the scene; --seed overrides its +SEED. A name the testbench
# does not read would be ignored silently, so it fails here.
mapfile -t plusargs < <(grep -v '^[[:space:]]*\(#\|$\)' "$out/plusargs.txt" | tr -d '\r')
known=(MEM_LAT MEM_BP MEM_REORDER MEM_INTERLEAVE MEM_FILL LIST_ORDER SHADER_MIN SHADER_MAX SHADER_ORDER
  SHADER_BP SHADE_ALPHA SHADE_DISCARD ERR_CLASS ERR_NTH ERR_RESP ERR_BEAT GEOM_AHEAD GEOM_GAP GEOM_NEXT GEOM_RECORDS GEOM_RETRIES
  HOLD_CLASS HOLD_NTH HOLD_QUADS AIM_BEAT AIM_DELAY WATCHDOG SEED)
for arg in "${plusargs[@]}"; do
  key=${arg#+}
  key=${key%%=*}
  [[ " ${known[*]} " == *" $key "* ]] || fail "unknown plusarg $arg"
done
if [ -z "$seed" ]; then
  seed=$(printf '%s\n' "${plusargs[@]}" | sed -n 's/^+SEED=//p' | head -1)
  seed=${seed:-1}
fi

list=$root/build/tb/$build/files.f
mkdir -p "$root/build/tb/$build"
expand_list "$root/dv/tb/tb_$build.f" > "$list"

echo "run_scene: $name $build $sim seed $seed"
simulate "$list" tb_top "$root/build/tb/$build/$sim" "$out/sim.log" "$seed" \
  +SCENE_DIR="$out" +SEED="$seed" "${plusargs[@]}"
code=$?
grep -E "ERROR|tb_top:" "$out/sim.log" | head -20

status=$(head -1 "$out/tb_status.txt" 2>/dev/null)
if [ -z "$status" ]; then
  tail -5 "$out/sim.log"
  fail "no tb_status.txt (simulator exit $code, see ${out#$root/}/sim.log)"
fi
[ "$status" = PASS ] || fail "$status"
[ $code -eq 0 ] || fail "simulator exit $code"

# An assertion that fires fails the scene, whatever the testbench reported
if grep -q -E "^(ERROR|%Error)" "$out/sim.log"; then
  fail "error messages in ${out#$root/}/sim.log"
fi

if [ -f "$out/expect.txt" ]; then
  python3 "$root/dv/model/check_scene.py" "$out" || fail "memory image"
elif [ -d "$source_path" ]; then
  echo "run_scene: $name has no expect.txt, so the memory image was not compared"
else
  fail "generator wrote no expect.txt"
fi
echo "run_scene: $name $build $sim: PASS"
