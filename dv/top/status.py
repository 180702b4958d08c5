# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# The integrator removes a name here once the test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {
    "bringup_switch": "dsl_lnk, dsl_tx_rply, dsl_rx_chk, dsl_rx_unpk, dsl_ib_exe and dsl_mgt are not in the tree yet",
    "bringup_peers": "needs the whole link layer",
    "bringup_direct": "needs the whole link layer",
    "rw_directed": "needs the whole data path",
    "atomics_all": "needs the whole data path",
    "errors_local": "needs the whole data path",
    "errors_target": "needs dsl_ib_exe",
    "management": "needs dsl_mgt",
    "random_traffic": "needs the whole data path",
    "link_faults": "needs dsl_tx_rply, dsl_rx_chk and dsl_lnk",
    "reset_mid_traffic": "needs the whole data path",
    "short_reset_peer_loss": "needs dsl_lnk",
    "credits_after_loss": "needs dsl_lnk and dsl_ib_exe",
    "same_id_reads_monotonic": "needs dsl_ib_exe",
    "tag_behind_responses": "needs dsl_ib_exe",
    "target_write_stream": "needs the whole data path",
    "target_read_stream": "needs the whole data path",
    "target_idle_latency": "needs the whole data path",
}
