# ============================================================================
# dsl_tx_pack_part_cont_next.mk : layout partition, dsl_tx_pack continuation rotators, next body range
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export DESIGN_NICKNAME  = dsl_tx_pack_part_cont_next
export DSL_PART_KEEP    = u_cont_next
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
