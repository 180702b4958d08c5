# ============================================================================
# test_rply_review.py : pytest entry for the tx_rply output FIFO cases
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

FIFO_TESTS = [
    "select_to_pcs_latency",
    "ready_drop_sweep",
    "ready_random_toggle",
    "nak_while_crc_pending",
    "timer_replay_on_write",
    "urgent_ctrl_ready_toggle",
    "loss_while_crc_pending",
    "reset_full_fifo",
    "lock_drop_crc_pending",
    "resume_crc_pending",
    "loss_full_fifo",
    "full_rate_after_stall",
    "reset_crc_pending",
]
LNK_TESTS = [
    "reset_full_fifo_quiet",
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


@pytest.mark.parametrize("testcase", marked(FIFO_TESTS))
def test_fifo(testcase):
    build_and_test(
        toplevel="dsl_link_tb",
        sources=SOURCES,
        test_module="rply_review_tests",
        test_dir=HERE,
        parameters={"WITH_LNK": 0},
        checkers=CHECKERS,
        testcase=testcase,
    )


@pytest.mark.parametrize("testcase", marked(LNK_TESTS))
def test_fifo_lnk(testcase):
    build_and_test(
        toplevel="dsl_link_tb",
        sources=SOURCES,
        test_module="rply_review_tests",
        test_dir=HERE,
        parameters={"WITH_LNK": 1},
        checkers=CHECKERS,
        testcase=testcase,
    )
