# =============================================================================
# time_resets.tcl : time the reset tree from the clock tree on
# =============================================================================
# Placement has buffered the reset net by now, so the exception that kept
# recovery and removal out of earlier timing is taken off. The clock tree
# step then repairs hold on these paths, and routed timing covers them.
unset_path_exceptions -to [all_registers -async_pins]
