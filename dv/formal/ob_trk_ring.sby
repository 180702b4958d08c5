# Outbound tag ring (dsl_ob_trk_ring): tags leave in push order, none is lost
# or repeated. Four entries of three bits, unbounded (abc pdr).

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. -USYNTHESIS ob_trk_ring_fv.sv dsl_ob_trk_ring.v dsl_rf_1r1w.v --top ob_trk_ring_fv
hierarchy -top ob_trk_ring_fv
proc
setundef -undriven -anyseq
prep -top ob_trk_ring_fv

[files]
dv/formal/ob_trk_ring_fv.sv
rtl/dsl_ob_trk_ring.v
rtl/common/dsl_rf_1r1w.v
