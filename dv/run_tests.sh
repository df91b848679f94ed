#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run a test list and report passes and failures
# =============================================================================
# A list line is: [known] unit UNIT BUILD SIM SEED [+args]
#             or: [known] scene SCENE BUILD SIM
#             or: [known] cmd NAME COMMAND...
# Tests marked known are failing tests on the known-issues list; they run and
# are reported, and do not fail the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
list=$1
logdir=$root/build/tests
mkdir -p "$logdir"
passed=0
failed=0
known_failed=0
known_passed=0
failures=()

while read -r line; do
  line=${line%%#*}
  [[ -z "${line// }" ]] && continue
  known=0
  set -- $line
  if [[ $1 == known ]]; then
    known=1
    shift
  fi
  kind=$1
  shift
  case $kind in
    unit)  name="unit-$1-$2-$3-$4"; cmd=(bash "$root/dv/run_unit.sh" "$@") ;;
    scene) name="scene-$1-$2-$3";   cmd=(bash "$root/dv/run_scene.sh" "$@") ;;
    cmd)   name=$1; shift;           cmd=("$@") ;;
    *)     echo "bad list line: $line"; failed=$((failed + 1)); continue ;;
  esac
  start=$(date +%s)
  if (cd "$root" && "${cmd[@]}") > "$logdir/$name.log" 2>&1; then
    status=pass
  else
    status=fail
  fi
  secs=$(( $(date +%s) - start ))
  if [[ $known == 1 ]]; then
    if [[ $status == pass ]]; then
      known_passed=$((known_passed + 1))
      echo "KNOWN-PASS $name (${secs}s): listed as a known issue but passed"
    else
      known_failed=$((known_failed + 1))
      echo "KNOWN-FAIL $name (${secs}s)"
    fi
  elif [[ $status == pass ]]; then
    passed=$((passed + 1))
    echo "PASS $name (${secs}s)"
  else
    failed=$((failed + 1))
    failures+=("$name")
    echo "FAIL $name (${secs}s), log build/tests/$name.log"
    tail -5 "$logdir/$name.log" | sed 's/^/    /'
  fi
done < "$list"

echo "known issues: $known_failed failing, $known_passed passing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
