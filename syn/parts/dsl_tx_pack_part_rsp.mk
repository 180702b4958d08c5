# ============================================================================
# dsl_tx_pack_part_rsp.mk : layout partition, dsl_tx_pack response slot data
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export DESIGN_NICKNAME  = dsl_tx_pack_part_rsp
export DSL_PART_KEEP    = u_rsp_data
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
