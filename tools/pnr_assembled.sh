#!/usr/bin/env bash
# =============================================================================
# pnr_assembled.sh : laypnr timing of a build's routed units together
# =============================================================================
# usage: tools/pnr_assembled.sh BUILD(base|wide) PNRDIR OUTDIR UNIT..
#   PNRDIR is the folder of the build's tools/pnr.sh runs, one folder a unit
#   PNR_CORES  threads, 3 if unset
set -euo pipefail
build=$1
pnr_dir=$(cd "$2" && pwd)
out=$3
shift 3
units=("$@")
root=${TPZ_ROOT:?TPZ_ROOT must point to the project}
flow=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}
cores=${PNR_CORES:-3}
top=tpz_top_$build
filelist=$root/rtl/tpz_$build.f

for tool in gatesyn laypnr; do
  command -v "$tool" >/dev/null || { echo "assembled: missing tool $tool" >&2; exit 1; }
done
(( ${#units[@]} > 0 )) || { echo "assembled: no units named" >&2; exit 1; }

mkdir -p "$out/top" "$out/reports"
out=$(cd "$out" && pwd)
rm -rf "$out"/reports/* "$out/units.txt" "$out/top/box_parameters.txt" "$out/time.rpt"

# Routed netlist and parasitics of every unit, or stop
for unit in "${units[@]}"; do
  results=$pnr_dir/$unit/flow/results/asap7/$unit/base
  for file in "$results/6_final.v" "$results/6_final.spef"; do
    [[ -s $file ]] || { echo "assembled: missing $file" >&2; exit 1; }
  done
  echo "$unit $results/6_final.v $results/6_final.spef" >> "$out/units.txt"
done

# Libraries of both corners, as the flow reads them
lib_list() {
  make -s -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" FLOW_HOME="$flow" \
    PNR_UNIT="${units[0]}" PNR_NETLIST=/dev/null PNR_FILELIST="$filelist" "print-$1" \
    | sed -n "s/^$1: //p"
}
export CORNERS="WC BC"
WC_LIB_FILES=$(lib_list WC_LIB_FILES)
BC_LIB_FILES=$(lib_list BC_LIB_FILES)
export WC_LIB_FILES BC_LIB_FILES
[[ -n $WC_LIB_FILES && -n $BC_LIB_FILES ]] || { echo "assembled: no library list from the flow" >&2; exit 1; }

# Flatten the file list into read_rtl words
read_words=()
expand_list() {
  local word
  while read -r word; do
    word=${word%%#*}
    word=${word//\$\{TPZ_ROOT\}/$root}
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

# The top's own logic with every unit a black box, at the slow corner
box_words=()
for unit in "${units[@]}"; do
  box_words+=(-blackbox "$unit")
done
std_libs=()
for lib in $WC_LIB_FILES; do
  [[ $lib == */asap7sc7p5t_* ]] && std_libs+=("$lib")
done
start=$(date +%s)
gatesyn --run-record "$out/top/run.json" -e "
foreach lib {${std_libs[*]}} { read_liberty \$lib }
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $cores
set_design_rules -same_polarity
read_rtl -top $top -define TPZ_MACROS ${box_words[*]} ${read_words[*]}
read_sdc $root/syn/pnr/assembled.sdc
synthesize
report_results > $out/top/results.rpt
write_netlist $out/top/$top.boxed.v
" > "$out/top/synth.log" 2>&1 || {
  tail -20 "$out/top/synth.log" >&2
  echo "assembled: synthesis of the top of $build failed" >&2
  exit 1
}
echo "assembled: top of $build synthesized in $(( $(date +%s) - start )) s"

# laypnr reads no parameter list on an instance. Each box keeps its module's
# name, the values are recorded, and the link checks every pin of the box
# against the routed unit.
grep -o -E '^ +tpz_[a-z_]+ #\(.*\) \\[^ ]+' "$out/top/$top.boxed.v" \
  > "$out/top/box_parameters.txt" || true
sed -E 's/^( +tpz_[a-z_]+) #\(.*\) (\\[^ ]+ +\()$/\1 \2/' "$out/top/$top.boxed.v" \
  > "$out/top/$top.v"
if grep -q -E '^ +tpz_[a-z_]+ #\(' "$out/top/$top.v"; then
  echo "assembled: a parameter list is left on a unit of $out/top/$top.v" >&2
  exit 1
fi

# Timing of the whole build, one corner a run to bound the memory
rm -rf "$out/reports"/*
for corner in $CORNERS; do
  mkdir -p "$out/reports/$corner"
  start=$(date +%s)
  status=0
  CORNERS=$corner ASSEMBLED_TOP=$top ASSEMBLED_NETLIST="$out/top/$top.v" \
  ASSEMBLED_UNITS="$out/units.txt" ASSEMBLED_SDC="$root/syn/pnr/assembled.sdc" \
  ASSEMBLED_REPORTS="$out/reports/$corner" \
    laypnr -no_init -no_splash -threads "$cores" -exit "$root/syn/pnr/assembled.tcl" \
    > "$out/timing_$corner.log" 2>&1 || status=$?
  echo "assembled: $build timed at $corner in $(( $(date +%s) - start )) s with status $status" \
    | tee -a "$out/time.rpt"
  if (( status != 0 )); then
    grep -E '^(Error|\[ERROR)' "$out/timing_$corner.log" | head -20 >&2
    exit 1
  fi
  cat "$out/reports/$corner/assembled.rpt" >> "$out/reports/assembled.rpt"
done
