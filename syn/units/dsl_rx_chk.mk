# ============================================================================
# dsl_rx_chk.mk : OpenROAD flow configuration of dsl_rx_chk
# ============================================================================

export DESIGN_NAME      = dsl_rx_chk
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.65

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
