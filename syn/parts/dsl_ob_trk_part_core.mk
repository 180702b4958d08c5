# ============================================================================
# dsl_ob_trk_part_core.mk : layout partition, dsl_ob_trk without its tag classes
# ============================================================================

export DESIGN_NAME      = dsl_ob_trk
export DESIGN_NICKNAME  = dsl_ob_trk_part_core
export DSL_PART_CUT     = u_rtags u_wtags
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
