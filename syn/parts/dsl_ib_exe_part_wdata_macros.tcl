# ============================================================================
# dsl_ib_exe_part_wdata_macros.tcl : write data SRAM placement
# ============================================================================

# ----------------------------------------------------------------------------
# Column geometry
# ----------------------------------------------------------------------------
# The 18 SRAMs stand in four columns, one per quarter of the line. Columns A
# and B face the left channel with their pins, C and D the right channel, and
# B and C stand back to back in the middle. Each column holds, from the
# bottom, rows 0 and 1 of line column q and rows 0 and 1 of line column q+4,
# so both rows of a line column share one stretch of the channel. The two
# mask SRAMs (line column 8) sit on top of A and B. Rows abut at the macro
# height, a whole number of M4 tracks, so every pin stays on the track grid.
set column_x      {14.04 107.298 140.548 233.82}
set column_orient {MY R0 MY R0}
set rows_bottom   15.12
set macro_height  46.8

# Line column and data row of each place, column by column from the bottom
set column_macros {
  {{0 0} {1 0} {0 4} {1 4} {0 8}}
  {{0 1} {1 1} {0 5} {1 5} {1 8}}
  {{0 2} {1 2} {0 6} {1 6}}
  {{0 3} {1 3} {0 7} {1 7}}
}

# The database keeps the escaped brackets of the flattened names
proc dsl_ib_exe_wdata_macro_name {data_row column} {
  return "u_wr.g_data_row\\\[$data_row\\\].u_data_ram.g_row\\\[0\\\].g_col\\\[$column\\\].g_64x256.u_macro"
}

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
foreach x $column_x orient $column_orient macros $column_macros {
  set y $rows_bottom
  foreach place $macros {
    lassign $place data_row column
    place_macro -macro_name [dsl_ib_exe_wdata_macro_name $data_row $column] \
      -location [list $x $y] -orientation $orient -exact
    set y [expr {$y + $macro_height}]
  }
}
