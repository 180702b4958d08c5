# Inbound write queue (dsl_ib_exe_rfq): entries leave in push order, none is
# lost or repeated, count and push_ready agree. Four entries of three bits,
# unbounded (abc pdr).

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. -DFORMAL -USYNTHESIS ib_exe_rfq_fv.sv dsl_ib_exe_rfq.v dsl_rf_1r1w.v --top ib_exe_rfq_fv
hierarchy -top ib_exe_rfq_fv
proc
setundef -anyseq
prep -top ib_exe_rfq_fv

[files]
dv/formal/ib_exe_rfq_fv.sv
rtl/dsl_ib_exe_rfq.v
rtl/common/dsl_rf_1r1w.v
