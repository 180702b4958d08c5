# ============================================================================
# dsl_ib_exe.mk : OpenROAD flow configuration of dsl_ib_exe
# ============================================================================

export DESIGN_NAME      = dsl_ib_exe
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
