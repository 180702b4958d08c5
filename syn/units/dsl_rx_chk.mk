# ============================================================================
# dsl_rx_chk.mk : OpenROAD flow configuration of dsl_rx_chk
# ============================================================================

export DESIGN_NAME      = dsl_rx_chk
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.65

# With the flow's clusters of up to 50 um the clock arrival at BC spread over
# about 100 ps, more than the 40 ps of hold budget that a port has, and hold
# repair ran out of buffers on the 1,024-bit flit ports
export CTS_CLUSTER_SIZE     = 16
export CTS_CLUSTER_DIAMETER = 15

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
