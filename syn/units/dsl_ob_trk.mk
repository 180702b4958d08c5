# ============================================================================
# dsl_ob_trk.mk : OpenROAD flow configuration of dsl_ob_trk
# ============================================================================

export DESIGN_NAME      = dsl_ob_trk
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
