# ============================================================================
# bhn.sdc : block clock and port delays
# ============================================================================
current_design bhn_top

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# Times are in ps and loads in fF, the units of the ASAP7 libraries.
set clock_period       1875
set clock_uncertainty  50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every mesh, AXI and APB port meets a register of the neighbour on the far
# side. Delays count from the edge of clk at its port, so the neighbour's
# register is taken to be clocked at that edge, without a tree of its own.
#
#   input_delay_max   the neighbour's clock-to-output, logic and wire use
#                     40 percent of the period before the pin
#   input_delay_min   a register of the neighbour drives the pin straight,
#                     with 5 percent of the period of clock-to-output and
#                     wire
#   output_delay_max  the neighbour's logic, wire and setup use 40 percent
#                     of the period after the pin
#   output_delay_min  the neighbour's register needs no hold time at the
#                     pin
set input_delay_max    [expr {0.40 * $clock_period}]
set input_delay_min    [expr {0.05 * $clock_period}]
set output_delay_max   [expr {0.40 * $clock_period}]
set output_delay_min   0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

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
