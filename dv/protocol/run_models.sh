#!/usr/bin/env bash
# ============================================================================
# run_models.sh
# Build and check the Murphi protocol models
# ============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out="$root/build/model"
mkdir -p "$out"
failed=0

command -v rumur >/dev/null || { echo "model: rumur not found"; exit 1; }

# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------
# run NAME SOURCE EXPECT [PERL-EDIT]
#   EXPECT is "clean", or a message that the edited copy must report.
run() {
  local name=$1 source=$2 expect=$3 edit=${4:-}
  local model="$out/$name.m" log="$out/$name.log"

  cp "$source" "$model"
  if [ -n "$edit" ]; then
    perl -0pi -e "$edit" "$model"
    if cmp -s "$source" "$model"; then
      echo "FAIL $name: edit did not apply"; failed=1; return
    fi
  fi

  if ! rumur "$model" --output "$out/$name.c" >"$out/$name.gen.log" 2>&1 \
     || ! cc -O2 -mcx16 -pthread -o "$out/$name" "$out/$name.c" \
          >"$out/$name.cc.log" 2>&1; then
    echo "FAIL $name: build error, see $out"; failed=1; return
  fi

  local start=$SECONDS
  timeout 300 "$out/$name" >"$log" 2>&1
  local rc=$? secs=$((SECONDS - start))
  if [ $rc -eq 124 ]; then
    echo "FAIL $name: over five minutes"; failed=1; return
  fi

  local states errors misses
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
  errors=$(grep -Eo '[0-9]+ error\(s\) found' "$log" | grep -Eo '^[0-9]+')
  grep -q 'No error found' "$log" && errors=0
  misses=$(grep -c 'not hit' "$log")
  if [ -z "$states" ] || [ -z "$errors" ]; then
    echo "FAIL $name: no result in $log"; failed=1; return
  fi

  if [ "$expect" = clean ]; then
    # unreached covers count as errors in rumur and are tallied per model
    if [ $((errors - misses)) -ne 0 ]; then
      echo "FAIL $name: $((errors - misses)) error(s), see $log"; failed=1
    else
      echo "pass $name: $states in ${secs}s, $misses cover(s) not hit here"
    fi
    grep -Eo 'cover "[^"]+" hit' "$log" >>"$out/covers.$3.$name"
  elif grep -q -- "$expect" "$log"; then
    echo "pass $name: reports \"$expect\" ($states, ${secs}s)"
  else
    echo "FAIL $name: expected \"$expect\", see $log"; failed=1
  fi
}

# every cover of a model must be hit in one of its clean runs
covers() {
  local source=$1 prefix=$2 name
  while read -r name; do
    if ! cat "$out"/covers.clean."$prefix"* 2>/dev/null \
         | grep -qF "cover \"$name\" hit"; then
      echo "FAIL $prefix: cover \"$name\" never hit"; failed=1
    fi
  done < <(grep -Eo '^cover "[^"]+"' "$source" | sed 's/^cover "//; s/"$//')
}

rm -f "$out"/covers.*

# ----------------------------------------------------------------------------
# Overflow message model
# ----------------------------------------------------------------------------
overflow="$here/tpz_overflow.m"

# The 5- and 6-page runs keep one page request outstanding, in pass order.
# The runs below them ask ahead with two requests in the port buffer.
sequential='s/AHEAD  : true;/AHEAD  : false;/'
one_record='s/RECS   : 2;/RECS   : 1;/; s/NTILE  : 2;/NTILE  : 1;/'
three_passes='s/NPASS  : 2;/NPASS  : 3;/; s/NPRIM  : 3;/NPRIM  : 2;/; s/NTILE  : 2;/NTILE  : 1;/; s/RECS   : 2;/RECS   : 1;/; s/GAHEAD : 1;/GAHEAD : 2;/; s/NPAGE  : 6;/NPAGE  : 4;/; s/VCAP   : 1;/VCAP   : 0;/'
no_errors='s/NERR   : 1;/NERR   : 0;/'

run overflow_p6 "$overflow" clean "$sequential"
run overflow_p5 "$overflow" clean "s/NPAGE  : 6;/NPAGE  : 5;/; $sequential"
run overflow_cap0_p4 "$overflow" clean 's/NPAGE  : 6;/NPAGE  : 4;/; s/VCAP   : 1;/VCAP   : 0;/'
run overflow_one_record "$overflow" clean "$one_record"
run overflow_three_passes "$overflow" clean "$three_passes; $no_errors"
covers "$overflow" overflow

