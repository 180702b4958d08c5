# ============================================================================
# test_rply_sram.py : pytest entry for the tx_rply replay SRAM cases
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
    "sram_pins_from_flops",
    "replay_start_on_write",
    "stream_and_replay_rate",
    "retrain_on_write",
    "loss_on_write_then_replay",
    "reset_on_write_then_replay",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_sram(testcase):
    build_and_test(
        toplevel="dsl_link_tb",
        sources=SOURCES,
        test_module="rply_sram_tests",
        test_dir=HERE,
        parameters={"WITH_LNK": 0},
        checkers=CHECKERS,
        testcase=testcase,
    )
