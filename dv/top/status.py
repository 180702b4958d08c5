# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# A name leaves this list once its test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {
    "keepalive_spacing": (
        "the keepalive IDLE is selected when 256 cycles pass without a taken flit and "
        "reaches the PCS 4 cycles later, so the gap at the PCS is 260 cycles"
    ),
    "ack_coal_forced": (
        "a new DATA flit selected in the slot of a forced ack carries the ack and takes "
        "the slot, where the transmit order places an ack-only IDLE ahead of it"
    ),
}
