# ============================================================================
# gate_netlist.tcl : simulation netlist from the synthesized netlist
# ============================================================================
# Run as `yosys -c dv/netlist/gate_netlist.tcl` from the repository root with
# FLOW_HOME, DSL_NETLIST, DSL_DESIGN, DSL_GATE_TOP and DSL_GATE_DIR set.
# It writes <top>_cells.v with ASAP7 cell instances, which Icarus simulates
# with the PDK cell models, and <top>_macros.txt with the instance path of
# every SRAM macro. The macros stay instances, and syn/models supplies them.

set netlist  $::env(DSL_NETLIST)
set design   $::env(DSL_DESIGN)
set gate_top $::env(DSL_GATE_TOP)
set out_dir  $::env(DSL_GATE_DIR)
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
proc select_list {out_dir args} {
  yosys tee -q -o $out_dir/select.txt select {*}$args
  set file [open $out_dir/select.txt]
  set text [string trim [read $file]]
  close $file
  file delete $out_dir/select.txt
  if {$text eq ""} {
    return {}
  }
  return [split $text "\n"]
}

proc plain_name {name} {
  return [regsub -all {[^A-Za-z0-9_]} [string trimleft $name "\\"] _]
}

proc macro_paths {children macro_types module prefix} {
  set paths {}
  if {[dict exists $children $module]} {
    foreach child [dict get $children $module] {
      lassign $child cell type
      if {$type in $macro_types} {
        lappend paths $prefix$cell
      } else {
        lappend paths {*}[macro_paths $children $macro_types $type $prefix$cell/]
      }
    }
  }
  return $paths
}

# ----------------------------------------------------------------------------
# Libraries and netlist
# ----------------------------------------------------------------------------
# The RVT libraries of the synthesis corner. Cell functions are the same at
# every corner, only the file matters to the flow.
set cell_libs [lsort [glob -directory $lib_dir asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]]
if {[llength $cell_libs] != 5} {
  error "expected 5 ASAP7 RVT SS libraries in $lib_dir, found [llength $cell_libs]"
}
foreach lib $cell_libs {
  yosys read_liberty -lib $lib
}
yosys read_verilog -lib syn/macros_bb.v
yosys read_verilog $netlist
yosys hierarchy -check -top $design

# Physical-only cells carry no logic
yosys delete t:TAPCELL* t:FILLER* t:DECAP*

# ----------------------------------------------------------------------------
# Module names
# ----------------------------------------------------------------------------
# Every module below the top is renamed as well, because the bench also holds
# the RTL modules of the same names in instance b.
yosys rename -top $gate_top
set modules [select_list $out_dir -list-mod =* =A:blackbox %d]
set taken $modules
foreach module $modules {
  if {$module eq $gate_top} {
    continue
  }
  set name ${gate_top}__[plain_name $module]
  if {$name in $taken} {
    error "module name $name is taken"
  }
  lappend taken $name
  yosys rename $module $name
  yosys chtype -map $module $name
}

# ----------------------------------------------------------------------------
# Instance names
# ----------------------------------------------------------------------------
# Module and macro instances are renamed without dots, which VPI takes for
# hierarchy, so that the bench can reach every macro by its path.
set macro_types [lsearch -all -inline -glob [select_list $out_dir -list-mod =A:blackbox] fake*]
set children [dict create]
foreach type [concat [select_list $out_dir -list-mod =* =A:blackbox %d] $macro_types] {
  foreach entry [select_list $out_dir -list t:$type] {
    set parts [split $entry /]
    set module [lindex $parts 0]
    set cell [join [lrange $parts 1 end] /]
    set name [plain_name $cell]
    if {$name ne $cell} {
      if {[llength [select_list $out_dir -list $module/n:$name]]} {
        error "cell name $name is taken in $module"
      }
      yosys cd $module
      yosys rename $cell $name
      yosys cd
    }
    dict lappend children $module [list $name $type]
  }
}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------
yosys tee -o $out_dir/${gate_top}_cells.stat stat
yosys write_verilog -noattr $out_dir/${gate_top}_cells.v

set file [open $out_dir/${gate_top}_macros.txt w]
puts $file [join [macro_paths $children $macro_types $gate_top ""] "\n"]
close $file
