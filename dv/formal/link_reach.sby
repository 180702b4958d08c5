# Reach of the link proof harness (link_fv.sv): replay entries reused, a
# replay round, and a flit delivered by replay after a loss, each within the
# 21 cycles of link.sby.

[options]
mode cover
depth 21

[engines]
smtbmc yices

[script]
read_slang -I. -USYNTHESIS link_fv.sv link_chan_fv.sv link_crc_abs.v dsl_tx_rply.v dsl_rx_chk.v dsl_ram_1p.v --top link_fv
hierarchy -top link_fv
proc
setundef -undriven -anyseq
prep -top link_fv
memory_map
opt_clean

[files]
dv/formal/link_fv.sv
dv/formal/link_chan_fv.sv
dv/formal/link_crc_abs.v
rtl/dsl_tx_rply.v
rtl/dsl_rx_chk.v
rtl/common/dsl_ram_1p.v
rtl/include/dsl_defs.vh
