# ============================================================================
# equiv_rtl.tcl : RTL of one unit or layout partition
# ============================================================================
# Sourced by equiv.tcl. Run alone as `yosys -c dv/netlist/equiv_rtl.tcl`, it
# writes the module list of the RTL to DSL_MODULE_LIST. DSL_UNIT names the
# module, and DSL_PART_KEEP or DSL_PART_CUT, where set, the partition.

# A partition is cut by syn/partition_cut.tcl right after elaboration, as the
# flow's canonicalize step does. That script calls Yosys commands by their own
# names, so they are imported here.
proc read_rtl {} {
  set unit $::env(DSL_UNIT)
  yosys read_slang -DSYNTHESIS --keep-hierarchy --top $unit -f $::env(DSL_FILELIST) syn/macros_bb.v
  yosys hierarchy -check -top $unit

  set ::env(DESIGN_NAME) $unit
  yosys -import
  source syn/partition_cut.tcl
}

if {[info exists ::env(DSL_MODULE_LIST)]} {
  read_rtl
  yosys tee -q -o $::env(DSL_MODULE_LIST) ls
}
