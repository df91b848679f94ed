# =============================================================================
# constraints.sdc : 333 MHz core clock and port budgets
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
set input_max  [expr {0.4 * $clock_period}]
set input_min  0
set output_max [expr {0.4 * $clock_period}]
set output_min 0

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports $clock_port]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports $reset_port]]

set_input_delay  -clock core_clk -max $input_max  $data_inputs
set_input_delay  -clock core_clk -min $input_min  $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# The reset input is asynchronous and its release is synchronized inside the
# core, so no path from the port is timed. The reset tree is left unbuffered
# until placement, which is why it is also kept out of synthesis timing.
set_false_path -from [get_ports $reset_port]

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
