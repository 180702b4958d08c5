# Inbound slot allocator (dsl_ib_exe_free with its dsl_ib_exe_rfq ring): a
# slot is never handed out twice, and free, queued and held slots always add
# up to the slot count. Four slots, unbounded (abc pdr).

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. -USYNTHESIS ib_exe_free_fv.sv dsl_ib_exe_free.v dsl_ib_exe_rfq.v dsl_rf_1r1w.v --top ib_exe_free_fv
hierarchy -top ib_exe_free_fv
proc
setundef -anyseq
prep -top ib_exe_free_fv

[files]
dv/formal/ib_exe_free_fv.sv
rtl/dsl_ib_exe_free.v
rtl/dsl_ib_exe_rfq.v
rtl/common/dsl_rf_1r1w.v
