# ============================================================================
# dsl_rx_unpk_part_line_rsp.mk : layout partition, dsl_rx_unpk response line
# ============================================================================

export DESIGN_NAME      = dsl_rx_unpk
export DESIGN_NICKNAME  = dsl_rx_unpk_part_line_rsp

# The response line is kept alone. Its rotator feeds the line register without
# a flop, so the two cannot be laid out apart.
export DSL_PART_KEEP    = u_line_rsp
export PLACE_DENSITY    = 0.55

# The 4,083 ports need an edge of about 408 um at two tracks per pin.
# At 35% utilization the die side is about 103 um, an edge of 413 um,
# which leaves the pin placer almost no free slot, so the ports set the die
# size
export DIE_AREA         = 0 0 112 112
export CORE_AREA        = 2.16 2.16 109.84 109.84

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
