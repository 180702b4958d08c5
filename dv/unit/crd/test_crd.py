# ============================================================================
# test_crd.py : pytest entry for the link credit tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent


@pytest.mark.parametrize(
    "testcase",
    [
        "capture_rule",
        "random_sessions",
        "large_returns",
        "last_credit",
        "take_with_free",
        "return_handshake",
    ],
)
def test_crd(testcase):
    build_and_test(
        toplevel="dsl_crd",
        sources=["rtl/dsl_crd.v"],
        test_module="crd_tests",
        test_dir=HERE,
        checkers=["dsl_crd"],
        testcase=testcase,
    )
