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
# Every mesh, AXI and APB port meets a register on the far side, which keeps
# 40 percent of the period for its own wire and logic.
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
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
