# =============================================================================
# tpz_depth_pins.tcl : depth unit port groups by die edge
# =============================================================================
# Pins of one port group go to one edge: the early quad path on the left, the
# retired beats in on the right and out on the top, and the tile buffer, load
# writes and jobs on the bottom. The descriptor bits, most of which have no
# sink, share the left edge with the smallest routed group.

set edge_of_group {
  {^(quad_|issue_|desc_i)}                    left
  {^retire_}                                  right
  {^blend_}                                   top
  {^(tb_|load_wr_|job_|part_i|rejects_|kept_)} bottom
}

set edge_pins [dict create left {} right {} top {} bottom {}]
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  foreach {pattern edge} $edge_of_group {
    if {[regexp $pattern $name]} {
      dict lappend edge_pins $edge $name
      break
    }
  }
}

dict for {edge names} $edge_pins {
  if {[llength $names] == 0} {
    error "no depth unit ports matched for the $edge edge"
  }
  puts "depth pins: [llength $names] on the $edge edge"
  set_io_pin_constraint -pin_names $names -region $edge:*
}
