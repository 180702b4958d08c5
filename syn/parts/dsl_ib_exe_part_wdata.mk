# ============================================================================
# dsl_ib_exe_part_wdata.mk : layout partition, dsl_ib_exe write data
# ============================================================================

export DESIGN_NAME      = dsl_ib_exe
export DESIGN_NICKNAME  = dsl_ib_exe_part_wdata
export DSL_PART_KEEP    = u_wr
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
