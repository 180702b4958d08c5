# ============================================================================
# test_ib_exe_store.py : pytest entry for the ib_exe storage tests
# ============================================================================

from pathlib import Path

import pytest

from sim import build_and_test

HERE = Path(__file__).resolve().parent
MACRO_MODELS = [
    "syn/models/fakeregfile_128x64.v",
    "syn/models/fakeregfile_64x64.v",
]
QUEUE_SOURCES = ["rtl/common/dsl_rf_1r1w.v", "rtl/dsl_ib_exe_rfq.v"]

QUEUE_TESTS = ["queue_random", "queue_full_empty", "queue_same_cycle", "queue_reset_mid_traffic"]
FREE_TESTS = ["free_alloc_all", "free_same_cycle", "free_reset_mid_traffic"]
LIST_TESTS = ["list_random", "list_back_to_back", "list_full_empty", "list_reset_mid_traffic"]


def sources_for(build, sources):
    return sources + MACRO_MODELS if build == "macros" else sources


@pytest.mark.parametrize("build", ["model", "macros"])
@pytest.mark.parametrize("shape", [(16, 128, "fakeregfile_128x64"), (56, 64, "fakeregfile_64x64")])
@pytest.mark.parametrize("testcase", QUEUE_TESTS)
def test_queue(testcase, shape, build):
    width, depth, macro = shape
    build_and_test(
        toplevel="dsl_ib_exe_rfq",
        sources=sources_for(build, QUEUE_SOURCES),
        test_module="ib_exe_store_tests",
        test_dir=HERE,
        parameters={"WIDTH": width, "DEPTH": depth, "MACRO": f'"{macro}"'},
        defines={"SYNTHESIS": 1} if build == "macros" else None,
        plusargs=[f"+WIDTH={width}", f"+DEPTH={depth}"],
        testcase=testcase,
    )


@pytest.mark.parametrize("testcase", FREE_TESTS)
def test_free(testcase):
    build_and_test(
        toplevel="dsl_ib_exe_free",
        sources=QUEUE_SOURCES + ["rtl/dsl_ib_exe_free.v"],
        test_module="ib_exe_store_tests",
        test_dir=HERE,
        testcase=testcase,
    )


@pytest.mark.parametrize("build", ["model", "macros"])
def test_list_two_stage(build):
    build_and_test(
        toplevel="dsl_ib_exe_list",
        sources=sources_for(build, ["rtl/common/dsl_rf_1r1w.v", "rtl/dsl_ib_exe_list.v"]),
        test_module="ib_exe_store_tests",
        test_dir=HERE,
        parameters={"ENTRY_W": 18, "PEND_SLOTS": 3},
        defines={"SYNTHESIS": 1} if build == "macros" else None,
        testcase="list_two_stage_appends",
    )


@pytest.mark.parametrize("build", ["model", "macros"])
def test_list_three_stage(build):
    build_and_test(
        toplevel="dsl_ib_exe_list",
        sources=sources_for(build, ["rtl/common/dsl_rf_1r1w.v", "rtl/dsl_ib_exe_list.v"]),
        test_module="ib_exe_store_tests",
        test_dir=HERE,
        parameters={"ENTRY_W": 18, "PEND_SLOTS": 4},
        defines={"SYNTHESIS": 1} if build == "macros" else None,
        testcase="list_three_stage_appends",
    )


@pytest.mark.parametrize("build", ["model", "macros"])
@pytest.mark.parametrize("testcase", LIST_TESTS)
def test_list(testcase, build):
    build_and_test(
        toplevel="dsl_ib_exe_list",
        sources=sources_for(build, ["rtl/common/dsl_rf_1r1w.v", "rtl/dsl_ib_exe_list.v"]),
        test_module="ib_exe_store_tests",
        test_dir=HERE,
        parameters={"ENTRY_W": 18},
        defines={"SYNTHESIS": 1} if build == "macros" else None,
        testcase=testcase,
    )
