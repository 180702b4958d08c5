# ============================================================================
# dsl_csr_part_ob.mk : layout partition, dsl_csr outbound windows
# ============================================================================

export DESIGN_NAME      = dsl_csr
export DESIGN_NICKNAME  = dsl_csr_part_ob
export DSL_PART_KEEP    = u_win/u_ob
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
