#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run a test list and report passes and failures
# =============================================================================
# A list line is: [known] unit UNIT BUILD SIM SEED [+args]
#             or: [known] scene SCENE BUILD SIM
#             or: [known] cmd NAME COMMAND...
# Tests marked known are failing tests on the known-issues list; they run and
# are reported, and do not fail the run. JOBS sets the tests run at once.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
list=$1
jobs=${JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
logdir=$root/build/tests
mkdir -p "$logdir"

names=()
knowns=()
commands=()
while read -r line; do
  line=${line%%#*}
  [[ -z "${line// }" ]] && continue
  set -- $line
  known=0
  if [[ $1 == known ]]; then
    known=1
    shift
  fi
  kind=$1
  shift
  case $kind in
    unit)  name="unit-$1-$2-$3-$4"; cmd="bash dv/run_unit.sh $*" ;;
    scene) name="scene-$1-$2-$3";   cmd="bash dv/run_scene.sh --build $2 --sim $3 $1" ;;
    cmd)   name=$1; shift;           cmd="$*" ;;
    *)     echo "bad list line: $line"; exit 1 ;;
  esac
  names+=("$name")
  knowns+=("$known")
  commands+=("$cmd")
done < "$list"

# Run, at most $jobs at once. Every test writes only its own build folder.
run_one() {
  local index=$1 start status
  start=$(date +%s)
  if (cd "$root" && eval "${commands[$index]}") > "$logdir/${names[$index]}.log" 2>&1; then
    status=pass
  else
    status=fail
  fi
  echo "$status $(( $(date +%s) - start ))" > "$logdir/${names[$index]}.result"
}

for index in "${!names[@]}"; do
  rm -f "$logdir/${names[$index]}.result"
  while (( $(jobs -rp | wc -l) >= jobs )); do
    wait -n
  done
  run_one "$index" &
done
wait

passed=0
failed=0
known_failed=0
known_passed=0
for index in "${!names[@]}"; do
  name=${names[$index]}
  read -r status secs < "$logdir/$name.result" || { status=fail; secs=0; }
  if [[ ${knowns[$index]} == 1 ]]; then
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
    echo "FAIL $name (${secs}s), log build/tests/$name.log"
    tail -5 "$logdir/$name.log" | sed 's/^/    /'
  fi
done

echo "known issues: $known_failed failing, $known_passed passing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
