# ============================================================================
# gate_netlist.tcl : simulation netlists from the synthesized netlist
# ============================================================================
# Run as `yosys -c dv/netlist/gate_netlist.tcl` from the repository root with
# FLOW_HOME, DSL_NETLIST, DSL_DESIGN, DSL_GATE_TOP and DSL_GATE_DIR set.
#
# Two files are written to DSL_GATE_DIR:
#   <top>_cells.v  ASAP7 cells, for Icarus with the PDK cell models
#   <top>_sim.v    the same with a model of every used cell made from its
#                  Liberty function, for Verilator
# The SRAM macros stay instances in both, and syn/models supplies them.

set netlist  $::env(DSL_NETLIST)
set design   $::env(DSL_DESIGN)
set gate_top $::env(DSL_GATE_TOP)
set out_dir  $::env(DSL_GATE_DIR)
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# The RVT libraries of the synthesis corner. Cell functions are the same at
# every corner, only the file matters to the flow.
set cell_libs [lsort [glob -directory $lib_dir asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]]
if {[llength $cell_libs] != 5} {
  error "expected 5 ASAP7 RVT SS libraries in $lib_dir, found [llength $cell_libs]"
}

proc read_design {netlist design gate_top} {
  yosys read_verilog -lib syn/macros_bb.v
  yosys read_verilog $netlist
  yosys hierarchy -check -top $design

  # Physical-only cells carry no logic
  yosys delete t:TAPCELL* t:FILLER* t:DECAP*
  yosys rename -top $gate_top
}

# ----------------------------------------------------------------------------
# Cell netlist for Icarus
# ----------------------------------------------------------------------------
foreach lib $cell_libs {
  yosys read_liberty -lib $lib
}
read_design $netlist $design $gate_top
yosys tee -o $out_dir/${gate_top}_cells.stat stat
yosys write_verilog -noattr $out_dir/${gate_top}_cells.v

# ----------------------------------------------------------------------------
# Netlist for Verilator
# ----------------------------------------------------------------------------
# Verilator cannot read the UDP tables of the cell models, so every cell used
# gets a model made from its Liberty function. The design is not flattened,
# because flattening 600,000 cells took more than 12 GB.
yosys design -reset
foreach lib $cell_libs {
  yosys read_liberty -ignore_miss_func $lib
}
read_design $netlist $design $gate_top
yosys tee -o $out_dir/${gate_top}_sim.stat stat
yosys write_verilog -noattr $out_dir/${gate_top}_sim.v
