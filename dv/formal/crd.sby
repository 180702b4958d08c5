# ============================================================================
# crd.sby : unbounded proof of the dsl_crd credit counters
# ============================================================================
# k-induction with smtbmc: a base case of 4 cycles and an induction step of
# 4 cycles, so a PASS holds at every depth. The counters have their full
# widths. The harness asserts the invariants the induction step needs.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top dsl_crd_props dsl_crd.v dsl_crd_props.sv
prep -top dsl_crd_props
async2sync

[files]
rtl/include/dsl_defs.vh
rtl/dsl_crd.v
dv/formal/dsl_crd_props.sv
