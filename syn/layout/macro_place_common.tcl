# ============================================================================
# macro_place_common.tcl : directory rows and register file columns
# ============================================================================
# Every macro has its signal pins on the west edge, on M4, with M1 to M4
# blocked over the whole body. The macros are kept unturned, so the pins
# leave horizontally on M4, and each pin edge faces a channel or cells.
#
# A directory row holds the arrays of one or two 256-bit columns of every
# bank, each east of a channel that holds no cell rows. The check bit array
# of each tile is stacked on the core side of its own array, because both
# take the same address and enable in the same cycle. It stands far enough
# east of the channel that the row halos of the check arrays meet, so the
# strip beside them holds no cells either and serves as channel room. The
# names live in a namespace of their own, because the flow may source the
# build's file inside a procedure.

namespace eval macro_place {
  # ----------------------------------------------------------------------------
  # Geometry
  # ----------------------------------------------------------------------------
  # A channel of 14 um serves the 523 pins of a directory array and the
  # wires along the row. The check array sits 2.4 um above (below in the
  # top row) its array, which keeps its origin on the grid of eight rows
  # and leaves no cell row between the two. The top row is put on that grid
  # too, because place_macro moves an array that is off the M4 tracks and
  # can push it out of a core sized by utilization.
  variable channel       14.0
  variable check_gap     2.4
  variable row_grid      2.16
  variable band_gap      12.0
  variable row_min_width 14.0

  variable block [ord::get_db_block]
  variable units [$block getDbUnitsPerMicron]
  variable core [$block getCoreArea]
  variable core_x0 [expr {double([$core xMin]) / $units}]
  variable core_y0 [expr {double([$core yMin]) / $units}]
  variable core_x1 [expr {double([$core xMax]) / $units}]
  variable core_y1 [expr {double([$core yMax]) / $units}]
  variable halo_x $::env(MACRO_ROWS_HALO_X)
  variable halo_y $::env(MACRO_ROWS_HALO_Y)

  # The check array's row halo reaches 1 um past the west side of the
  # channel, so no row is left there.
  variable check_offset [expr {$halo_x - $channel - 1.0}]
  if {$check_offset < 0.0} {
    error "macro_place: row halo of $halo_x um is narrower than the channel"
  }
  if {$check_gap > 2.0 * $halo_y} {
    error "macro_place: check gap of $check_gap um leaves cell rows under the arrays"
  }

  # Names in the database keep the escapes of the netlist, so instances are
  # looked up by their plain name.
  variable plain_names [dict create]
  variable placed {}
  foreach macro_inst [$block getInsts] {
    if {[[$macro_inst getMaster] isBlock]} {
      dict set plain_names [string map {\\ {}} [$macro_inst getName]] [$macro_inst getName]
    }
  }

  proc inst_of {plain} {
    variable plain_names
    variable block
    if {![dict exists $plain_names $plain]} {
      error "macro_place: no macro $plain in the netlist"
    }
    return [$block findInst [dict get $plain_names $plain]]
  }

  proc place_at {plain x y orientation} {
    variable plain_names
    variable placed
    inst_of $plain
    place_macro -macro_name [dict get $plain_names $plain] \
      -location [list $x $y] -orientation $orientation
    lappend placed $plain
  }

  proc macro_width {plain} {
    variable units
    return [expr {double([[[inst_of $plain] getMaster] getWidth]) / $units}]
  }

  proc macro_height {plain} {
    variable units
    return [expr {double([[[inst_of $plain] getMaster] getHeight]) / $units}]
  }

  proc directory_name {bank column} {
    return "u_dir_pipe.g_bank\[$bank\].u_ram.g_macro.g_row\[0\].g_col\[$column\].u_tile"
  }

  proc check_name {bank column} {
    return "u_dir_pipe.g_bank\[$bank\].u_check.g_macro32.g_row\[0\].g_col\[$column\].u_tile"
  }

