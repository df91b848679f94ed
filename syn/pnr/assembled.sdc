# =============================================================================
# assembled.sdc : block port budgets for timing the joined units
# =============================================================================
# Times in picoseconds, the unit of the ASAP7 libraries

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_port   clk_i
set reset_port   rst_ni
set clock_period 3000

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The block's own budgets, counted from the clock edge at its port. Unit
# ports inside the block get none, so each path between units is timed whole.
set input_max  [expr {0.4 * $clock_period}]
set input_min  0
set output_max [expr {0.4 * $clock_period}]
set output_min 0

set timed_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni [list $clock_port $reset_port]} {
    lappend timed_inputs $port
  }
}

set_input_delay  -clock core_clk -max $input_max  $timed_inputs
set_input_delay  -clock core_clk -min $input_min  $timed_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# The reset input is asynchronous and reaches only the clear pins of the
# reset synchronizer, whose release is timed from its registers on.
set_false_path -from [get_ports $reset_port]
