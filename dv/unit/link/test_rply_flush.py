# ============================================================================
# test_rply_flush.py : pytest entry for the tx_rply flush and ready cases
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
    "loss_flush_sweep",
    "ready_from_flops",
    "offer_to_pcs_latency",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_flush(testcase):
    build_and_test(
        toplevel="dsl_link_tb",
        sources=SOURCES,
        test_module="rply_flush_tests",
        test_dir=HERE,
        parameters={"WITH_LNK": 0},
        checkers=CHECKERS,
        testcase=testcase,
    )
