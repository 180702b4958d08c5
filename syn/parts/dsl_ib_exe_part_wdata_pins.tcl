# ============================================================================
# dsl_ib_exe_part_wdata_pins.tcl : port edges of the write data partition
# ============================================================================

proc dsl_ib_exe_wdata_bits {name first last} {
  set bits {}
  for {set bit $first} {$bit <= $last} {incr bit} {
    lappend bits "$name\[$bit\]"
  }
  return $bits
}

# ----------------------------------------------------------------------------
# Port groups beside their SRAM columns
# ----------------------------------------------------------------------------
# Line columns 0 to 3 sit low in the SRAM columns (dsl_ib_exe_part_wdata_macros.tcl),
# so their arrival data enters at the bottom edge, and line columns 4 to 7 and
# the mask enter at the top. Each W beat bit is selected from line columns q
# and q+4, so the W data of the middle quarters is split between the two
# edges. The outer quarters leave on the side edges, across their SRAM column.
set half_left  2-141
set half_right 141-280
set groups [list \
  bottom:$half_left  [concat [dsl_ib_exe_wdata_bits unpk_exe_data 0 511] \
                        [dsl_ib_exe_wdata_bits m_axi_wdata 256 383]] \
  bottom:$half_right [concat [dsl_ib_exe_wdata_bits unpk_exe_data 512 1023] \
                        [dsl_ib_exe_wdata_bits m_axi_wdata 512 639]] \
  top:$half_left     [concat [dsl_ib_exe_wdata_bits unpk_exe_data 1024 1535] \
                        [dsl_ib_exe_wdata_bits unpk_exe_mask 0 255] \
                        [dsl_ib_exe_wdata_bits m_axi_wdata 384 511] \
                        [dsl_ib_exe_wdata_bits m_axi_wstrb 0 127]] \
  top:$half_right    [concat [dsl_ib_exe_wdata_bits unpk_exe_data 1536 2047] \
                        [dsl_ib_exe_wdata_bits m_axi_wdata 640 767]] \
  left:15-250        [dsl_ib_exe_wdata_bits m_axi_wdata 0 255] \
  right:15-250       [dsl_ib_exe_wdata_bits m_axi_wdata 768 1023]]
foreach {region pins} $groups {
  set_io_pin_constraint -pin_names $pins -region $region
}
