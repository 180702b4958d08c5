# ============================================================================
# dsl_mgt.mk : OpenROAD flow configuration of dsl_mgt
# ============================================================================

export DESIGN_NAME      = dsl_mgt
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.65

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
