# ============================================================================
# synth.tcl : gatesyn synthesis and reports of one build
# ============================================================================
lassign $argv build_list sdc_file out_dir thread_count macro_cells lib_files lef_files rc_file memory_limit \
    aim_share

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# A -G value seen first wins, as slang takes it.
set rtl_options [list -top bhn_top]
set sources     {}
set parameters  [dict create]

proc read_list {path} {
  global rtl_options sources parameters
  set words [regexp -all -inline {\S+} [regsub -all -line {//.*$} [read_text $path] {}]]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word in {-f -F}} {
      read_list [lindex $words [incr index]]
    } elseif {[regexp {^-G([A-Za-z_]\w*)=(.+)$} $word -> name value]} {
      if {![dict exists $parameters $name]} {
        dict set parameters $name $value
      }
    } elseif {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend rtl_options -include $folder
      }
    } elseif {[string match {[-+]*} $word]} {
      error "synth.tcl: word '$word' of $path is not understood"
    } else {
      lappend sources $word
    }
  }
}

read_list $build_list
dict for {name value} $parameters {
  lappend rtl_options -parameter $name=$value
}

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
set_thread_count $thread_count
set_memory_limit $memory_limit
read_liberty -cache $out_dir/../libcache {*}$lib_files
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef {*}$lef_files
flow_source $rc_file
set_design_rules -same_polarity
read_rtl {*}$rtl_options {*}$sources
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis and reports
# ----------------------------------------------------------------------------
# gatesyn builds to its own layout estimate, with no margin, while the
# verdict below times ideal clocks and unbuffered wires from the die area.
# The netlist is therefore built for a share of the period (aim), and every
# report still times the full period of the constraints.
set_layout_estimate -figures [list aim $aim_share]

set start_seconds [clock seconds]
synthesize -effort medium -stages $out_dir/stages
set synth_seconds [expr {[clock seconds] - $start_seconds}]

report_results                                             > $out_dir/results.txt
report_cell_usage -flat                                    > $out_dir/cells.txt
report_design_area                                         > $out_dir/area.txt
report_memories                                            > $out_dir/memories.txt
report_checks -path_count 20                               > $out_dir/paths.txt
report_checks -path_count 1000 -format end                 > $out_dir/endpoints.txt
report_checks -path_count 20 -no_wires                     > $out_dir/paths_no_wires.txt
report_checks -slack_max 0 -path_count 1000000 -format end > $out_dir/failing_endpoints.txt
report_estimate -path_count 4                              > $out_dir/estimate.txt
report_check_types                                         > $out_dir/design_rules.txt
write_netlist $out_dir/netlist.v

# ----------------------------------------------------------------------------
# Failing endpoints by register family
# ----------------------------------------------------------------------------
# A family is a register name without its cell suffix and with each bit
# index written as [*].
proc family_of {pin} {
  regsub {/[^/]*$} [string trimleft $pin \\] {} name
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set families [dict create]
set failing  0
set unparsed 0
foreach line [split [read_text $out_dir/failing_endpoints.txt] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end_pin slack start_pin]} {
    incr failing
    dict lappend families "[family_of $start_pin] -> [family_of $end_pin]" $slack
  } elseif {$line ni {"" "no path is found"}} {
    incr unparsed
  }
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# A missing figure leaves its variable unset, which stops the script.
set results [read_text $out_dir/results.txt]
set cells   [read_text $out_dir/cells.txt]
set netlist [read_text $out_dir/netlist.v]
regexp -line {^cells (\S+)} $results -> cell_count
regexp -line {^registers (\S+)} $results -> register_count
regexp -line {^area (\S+)} $results -> total_area
regexp {^Endpoint \S+, slack (\S+)} [read_text $out_dir/paths_no_wires.txt] -> no_wire_slack

set macro_lines {}
set macro_area  0.0
foreach cell $macro_cells {
  set area 0.0
  regexp -line "^\\s*\\d+\\s+(\\S+)\\s+$cell\\s*\$" $cells -> area
  set macro_area [expr {$macro_area + $area}]
  set names [lmap {match name} [regexp -all -inline -line "^\\s*$cell\\s+\\\\?(\\S+)" $netlist] {set name}]
  regexp {(\d+)x(\d+)$} $cell -> rows bits
  lappend macro_lines [format "%-20s %4d  %4d rows x %3d bits  %10.1f um2" \
      $cell [llength $names] $rows $bits $area]
  lappend macro_lines {*}[lmap name [lsort -dictionary $names] {string cat "  " $name}]
}

set channel [open $out_dir/summary.txt w]
proc put {name value} {
  puts $::channel [format "%-24s %s" $name $value]
}
put build_list  $build_list
put constraints $sdc_file
put memory_limit_bits $memory_limit
put aim_share_of_period $aim_share
foreach lib_file $lib_files {
  put library [file tail $lib_file]
}
dict for {name value} $parameters {
  put parameter $name=$value
}
put cells                   $cell_count
put registers               $register_count
put area_um2                [format %.1f $total_area]
put macro_area_um2          [format %.1f $macro_area]
put cell_area_um2           [format %.1f [expr {$total_area - $macro_area}]]
put worst_setup_slack_ps    [format %.1f [worst_slack -max]]
put total_negative_slack_ps [format %.1f [total_negative_slack -max]]
put no_wire_slack_ps        [format %.1f $no_wire_slack]
put failing_endpoints       $failing
put unparsed_endpoint_lines $unparsed
put synthesis_seconds       $synth_seconds
puts $channel "\nmacros\n[join $macro_lines \n]"

puts $channel "\nfailing register families: worst ps, endpoints, start -> end"
set ranked [lmap {family slacks} $families {
  list [tcl::mathfunc::min {*}$slacks] [llength $slacks] $family
}]
foreach entry [lrange [lsort -real -index 0 $ranked] 0 59] {
  puts $channel [format "%9.1f %6d  %s" {*}$entry]
}
close $channel

if {$unparsed > 0} {
  error "synth.tcl: $unparsed lines of failing_endpoints.txt were not understood"
}
