# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# A name leaves this list once its test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {
    "notifications": "The notification sender is not built, so no MGT_NTF is sent",
    "resume_missed_echo": "Resume can end in a loss: the sides retrain in different rounds until RETRAIN_TMO",
}
