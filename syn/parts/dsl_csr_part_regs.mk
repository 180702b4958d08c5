# ============================================================================
# dsl_csr_part_regs.mk : layout partition, dsl_csr registers
# ============================================================================

export DESIGN_NAME      = dsl_csr
export DESIGN_NICKNAME  = dsl_csr_part_regs
export DSL_PART_CUT     = u_win/u_ob u_win/u_ib
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
