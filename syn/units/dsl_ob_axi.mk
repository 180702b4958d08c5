# ============================================================================
# dsl_ob_axi.mk : OpenROAD flow configuration of dsl_ob_axi
# ============================================================================

export DESIGN_NAME      = dsl_ob_axi

# At 35% and 0.55 global routing kept 63 overflows after its 30 iterations,
# at the window configuration inputs (cfg_obw_*) and beside the read pins of
# the write buffer SRAMs, while the whole die used 33% of its tracks
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.45

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
