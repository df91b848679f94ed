#!/usr/bin/env bash
# =============================================================================
# synth.sh : gatesyn run of one build at the ASAP7 slow corner
# =============================================================================
# usage: tools/synth.sh BUILD(base|wide) FILELIST SDC OUTDIR
#   SYNTH_TOP      top module, tpz_top_BUILD if unset (a unit for a trial run)
#   SYNTH_THREADS  threads, all cores if unset
#   SYNTH_TIMEOUT  wall-clock limit in seconds, 3600 if unset
#   SYNTH_MARGIN   slack in ps under which near.rpt lists an endpoint, 150 if
#                  unset
#   SYNTH_UNITS    0 skips the second run that counts cells by unit
set -euo pipefail
build=$1
filelist=$2
sdc=$3
out=$4
top=${SYNTH_TOP:-tpz_top_$build}
threads=${SYNTH_THREADS:-$(nproc)}
limit=${SYNTH_TIMEOUT:-3600}
margin=${SYNTH_MARGIN:-150}

platform=${FLOW_HOME:?FLOW_HOME must point to the flow scripts}/platforms/asap7
lib_dir=$platform/lib/NLDM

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
rm -f "$out"/*.json "$out"/*.rpt
script="
foreach lib {${libs[*]}} { read_liberty \$lib }
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads
set_memory_limit 4096
set_design_rules -same_polarity
read_rtl -top $top -define TPZ_MACROS ${read_words[*]}
read_sdc $sdc
synthesize -profile
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_memories > $out/memories.rpt
report_cell_usage -flat > $out/cells.rpt
report_checks -path_count 20 > $out/paths.rpt
report_checks -path_count 5000 -slack_max 0 -format end > $out/violators.rpt
report_checks -path_count 5000 -slack_max $margin -format end > $out/near.rpt
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_count 20000 -slack_max $margin -format end > $out/registers.rpt
write_netlist $out/$top.v

# Worst path into each unit
set units {}
foreach cell [get_cells *] {
  if {[regexp {^((u_core[.])?u_[A-Za-z0-9_]+)[.]} [get_full_name \$cell] -> unit]} {
    dict set units \$unit 1
  }
}
foreach unit [lsort [dict keys \$units]] {
  report_checks -to [get_cells \$unit.*] >> $out/unit_paths.rpt
}
"

# The same design with every module kept apart but optimised across its
# borders, written flat with each cell named by its module path, for the
# count of cells by unit. The flat run above gives every other figure.
unit_script="
foreach lib {${libs[*]}} { read_liberty \$lib }
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads
set_memory_limit 4096
set_design_rules -same_polarity
set_keep_hierarchy -all -across
read_rtl -top $top -define TPZ_MACROS ${read_words[*]}
read_sdc $sdc
synthesize
report_results > $out/unit_results.rpt
write_netlist -flat -paths $out/units.v
"

# A run past the limit is stopped, so a stuck run fails instead of stalling
# the flow
run_gatesyn() {
  local record=$1 log=$2 text=$3 begin status=0
  begin=$(date +%s)
  timeout "$limit" gatesyn --run-record "$record" -e "$text" > "$log" 2>&1 || status=$?
  echo "synth: $top $(basename "$log" .log) ran $(( $(date +%s) - begin )) s on $threads threads" \
    | tee -a "$out/time.rpt"
  if (( status != 0 )); then
    tail -20 "$log" >&2
    echo "synth: $top failed with status $status ($log)" >&2
    exit 1
  fi
}

rm -f "$out/time.rpt" "$out/units.v"
run_gatesyn "$out/run.json" "$out/synth.log" "$script"
if [[ ${SYNTH_UNITS:-1} == 1 ]]; then
  run_gatesyn "$out/unit_run.json" "$out/unit_synth.log" "$unit_script"
fi

# Worst slack of each unit with its path, and its count of failing endpoints
unit_of='function unit_of(name,   part, n) {
           n = split(name, part, /[.\/]/)
           return (n > 2 && part[1] == "u_core") ? part[1] "." part[2] : (n > 1) ? part[1] : "(top)"
         }'
awk "$unit_of"'
     FNR == 1 { file++ }
     file == 1 && /^Endpoint/ { name = $2; sub(/,$/, "", name); failing[unit_of(name)]++ }
     file == 2 && /^Endpoint/ { name = $2; sub(/,$/, "", name); unit = unit_of(name)
                                 slack[unit] = $4; end[unit] = name; want = 1 }
     file == 2 && /^Startpoint/ && want { begin[unit] = $2; sub(/,$/, "", begin[unit]); want = 0 }
     END { for (u in slack) printf "%-26s %10.1f %6d  %s -> %s\n", u, slack[u], failing[u] + 0, begin[u], end[u]
           for (u in failing) if (!(u in slack)) printf "%-26s %10s %6d\n", u, "-", failing[u] }' \
  "$out/violators.rpt" "$out/unit_paths.rpt" | sort -k2,2g > "$out/units.rpt"

# Cells, registers and macros of each unit
if [[ -f $out/units.v ]]; then
  awk "$unit_of"'
       /^  [A-Za-z0-9_]+ [^ ]+ +\($/ {
         type = $1; name = $2; sub(/^\\/, "", name)
         unit = unit_of(name); cells[unit]++; total++
         if (type ~ /^(DFF|DHL|DLL|SDF)/) { regs[unit]++; all_regs++ }
         if (type ~ /^fake(ram|regfile)/) { macros[unit]++; all_macros++; shape[unit, type]++; types[type] = 1 }
       }
       END {
         printf "%-26s %10s %10s %7s  %s\n", "unit", "cells", "registers", "macros", "macro shapes"
         printf "%-26s %10d %10d %7d\n", "total", total, all_regs + 0, all_macros + 0
         for (u in cells) {
           list = ""
           for (t in types) if ((u, t) in shape) list = list sprintf("%s%d %s", list == "" ? "" : ", ", shape[u, t], t)
           printf "%-26s %10d %10d %7d  %s\n", u, cells[u], regs[u] + 0, macros[u] + 0, list
         }
       }' "$out/units.v" | { read -r header; read -r total; echo "$header"; sort -k2,2nr; echo "$total"; } \
    > "$out/unit_cells.rpt"
  rm -f "$out/units.v"
fi

cat "$out/results.rpt"
echo "units (worst slack, failing endpoints, worst path):"
cat "$out/units.rpt"
if [[ -f $out/unit_cells.rpt ]]; then
  echo "units (cells, registers, macros):"
  cat "$out/unit_cells.rpt"
fi
