# ============================================================================
# macro_place_large.tcl : large build macro rows and columns
# ============================================================================
#   bottom and top rows  directory arrays, columns 0 and 1 of the eight
#                        banks below and columns 2 and 3 above, each with
#                        its check bit array on the core side
#   west column          PLRU state and write-back buffer, mirrored so the
#                        pins face east
#   east column          line buffer, request queue and atomic operands,
#                        pins facing west
#
# Positions are taken from the core area, so the file follows CORE_AREA in
# config.mk.

source [file join [file dirname [info script]] macro_place_common.tcl]

namespace eval macro_place {
  # ----------------------------------------------------------------------------
  # Directory rows
  # ----------------------------------------------------------------------------
  variable bottom_edge [directory_row {0 1} 8 bottom]
  variable top_edge    [directory_row {2 3} 8 top]

  # ----------------------------------------------------------------------------
  # Register file columns
  # ----------------------------------------------------------------------------
  # The columns fill the band between the rows.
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

  register_column $west_names west [expr {$bottom_edge + $band_gap}] [expr {$top_edge - $band_gap}]
  register_column $east_names east [expr {$bottom_edge + $band_gap}] [expr {$top_edge - $band_gap}]
  finish
}
