# ============================================================================
# dsl_csr_part_ob.mk : layout partition, dsl_csr outbound windows
# ============================================================================

export DESIGN_NAME      = dsl_csr
export DESIGN_NICKNAME  = dsl_csr_part_ob
export DSL_PART_KEEP    = u_win/u_ob
export PLACE_DENSITY    = 0.55

# The 3,894 ports need an edge of at least 374 um at two tracks per pin, more
# than 35% utilization gives, so the ports set the die size
export DIE_AREA         = 0 0 100 100
export CORE_AREA        = 2.16 2.16 97.84 97.84

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
