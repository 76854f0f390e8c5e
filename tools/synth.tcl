# ============================================================================
# synth.tcl : gatesyn synthesis and reports of one build
# ============================================================================
# Words: file list of the build, constraints, output folder, thread count,
# then the Liberty files (standard cells first, macros last), LEF files and
# the wire values of the platform (.tcl), told apart by their endings.
lassign $argv build_list sdc_file out_dir thread_count
set lib_files {}
set lef_files {}
set rc_files  {}
foreach word [lrange $argv 4 end] {
  switch -glob -- $word {
    *.lib - *.lib.gz { lappend lib_files $word }
    *.lef - *.lef.gz { lappend lef_files $word }
    *.tcl            { lappend rc_files $word }
    default          { error "synth.tcl: '$word' is no Liberty, LEF or wire file" }
  }
}

set macro_cells {fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}
set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# The lists hold -G overrides, +incdir+ folders, nested -f lists and sources.
# A -G value seen first wins, as slang takes it.
set sources    {}
set includes   {}
set parameters [dict create]

proc read_list {path} {
  global sources includes parameters
  set channel [open $path r]
  set text [read $channel]
  close $channel

  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_list [lindex $words $index]
    } elseif {[regexp {^-G([A-Za-z_]\w*)=(.+)$} $word -> name value]} {
      if {![dict exists $parameters $name]} {
        dict set parameters $name $value
      }
    } elseif {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend includes $folder
      }
    } elseif {[string match {[-+]*} $word]} {
      error "synth.tcl: word '$word' of $path is not understood"
    } else {
      lappend sources $word
    }
  }
}

read_list $build_list
if {[llength $sources] == 0} {
  error "synth.tcl: $build_list names no source"
}

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
set_thread_count $thread_count
read_liberty -cache [file join $out_dir .. libcache] {*}$lib_files
set_dont_use $dont_use_cells
if {[llength $lef_files] > 0} {
  read_lef {*}$lef_files
}
foreach rc_file $rc_files {
  flow_source $rc_file
}
set_design_rules -same_polarity

set rtl_options [list -top bhn_top]
foreach folder $includes {
  lappend rtl_options -include $folder
}
dict for {name value} $parameters {
  lappend rtl_options -parameter $name=$value
}
read_rtl {*}$rtl_options {*}$sources

read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
set start_seconds [clock seconds]
synthesize -effort medium -stages [file join $out_dir stages]
set synth_seconds [expr {[clock seconds] - $start_seconds}]

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results                               > [file join $out_dir results.txt]
report_cell_usage -flat                      > [file join $out_dir cells.txt]
report_design_area                           > [file join $out_dir area.txt]
report_memories                              > [file join $out_dir memories.txt]
report_checks -path_count 20                 > [file join $out_dir paths.txt]
report_checks -path_count 1000 -format end   > [file join $out_dir endpoints.txt]
report_checks -path_count 20 -no_wires       > [file join $out_dir paths_no_wires.txt]
report_estimate -path_count 4                > [file join $out_dir estimate.txt]
report_check_types                           > [file join $out_dir design_rules.txt]
write_netlist [file join $out_dir netlist.v]

# ----------------------------------------------------------------------------
# Failing paths by unit
# ----------------------------------------------------------------------------
# Endpoints are grouped by the top-level instance of the start and the end,
# and the worst path of each group is printed in full.
proc unit_of {name} {
  set name [string trimleft $name \\]
  if {[string first . $name] < 0} {
    if {[string first {$_} $name] < 0} {
      return port
    }
    return bhn_top
  }
  return [lindex [split $name .] 0]
}

proc family_of {name} {
  set name [string trimleft $name \\]
  regsub {/[^/]*$} $name {} name
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set failing_file [file join $out_dir failing_endpoints.txt]
report_checks -slack_max 0 -path_count 1000000 -format end > $failing_file
set channel [open $failing_file r]
set failing_lines [split [string trim [read $channel]] "\n"]
close $channel

set groups    [dict create]
set families  [dict create]
set unparsed  0
set failing   0
foreach line $failing_lines {
  # an empty report is one line saying that no path fails
  if {$line eq "" || $line eq "no path is found"} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end_pin slack start_pin]} {
    incr unparsed
    continue
  }
  incr failing
  set key [list [unit_of $start_pin] [unit_of $end_pin]]
  if {![dict exists $groups $key]} {
    dict set groups $key [list 0 $slack $end_pin $start_pin]
  }
  lassign [dict get $groups $key] count worst worst_end worst_start
  if {$slack < $worst} {
    lassign [list $slack $end_pin $start_pin] worst worst_end worst_start
  }
  dict set groups $key [list [incr count] $worst $worst_end $worst_start]

  set family [list {*}$key [family_of $start_pin] [family_of $end_pin]]
  if {![dict exists $families $family]} {
    dict set families $family [list 0 $slack]
  }
  lassign [dict get $families $family] count worst
  dict set families $family [list [incr count] [expr {min($worst, $slack)}]]
}

set ranked {}
dict for {key value} $groups {
  lappend ranked [list [lindex $value 1] $key]
}
set group_keys {}
foreach entry [lsort -real -index 0 $ranked] {
  lappend group_keys [lindex $entry 1]
}

