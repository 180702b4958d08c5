# ============================================================================
# dsl_rx_unpk_part_parse.mk : layout partition, dsl_rx_unpk parse
# ============================================================================

export DESIGN_NAME      = dsl_rx_unpk
export DESIGN_NICKNAME  = dsl_rx_unpk_part_parse
export DSL_PART_CUT     = u_line_req u_mask u_line_rsp u_mgt
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
