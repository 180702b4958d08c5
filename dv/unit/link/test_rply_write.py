# ============================================================================
# test_rply_write.py : pytest entry for the replay write and read cases
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/common/dsl_ram_1p.v",
    "rtl/common/dsl_crc32.v",
    "rtl/dsl_tx_rply.v",
    "rtl/dsl_rx_chk.v",
    "rtl/dsl_lnk.v",
    "dv/unit/link/dsl_link_tb_end.sv",
    "dv/unit/link/dsl_link_tb.sv",
]
CHECKERS = ["dsl_ram_1p", "dsl_tx_rply", "dsl_rx_chk", "dsl_lnk"]

TESTS = [
    "nak_newest_write",
    "nak_back_to_back_first",
    "nak_streaming_write",
    "nak_repeat_newest",
    "ack_passes_at_start",
    "timer_streaming_write",
    "ctrl_after_write",
    "nak_random_stream",
    "ready_low_replay_start",
    "window_full_write",
    "lock_drop_after_write",
    "loss_after_write",
    "retrain_after_write",
    "reset_write_in_flight",
    "corrupt_newest_natural",
    "corrupt_both_streams",
]
LNK_TESTS = [
    "lnk_resume_after_write",
]

# A name leaves this list once its case passes. A listed case that passes is
# reported as XPASS and fails the run.
EXPECTED_FAIL = {}


def marked(names):
    return [
        pytest.param(name, marks=pytest.mark.xfail(reason=EXPECTED_FAIL[name], strict=True))
        if name in EXPECTED_FAIL
        else name
        for name in names
    ]


@pytest.mark.parametrize("testcase", marked(TESTS))
def test_write(testcase):
    build_and_test(
        toplevel="dsl_link_tb",
        sources=SOURCES,
        test_module="rply_write_tests",
        test_dir=HERE,
        parameters={"WITH_LNK": 0},
        checkers=CHECKERS,
        testcase=testcase,
    )


@pytest.mark.parametrize("testcase", marked(LNK_TESTS))
def test_write_lnk(testcase):
    build_and_test(
        toplevel="dsl_link_tb",
        sources=SOURCES,
        test_module="rply_write_tests",
        test_dir=HERE,
        parameters={"WITH_LNK": 1},
        checkers=CHECKERS,
        testcase=testcase,
    )
