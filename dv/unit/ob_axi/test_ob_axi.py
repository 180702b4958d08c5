# ============================================================================
# test_ob_axi.py : pytest entry for the outbound AXI unit tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/common/dsl_reg_slice.v",
    "rtl/common/dsl_fifo.v",
    "rtl/common/dsl_ram_1p.v",
    "rtl/dsl_ob_axi_dec.v",
    "rtl/dsl_ob_axi_wbuf.v",
    "rtl/dsl_ob_axi.v",
]
CASES = [
    "incr_random",
    "wrap_all",
    "narrow_partial",
    "windows",
    "window_change_held",
    "errors_and_exclusive",
    "atomics",
    "line_exhaustion",
    "backpressure",
    "reads_pass_waiting_write",
    "writes_pass_held_reads",
    "error_events_both_channels",
    "idle_latency",
    "full_rate_writes",
    "reset_mid_traffic",
    "soak",
]


@pytest.mark.parametrize("case", CASES)
def test_ob_axi(case):
    build_and_test(
        toplevel="dsl_ob_axi",
        sources=SOURCES,
        test_module="ob_axi_cases",
        test_dir=HERE,
        testcase=case,
    )
