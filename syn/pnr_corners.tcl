# ============================================================================
# pnr_corners.tcl : routed setup and hold slack per corner
# ============================================================================
# Sourced by the flow after its final report, with the routed parasitics
# loaded. Setup and hold are judged at both corners, over every path group.

set corner_dir $::env(REPORTS_DIR)

foreach {corner delay name} {WC max setup WC min hold BC max setup BC min hold} {
  report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
    -endpoint_path_count 1 -format json > $corner_dir/6_worst_${name}_${corner}.json
  report_checks -path_delay $delay -scenes $corner -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0 -format json \
    > $corner_dir/6_failing_${name}_${corner}.json
}
