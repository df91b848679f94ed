# =============================================================================
# assembled.tcl : timing of the routed units joined by the top netlist
# =============================================================================
set top_module $::env(ASSEMBLED_TOP)
set report_dir $::env(ASSEMBLED_REPORTS)
set summary    $report_dir/assembled.rpt
set path_file  $report_dir/paths.rpt
close [open $summary w]
close [open $path_file w]

proc summary_line {text} {
  set channel [open $::summary a]
  puts $channel $text
  close $channel
}

# Ready chains through several units, each timed through one unit port
set chains {
  walker_ready  tpz_walker prim_ready_o
  setup_ready   tpz_setup  tri_ready_o
  depth_retire  tpz_depth  retire_ready_o
}

# Paths listed per model, corner and check
set listed_paths 25
set searched_paths 4000

# -----------------------------------------------------------------------------
# Libraries, netlists and parasitics
# -----------------------------------------------------------------------------
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}

# Unit list: module, routed netlist, parasitics
set units {}
set channel [open $::env(ASSEMBLED_UNITS)]
while {[gets $channel line] >= 0} {
  if {[llength $line] != 3} {
    error "unit list line not understood: $line"
  }
  lappend units $line
}
close $channel

read_verilog $::env(ASSEMBLED_NETLIST)
foreach unit $units {
  lassign $unit module netlist spef
  read_verilog $netlist
}
link_design $top_module

# Every box of the top must be a routed unit, each placed exactly once
set instance_of [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set module [get_property $cell ref_name]
  if {[get_property $cell is_hierarchical]} {
    dict lappend instance_of $module $name
  } elseif {[llength [get_lib_cells -quiet -of_objects $cell]] == 0} {
    error "box $name ($module) has no routed netlist"
  }
}
foreach unit $units {
  lassign $unit module netlist spef
  if {![dict exists $instance_of $module] || [llength [dict get $instance_of $module]] != 1} {
    error "unit $module is not placed exactly once in $top_module"
  }
  summary_line "unit $module [dict get $instance_of $module] netlist read"
}
if {[dict size $instance_of] != [llength $units]} {
  error "the top holds [dict size $instance_of] units and the list names [llength $units]"
}

read_sdc $::env(ASSEMBLED_SDC)
set_propagated_clock [all_clocks]
set period [get_property [get_clocks core_clk] period]

foreach unit $units {
  lassign $unit module netlist spef
  read_spef -path [dict get $instance_of $module] $spef
  summary_line "unit $module parasitics read"
}

report_parasitic_annotation > $report_dir/annotation.rpt
set channel [open $report_dir/annotation.rpt]
set annotation [read $channel]
close $channel
if {![regexp {Found (\d+) unannotated drivers} $annotation -> unannotated] ||
    ![regexp {Found (\d+) partially unannotated drivers} $annotation -> partial]} {
  error "parasitic annotation report not understood"
}
summary_line "annotation unannotated $unannotated partial $partial"

