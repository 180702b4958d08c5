# ============================================================================
# dsl_tx_pack_part_line.mk : layout partition, dsl_tx_pack request line register
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export DESIGN_NICKNAME  = dsl_tx_pack_part_line
export DSL_PART_KEEP    = u_line
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
