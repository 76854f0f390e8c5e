# ============================================================================
# macro_place_large.tcl : large build macro rows and columns
# ============================================================================
# Every macro has its signal pins on the west edge, on M4, with M1 to M4
# blocked over the whole body. The macros are kept unturned, so the pins
# leave horizontally on M4, and each pin edge faces standard cells.
#
#   bottom and top rows  directory arrays, columns 0 and 1 of the eight
#                        banks below and columns 2 and 3 above, each pin
#                        edge facing a channel that runs up or down into
#                        the core
#   west column          PLRU state and write-back buffer, mirrored so the
#                        pins face east
#   east column          line buffer, request queue and atomic operands,
#                        pins facing west
#
# Neighbours in a column are stacked with their pin edges in line, so no
# pin row faces another. Positions are taken from the core area, so the
# file follows CORE_AREA in config.mk. The names live in a namespace of
# their own, because the flow may source this file inside a procedure.

namespace eval macro_place_large {
  # ----------------------------------------------------------------------------
  # Geometry
  # ----------------------------------------------------------------------------
  # A channel of 14 um serves the 523 pins of a directory array and the
  # wires along the row. The 5 um gap of the automatic placement left M4
  # faults, and 12 um left global routing over capacity in the bottom row.
  variable directory_width   33.250
  variable directory_height  84.000
  variable directory_channel 14.0
  variable directory_per_row 16
  variable band_gap          12.0

  variable block [ord::get_db_block]
  variable units [$block getDbUnitsPerMicron]
  variable core [$block getCoreArea]
  variable core_x0 [expr {double([$core xMin]) / $units}]
  variable core_y0 [expr {double([$core yMin]) / $units}]
  variable core_x1 [expr {double([$core xMax]) / $units}]
  variable core_y1 [expr {double([$core yMax]) / $units}]

  # Names in the database keep the escapes of the netlist, so instances are
  # looked up by their plain name.
  variable plain_names [dict create]
  foreach macro_inst [$block getInsts] {
    if {[[$macro_inst getMaster] isBlock]} {
      dict set plain_names [string map {\\ {}} [$macro_inst getName]] [$macro_inst getName]
    }
  }

  proc macro_place_at {plain x y orientation} {
    variable plain_names
    if {![dict exists $plain_names $plain]} {
      error "macro_place_large: no macro $plain in the netlist"
    }
    place_macro -macro_name [dict get $plain_names $plain] \
      -location [list $x $y] -orientation $orientation
  }

  proc macro_width {plain} {
    variable plain_names
    variable block
    variable units
    set inst [$block findInst [dict get $plain_names $plain]]
    return [expr {double([[$inst getMaster] getWidth]) / $units}]
  }

  proc macro_height {plain} {
    variable plain_names
    variable block
    variable units
    set inst [$block findInst [dict get $plain_names $plain]]
    return [expr {double([[$inst getMaster] getHeight]) / $units}]
  }

  # ----------------------------------------------------------------------------
  # Directory rows
  # ----------------------------------------------------------------------------
  # Each array sits east of its own channel. The row must fit the core width.
  variable row_width [expr {$directory_per_row * ($directory_width + $directory_channel)}]
  if {$row_width > $core_x1 - $core_x0} {
    error "macro_place_large: directory row of $row_width um exceeds the core"
  }

  # The rows are ordered by column, not by bank. Column c of every bank
  # holds the same 256 bits of a row, so its read multiplexer and write data
  # stay beside its eight arrays: columns 0 and 1 along the bottom, 2 and 3
  # along the top.
  variable directory_names {}
  for {set column 0} {$column < 4} {incr column} {
    for {set bank 0} {$bank < 8} {incr bank} {
      lappend directory_names \
        "u_dir_pipe.g_bank\[$bank\].u_ram.g_macro.g_row\[0\].g_col\[$column\].u_tile"
    }
  }

  variable top_y [expr {$core_y1 - $directory_height}]
  for {set slot 0} {$slot < $directory_per_row} {incr slot} {
    set x [expr {$core_x0 + $directory_channel + $slot * ($directory_width + $directory_channel)}]
    macro_place_at [lindex $directory_names $slot] $x $core_y0 R0
    macro_place_at [lindex $directory_names [expr {$slot + $directory_per_row}]] $x $top_y R0
  }

  # ----------------------------------------------------------------------------
  # Register file columns
  # ----------------------------------------------------------------------------
  # The columns fill the band between the rows, with equal gaps above, below
  # and between their macros.
  variable west_names {}
  for {set row 0} {$row < 4} {incr row} {
    lappend west_names \
      "u_dir_pipe.u_plru.u_ram.g_macro.g_row\[$row\].g_col\[0\].g_128x64.u_tile"
  }
  for {set column 0} {$column < 6} {incr column} {
    lappend west_names \
      "u_mem_port.u_wb_buffer.u_lines.g_macro.g_row\[0\].g_col\[$column\].g_32x46.u_tile"
  }

  variable east_names {}
  for {set column 0} {$column < 4} {incr column} {
    lappend east_names \
      "u_xfer.u_line_buffer.g_macro.g_row\[0\].g_col\[$column\].g_128x64.u_tile"
  }
  for {set column 0} {$column < 2} {incr column} {
    lappend east_names \
      "u_tracker.u_alloc.u_req_queue.u_array.g_macro.g_row\[0\].g_col\[$column\].g_64x64.u_tile"
  }
  for {set column 0} {$column < 2} {incr column} {
    lappend east_names \
      "u_xfer.u_lineop.u_operand.g_macro.g_row\[0\].g_col\[$column\].g_64x64.u_tile"
  }

  variable band_y0 [expr {$core_y0 + $directory_height + $band_gap}]
  variable band_y1 [expr {$top_y - $band_gap}]

  proc macro_place_column {names side} {
    variable band_y0
    variable band_y1
    variable core_x0
    variable core_x1
    set stack 0.0
    foreach plain $names {
      set stack [expr {$stack + [macro_height $plain]}]
    }
    set gap [expr {($band_y1 - $band_y0 - $stack) / ([llength $names] + 1)}]
    if {$gap < 2.0} {
      error "macro_place_large: $side column needs [expr {$stack + 2.0 * ([llength $names] + 1)}] um"
    }

    set y [expr {$band_y0 + $gap}]
    foreach plain $names {
      if {$side eq "west"} {
        macro_place_at $plain $core_x0 $y MY
      } else {
        macro_place_at $plain [expr {$core_x1 - [macro_width $plain]}] $y R0
      }
      set y [expr {$y + [macro_height $plain] + $gap}]
    }
  }

  macro_place_column $west_names west
  macro_place_column $east_names east
  # place_macro snaps to the track grid, so every macro is checked to be
  # inside the core after it.
  foreach plain [dict keys $plain_names] {
    set box [[$block findInst [dict get $plain_names $plain]] getBBox]
    if {[$box xMin] < [$core xMin] || [$box yMin] < [$core yMin]
        || [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax]} {
      error "macro_place_large: $plain is outside the core"
    }
  }

  variable placed [expr {2 * $directory_per_row + [llength $west_names] + [llength $east_names]}]
  if {$placed != [dict size $plain_names]} {
    error "macro_place_large: $placed of [dict size $plain_names] macros placed"
  }
  puts "macro_place_large: $placed macros placed"
}
