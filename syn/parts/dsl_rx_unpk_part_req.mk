# ============================================================================
# dsl_rx_unpk_part_req.mk : layout partition, dsl_rx_unpk requests
# ============================================================================

export DESIGN_NAME      = dsl_rx_unpk
export DESIGN_NICKNAME  = dsl_rx_unpk_part_req
export DSL_PART_KEEP    = u_line_req u_mask
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
