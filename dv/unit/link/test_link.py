# ============================================================================
# test_link.py : pytest entry for the link-layer unit tests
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

REPLAY_TESTS = [
    "stream_one_way",
    "clean_stream_events",
    "random_faults_wrap",
    "window_stall",
    "corrupt_and_drop",
    "only_ack_corrupted",
    "lost_nak_timer",
    "timer_with_last_ack",
    "nak_during_replay",
    "ack_passes_read_pointer",
    "retrain_run",
    "loss_restarts_sequence",
    "body_refused_at_loss",
]
LNK_TESTS = [
    "bring_up",
    "lost_param",
    "lost_up_flit",
    "one_sided_reset",
    "late_peer_answer",
    "one_way_corruption",
    "retrain_lost_resume",
    "retrain_behind_round",
    "lock_drop_before_data",
    "stray_resume_in_up",
    "retrain_peer_restarts",
    "stale_ctrl_after_loss",
    "param_repeat_spacing",
    "resume_repeat_spacing",
    "resume_ack_current",
    "retrain_on_peer_round",
]


@pytest.mark.parametrize("testcase", REPLAY_TESTS)
def test_replay(testcase):
    build_and_test(
        toplevel="dsl_link_tb",
        sources=SOURCES,
        test_module="link_tests",
        test_dir=HERE,
        parameters={"WITH_LNK": 0},
        checkers=CHECKERS,
        testcase=testcase,
    )


@pytest.mark.parametrize("testcase", LNK_TESTS)
def test_lnk(testcase):
    build_and_test(
        toplevel="dsl_link_tb",
        sources=SOURCES,
        test_module="lnk_tests",
        test_dir=HERE,
        parameters={"WITH_LNK": 1},
        checkers=CHECKERS,
        testcase=testcase,
    )
