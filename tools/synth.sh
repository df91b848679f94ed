#!/usr/bin/env bash
# =============================================================================
# synth.sh : gatesyn run of one build at the ASAP7 slow corner
# =============================================================================
# usage: tools/synth.sh BUILD(base|wide) FILELIST SDC OUTDIR
set -euo pipefail
build=$1
filelist=$2
sdc=$3
out=$4
top=tpz_top_$build

platform=${FLOW_HOME:?FLOW_HOME must point to the flow scripts}/platforms/asap7
lib_dir=$platform/lib/NLDM
threads=$(nproc)

# Standard cells first, because the first library sets the time unit
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=("$lib_dir"/fakeregfile_*.lib "$lib_dir"/fakeram7_*.lib)
for lib in "${libs[@]}"; do
  [[ -f $lib ]] || { echo "synth: missing library $lib" >&2; exit 1; }
done

# Flatten the file list into read_rtl words
read_words=()
expand_list() {
  local word
  while read -r word; do
    word=${word%%#*}
    word=${word//\$\{TPZ_ROOT\}/${TPZ_ROOT:?}}
    case $word in
      '') ;;
      +incdir+*) read_words+=(-include "${word#+incdir+}") ;;
      +define+*) read_words+=(-define "${word#+define+}") ;;
      -f\ *) expand_list "${word#-f }" ;;
      *) read_words+=("$word") ;;
    esac
  done < "$1"
}
expand_list "$filelist"

mkdir -p "$out"
rm -f "$out/run.json"
script="
foreach lib {${libs[*]}} { read_liberty \$lib }
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads
set_memory_limit 4096
set_design_rules -same_polarity
read_rtl -top $top -define TPZ_MACROS ${read_words[*]}
read_sdc $sdc
synthesize
report_results
report_cell_usage
report_checks -path_count 10 -group_path_count 10 -format end
report_checks -path_count 10 -group_path_count 10
write_netlist $out/$top.v
"

# Kept under ten minutes so that a stuck run fails instead of stalling the flow
timeout 600 gatesyn --run-record "$out/run.json" -e "$script" > "$out/synth.log" 2>&1 || {
  status=$?
  tail -40 "$out/synth.log" >&2
  echo "synth: $top failed with status $status" >&2
  exit 1
}
grep -E 'FLOW-04[0-2]|WNS|TNS|worst' "$out/synth.log" | head -20 || true
