# ============================================================================
# dsl_ob_axi.mk : OpenROAD flow configuration of dsl_ob_axi
# ============================================================================

export DESIGN_NAME      = dsl_ob_axi
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
