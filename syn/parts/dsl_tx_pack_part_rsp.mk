# ============================================================================
# dsl_tx_pack_part_rsp.mk : layout partition, dsl_tx_pack response slot data
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export DESIGN_NICKNAME  = dsl_tx_pack_part_rsp
export DSL_PART_KEEP    = u_rsp_data
export PLACE_DENSITY    = 0.55

# The 4,227 ports need an edge of at least 406 um at two tracks per pin, more
# than 35% utilization gives, so the ports set the die size
export DIE_AREA         = 0 0 110 110
export CORE_AREA        = 2.16 2.16 107.84 107.84

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
