# ============================================================================
# dsl_tx_pack.mk : OpenROAD flow configuration of dsl_tx_pack
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.65

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
