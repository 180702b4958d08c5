# ============================================================================
# dsl_ob_trk_tags.mk : layout partition of one dsl_ob_trk tag class
# ============================================================================
# dsl_ob_trk is laid out as three partitions: u_rtags, u_wtags (both of this
# module) and the rest of dsl_ob_trk.

export DESIGN_NAME      = dsl_ob_trk_tags
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
