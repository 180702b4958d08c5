# ============================================================================
# test_rx_unpk.py : pytest entry for the receive unpacker tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/dsl_rx_unpk.v",
    "rtl/dsl_rx_unpk_parse.v",
    "rtl/dsl_rx_unpk_pos.v",
    "rtl/dsl_rx_unpk_rot.v",
    "rtl/dsl_rx_unpk_line.v",
    "rtl/dsl_rx_unpk_mask.v",
    "rtl/dsl_rx_unpk_mgt.v",
]
RULES_OFF = "+dsl_rx_unpk_chk_rules_off"


@pytest.mark.parametrize(
    "testcase",
    [
        "header_positions",
        "random_stream",
        "malformed_messages",
        "link_loss",
        "reset_mid_traffic",
        "start_meets_continuation",
        "continuation_window",
        "loss_meets_continuation",
    ],
)
def test_rx_unpk(testcase):
    build_and_test(
        toplevel="dsl_rx_unpk",
        sources=SOURCES,
        test_module="rx_unpk_tests",
        test_dir=HERE,
        testcase=testcase,
    )


def test_rx_unpk_rule_violations():
    # The flits break the packing rules on purpose, so the checker's rule
    # assertions are switched off
    build_and_test(
        toplevel="dsl_rx_unpk",
        sources=SOURCES,
        test_module="rx_unpk_tests",
        test_dir=HERE,
        testcase="rule_violations",
        plusargs=[RULES_OFF],
    )


def test_rx_unpk_checker_catches_rule_violations():
    # The same flits with the rule assertions on must fail the run
    with pytest.raises(pytest.fail.Exception):
        build_and_test(
            toplevel="dsl_rx_unpk",
            sources=SOURCES,
            test_module="rx_unpk_tests",
            test_dir=HERE,
            testcase="rule_violations",
        )
