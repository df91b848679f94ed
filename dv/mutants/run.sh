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
# A fault can make an assertion fire in every clock, so the simulator stops at
# this many errors rather than write a log that fills the disk
export SIM_ERROR_LIMIT=${SIM_ERROR_LIMIT:-100}
killed=0
survived=0
listed=0
open=0
broken=0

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
    note=$(awk -F'\t' -v id="$id" '$1 == id { print $2 ": " $3 }' "$accepted")
    if [[ -n $note ]]; then
      echo "SURVIVED $id $file:$line ($test), accepted as $note"
      listed=$((listed + 1))
      [[ $note == open:* ]] && open=$((open + 1))
    else
      echo "SURVIVED $id $file:$line ($test)"
      survived=$((survived + 1))
    fi
  elif ! grep -q -E "Time:| passed, [0-9]+ failed" "$copy"/build/tests/*.log &&
       grep -q -E ": error:|%Error" "$copy"/build/tests/*.log; then
    echo "NO-BUILD $id $file:$line"
    broken=$((broken + 1))
  else
    echo "KILLED $id $file:$line ($test)"
    killed=$((killed + 1))
  fi
done 3< "$table"

echo "mutants: $killed killed, $survived survived, $listed survived and listed ($open of them open)," \
  "$broken did not build or line gone"
[[ $survived -eq 0 ]]
