# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# A name leaves this list once its test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {
    "link_faults": "reads after link faults complete with SLVERR",
    "reset_mid_traffic": "read data after a reset in mid-traffic differs from the model",
    "short_reset_peer_loss": "reads after the peer's short reset complete with SLVERR",
    "credits_after_loss": "the bench does not go idle after a loss with inbound writes pending",
}
