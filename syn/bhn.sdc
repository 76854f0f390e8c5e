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

# The neighbours in the mesh, the memory controller and the DMA agent are
# clocked from the same tree as this block, so their registers see about
# the same insertion delay. The port delays count from clk_mesh, a virtual
# clock whose source latency stands for that delay, and clk takes the same
# value as its ideal latency until its tree is built. A port path then
# sees no latency before the tree, and the tree's own latency on this side
# after it.
#
#   mesh_latency  one value for both corners: the small build's clock tree
#                 reached its registers after 230 to 260 ps at BC and 330
#                 to 430 ps at WC. 340 ps keeps an input, which arrives at
#                 least 5 percent of the period after the neighbour's
#                 clock, clear of hold at the late registers of WC, and an
#                 output, which has the same 5 percent on the far side, clear
#                 of hold at the early registers of BC. The large build's
#                 tree is longer (about 580 ps at WC), so its inputs take
#                 hold buffers at WC
set mesh_latency             340

create_clock -name clk_mesh -period $clock_period
set_clock_latency $mesh_latency [get_clocks clk]
set_clock_latency -source $mesh_latency [get_clocks clk_mesh]
set_clock_uncertainty -setup $clock_uncertainty_setup [all_clocks]
set_clock_uncertainty -hold $clock_uncertainty_hold [all_clocks]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every mesh, AXI and APB port meets a register of the neighbour on the far
# side, clocked by clk_mesh.
#
#   input_delay_max   the neighbour's clock-to-output, logic and wire use
#                     40 percent of the period before the pin
#   input_delay_min   a register of the neighbour drives the pin straight,
#                     with 5 percent of the period of clock-to-output and
#                     wire
#   output_delay_max  the neighbour's logic, wire and setup use 40 percent
#                     of the period after the pin
#   output_delay_min  the pin reaches the neighbour's register straight,
#                     through 5 percent of the period of wire and input
#                     buffer, as the inputs of this block do, and that
#                     register's hold time is taken as nil
set input_delay_max    [expr {0.40 * $clock_period}]
set input_delay_min    [expr {0.05 * $clock_period}]
set output_delay_max   [expr {0.40 * $clock_period}]
set output_delay_min   [expr {0.05 * $clock_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk_mesh $data_inputs
set_input_delay  -min $input_delay_min  -clock clk_mesh $data_inputs
set_output_delay -max $output_delay_max -clock clk_mesh [all_outputs]
set_output_delay -min $output_delay_min -clock clk_mesh [all_outputs]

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
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
