# ============================================================================
# config.mk : OpenROAD flow configuration of dsl_top
# ============================================================================

export DESIGN_NAME = dsl_top

# Modules are kept through synthesis, so ABC maps one module at a time
export SYNTH_HIERARCHICAL = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
