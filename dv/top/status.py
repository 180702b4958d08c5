# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# A name leaves this list once its test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {
    "resume_missed_echo": "Resume can end in a loss: the sides retrain in different rounds until RETRAIN_TMO",
    "abort_same_id_peers": "Reference model takes t_L + ABORT_BOUND as the commit deadline, the specification places it 526 cycles earlier",
    "abort_random_reattach": "Reference model takes t_L + ABORT_BOUND as the commit deadline, the specification places it 526 cycles earlier",
    "abort_two_losses": "Reference model takes t_L + ABORT_BOUND as the commit deadline, the specification places it 526 cycles earlier",
}
