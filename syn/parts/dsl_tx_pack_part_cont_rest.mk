# ============================================================================
# dsl_tx_pack_part_cont_rest.mk : layout partition, dsl_tx_pack continuation rotators, range past the next body
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export DESIGN_NICKNAME  = dsl_tx_pack_part_cont_rest
export DSL_PART_KEEP    = u_cont_rest
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
