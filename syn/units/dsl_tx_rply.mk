# ============================================================================
# dsl_tx_rply.mk : OpenROAD flow configuration of dsl_tx_rply
# ============================================================================

export DESIGN_NAME      = dsl_tx_rply
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
