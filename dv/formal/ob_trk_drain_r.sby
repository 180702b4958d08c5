# Completion of aborted read tags (dsl_ob_trk_tags with dsl_ob_trk_abort
# and dsl_ob_trk_cmp, 256 tags): every tag marked at a loss completes within
# max(ABORT_BOUND, 528) cycles of the loss, plus the cycles in which the
# read sweep was refused the completion slot. Any bound, any loss pattern.
# Unbounded (k-induction).

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. -USYNTHESIS ob_trk_drain_fv.sv dsl_ob_trk_tags.v dsl_ob_trk_ring.v dsl_ob_trk_abort.v dsl_ob_trk_cmp.v dsl_fifo.v dsl_reg_slice.v dsl_rf_1r1w.v -G WRITE_CLASS=0 --top ob_trk_drain_fv
hierarchy -top ob_trk_drain_fv
proc
setundef -undriven -anyseq
prep -top ob_trk_drain_fv

[files]
dv/formal/ob_trk_drain_fv.sv
rtl/dsl_ob_trk_tags.v
rtl/dsl_ob_trk_ring.v
rtl/dsl_ob_trk_abort.v
rtl/dsl_ob_trk_cmp.v
rtl/common/dsl_fifo.v
rtl/common/dsl_reg_slice.v
rtl/common/dsl_rf_1r1w.v
rtl/include/dsl_defs.vh
