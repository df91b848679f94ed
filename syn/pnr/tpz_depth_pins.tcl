# =============================================================================
# tpz_depth_pins.tcl : depth unit port groups by die edge
# =============================================================================
# Pins of one port group go to one edge: the early quad path on the left, the
# retired beats in on the right and out on the top, and the tile buffer, load
# writes and jobs on the bottom. The descriptor bits, most of which have no
# sink, share the left edge with the smallest routed group.
#
# The ready of the blend side reaches the ready of the retire side through
# three gates within the 40% port budgets, so both handshakes are kept at the
# upper end of the right edge, next to the top edge.

set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set height [expr {[[$block getDieArea] yMax] / double($dbu)}]

set region_of_group [list \
  {^(retire_valid_i|retire_ready_o|blend_valid_o|blend_ready_i)$} \
    [format "right:%.2f-%.2f" [expr {0.85 * $height}] $height] \
  {^(quad_|issue_|desc_i)}                     left:* \
  {^retire_}                                   right:* \
  {^blend_}                                    top:* \
  {^(tb_|load_wr_|job_|part_i|rejects_|kept_)} bottom:*]

set region_pins [dict create]
foreach {pattern region} $region_of_group {
  dict set region_pins $region {}
}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  foreach {pattern region} $region_of_group {
    if {[regexp $pattern $name]} {
      dict lappend region_pins $region $name
      break
    }
  }
}

dict for {region names} $region_pins {
  if {[llength $names] == 0} {
    error "no depth unit ports matched for region $region"
  }
  puts "depth pins: [llength $names] in region $region"
  set_io_pin_constraint -pin_names $names -region $region
}
