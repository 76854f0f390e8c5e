# ============================================================================
# macro_place_small.tcl : small build macro rows and column
# ============================================================================
#   bottom and top rows  directory arrays, column 0 of the four banks below
#                        and column 1 above, each with its check bit array
#                        on the core side, from the west core edge
#   east column          PLRU state and line buffer, pins facing west,
#                        over the full core height
#
# Positions are taken from the core area, which follows the utilization in
# config.mk.

source [file join [file dirname [info script]] macro_place_common.tcl]

namespace eval macro_place {
  # ----------------------------------------------------------------------------
  # Directory rows
  # ----------------------------------------------------------------------------
  directory_row {0} 4 bottom
  directory_row {1} 4 top

  # ----------------------------------------------------------------------------
  # Register file column
  # ----------------------------------------------------------------------------
  # The column must leave cell rows between its channel and the directory
  # rows.
  variable east_names [list "u_dir_pipe.u_plru.u_ram.g_macro.g_row\[0\].g_col\[0\].g_128x64.u_tile"]
  for {set column 0} {$column < 4} {incr column} {
    lappend east_names \
      "u_xfer.u_line_buffer.g_macro.g_row\[0\].g_col\[$column\].g_64x64.u_tile"
  }

  variable row_end [expr {$core_x0 + 4 * ([macro_width [directory_name 0 0]] + $channel)}]
  variable column_x [expr {$core_x1 - [macro_width [lindex $east_names 0]]}]
  if {$column_x - $halo_x - $row_end - $halo_x < $row_min_width} {
    error "macro_place: core of [expr {$core_x1 - $core_x0}] um is too narrow for the rows and the column"
  }

  register_column $east_names east $core_y0 $core_y1
  finish
}
