# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# A name leaves this list once its test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {
    "param_interval_smallest": "PARAM flits 3 cycles apart at PARAM_INTERVAL 1 and 2, "
    "and one pair 1 cycle apart at 3 and 4",
}
