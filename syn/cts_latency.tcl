# ============================================================================
# cts_latency.tcl : port clock latency from the built clock tree
# ============================================================================
# Sourced by the flow right after clock tree synthesis (POST_CTS_TCL), with
# the flow's own timing repair of that step skipped (SKIP_CTS_REPAIR_TIMING).
#
# The flops beyond every port hang on the same balanced clock tree, so the
# virtual port clock takes the mean clock arrival at this partition's own
# flops: the early arrival for hold analysis and the late one for setup
# analysis. Macro clock pins are left out, because every port leaves or
# enters a flop. The 350 ps placeholder of constraints.sdc made a small
# partition, whose tree is about 100 ps deep, repair over 200 ps of false
# hold on every output port.

proc dsl_flop_clock_arrival {property} {
  set sum   0.0
  set count 0
  foreach pin [all_registers -clock_pins -edge_triggered] {
    set cell [get_cells -of_objects $pin]
    if {[string match fake* [get_property [get_lib_cells -of_objects $cell] name]]} {
      continue
    }
    set sum [expr {$sum + [get_property $pin $property]}]
    incr count
  }
  if {$count == 0} {
    error "cts_latency: no flop clock pin"
  }
  return [expr {$sum / $count}]
}

set_propagated_clock [get_clocks clk]
set setup_latency [dsl_flop_clock_arrival arrival_max_rise]
set hold_latency  [dsl_flop_clock_arrival arrival_min_rise]
set_clock_latency -source -max $setup_latency [get_clocks io_clk]
set_clock_latency -source -min $hold_latency  [get_clocks io_clk]
puts [format "cts_latency: io_clk source latency %.1f ps for setup, %.1f ps for hold" \
  $setup_latency $hold_latency]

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
