# ============================================================================
# test_ob_trk.py : pytest entry for the outbound tracker tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/common/dsl_fifo.v",
    "rtl/common/dsl_reg_slice.v",
    "rtl/common/dsl_ram_1p.v",
    "rtl/common/dsl_rf_1r1w.v",
    "rtl/dsl_ob_trk_ring.v",
    "rtl/dsl_ob_trk_abort.v",
    "rtl/dsl_ob_trk_tags.v",
    "rtl/dsl_ob_trk_cmp.v",
    "rtl/dsl_ob_trk_rgen.v",
    "rtl/dsl_ob_trk_bgen.v",
    "rtl/dsl_ob_trk.v",
]

TESTS = [
    "idle_latency",
    "random_mixed",
    "same_id_many_peers",
    "single_id_stream",
    "narrow_and_wrap",
    "atomics",
    "full_rate",
    "b_flows_while_rready_low",
    "tag_exhaustion",
    "link_down_local",
    "timeout",
    "abort_epochs",
    "abort_flapping",
    "loss_held_request",
    "writes_while_rready_low",
    "reads_while_bready_low",
    "quarantine_exhaustion",
    "quarantine_reserve",
    "quarantine_reserve_every_tag",
    "reset_quarantine",
    "reset_quarantine_change",
    "line_write_neighbours",
    "stale_at_release",
    "quarantine_stall_write",
    "quarantine_stall_read",
    "free_ring_refill",
    "reset_quarantine_burst",
    "tail_pick_reserve",
    "clocks_before_reset",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_ob_trk(testcase):
    build_and_test(
        toplevel="dsl_ob_trk",
        sources=SOURCES,
        test_module="ob_trk_tests",
        test_dir=HERE,
        testcase=testcase,
    )


# Sweep requests and completions are watched inside the tag tables to place
# races exactly
@pytest.mark.parametrize(
    "testcase",
    [
        "completion_race",
        "abort_commit_race",
        "quarantine",
        "sweep_inspection_race",
        "quarantine_at_offer_load",
        "delivery_bypass",
    ],
)
def test_ob_trk_internal(testcase):
    build_and_test(
        toplevel="dsl_ob_trk",
        sources=SOURCES,
        test_module="ob_trk_tests",
        test_dir=HERE,
        extra_args=["--public-flat-rw"],
        testcase=testcase,
    )
