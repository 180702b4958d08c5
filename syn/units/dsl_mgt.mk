# ============================================================================
# dsl_mgt.mk : OpenROAD flow configuration of dsl_mgt
# ============================================================================

export DESIGN_NAME      = dsl_mgt
# 1,551 ports on a die of 50% utilization gave the detailed router about 2,800
# pin access and spacing violations in its first iteration
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.65

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
