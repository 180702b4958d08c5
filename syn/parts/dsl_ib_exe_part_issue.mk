# ============================================================================
# dsl_ib_exe_part_issue.mk : layout partition, dsl_ib_exe issue and checks
# ============================================================================

export DESIGN_NAME      = dsl_ib_exe
export DESIGN_NICKNAME  = dsl_ib_exe_part_issue
export DSL_PART_CUT     = u_ctx u_wr
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
