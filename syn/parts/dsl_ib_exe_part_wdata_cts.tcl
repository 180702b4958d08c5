# ============================================================================
# dsl_ib_exe_part_wdata_cts.tcl : long clock wires split, then port delays
# ============================================================================

# The SRAM clock pins lie at the top of each SRAM, far from the
# line buffer flops of their channel. Clock wires over 60 um are split here
# before the port delays and the hold repair of syn/cts_latency.tcl, as for
# the SRAMs of dsl_ob_axi and dsl_ob_trk_part_core.
set dsl_ib_exe_part_wdata_clock_wire 60
estimate_parasitics -placement
repair_clock_nets -max_wire_length $dsl_ib_exe_part_wdata_clock_wire

source [file join [file dirname [file dirname [file normalize [info script]]]] cts_latency.tcl]
