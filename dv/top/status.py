# ============================================================================
# status.py : top-level tests expected to fail until their units land
# ============================================================================
# A name leaves this list once its test passes. A listed test that
# passes is reported as XPASS and fails the run, so the list stays current.

EXPECTED_FAIL = {
    "abort_same_id_peers": "Abort deadlines not built: tags outstanding at a loss wait for their timeout",
    "abort_random_reattach": "Abort deadlines not built: responses after the deadline still complete OKAY",
    "abort_two_losses": "Abort deadlines not built: no tag completes within ABORT_BOUND of a loss",
    "timeout_stale_quarantine": "Tag quarantine not built: a timed-out read tag is allocated again at once",
    "rready_stall_writes": "Tracker intake is in order: with every read tag waiting for R, writes stop too",
    "bready_stall_reads": "Tracker intake is in order: with every write tag waiting for B, reads stop too",
}
