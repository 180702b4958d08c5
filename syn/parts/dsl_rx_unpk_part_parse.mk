# ============================================================================
# dsl_rx_unpk_part_parse.mk : layout partition, dsl_rx_unpk parse
# ============================================================================

export DESIGN_NAME      = dsl_rx_unpk
export DESIGN_NICKNAME  = dsl_rx_unpk_part_parse
export DSL_PART_CUT     = u_line_req u_mask u_line_rsp u_mgt
export PLACE_DENSITY    = 0.55

# The flit and line buses to the cut blocks give 18,571 ports, which need an
# edge of at least 1,783 um at two tracks per pin, so the ports set the die size
export DIE_AREA         = 0 0 460 460
export CORE_AREA        = 2.16 2.16 457.84 457.84

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
