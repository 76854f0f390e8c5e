# ============================================================================
# bhn.sdc : block clock and port delays
# ============================================================================
current_design bhn_top

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# Times are in ps and loads in fF, the units of the ASAP7 libraries.
#
#   clock_uncertainty_setup  jitter and the skew that estimation misses
#   clock_uncertainty_hold   hold checks launch and capture on one edge, so
#                            jitter drops out, and the skew of the built
#                            tree is propagated; what remains is the error
#                            of the wire estimate
set clock_period             1875
set clock_uncertainty_setup  50
set clock_uncertainty_hold   10

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $clock_uncertainty_setup [get_clocks clk]
set_clock_uncertainty -hold $clock_uncertainty_hold [get_clocks clk]

# ----------------------------------------------------------------------------
# Neighbour clock
# ----------------------------------------------------------------------------
# The neighbours in the mesh, the memory controller and the DMA agent are
# clocked from the same tree as this block, so their registers see the
# insertion delay of this block's own registers at every corner. The port
# delays therefore count from the arrival of clk at one register of this
# block, given as -reference_pin. Before the tree is built that arrival is
# the ideal edge, as at every other register, and behind the tree it is the
# propagated arrival at each corner.
#
# clk has no ideal latency. The layout's timer counts a reference pin
# without it before the tree, so a latency on clk would shift every port
# path by its value until then.
#
#   reference_register  a one-bit control register of the APB register
#                       file, present in every build. The trailing * takes
#                       the suffix that synthesis adds to a register's
#                       name. In the routed small build (make pnr) its
#                       clock arrives 4 ps after the median register at
#                       WC (362 ps) and 2 ps before it at BC (203 ps), and
#                       every register's within 25 ps of it
set reference_register u_regs.flush_start_reg
set reference_pin      [get_pins $reference_register*/CLK]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every mesh, AXI and APB port meets a register of the neighbour on the far
# side, clocked as the reference register is. Both ends of a link keep one
# hold budget: a pin changes no earlier than 5 percent of the period after
# the reference edge, and a pin is sampled on the assumption that it does
# not change earlier. The minimum output delay is the negative of that
# budget, so the block's own hold check holds its outputs to it.
#
#   input_delay_max   the neighbour's clock-to-output, logic and wire use
#                     40 percent of the period before the pin
#   input_delay_min   the neighbour's pin changes no earlier than the hold
#                     budget after the edge
#   output_delay_max  the neighbour's logic, wire and setup use 40 percent
#                     of the period after the pin
#   output_delay_min  the pin changes no earlier than the hold budget after
#                     the edge, which the neighbour's register counts on
set hold_budget        [expr {0.05 * $clock_period}]
set input_delay_max    [expr {0.40 * $clock_period}]
set input_delay_min    $hold_budget
set output_delay_max   [expr {0.40 * $clock_period}]
set output_delay_min   [expr {-$hold_budget}]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay  -min $input_delay_min  -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference_pin [all_outputs]

# ----------------------------------------------------------------------------
# Reset before placement
# ----------------------------------------------------------------------------
# rst_n reaches every control register as one unbuffered net until the
# layout's placement buffers it, so its paths are cut for synthesis,
# floorplan and placement. The layout's clock tree step takes this cut back
# (syn/layout/time_reset.tcl), so repair and the routed figures time the
# reset with the port delays above.
set_false_path -from [get_ports rst_n]

# ----------------------------------------------------------------------------
# Slice strap
# ----------------------------------------------------------------------------
# slice_id is static while the slice is out of reset, so it has no delay to
# meet (Bayburt-HN Interface Specification, section 3).
set_false_path -from [get_ports slice_id*]

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
