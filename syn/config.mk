# ============================================================================
# config.mk : OpenROAD flow configuration of dsl_top
# ============================================================================

export DESIGN_NAME = dsl_top

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
