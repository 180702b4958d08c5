# ============================================================================
# timing.tcl : setup timing of the synthesized netlist
# ============================================================================
# Run by make synth through the flow's run target, so the flow's environment
# names the design, the corners and the report folder. Wires and placement
# buffering are absent, so the slack is optimistic.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset nets are unbuffered before placement, so only data pins are timed
foreach port [get_ports -quiet rst_n] {
  set_false_path -from $port
}
set sync_cells [get_cells -quiet u_rst_sync*]
if {[llength $sync_cells] > 0} {
  set_false_path -from $sync_cells
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
set report $::env(REPORTS_DIR)/synth_timing.txt

sta::redirect_file_begin $report
puts "Setup at the WC corner before placement"
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 1

# The credit loop runs from the dsl_crd counters through the packer's start
# decision and back into the counters in one cycle. dsl_tx_pack has no logic
# of its own, so its modules are instances u_tx_pack.<name> of the top.
set crd_cells [get_cells -quiet u_crd/*]
if {[llength $crd_cells] > 0} {
  puts "Credit loop, dsl_crd through dsl_tx_pack and back"
  report_checks -path_delay max -scenes WC -from $crd_cells -to $crd_cells -fields {fanout} \
    -digits 1
  puts "Credit loop, dsl_tx_pack into dsl_crd"
  report_checks -path_delay max -scenes WC -from [get_cells u_tx_pack*/*] -to $crd_cells \
    -fields {fanout} -digits 1
}
sta::redirect_file_end

puts "timing: worst setup slack [format %.1f [sta::time_sta_ui [sta::worst_slack_cmd max]]] ps\
  before placement, report in $report"