# Every port pin of every unit, through which each path between units passes
set unit_pins {}
dict for {module instances} $instance_of {
  lappend unit_pins {*}[get_pins [lindex $instances 0]/*]
}

# -----------------------------------------------------------------------------
# Reference registers
# -----------------------------------------------------------------------------
# Each unit's port budgets were counted from the clock at its first
# flip-flop by name, so the same register is found here in every unit
set reference_names [dict create]
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[regexp {^([^/]+)/(.+)/CLK$} $name -> instance register]} {
    dict lappend reference_names $instance $register
  }
}
set reference_of [dict create]
foreach unit $units {
  lassign $unit module netlist spef
  set instance [dict get $instance_of $module]
  if {![dict exists $reference_names $instance]} {
    error "unit $module has no flip-flop"
  }
  dict set reference_of $instance \
    $instance/[lindex [lsort [dict get $reference_names $instance]] 0]
}

# Clock arrival at a reference register, the latest at WC and the earliest at
# BC. The timer gives the extremes over the corners read, and every cell is
# slower at WC.
set arrival_of_corner {WC arrival_max_rise BC arrival_min_rise}

proc reference_latency {register corner} {
  set pin [get_pins -quiet $register/CLK]
  if {[llength $pin] != 1} {
    error "no clock pin on reference register $register"
  }
  return [get_property $pin [dict get $::arrival_of_corner $corner]]
}

# -----------------------------------------------------------------------------
# Reports of one clock model in one corner
# -----------------------------------------------------------------------------
proc owner_of {pin} {
  set name [get_full_name $pin]
  if {[regexp {^([^/]+)/} $name -> instance] && [dict exists $::reference_of $instance]} {
    return $instance
  }
  if {[get_property $pin is_port]} {
    return port
  }
  return top
}

proc path_owners {end} {
  set owners {}
  foreach point [get_property $end points] {
    set owner [owner_of [get_property $point pin]]
    if {[lindex $owners end] ne $owner} {
      lappend owners $owner
    }
  }
  return [join $owners ,]
}

proc path_words {end} {
  return [format "%.1f %s %s %s" [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] \
    [get_full_name [get_property $end endpoint]] [path_owners $end]]
}

proc report_model {model corner} {
  foreach check {max min} {
    set ends [find_timing_paths -path_delay $check -scenes $corner \
      -group_path_count $::searched_paths -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      error "no timed path for $model $corner $check"
    }

    # Worst slack, and every failing endpoint
    set worst [get_property [lindex $ends 0] slack]
    set failing [find_timing_paths -path_delay $check -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
    set total 0.0
    foreach end $failing {
      set total [expr {$total + [get_property $end slack]}]
    }
    summary_line [format "worst %s %s %s %.1f tns %.1f failing %d" \
      $model $corner $check $worst $total [llength $failing]]

    # Worst failing paths, then the worst paths that start in one unit, or in
    # the top's own registers, and end in another
    set count 0
    foreach end $ends {
      if {[get_property $end slack] >= 0 || $count == $::listed_paths} {
        break
      }
      summary_line "failing $model $corner $check [path_words $end]"
      incr count
    }
    set count 0
    set crossing [find_timing_paths -through $::unit_pins -path_delay $check -scenes $corner \
      -group_path_count $::searched_paths -endpoint_path_count 1 -sort_by_slack]
    foreach end $crossing {
      if {$count == $::listed_paths} {
        break
      }
      set start_owner [owner_of [get_property $end startpoint]]
      set end_owner [owner_of [get_property $end endpoint]]
      if {$start_owner ne $end_owner && "port" ni [list $start_owner $end_owner]} {
        summary_line "crossing $model $corner $check [path_words $end]"
        incr count
      }
    }

    set channel [open $::path_file a]
    puts $channel "model $model corner $corner path_delay $check"
    close $channel
    report_checks -path_delay $check -scenes $corner -group_path_count 2 \
      -format full_clock -digits 1 >> $::path_file
  }

  # Chains through several units
  foreach {chain module port} $::chains {
    set pin [get_pins [dict get $::instance_of $module]/$port]
    foreach check {max min} {
      set ends [find_timing_paths -through $pin -path_delay $check -scenes $corner]
      if {[llength $ends] == 0} {
        error "no timed path through $module/$port"
      }
      summary_line "chain $chain $model $corner $check [path_words [lindex $ends 0]]"
    }
  }
}

# -----------------------------------------------------------------------------
# Raw trees
# -----------------------------------------------------------------------------
# One ideal clock at the block's port. Each unit's own tree starts at its
# clock pin with no wire before it, and the top's own registers (the reset
# synchronizer and the render-stream slices) have no tree at all.
foreach corner $::env(CORNERS) {
  foreach unit $units {
    lassign $unit module netlist spef
    set instance [dict get $instance_of $module]
    set register [dict get $reference_of $instance]
    summary_line [format "latency raw %s %s %s %.1f" $corner $instance $register \
      [reference_latency $register $corner]]
  }
  report_model raw $corner
}

# -----------------------------------------------------------------------------
# Balanced trees
# -----------------------------------------------------------------------------
# A clock of the same period starts at each unit's clock pin, and its source
# latency stands for a top-level tree that brings every unit's reference
# register to the latest reference latency of the corner. The top's own
# registers and the port budgets get that latency too. The balance is made
# anew in each corner.
set unit_clocks [dict create]
foreach unit $units {
  lassign $unit module netlist spef
  set instance [dict get $instance_of $module]
  set clock clk_[regsub {^tpz_} $module {}]
  create_clock -name $clock -period $period [get_pins $instance/clk_i]
  dict set unit_clocks $instance $clock
}
set_propagated_clock [all_clocks]

foreach corner $::env(CORNERS) {
  set_clock_latency -source 0 [all_clocks]
  set latency [dict create]
  dict for {instance clock} $unit_clocks {
    dict set latency $instance \
      [reference_latency [dict get $reference_of $instance] $corner]
  }
  set target [tcl::mathfunc::max {*}[dict values $latency]]

  set_clock_latency -source $target [get_clocks core_clk]
  dict for {instance clock} $unit_clocks {
    set added [expr {$target - [dict get $latency $instance]}]
    set_clock_latency -source $added [get_clocks $clock]
    summary_line [format "latency balanced %s %s %.1f added %.1f" \
      $corner $instance [dict get $latency $instance] $added]
  }
  summary_line [format "target balanced %s %.1f" $corner $target]
  report_model balanced $corner
}

summary_line "done"
