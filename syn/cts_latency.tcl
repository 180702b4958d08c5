# ============================================================================
# cts_latency.tcl : port delays from the built clock tree
# ============================================================================
# Sourced by the flow right after clock tree synthesis (POST_CTS_TCL), with
# the flow's own timing repair of that step skipped (SKIP_CTS_REPAIR_TIMING).
#
# The flops beyond every port hang on the same balanced clock tree, so each
# port delay is taken from the clock as it arrives at one flop of this
# partition, at each corner. The virtual clock used before the tree existed
# has one latency for both corners, and a partition whose tree is 80 ps deep
# at BC and 140 ps at WC then saw over 140 ps of false hold on every output
# port (dsl_rx_chk ran out of hold buffers). Macro clock pins are not used as
# the reference, because every port leaves or enters a flop.

set constraints [file join [file dirname [file normalize [info script]]] constraints.sdc]
set ::dsl_port_reference {}
foreach pin [all_registers -clock_pins -edge_triggered] {
  set cell [get_cells -of_objects $pin]
  if {![string match fake* [get_property [get_lib_cells -of_objects $cell] name]]} {
    set ::dsl_port_reference $pin
    break
  }
}
if {$::dsl_port_reference eq {}} {
  error "cts_latency: no flop clock pin to take the port delays from"
}

delete_clock [get_clocks io_clk]
source $constraints
puts "cts_latency: port delays taken from [get_full_name $::dsl_port_reference]"

# ----------------------------------------------------------------------------
# Repair skipped in the clock tree step
# ----------------------------------------------------------------------------
estimate_parasitics -placement
repair_timing_helper

if {[catch {detailed_placement} message]} {
  save_progress 4_1_error
  error "detailed placement failed after the clock tree repair: $message"
}
check_placement -verbose
