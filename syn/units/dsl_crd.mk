# ============================================================================
# dsl_crd.mk : OpenROAD flow configuration of dsl_crd
# ============================================================================

export DESIGN_NAME      = dsl_crd
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.65

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
