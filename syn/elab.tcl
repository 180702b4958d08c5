# ============================================================================
# elab.tcl : Yosys elaboration of the synthesis build
# ============================================================================
# Run from the repository root as `yosys -c syn/elab.tcl` with DSL_FILELIST,
# DSL_TOP and DSL_ELAB_DIR in the environment. scripts/elab_check.py reads
# the netlist and the check report that this script writes.

set file_list $::env(DSL_FILELIST)
set top       $::env(DSL_TOP)
set elab_dir  $::env(DSL_ELAB_DIR)

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
# Macros are read as black boxes, so only the logic around them is checked.
yosys read_slang -DSYNTHESIS --top $top -f $file_list syn/macros_bb.v
yosys hierarchy -check -top $top
yosys proc

# ----------------------------------------------------------------------------
# Memories and flops
# ----------------------------------------------------------------------------
# Collect memories without the clean-up passes of `memory`, so that no unused
# logic is removed before it is checked.
yosys memory_collect
yosys tee -q -o $elab_dir/stat.rpt stat
yosys write_json $elab_dir/elab.json

# ----------------------------------------------------------------------------
# Loops and drivers
# ----------------------------------------------------------------------------
# Flatten first so that a loop through several modules is seen as one.
yosys flatten
yosys tee -q -o $elab_dir/check.rpt check
