# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# A name leaves this list once its test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {}
