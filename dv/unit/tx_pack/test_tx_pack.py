# ============================================================================
# test_tx_pack.py : pytest entry for the transmit packer tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/common/dsl_fifo.v",
    "rtl/dsl_tx_pack_req.v",
    "rtl/dsl_tx_pack_rsp.v",
    "rtl/dsl_tx_pack_mgt.v",
    "rtl/dsl_tx_pack_fill.v",
    "rtl/dsl_tx_pack_place.v",
    "rtl/dsl_tx_pack.v",
]
TESTS = [
    "idle_latency",
    "header_positions_req_rsp",
    "header_positions_mgt",
    "one_completion_per_vc",
    "priority_exact",
    "credits_exhausted",
    "request_waits_for_data",
    "full_rate_writes",
    "random_backpressure",
    "random_light",
    "random_scarce_credits",
    "loss_mid_message",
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
