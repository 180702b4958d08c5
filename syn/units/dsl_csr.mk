# ============================================================================
# dsl_csr.mk : OpenROAD flow configuration of dsl_csr
# ============================================================================

export DESIGN_NAME      = dsl_csr
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.65

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
