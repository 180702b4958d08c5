# Replay (dsl_tx_rply) of node A and sequence check (dsl_rx_chk) of node B
# over a channel that drops, corrupts and repeats flits. Acks and NAKs reach
# node A from the environment, stale or repeated, never ahead of delivery. Every flit is delivered exactly once and in order, and the replay SRAM
# is written only over acknowledged flits. Replay depth 4, sequence numbers
# modulo 1024, CRC replaced by link_crc_abs.v. Bounded: 21 cycles.

[options]
mode bmc
depth 21

[engines]
abc bmc3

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
