# ============================================================================
# signoff.tcl : routed figures of the final step
# ============================================================================
# Runs after the final report, on the extracted parasitics of the routed
# design. Each figure is one line of name and value in 6_signoff.rpt.
set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff_lines {}

proc signoff_put {name value} {
  upvar 1 signoff_lines lines
  lappend lines [format "%-24s %s" $name $value]
}

# ----------------------------------------------------------------------------
# Timing by corner
# ----------------------------------------------------------------------------
signoff_put setup_wns_wc_ps [format %.1f [worst_slack -max -corner WC]]
signoff_put setup_tns_wc_ps [format %.1f [total_negative_slack -max -corner WC]]
signoff_put hold_wns_bc_ps  [format %.1f [worst_slack -min -corner BC]]
signoff_put setup_wns_bc_ps [format %.1f [worst_slack -max -corner BC]]
signoff_put hold_wns_wc_ps  [format %.1f [worst_slack -min -corner WC]]

# ----------------------------------------------------------------------------
# Area and macros
# ----------------------------------------------------------------------------
# Fillers are left out of the utilization; taps, buffers and the clock
# tree count, as in the flow's own design area.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set die   [$block getDieArea]
set core_area [expr {double([$core dx]) * [$core dy] / $units / $units}]
set die_area  [expr {double([$die dx]) * [$die dy] / $units / $units}]

set cell_area  0.0
set macro_area 0.0
set macros     [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units / $units}]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] ne "CORE_SPACER"} {
    set cell_area [expr {$cell_area + $area}]
  }
}
set macro_count 0
dict for {name count} $macros {
  incr macro_count $count
}

signoff_put die_area_um2    [format %.1f $die_area]
signoff_put core_area_um2   [format %.1f $core_area]
signoff_put cell_area_um2   [format %.1f $cell_area]
signoff_put macro_area_um2  [format %.1f $macro_area]
signoff_put utilization_pct [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
signoff_put macro_count     $macro_count
foreach name [lsort [dict keys $macros]] {
  signoff_put macro:$name [dict get $macros $name]
}

# ----------------------------------------------------------------------------
# Wiring
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is counted as unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_put unrouted_nets $unrouted
signoff_put antenna_violations [check_antennas \
  -report_file [file join $::env(REPORTS_DIR) 6_signoff_antennas.log]]

set channel [open $signoff_file w]
puts $channel [join $signoff_lines "\n"]
close $channel
puts "signoff: figures written to $signoff_file"
