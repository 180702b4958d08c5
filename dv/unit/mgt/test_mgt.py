# ============================================================================
# test_mgt.py : pytest entry for the management agent tests
# ============================================================================

from pathlib import Path

import pytest

from sim import REPO_ROOT, build_and_test

HERE = Path(__file__).resolve().parent
# Every module file of the register block
CSR_SOURCES = sorted(
    str(path.relative_to(REPO_ROOT)) for path in (REPO_ROOT / "rtl").glob("dsl_csr*.v")
)
TB = "dv/unit/mgt/dsl_mgt_tb.sv"
# The agent and its notification sender
MGT_SOURCES = sorted(
    str(path.relative_to(REPO_ROOT)) for path in (REPO_ROOT / "rtl").glob("dsl_mgt*.v")
)


@pytest.mark.parametrize(
    "testcase",
    [
        "operations",
        "claims",
        "back_to_back_cwrite",
        "four_with_backpressure",
        "other_opcodes",
        "random_ops",
        "link_loss",
        "reset_mid_traffic",
    ],
)
def test_mgt_with_csr(testcase):
    build_and_test(
        toplevel="dsl_mgt_tb",
        sources=MGT_SOURCES + CSR_SOURCES + [TB],
        test_module="mgt_tests",
        test_dir=HERE,
        testcase=testcase,
    )


@pytest.mark.parametrize("testcase", ["four_with_backpressure", "random_ops"])
def test_mgt_port_model(testcase):
    # The register port is a model with random acceptance and response delays
    build_and_test(
        toplevel="dsl_mgt",
        sources=MGT_SOURCES,
        test_module="mgt_tests",
        test_dir=HERE,
        testcase=testcase,
    )


@pytest.mark.parametrize(
    "testcase",
    ["notify_four", "link_flap", "notify_with_requests", "notify_limits", "ntf_new_registrant"],
)
def test_mgt_notifications(testcase):
    build_and_test(
        toplevel="dsl_mgt_tb",
        sources=MGT_SOURCES + CSR_SOURCES + [TB],
        test_module="ntf_tests",
        test_dir=HERE,
        testcase=testcase,
    )
