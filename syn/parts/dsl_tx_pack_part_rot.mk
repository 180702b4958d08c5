# ============================================================================
# dsl_tx_pack_part_rot.mk : layout partition, dsl_tx_pack request rotators
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export DESIGN_NICKNAME  = dsl_tx_pack_part_rot
export DSL_PART_KEEP    = u_req_rot u_mgt_rot
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
