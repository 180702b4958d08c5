# ============================================================================
# test_ib_exe.py : pytest entry for the inbound executor tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
SOURCES = [
    "rtl/common/dsl_fifo.v",
    "rtl/common/dsl_rf_1r1w.v",
    "rtl/common/dsl_rr_arb.v",
    "rtl/common/dsl_ram_1p.v",
    "rtl/dsl_ib_exe_rfq.v",
    "rtl/dsl_ib_exe_free.v",
    "rtl/dsl_ib_exe_list.v",
    "rtl/dsl_ib_exe_fw.v",
    "rtl/dsl_ib_exe_wr.v",
    "rtl/dsl_ib_exe_ctx.v",
    "rtl/dsl_ib_exe.v",
]

TESTS = [
    "idle_latency",
    "checks_and_errors",
    "reset_sweep",
    "random_traffic",
    "random_heavy_backpressure",
    "same_source_write_order",
    "outstanding_128",
    "firewall_under_reads",
    "firewall_bound_saturating",
    "link_loss",
    "staging_full",
    "reset_mid_traffic",
    "events_low_in_reset",
    "orphan_responses",
    "write_stream_rate",
    "read_stream_rate",
    "atomic_waits_for_b",
    "stray_responses",
    "same_bucket_consecutive_fills",
    "write_jobs_full_from_stage2",
    "response_stall_context_reuse",
    "list_append_next_to_pop",
    "firewall_read_racing_lookups",
    "lowest_window_index",
    "write_head_bucket_lookahead",
    "atm_atop_zero",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_ib_exe(testcase):
    build_and_test(
        toplevel="dsl_ib_exe",
        sources=SOURCES,
        test_module="ib_exe_tests",
        test_dir=HERE,
        testcase=testcase,
    )
