# Management compare-and-write (dsl_csr with dsl_csr_mgt): a conditional
# write of a claim register succeeds only on the reset value, and management
# changes an owned PORT_OWNER only by its holder's reset. Any APB traffic
# and any management request sequence. Unbounded (k-induction).

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -I. -USYNTHESIS csr_claim_fv.sv dsl_csr.v dsl_csr_mgt.v dsl_csr_rd.v dsl_csr_win.v dsl_csr_win_ob.v dsl_csr_win_ib.v dsl_csr_cnt.v dsl_rf_1r1w.v dsl_ram_1p.v --top csr_claim_fv
hierarchy -top csr_claim_fv
proc
setundef -undriven -anyseq
prep -top csr_claim_fv

[files]
dv/formal/csr_claim_fv.sv
rtl/dsl_csr.v
rtl/dsl_csr_mgt.v
rtl/dsl_csr_rd.v
rtl/dsl_csr_win.v
rtl/dsl_csr_win_ob.v
rtl/dsl_csr_win_ib.v
rtl/dsl_csr_cnt.v
rtl/common/dsl_rf_1r1w.v
rtl/common/dsl_ram_1p.v
rtl/include/dsl_defs.vh
rtl/include/dsl_regs.vh
