# ============================================================================
# test_tx_pack.py : pytest entry for the transmit packer tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/common/dsl_fifo.v",
    "rtl/common/dsl_rf_1r1w.v",
    "rtl/dsl_tx_pack_queue.v",
    "rtl/dsl_tx_pack_req.v",
    "rtl/dsl_tx_pack_rsp.v",
    "rtl/dsl_tx_pack_mgt.v",
    "rtl/dsl_tx_pack_fill.v",
    "rtl/dsl_tx_pack_ctl.v",
    "rtl/dsl_tx_pack_line.v",
    "rtl/dsl_tx_pack_rsp_data.v",
    "rtl/dsl_tx_pack_rot.v",
    "rtl/dsl_tx_pack_cont.v",
    "rtl/dsl_tx_pack_body.v",
    "rtl/dsl_tx_pack.v",
]
TESTS = [
    "idle_latency",
    "header_positions_req_rsp",
    "header_positions_mgt",
    "one_completion_per_vc",
    "priority_exact",
    "credits_exhausted",
    "credit_return_at_registered_start",
    "request_waits_for_data",
    "full_rate_writes",
    "line_copy_decided_ahead",
    "random_backpressure",
    "random_light",
    "random_scarce_credits",
    "release_under_backpressure",
    "loss_mid_message",
    "loss_every_cycle_of_burst",
    "loss_with_body_offered",
    "credit_return_at_loss",
    "loss_counts_flushed_responses",
    "loss_takes_presented_response",
    "loss_after_exact_fill",
    "link_ready_low_while_queued",
    "retrain_pause",
    "reset_mid_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_tx_pack(testcase):
    build_and_test(
        toplevel="dsl_tx_pack",
        sources=SOURCES,
        test_module="tx_pack_tests",
        test_dir=HERE,
        checkers=["dsl_fifo", "dsl_tx_pack"],
        testcase=testcase,
    )


QUEUE_TESTS = [
    "queue_random",
    "queue_push_pop_same_cycle",
    "queue_full_and_empty",
    "queue_reset_mid_traffic",
]
MACRO_MODELS = ["syn/models/fakeregfile_32x46.v"]


@pytest.mark.parametrize("build", ["model", "macros"])
@pytest.mark.parametrize("testcase", QUEUE_TESTS)
def test_tx_pack_queue(testcase, build):
    macros = build == "macros"
    build_and_test(
        toplevel="dsl_tx_pack_queue",
        sources=(MACRO_MODELS if macros else [])
        + ["rtl/common/dsl_rf_1r1w.v", "rtl/dsl_tx_pack_queue.v"],
        test_module="tx_pack_queue_tests",
        test_dir=HERE,
        defines={"SYNTHESIS": 1} if macros else None,
        checkers=["dsl_tx_pack_queue"],
        plusargs=["+DEPTH=6"],
        testcase=testcase,
    )
