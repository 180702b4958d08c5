# ============================================================================
# netlist_test.py : top-level test with the netlist as instance a
# ============================================================================
import os
from pathlib import Path

import pytest
from sim import BuildError, build_and_test, read_filelist

REPO_ROOT = Path(__file__).resolve().parents[2]
TOP_DIR = REPO_ROOT / "dv" / "top"
FILELIST = "rtl/dsl_top.f"
BENCH = "dv/top/tb_dual.sv"
PUBLIC = "dv/netlist/gate_public.vlt"
MACRO_MODELS = sorted((REPO_ROOT / "syn" / "models").glob("*.v"))

# Test module and case of dv/top run with the netlist
TEST_MODULE = "top_tests"
TEST_CASE = os.environ.get("DSL_GATE_TEST", "rw_directed")

# Netlist warnings are expected by the thousand and are not the design's
GATE_ARGS = [
    "--no-public-flat-rw",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-UNOPTFLAT",
]


def test_netlist_a():
    netlist = os.environ.get("DSL_GATE_NETLIST", "")
    if not netlist:
        pytest.fail("DSL_GATE_NETLIST is not set, run `make netlist-test`", pytrace=False)
    if not Path(netlist).is_file():
        pytest.fail(f"netlist {netlist} is missing, run `make synth` first", pytrace=False)
    if not MACRO_MODELS:
        pytest.fail("no macro model in syn/models", pytrace=False)

    try:
        sources, includes, defines = read_filelist(FILELIST)
        build_and_test(
            toplevel="tb_dual",
            sources=[str(s) for s in sources] + [str(m) for m in MACRO_MODELS] + [BENCH, PUBLIC, netlist],
            defines={**defines, "DSL_GATE_A": "1"},
            extra_args=[f"-I{d}" for d in includes] + GATE_ARGS,
            test_module=TEST_MODULE,
            test_dir=TOP_DIR,
            testcase=TEST_CASE,
        )
    except BuildError as error:
        pytest.fail(f"gate-level bench did not build: {error}", pytrace=False)
