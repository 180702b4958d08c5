# ============================================================================
# dsl_rx_unpk_part_rsp.mk : layout partition, dsl_rx_unpk responses and messages
# ============================================================================

export DESIGN_NAME      = dsl_rx_unpk
export DESIGN_NICKNAME  = dsl_rx_unpk_part_rsp
export DSL_PART_KEEP    = u_line_rsp u_mgt
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
