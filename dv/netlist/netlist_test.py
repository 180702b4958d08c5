# ============================================================================
# netlist_test.py : top-level test with the netlist as instance a
# ============================================================================
import json
import os
import re
import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest
from cocotb_tools import runner as cocotb_runner
from sim import read_filelist

REPO_ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TOP_DIR = REPO_ROOT / "dv" / "top"
FILELIST = "rtl/dsl_top.f"
TOP_RTL = REPO_ROOT / "rtl" / "dsl_top.v"
BENCH = REPO_ROOT / "dv" / "top" / "tb_dual.sv"
FLOPS = HERE / "gate_flops.v"
MACRO_MODELS = sorted((REPO_ROOT / "syn" / "models").glob("*.v"))
TIMESCALE = ("1ns", "1ps")
SEED = int(os.environ.get("DSL_SEED", "1"))

# cocotb module and case run with the netlist
TEST_MODULE = "netlist_tests"
TEST_CASE = os.environ.get("DSL_GATE_TEST", "rw_directed")


# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
def cell_models(folder):
    """The PDK cell models, less the flops that gate_flops.v replaces."""
    models = Path(os.environ.get("DSL_CELL_MODELS", ""))
    files = sorted(models.glob("asap7sc7p5t_*_RVT_TT_*.v"))
    if not files or not (models / "empty.v").is_file():
        pytest.fail(f"no ASAP7 RVT cell models in {models}, set FLOW_HOME", pytrace=False)
    replaced = set(re.findall(r"^module\s+(\w+)", FLOPS.read_text(), re.MULTILINE))
    removed = set()

    def drop(match):
        if match.group(1) not in replaced:
            return match.group(0)
        removed.add(match.group(1))
        return ""

    result = []
    for path in files:
        text = path.read_text()
        kept = re.sub(r"^module\s+(\w+)\b.*?^endmodule\b", drop, text, flags=re.MULTILINE | re.DOTALL)
        if kept != text:
            path = folder / path.name
            path.write_text(kept)
        result.append(path)
    if removed != replaced:
        pytest.fail(f"the PDK models do not define {sorted(replaced - removed)}", pytrace=False)
    return result + [models / "empty.v", FLOPS]


def flop_names(paths, folder):
    """Names assigned with <= in each module, by module, as a JSON file."""
    flops = {}
    for path in paths:
        text = re.sub(r"/\*.*?\*/", "", re.sub(r"//.*", "", Path(path).read_text()), flags=re.DOTALL)
        for match in re.finditer(r"^\s*module\s+(\w+)(.*?)^\s*endmodule", text, re.MULTILINE | re.DOTALL):
            names = re.findall(r"^\s*(\w+)\s*(?:\[[^;]*?\])?\s*<=", match.group(2), re.MULTILINE)
            flops[match.group(1)] = sorted(set(names))
    path = folder / "flops.json"
    path.write_text(json.dumps(flops, indent=1, sort_keys=True))
    return path


def mixed_top(unit, folder):
    """dsl_top renamed to dsl_top_gate, with the netlist of one unit in place
    of that unit's RTL module."""
    text = TOP_RTL.read_text()
    text, tops = re.subn(r"^module\s+dsl_top\b", "module dsl_top_gate", text, flags=re.MULTILINE)
    text, units = re.subn(rf"^(\s*){unit}(\s+u_\w+\s*\()", rf"\g<1>{unit}_gate\g<2>", text, flags=re.MULTILINE)
    if tops != 1 or units != 1:
        pytest.fail(f"{TOP_RTL.name}: found {tops} dsl_top modules and {units} {unit} instances", pytrace=False)
    path = folder / "dsl_top_gate.v"
    path.write_text(text)
    return path


# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
def tail(path, lines=60):
    if not path.is_file():
        return f"({path.name} was not written)"
    return "\n".join(path.read_text(errors="replace").splitlines()[-lines:])


def judge(results, log):
    if not results.is_file():
        pytest.fail(f"simulation ended without a results file\n{tail(log)}", pytrace=False)
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = [c.get("name", "?") for c in cases if c.find("failure") is not None or c.find("error") is not None]
    if not cases:
        pytest.fail(f"no cocotb test ran\n{tail(log)}", pytrace=False)
    if failed:
        pytest.fail(f"failed: {', '.join(failed)}\n{tail(log)}", pytrace=False)


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
def test_netlist_a():
    netlist = Path(os.environ.get("DSL_GATE_NETLIST", ""))
    unit = os.environ.get("DSL_GATE_UNIT", "")
    if not netlist.name:
        pytest.fail("DSL_GATE_NETLIST is not set, run `make netlist-test`", pytrace=False)
    if not netlist.is_file():
        pytest.fail(f"netlist {netlist} is missing, run `make synth` first", pytrace=False)
    if not MACRO_MODELS:
        pytest.fail("no macro model in syn/models", pytrace=False)

    build_root = Path(os.environ.get("DSL_BUILD_DIR", REPO_ROOT / "build")).resolve()
    build_dir = build_root / "icarus" / (unit or "dsl_top") / TEST_CASE
    build_dir.mkdir(parents=True, exist_ok=True)

    # Bench, RTL of instance b, netlist of instance a, then the models
    sources, includes, defines = read_filelist(FILELIST)
    gate = [netlist] + ([mixed_top(unit, build_dir)] if unit else [])

    # Instance a of the integrated netlist is too large to search for
    # unknowns, so only its memory macros are filled
    scopes = ["u_a", "u_b"]
    if not unit:
        macros = netlist.with_name(netlist.name.replace("_cells.v", "_macros.txt"))
        if not macros.is_file():
            pytest.fail(f"macro list {macros} is missing, run `make netlist-gate`", pytrace=False)
        paths = macros.read_text().split()
        if not paths:
            pytest.fail(f"macro list {macros} is empty", pytrace=False)
        scopes = ["u_b"] + [f"u_a/{path}" for path in paths]
    all_sources = [BENCH] + sources + gate + MACRO_MODELS + cell_models(build_dir)
    flops = flop_names(sources + gate[1:] + MACRO_MODELS, build_dir)

    for path in (TOP_DIR, HERE):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))

    sim = cocotb_runner.get_runner("icarus")
    build_log = build_dir / "build.log"
    try:
        sim.build(
            sources=[str(s) for s in all_sources],
            includes=[str(d) for d in includes],
            defines={**defines, "DSL_GATE_A": "1"},
            hdl_toplevel="tb_dual",
            build_dir=build_dir,
            timescale=TIMESCALE,
            always=True,
            log_file=build_log,
        )
    except (RuntimeError, SystemExit) as error:
        pytest.fail(f"gate-level bench did not build: {error}\n{tail(build_log)}", pytrace=False)

    results = build_dir / "results.xml"
    sim_log = build_dir / "sim.log"
    results.unlink(missing_ok=True)
    try:
        sim.test(
            test_module=TEST_MODULE,
            hdl_toplevel="tb_dual",
            testcase=TEST_CASE,
            seed=SEED,
            build_dir=build_dir,
            test_dir=build_dir,
            results_xml=str(results),
            timescale=TIMESCALE,
            extra_env={
                "PYTHONUNBUFFERED": "1",
                "DSL_RANDOMIZE_SCOPES": " ".join(scopes),
                "DSL_FLOP_NAMES": str(flops),
            },
            log_file=sim_log,
        )
    except (RuntimeError, SystemExit):
        # The results file decides below
        pass
    judge(results, sim_log)
