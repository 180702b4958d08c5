# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# A name leaves this list once its test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {
    "link_faults": "the switch model sends RESUME flits without the round and echo bits, so the resume never completes",
    "reset_mid_traffic": "the reference model applies a write abandoned by the reset",
    "credits_after_loss": "the network-on-chip model refuses W beats that arrive before their AW",
}
