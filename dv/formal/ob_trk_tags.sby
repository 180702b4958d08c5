# Outbound read tags (dsl_ob_trk_tags, 256 tags): a tag is never handed out
# twice, a tracked tag is exactly one of free, outstanding and completed as
# its history gives, a quarantined tag waits two quarantine ticks, and tags
# of one AXI ID are delivered in allocation order. Bounded: 10 cycles from reset.

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -I. -USYNTHESIS ob_trk_tags_fv.sv dsl_ob_trk_tags.v dsl_ob_trk_ring.v dsl_rf_1r1w.v --top ob_trk_tags_fv
hierarchy -top ob_trk_tags_fv
proc
setundef -undriven -anyseq
prep -top ob_trk_tags_fv
memory_map
opt_clean

[files]
dv/formal/ob_trk_tags_fv.sv
rtl/dsl_ob_trk_tags.v
rtl/dsl_ob_trk_ring.v
rtl/common/dsl_rf_1r1w.v
rtl/include/dsl_defs.vh
