# ============================================================================
# dsl_csr_part_ib.mk : layout partition, dsl_csr inbound windows
# ============================================================================

export DESIGN_NAME      = dsl_csr
export DESIGN_NICKNAME  = dsl_csr_part_ib
export DSL_PART_KEEP    = u_win/u_ib
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
