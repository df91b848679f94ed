#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run the test that must catch it
# =============================================================================
# usage: dv/mutants/run.sh [TABLE]
# These are deliberate test bugs, applied to copies of the RTL only.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${1:-$root/dv/mutants/table.tsv}
accepted=$root/dv/mutants/accepted.tsv
work=$root/build/mutants
max_waived=2
# A fault can make an assertion fire in every clock, so the simulator stops at
# this many errors rather than write a log that fills the disk
export SIM_ERROR_LIMIT=${SIM_ERROR_LIMIT:-100}
killed=0
survived=0
equivalent=0
waived=0
broken=0

# -----------------------------------------------------------------------------
# Accepted survivors
# -----------------------------------------------------------------------------
# A row is final when it is equivalent, naming its proof script, or waived,
# with its reason. Any other status, such as open, accepts nothing.
declare -A status_of
declare -A reason_of
bad=0
waived_rows=0
if [[ ! -f $accepted ]]; then
  echo "mutants: FAIL, ${accepted#$root/} missing"
  exit 1
fi
while IFS=$'\t' read -r id status reason extra <&4; do
  [[ -z $id || $id == \#* ]] && continue
  if [[ $id == id ]]; then
    [[ $status == status && $reason == reason ]] && continue
    echo "mutants: bad header in ${accepted#$root/}"
    bad=1
    continue
  fi
  if [[ -n ${extra:-} ]]; then
    echo "mutants: accepted $id has more than three fields"
    bad=1
  elif [[ -n ${status_of[$id]:-} ]]; then
    echo "mutants: accepted $id listed twice"
    bad=1
  elif ! cut -f1 "$root/dv/mutants/table.tsv" | grep -q -x -F -- "$id"; then
    echo "mutants: accepted $id is not in the table"
    bad=1
  elif [[ $(wc -w <<< "$reason") -lt 3 ]]; then
    echo "mutants: accepted $id has no written reason"
    bad=1
  fi
  case $status in
    equivalent)
      proof=$(grep -o -E 'dv/mutants/[A-Za-z0-9_.-]+\.sh' <<< "$reason" | head -1)
      if [[ -z $proof || ! -f $root/$proof ]]; then
        echo "mutants: accepted $id is equivalent but names no proof script in dv/mutants"
        bad=1
      fi
      ;;
    waived)
      waived_rows=$((waived_rows + 1))
      ;;
    open)
      echo "mutants: accepted $id is open, so it accepts no survivor"
      ;;
    *)
      echo "mutants: accepted $id has status '$status', not equivalent, waived or open"
      bad=1
      ;;
  esac
  status_of[$id]=$status
  reason_of[$id]=$reason
done 4< "$accepted"
if [[ $waived_rows -gt $max_waived ]]; then
  echo "mutants: $waived_rows waived rows, at most $max_waived allowed"
  bad=1
fi
if [[ $bad -ne 0 ]]; then
  echo "mutants: FAIL, ${accepted#$root/} breaks its rules"
  exit 1
fi

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

while IFS=$'\t' read -r id file line old new kind test <&3; do
  [[ $id == id || $id == \#* ]] && continue
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/tools" "$copy/"
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')

  # A line moved by later edits is found again by its text, if that is unique
  if [[ "$current" != "$old" ]]; then
    matches=$(sed 's/^[[:space:]]*//' "$copy/$file" | grep -n -x -F -- "$old" | cut -d: -f1)
    if [[ $(wc -w <<< "$matches") -eq 1 ]]; then
      echo "MOVED $id $file:$line to line $matches"
      line=$matches
      current=$old
    fi
  fi
  if [[ "$current" != "$old" ]]; then
    echo "GONE $id $file:$line"
    broken=$((broken + 1))
    continue
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().splitlines(True)
text[line - 1] = text[line - 1].replace(old, new, 1)
open(path, "w").writelines(text)
PY
  if (cd "$copy" && bash dv/run_tests.sh <(echo "$test")) > "$copy/run.log" 2>&1; then
    case ${status_of[$id]:-} in
      waived)
        echo "SURVIVED $id $file:$line ($test), waived: ${reason_of[$id]}"
        waived=$((waived + 1))
        ;;
      equivalent)
        # The proof runs on the current RTL, so a stale proof fails here
        proof=$(grep -o -E 'dv/mutants/[A-Za-z0-9_.-]+\.sh' <<< "${reason_of[$id]}" | head -1)
        if (cd "$root" && bash "$proof") > "$copy/proof.log" 2>&1; then
          echo "SURVIVED $id $file:$line ($test), proved equivalent by $proof"
          equivalent=$((equivalent + 1))
        else
          echo "SURVIVED $id $file:$line ($test), proof $proof failed, see ${copy#$root/}/proof.log"
          survived=$((survived + 1))
        fi
        ;;
      *)
        echo "SURVIVED $id $file:$line ($test)${status_of[$id]:+, accepted row ${status_of[$id]}}"
        survived=$((survived + 1))
        ;;
    esac
  elif ! grep -q -E "Time:| passed, [0-9]+ failed" "$copy"/build/tests/*.log &&
       grep -q -E ": error:|%Error" "$copy"/build/tests/*.log; then
    echo "NO-BUILD $id $file:$line"
    broken=$((broken + 1))
  else
    echo "KILLED $id $file:$line ($test)"
    killed=$((killed + 1))
  fi
done 3< "$table"

echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $survived survived" \
  "without an accepted reason, $broken did not build or line gone"
[[ $survived -eq 0 ]]
