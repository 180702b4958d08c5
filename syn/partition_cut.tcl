# ============================================================================
# partition_cut.tcl : one layout partition out of a unit
# ============================================================================
# Run by the flow's canonicalize step (SYNTH_CANONICALIZE_TCL) once the
# hierarchy of DESIGN_NAME is elaborated. Instance paths are written below
# DESIGN_NAME with a slash between levels (u_win/u_ob); a generate scope
# stays part of the instance name (g_data_row[0].u_data_ram).
#
#   DSL_PART_CUT   instances removed; their pins become ports, so the parent
#                  keeps exactly the logic that no other partition holds
#   DSL_PART_KEEP  sibling instances kept alone; the parent's own logic and
#                  every other instance are dropped, and the signals that
#                  crossed the group's edge become ports
#
# With DSL_PART_KEEP the partition keeps the module name DESIGN_NAME, because
# every later flow step elaborates that name.

set top $::env(DESIGN_NAME)
set cut_paths  {}
set keep_paths {}
if {[info exists ::env(DSL_PART_CUT)]} {
  set cut_paths $::env(DSL_PART_CUT)
}
if {[info exists ::env(DSL_PART_KEEP)]} {
  set keep_paths $::env(DSL_PART_KEEP)
}
if {[llength $cut_paths] > 0 && [llength $keep_paths] > 0} {
  error "a partition either cuts or keeps instances, not both"
}
if {[llength $cut_paths] + [llength $keep_paths] == 0} {
  return
}

# Select pattern of one cell of the top. Brackets of generate scopes are
# glob classes in a select pattern, so they match any character here; every
# pattern must still select exactly one cell.
proc cell_pattern {top name} {
  return "$top/c:[string map {[ ? ] ?} $name]"
}

# ----------------------------------------------------------------------------
# Bring nested instances up to the top
# ----------------------------------------------------------------------------
# The parent instance of a nested path is flattened into the top, and the
# nested instance is then a cell of the top named parent.child. Every other
# module keeps its hierarchy.
set parents {}
set names   {}
foreach path [concat $cut_paths $keep_paths] {
  set levels [split $path /]
  if {[llength $levels] > 2} {
    error "partition path $path is deeper than two levels"
  }
  if {[llength $levels] == 2} {
    set pattern [cell_pattern $top [lindex $levels 0]]
    select -assert-count 1 $pattern
    lappend parents {*}[tee -q -s result.string select -list-mod $pattern %M]
  }
  lappend names [join $levels .]
}

if {[llength $parents] > 0} {
  setattr -mod -set keep_hierarchy 1 *
  foreach module [lsort -unique $parents] {
    setattr -mod -unset keep_hierarchy $module
  }
  flatten $top
  setattr -mod -unset keep_hierarchy *
}

foreach name $names {
  select -assert-count 1 [cell_pattern $top $name]
}

# ----------------------------------------------------------------------------
# Cut or keep
# ----------------------------------------------------------------------------
if {[llength $cut_paths] > 0} {
  foreach name $names {
    expose -evert -sep . [cell_pattern $top $name]
  }
} else {
  set patterns {}
  foreach name $names {
    lappend patterns [cell_pattern $top $name]
  }
  submod -name dsl_partition {*}$patterns
  yosys rename $top dsl_partition_parent
  yosys rename dsl_partition $top
}
select -clear

hierarchy -top $top
opt_clean -purge