# Each rule below is removed from a copy, and the copy must fail.
run overflow_no_empty_fence_rule "$overflow" "freed page\\|does not hold" \
  "s/NPAGE  : 6;/NPAGE  : 5;/; $sequential; "'s/\(ctx\[c\]\.done - 1\) \/ RECS;/(ctx[c].done - 1) \/ RECS + 1;/'
run overflow_fence_waits_for_entry "$overflow" "deadlock" \
  "$sequential; "'s/ctx\[c\]\.state = WAIT_OLDER & !olderPending\(c\)\n/ctx[c].state = WAIT_OLDER & !olderPending(c) & (sp >= RESUME | rbCount > 0)\n/'
run overflow_no_aborted_status "$overflow" "deadlock" \
  's/\(ctx\[c\]\.state = ABORT \| grantable\(c\)\)/(grantable(c))/'
run overflow_list_read_before_ack "$overflow" "never rendered" \
  "$sequential; "'s/beBusy & !beSeen\[t\] & tilesQuiet\(beCtx, t\)/beBusy & !beSeen[t] & !exists q : Prim do ctx[beCtx].lists[t][q] = TAIL endexists/'
run overflow_watermark_on_first "$overflow" "liveness" \
  "s/NPAGE  : 6;/NPAGE  : 5;/; $sequential; "'s/ctx\[c\]\.state = BIN & !ctx\[c\]\.first & sp < LOW/ctx[c].state = BIN & sp < LOW/'
run overflow_no_vertex_cap "$overflow" "no abort for a heap at or above the minimum" \
  's/NPAGE  : 6;/NPAGE  : 4;/; s/VCAP   : 1;/VCAP   : 0;/; s/\n\s*& ctx\[c\]\.vcount <= ctx\[c\]\.done \/ RECS \+ VCAP;/;/'
run overflow_rebuild_before_marker "$overflow" "deadlock\\|record written for an unbound pass" \
  "$sequential; "'s/\| \(ctx\[c\]\.state = ABORT & ctx\[c\]\.marker & /| (ctx[c].state = ABORT \& /'
run overflow_bound_request_holds "$overflow" "deadlock" \
  "$one_record; $no_errors; "'s/pqCount > 0 & !gRespV & retryDue\(pq\[0\]\)/false/'
run overflow_unbound_request_holds "$overflow" "deadlock" \
  "$three_passes; $no_errors; "'s/if !ownerOf\(p, c\) then return true; end;/if !ownerOf(p, c) then return false; end;/'

# ----------------------------------------------------------------------------
# Ordering buffer pipeline model
# ----------------------------------------------------------------------------
order="$here/tpz_order_pipe.m"

run order_pipe "$order" clean
covers "$order" order_pipe

run order_retire_ignores_writes "$order" "destination read before an older write" \
  's/if tags\[t\]\.result & !writeDue\(i\) then/if tags[t].result then/'
run order_same_cycle_write "$order" "destination read before an older write" \
  's/for i : 0\.\.BLEND-1 do\n    if blPipe/for i : 0..BLEND-2 do\n    if blPipe/'
run order_early_depth_no_forward "$order" "early depth read before an older write" \
  's/edPipe\[i\]\.valid & edPipe\[i\]\.pos = s\.pos/false/; s/edDone\.valid & edDone\.pos = s\.pos/false/'
run order_early_depth_oldest_forward "$order" "early depth read before an older write" \
  's/(  for i := ECMP\+1 to EDEPTH-1 do\n.*?\n  end;\n)(  if edDone\.valid.*?\n)/$2$1/s'
run order_early_depth_no_written_forward "$order" "early depth read before an older write" \
  's/edDone\.valid & edDone\.pos = s\.pos/false/'
run order_drain_at_retire "$order" "drained only with no write pending" \
  's/(\n    if blPipe\[BLEND-1\]\.valid then\n      q := blPipe\[BLEND-1\]\.quad;\n      blendDone\[q\] := true;\n)      pending\[slotOf\(q\)\] := pending\[slotOf\(q\)\] - 1;\n/$1/; s/(      retired\[q\] := true;\n)/$1      pending[slotOf(q)] := pending[slotOf(q)] - 1;\n/'

exit $failed
