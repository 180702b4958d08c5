# ============================================================================
# test_ob_trk_ring.py : pytest entry for the tag ring tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/common/dsl_rf_1r1w.v",
    "rtl/dsl_ob_trk_ring.v",
]

TESTS = [
    "random_traffic",
    "full_and_empty",
    "push_and_pop_same_cycle",
    "reset_mid_traffic",
    "clocks_before_reset",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_ob_trk_ring(testcase):
    build_and_test(
        toplevel="dsl_ob_trk_ring",
        sources=SOURCES,
        test_module="ring_tests",
        test_dir=HERE,
        testcase=testcase,
    )
