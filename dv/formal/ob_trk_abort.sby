# Outbound abort epochs (dsl_ob_trk_abort): the tags of a loss are marked
# into an epoch that flushes no later than the programmed abort bound less
# the sweep allowance, plus two cycles. Any bound, any loss pattern, any
# marked flags. Unbounded (k-induction).

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. -USYNTHESIS ob_trk_abort_fv.sv dsl_ob_trk_abort.v --top ob_trk_abort_fv
hierarchy -top ob_trk_abort_fv
proc
setundef -undriven -anyseq
prep -top ob_trk_abort_fv

[files]
dv/formal/ob_trk_abort_fv.sv
rtl/dsl_ob_trk_abort.v
