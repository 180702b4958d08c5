# ============================================================================
# M003.eqy : equivalence of mutant M003 in dsl_ob_axi
# ============================================================================
# Every submodule but the decoders is a black box on both sides, so only
# the decoders and the glue of dsl_ob_axi are compared.

[gold]
read_slang --keep-hierarchy -DSYNTHESIS --top dsl_ob_axi -I @GOLD@/rtl/include @GOLD@/rtl/common/dsl_reg_slice.v @GOLD@/rtl/common/dsl_fifo.v @GOLD@/rtl/common/dsl_ram_1p.v @GOLD@/rtl/dsl_ob_axi_dec.v @GOLD@/rtl/dsl_ob_axi_wbuf.v @GOLD@/rtl/dsl_ob_axi.v @GOLD@/syn/macros_bb.v
hierarchy -top dsl_ob_axi
blackbox dsl_ob_axi_wbuf$* dsl_fifo$* dsl_ram_1p$* dsl_reg_slice$*
prep -top dsl_ob_axi

[gate]
read_slang --keep-hierarchy -DSYNTHESIS --top dsl_ob_axi -I @GATE@/rtl/include @GATE@/rtl/common/dsl_reg_slice.v @GATE@/rtl/common/dsl_fifo.v @GATE@/rtl/common/dsl_ram_1p.v @GATE@/rtl/dsl_ob_axi_dec.v @GATE@/rtl/dsl_ob_axi_wbuf.v @GATE@/rtl/dsl_ob_axi.v @GATE@/syn/macros_bb.v
hierarchy -top dsl_ob_axi
blackbox dsl_ob_axi_wbuf$* dsl_fifo$* dsl_ram_1p$* dsl_reg_slice$*
prep -top dsl_ob_axi

[collect *]
group *

[strategy sat]
use sat
depth 5
