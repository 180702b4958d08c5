# ============================================================================
# dsl_lnk.mk : OpenROAD flow configuration of dsl_lnk
# ============================================================================

export DESIGN_NAME      = dsl_lnk
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.65

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