set path_file [file join $out_dir paths_by_unit.txt]
set path_channel [open $path_file w]
set group_lines {}
set scratch [file join $out_dir .group_path.txt]
foreach key $group_keys {
  lassign [dict get $groups $key] count worst end_pin start_pin
  report_checks -to [list $end_pin] > $scratch
  set channel [open $scratch r]
  set text [read $channel]
  close $channel
  set depth [expr {[regexp -all -line { -> } $text] - 1}]

  puts $path_channel [string repeat = 78]
  puts $path_channel [format "%s -> %s: %d endpoints, worst %.1f ps, %d cells" \
      {*}$key $count $worst $depth]
  puts $path_channel [string repeat = 78]
  puts $path_channel $text
  lappend group_lines [format "%-14s %-14s %6d %9.1f %5d  %s -> %s" \
      {*}$key $count $worst $depth [family_of $start_pin] [family_of $end_pin]]
}
close $path_channel
file delete $scratch

set family_lines {}
set ranked {}
dict for {family value} $families {
  lappend ranked [list [lindex $value 1] $family]
}
foreach entry [lsort -real -index 0 $ranked] {
  set family [lindex $entry 1]
  lassign [dict get $families $family] count worst
  lappend family_lines [format "%9.1f %6d  %s -> %s" $worst $count \
      [lindex $family 2] [lindex $family 3]]
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# Macro instances are read back from the netlist, so the count is of what
# was built, not of what the wrappers ask for.
set channel [open [file join $out_dir netlist.v] r]
set netlist [read $channel]
close $channel

set channel [open [file join $out_dir cells.txt] r]
set cell_usage [read $channel]
close $channel

set macro_lines {}
set macro_area 0.0
foreach cell $macro_cells {
  set names [regexp -all -inline -line "^\\s*$cell\\s+(\\S+)" $netlist]
  set instances {}
  foreach {match name} $names {
    lappend instances [string trimleft $name \\]
  }
  set area 0.0
  regexp -line "^\\s*\\d+\\s+(\\S+)\\s+$cell\\s*\$" $cell_usage -> area
  set macro_area [expr {$macro_area + $area}]
  regexp {(\d+)x(\d+)$} $cell -> rows bits
  lappend macro_lines [format "%-20s %4d  %4d rows x %3d bits  %10.1f um2" \
      $cell [llength $instances] $rows $bits $area]
  foreach name [lsort -dictionary $instances] {
    lappend macro_lines [format "  %s" $name]
  }
}

set worst [worst_slack -max]
set total [total_negative_slack -max]

# Worst slack with pin loads alone, for comparison with the wire estimate
set channel [open [file join $out_dir paths_no_wires.txt] r]
set no_wires_text [read $channel]
close $channel
if {![regexp {^Endpoint \S+, slack (\S+)} $no_wires_text -> worst_no_wires]} {
  error "synth.tcl: paths_no_wires.txt holds no slack"
}
set channel [open [file join $out_dir results.txt] r]
set results_text [read $channel]
close $channel

set channel [open [file join $out_dir summary.txt] w]
puts $channel [format "%-24s %s" build_list $build_list]
puts $channel [format "%-24s %s" constraints $sdc_file]
foreach lib_file $lib_files {
  puts $channel [format "%-24s %s" library [file tail $lib_file]]
}
dict for {name value} $parameters {
  puts $channel [format "%-24s %s" parameter "$name=$value"]
}
if {![regexp -line {^area (\S+)} $results_text -> total_area]} {
  error "synth.tcl: results.txt holds no area"
}
regexp -line {^cells (\S+)} $results_text -> cell_count
regexp -line {^registers (\S+)} $results_text -> register_count
puts $channel [format "%-24s %s" cells $cell_count]
puts $channel [format "%-24s %s" registers $register_count]
puts $channel [format "%-24s %.1f" area_um2 $total_area]
puts $channel [format "%-24s %.1f" macro_area_um2 $macro_area]
puts $channel [format "%-24s %.1f" cell_area_um2 [expr {$total_area - $macro_area}]]
puts $channel [format "%-24s %.1f" worst_setup_slack_ps $worst]
puts $channel [format "%-24s %.1f" total_negative_slack_ps $total]
puts $channel [format "%-24s %.1f" no_wire_slack_ps $worst_no_wires]
puts $channel [format "%-24s %d" failing_endpoints $failing]
puts $channel [format "%-24s %d" unparsed_endpoint_lines $unparsed]
puts $channel [format "%-24s %d" synthesis_seconds $synth_seconds]
puts $channel ""
puts $channel "macros"
foreach line $macro_lines {
  puts $channel $line
}
puts $channel ""
puts $channel "failing groups: start unit, end unit, endpoints, worst ps, cells on worst path"
foreach line $group_lines {
  puts $channel $line
}
puts $channel ""
puts $channel "failing register families: worst ps, endpoints, start -> end"
foreach line [lrange $family_lines 0 59] {
  puts $channel $line
}
close $channel

if {$unparsed > 0} {
  error "synth.tcl: $unparsed lines of $failing_file were not understood"
}