  # ----------------------------------------------------------------------------
  # Directory row
  # ----------------------------------------------------------------------------
  # The row is ordered by column, then bank, so the arrays that hold the
  # same bits of a row sit side by side with their read multiplexer. Returns
  # the inner edge of the row, check arrays included.
  proc directory_row {columns bank_count side} {
    variable channel
    variable check_gap
    variable row_grid
    variable check_offset
    variable row_min_width
    variable halo_x
    variable core_x0
    variable core_x1
    variable core_y0
    variable core_y1

    set first [directory_name 0 [lindex $columns 0]]
    set check [check_name 0 [lindex $columns 0]]
    set pitch [expr {[macro_width $first] + $channel}]
    set array_height [macro_height $first]
    set check_width [macro_width $check]
    set check_height [macro_height $check]
    set slots [expr {[llength $columns] * $bank_count}]

    if {$core_x0 + $slots * $pitch > $core_x1} {
      error "macro_place: directory row of [expr {$slots * $pitch}] um exceeds the core"
    }
    if {$check_width + 2.0 * $halo_x < $pitch} {
      error "macro_place: row halo of $halo_x um leaves cell rows between the check arrays"
    }

    # A cell row east of the last check array must be wide enough to get
    # taps, or absent.
    set last_x [expr {$core_x0 + $slots * $pitch - $pitch + $channel + $check_offset}]
    set east_room [expr {$core_x1 - ($last_x + $check_width + $halo_x)}]
    if {$east_room > 0.0 && $east_room < $row_min_width} {
      error "macro_place: a cell row of $east_room um is left east of the check arrays"
    }

    if {$side eq "bottom"} {
      set array_y $core_y0
      set check_y [expr {$core_y0 + $array_height + $check_gap}]
      set inner_y [expr {$check_y + $check_height}]
    } else {
      set array_y [expr {$core_y0 + $row_grid
                         * floor(($core_y1 - $array_height - $core_y0) / $row_grid + 1e-6)}]
      set check_y [expr {$array_y - $check_gap - $check_height}]
      set inner_y $check_y
    }

    set slot 0
    foreach column $columns {
      for {set bank 0} {$bank < $bank_count} {incr bank} {
        set x [expr {$core_x0 + $channel + $slot * $pitch}]
        place_at [directory_name $bank $column] $x $array_y R0
        place_at [check_name $bank $column] [expr {$x + $check_offset}] $check_y R0
        incr slot
      }
    }
    return $inner_y
  }

  # ----------------------------------------------------------------------------
  # Register file column
  # ----------------------------------------------------------------------------
  # The column fills the span from y0 to y1 with equal gaps above, below and
  # between its macros. Neighbours are stacked with their pin edges in line,
  # so no pin row faces another. West columns are mirrored so the pins face
  # east.
  proc register_column {names side y0 y1} {
    variable core_x0
    variable core_x1
    set stack 0.0
    foreach plain $names {
      set stack [expr {$stack + [macro_height $plain]}]
    }
    set gap [expr {($y1 - $y0 - $stack) / ([llength $names] + 1)}]
    if {$gap < 2.0} {
      error "macro_place: $side column needs [expr {$stack + 2.0 * ([llength $names] + 1)}] um"
    }

    set y [expr {$y0 + $gap}]
    foreach plain $names {
      if {$side eq "west"} {
        place_at $plain $core_x0 $y MY
      } else {
        place_at $plain [expr {$core_x1 - [macro_width $plain]}] $y R0
      }
      set y [expr {$y + [macro_height $plain] + $gap}]
    }
  }

  # ----------------------------------------------------------------------------
  # Checks
  # ----------------------------------------------------------------------------
  # place_macro snaps to the track grid, so every macro is checked to be
  # inside the core after it, and every macro of the netlist must be placed
  # exactly once.
  proc finish {} {
    variable plain_names
    variable placed
    variable core
    foreach plain [dict keys $plain_names] {
      set box [[inst_of $plain] getBBox]
      if {[$box xMin] < [$core xMin] || [$box yMin] < [$core yMin]
          || [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax]} {
        error "macro_place: $plain is outside the core"
      }
    }
    if {[llength [lsort -unique $placed]] != [llength $placed]} {
      error "macro_place: a macro is placed twice"
    }
    if {[llength $placed] != [dict size $plain_names]} {
      error "macro_place: [llength $placed] of [dict size $plain_names] macros placed"
    }
    puts "macro_place: [llength $placed] macros placed"
  }
}
