# ============================================================================
# dsl_tx_pack_part_body.mk : layout partition, dsl_tx_pack body rotators and output registers
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export DESIGN_NICKNAME  = dsl_tx_pack_part_body
export DSL_PART_KEEP    = u_body
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
