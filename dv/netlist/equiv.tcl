# ============================================================================
# equiv.tcl : AIGER miters of one unit's RTL and netlists
# ============================================================================
# Run as `yosys -c dv/netlist/equiv.tcl` from the repository root with
# FLOW_HOME, DSL_FILELIST, DSL_UNIT, DSL_NETLISTS and DSL_EQUIV_DIR set, and
# DSL_PART_KEEP or DSL_PART_CUT for a layout partition (equiv_rtl.tcl).
# DSL_NETLISTS holds pairs of run name and netlist path. Each run gets
# <run>/miter.aig, whose output is high where the RTL and that netlist differ.

set file_list $::env(DSL_FILELIST)
set unit      $::env(DSL_UNIT)
set netlists  $::env(DSL_NETLISTS)
set out_dir   $::env(DSL_EQUIV_DIR)
set lib_dir   $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

set cell_libs [lsort [glob -directory $lib_dir asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]]
if {[llength $cell_libs] != 5} {
  error "expected 5 ASAP7 RVT SS libraries in $lib_dir, found [llength $cell_libs]"
}

# Macros are cut out, their outputs become inputs and their inputs outputs.
# Both sides name them by instance path, so the miter, which pairs ports by
# name, fails if they do not line up.
#
# The flops start in their reset state. The netlist keeps reset flops in
# cells that store the inverted value, so an all-zero start would not be the
# same state on both sides. One cycle with rst_n low sets the reset flops,
# and the flops without reset start at zero on both sides. A partition
# without rst_n (a datapath such as dsl_tx_pack_part_line) has no reset flops.
proc cut_and_reset {top} {
  yosys expose -evert t:fakeram* t:fakeregfile*
  if {[yosys tee -q -s result.string select -list $top/i:rst_n] ne ""} {
    yosys sim -resetn rst_n -rstlen 1 -n 1 -w
  }
  yosys setundef -undriven -init -zero
}

# ----------------------------------------------------------------------------
# RTL
# ----------------------------------------------------------------------------
# Submodules that synthesis kept, named as in the netlist
set kept {}
set handle [open [lindex $netlists 1] r]
while {[gets $handle line] >= 0} {
  if {[regexp {^module\s+\\?([^\s(]+)} $line -> name] && $name ne $unit} {
    lappend kept $name
  }
}
close $handle

source dv/netlist/equiv_rtl.tcl
read_rtl
yosys proc
foreach name $kept {
  yosys setattr -mod -set keep_hierarchy 1 $name
}
yosys flatten
yosys memory

# A register without reset whose loads are constant in some bits holds those
# bits from its first load on, and synthesis ties them off. The same
# optimization on the RTL makes both sides start alike. It runs within the
# submodules that synthesis kept, because a constant that crosses into one
# is not seen by synthesis either.
yosys opt -fine
yosys opt_clean
yosys setattr -mod -unset keep_hierarchy
yosys flatten
yosys hierarchy -top $unit
cut_and_reset $unit
yosys rename $unit rtl
yosys design -stash rtl

# ----------------------------------------------------------------------------
# Cell library
# ----------------------------------------------------------------------------
foreach lib $cell_libs {
  yosys read_liberty -ignore_miss_func $lib
}
yosys read_verilog -lib syn/macros_bb.v
yosys design -save cells

# ----------------------------------------------------------------------------
# Netlists and miters
# ----------------------------------------------------------------------------
foreach {run netlist} $netlists {
  set run_dir $out_dir/$run
  file mkdir $run_dir

  yosys design -load cells
  yosys read_verilog $netlist
  yosys hierarchy -check -top $unit
  yosys delete t:TAPCELL* t:FILLER* t:DECAP*
  yosys setattr -mod -unset keep_hierarchy
  yosys flatten
  yosys hierarchy -top $unit
  yosys select -assert-none t:*_ASAP7_75t_*
  yosys opt_clean
  cut_and_reset $unit
  yosys rename $unit gate
  yosys design -stash gate

  # Asynchronous resets act at the next sample on both sides
  yosys design -reset
  yosys design -copy-from rtl -as rtl rtl
  yosys design -copy-from gate -as gate gate
  yosys async2sync
  yosys tee -q -o $run_dir/sides.stat stat
  yosys miter -equiv -flatten rtl gate miter
  yosys hierarchy -top miter
  yosys techmap
  yosys opt -fast
  yosys dffunmap
  yosys aigmap

  # Mapping leaves undefined constants, and AIGER has none
  yosys setundef -zero
  yosys opt_clean
  yosys tee -q -o $run_dir/miter.stat stat
  yosys write_aiger -zinit -map $run_dir/miter.map $run_dir/miter.aig
}
