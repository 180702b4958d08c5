# ============================================================================
# dsl_ib_exe_part_issue.mk : layout partition, dsl_ib_exe issue and checks
# ============================================================================

export DESIGN_NAME      = dsl_ib_exe
export DESIGN_NICKNAME  = dsl_ib_exe_part_issue
export DSL_PART_CUT     = u_ctx u_wr
export PLACE_DENSITY    = 0.55

# The lines to and from the cut context and write blocks give 16,486 ports,
# which need an edge of at least 1,583 um at two tracks per pin, so the ports
# set the die size
export DIE_AREA         = 0 0 400 400
export CORE_AREA        = 2.16 2.16 397.84 397.84

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
