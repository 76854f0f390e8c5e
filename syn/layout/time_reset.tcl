# ============================================================================
# time_reset.tcl : time the reset input from clock tree synthesis on
# ============================================================================
# Placement has buffered rst_n by now. Taking back the cut of the block
# constraints lets repair see the reset paths, and the constraints written
# after this step carry no cut, so the routed figures include them.
unset_path_exceptions -from [get_ports rst_n]
puts "time_reset: paths from rst_n are timed from here on"
