# ============================================================================
# hold_outputs.tcl : hold repair of the outputs with a wider margin
# ============================================================================
# Runs after the repair of global routing, or after clock tree synthesis
# where HOLD_OUTPUTS_ROUTED is 0. In the routed and extracted layouts the
# outputs came out 20 to 45 ps earlier at BC than the repair of global
# routing estimates (egress flit bits at -2.3 and -24.5 ps after repair to +20 ps),
# while register-to-register paths moved by about 10 ps. The outputs are
# therefore repaired once more against a minimum output delay that keeps
# output_margin more in hand, and the block constraint is put back before
# anything is written, so the routed figures time the outputs against it.
set output_margin 60

set clock_period  [get_property [get_clocks clk] period]
set hold_budget   [expr {0.05 * $clock_period}]
set reference_pin [get_pins u_regs.flush_start_reg*/CLK]

set routed $::env(HOLD_OUTPUTS_ROUTED)

if {$routed} {
  global_route -start_incremental
}
set_output_delay -min [expr {-$hold_budget - $output_margin}] -clock clk \
  -reference_pin $reference_pin [all_outputs]
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
set_output_delay -min [expr {-$hold_budget}] -clock clk -reference_pin $reference_pin [all_outputs]
detailed_placement
check_placement -verbose
if {$routed} {
  global_route -end_incremental
  estimate_parasitics -global_routing
}
puts "hold_outputs: outputs repaired with $output_margin ps beyond the hold margin"
