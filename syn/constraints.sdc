# =============================================================================
# constraints.sdc : 333 MHz core clock and port budgets
# =============================================================================
# Times in picoseconds, the unit of the ASAP7 libraries

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_port   clk_i
set clock_period 3000

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every port but the clock gets a late and an early figure. The same figures
# hold when one unit is laid out alone, whose ports then face the registers of
# its neighbours, and the reset input of a unit is the released output of the
# synchronizer, so it is budgeted like data.
set input_max  [expr {0.4 * $clock_period}]
set input_min  0
set output_max [expr {0.4 * $clock_period}]
set output_min 0

set timed_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports $clock_port]]

set_input_delay  -clock core_clk -max $input_max  $timed_inputs
set_input_delay  -clock core_clk -min $input_min  $timed_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# -----------------------------------------------------------------------------
# Port clock latency
# -----------------------------------------------------------------------------
# In the assembled core every port of a unit faces registers on the same clock
# tree as its own. A unit laid out alone has a tree of its own, with some
# 270 ps of insertion delay at the fast corner, and budgets counted from the
# ideal clock edge made hold repair pad every input for all of it (12,000 to
# 31,000 buffers in the depth unit). The budgets are therefore counted from
# the clock at one flip-flop of the unit, the first by name, which carries the
# unit's own insertion delay at each corner once the tree is built and none
# before. The figures above stay, and the reference register's latency is
# reported with the routed slack.
set reference_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[regexp {/CLK$} $name]} {
    lappend reference_names $name
  }
}

if {[llength $reference_names] > 0} {
  set reference_pin [get_pins [lindex [lsort $reference_names] 0]]

  set_input_delay  -clock core_clk -max $input_max  -reference_pin $reference_pin $timed_inputs
  set_input_delay  -clock core_clk -min $input_min  -reference_pin $reference_pin $timed_inputs
  set_output_delay -clock core_clk -max $output_max -reference_pin $reference_pin [all_outputs]
  set_output_delay -clock core_clk -min $output_min -reference_pin $reference_pin [all_outputs]
}

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# Recovery and removal at the asynchronous clear pins are not timed before
# placement, because the reset net is one unbuffered net to every register
# until layout buffers it. The layout removes this exception before the clock
# tree is built (syn/pnr/time_resets.tcl), so routed timing covers them.
set_false_path -to [all_registers -async_pins]

# -----------------------------------------------------------------------------
# Design rules
# -----------------------------------------------------------------------------
# Design-rule limits on the whole design, which synthesis and the repair step
# of layout both apply. The transition limit is the default of the ASAP7
# libraries. Synthesis still leaves some wide nets to layout, so its netlist
# timing report can show them unbuffered.
set max_fanout     32
set max_transition 320

set_max_fanout     $max_fanout     [current_design]
set_max_transition $max_transition [current_design]
