# ============================================================================
# dsl_tx_pack_part_ctl.mk : layout partition, dsl_tx_pack placement and control
# ============================================================================

export DESIGN_NAME      = dsl_tx_pack
export DESIGN_NICKNAME  = dsl_tx_pack_part_ctl
export DSL_PART_CUT     = u_req u_rsp u_rsp_rot u_req_rot u_mgt_rot
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
