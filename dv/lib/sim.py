# ============================================================================
# sim.py : Verilator build and cocotb run for pytest
# ============================================================================
"""Build a design with Verilator and run a cocotb test module under pytest.

A test file calls build_and_test() from a pytest function. Builds are shared
between tests of the same configuration and kept under $DSL_BUILD_DIR
(default <repo>/build). Every test runs in a folder of its own.
"""

from __future__ import annotations

import fcntl
import hashlib
import json
import os
import re
import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest
from cocotb_tools import runner as cocotb_runner

REPO_ROOT = Path(__file__).resolve().parents[2]
CHECKER_DIR = REPO_ROOT / "dv" / "checkers"
INCLUDE_DIRS = [REPO_ROOT / "rtl" / "include"]
WAIVER_GLOB = "rtl/lint/*.vlt"

DEFAULT_SEED = 1
TIMESCALE = ("1ns", "1ps")
BUILD_JOBS = int(os.environ.get("DSL_BUILD_JOBS", "2"))
LOG_TAIL_LINES = 60

VERILATOR_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]


class BuildError(Exception):
    """The design or testbench did not compile, so no test ran."""


# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
def _repo_path(name) -> Path:
    path = Path(name)
    return path if path.is_absolute() else REPO_ROOT / path


def read_filelist(filelist):
    """Return (sources, include dirs, defines) of a .f file whose paths are
    relative to the repository root."""
    path = _repo_path(filelist)
    if not path.is_file():
        raise BuildError(f"file list {path} is missing")
    sources, includes, defines = [], [], {}
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes += [_repo_path(d) for d in line[len("+incdir+") :].split("+") if d]
        elif line.startswith("+define+"):
            for item in line[len("+define+") :].split("+"):
                name, _, value = item.partition("=")
                defines[name] = value or "1"
        elif line.startswith(("+", "-")):
            raise BuildError(f"{path.name}: option {line!r} is not supported")
        else:
            sources.append(_repo_path(line))
    return sources, includes, defines


def _select_checkers(checkers, sources):
    """Checkers are dv/checkers/<module>_chk.sv files. "auto" takes the one of
    every source file that has one; a list names checkers explicitly."""
    if checkers == "auto":
        stems = {source.stem for source in sources}
        return sorted(
            path
            for path in CHECKER_DIR.glob("*_chk.sv")
            if path.name[: -len("_chk.sv")] in stems
        )
    selected = []
    for name in checkers or []:
        path = Path(name)
        if not path.suffix:
            path = CHECKER_DIR / f"{name}_chk.sv"
        path = _repo_path(path)
        if not path.is_file():
            raise BuildError(f"checker {path} is missing")
        selected.append(path)
    return selected


# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
def _tail(path: Path) -> str:
    if not path.is_file():
        return f"({path.name} was not written)"
    lines = path.read_text(errors="replace").splitlines()
    return "\n".join(lines[-LOG_TAIL_LINES:])


def _judge_results(results_file: Path, log_file: Path):
    if not results_file.is_file():
        pytest.fail(
            f"simulation ended without a results file (crash or $stop)\n{_tail(log_file)}",
            pytrace=False,
        )
    try:
        root = ElementTree.parse(results_file).getroot()
    except ElementTree.ParseError as error:
        pytest.fail(f"results file {results_file} is unreadable: {error}", pytrace=False)

    cases = list(root.iter("testcase"))
    failed = [
        case.get("name", "?")
        for case in cases
        if case.find("failure") is not None or case.find("error") is not None
    ]
    if not cases:
        pytest.fail(f"no cocotb test ran\n{_tail(log_file)}", pytrace=False)
    if failed:
        pytest.fail(
            f"{len(failed)} of {len(cases)} cocotb tests failed: {', '.join(failed)}\n"
            f"{_tail(log_file)}",
            pytrace=False,
        )


# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
def _current_test_name() -> str:
    current = os.environ.get("PYTEST_CURRENT_TEST", "standalone")
    name = current.rsplit("::", 1)[-1].split(" ", 1)[0]
    return re.sub(r"[^A-Za-z0-9_.-]+", "_", name)[:120]


def build_and_test(
    toplevel,
    sources=None,
    filelist=None,
    test_module=None,
    test_dir=None,
    parameters=None,
    defines=None,
    checkers="auto",
    seed=None,
    extra_args=None,
    plusargs=None,
    testcase=None,
):
    """Build `toplevel` and run the cocotb tests of `test_module`.

    sources     paths relative to the repository root, or use filelist
    filelist    a .f file relative to the repository root
    test_dir    folder of the test module, usually Path(__file__).parent
    checkers    "auto", a list of checker names or paths, or [] for none
    seed        cocotb and Verilator seed, default $DSL_SEED or 1
    extra_args  further Verilator build arguments
    """
    if test_module is None:
        raise BuildError("test_module is required")
    if (sources is None) == (filelist is None):
        raise BuildError("give exactly one of sources and filelist")

    # Sources, include folders and defines
    includes = list(INCLUDE_DIRS)
    all_defines = {}
    if filelist is not None:
        source_paths, list_includes, list_defines = read_filelist(filelist)
        includes += list_includes
        all_defines.update(list_defines)
    else:
        source_paths = [_repo_path(source) for source in sources]
    for source in source_paths:
        if not source.is_file():
            raise BuildError(f"source {source} is missing")
    all_defines.update(defines or {})
    checker_paths = _select_checkers(checkers, source_paths)
    waivers = sorted(REPO_ROOT.glob(WAIVER_GLOB))

    coverage = os.environ.get("DSL_COVERAGE", "0") == "1"
    waves = os.environ.get("DSL_WAVES", "0") == "1"
    build_args = list(VERILATOR_ARGS) + list(extra_args or [])
    if coverage:
        build_args += ["--coverage-line", "--coverage-user"]
    if CHECKER_DIR.is_dir():
        includes.append(CHECKER_DIR)
    includes = list(dict.fromkeys(includes))

    # One build per distinct configuration, shared by parallel workers
    config = {
        "toplevel": toplevel,
        "sources": [str(p) for p in waivers + source_paths + checker_paths],
        "includes": [str(p) for p in includes],
        "defines": {k: str(v) for k, v in all_defines.items()},
        "parameters": {k: str(v) for k, v in (parameters or {}).items()},
        "args": build_args,
        "waves": waves,
    }
    digest = hashlib.sha256(json.dumps(config, sort_keys=True).encode()).hexdigest()[:12]
    build_root = Path(os.environ.get("DSL_BUILD_DIR", REPO_ROOT / "build")).resolve()
    build_dir = build_root / "sim" / f"{toplevel}-{digest}"
    run_dir = build_dir / "runs" / f"{Path(str(test_module)).stem}.{_current_test_name()}"
    build_dir.mkdir(parents=True, exist_ok=True)
    run_dir.mkdir(parents=True, exist_ok=True)
    (build_dir / "config.json").write_text(json.dumps(config, indent=2, sort_keys=True))

    if test_dir is not None and str(test_dir) not in sys.path:
        sys.path.insert(0, str(Path(test_dir).resolve()))

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    sim = cocotb_runner.get_runner("verilator")
    build_log = build_dir / "build.log"
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            sim.build(
                sources=[str(p) for p in waivers + source_paths + checker_paths],
                includes=[str(p) for p in includes],
                defines=all_defines,
                parameters=parameters or {},
                build_args=build_args,
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                timescale=TIMESCALE,
                waves=waves,
                log_file=build_log,
            )
        except (RuntimeError, SystemExit) as error:
            raise BuildError(f"build of {toplevel} failed: {error}\n{_tail(build_log)}") from None

    # Run
    seed = int(os.environ.get("DSL_SEED", DEFAULT_SEED) if seed is None else seed)
    if seed < 1:
        raise BuildError("seed must be a positive integer")
    run_plusargs = [
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
    ] + list(plusargs or [])
    if coverage:
        run_plusargs.append(f"+verilator+coverage+file+{run_dir / 'coverage.dat'}")

    results_file = run_dir / "results.xml"
    sim_log = run_dir / "sim.log"
    results_file.unlink(missing_ok=True)
    try:
        sim.test(
            test_module=str(test_module),
            hdl_toplevel=toplevel,
            testcase=testcase,
            seed=seed,
            plusargs=run_plusargs,
            parameters=parameters or {},
            build_dir=build_dir,
            test_dir=run_dir,
            results_xml=str(results_file),
            timescale=TIMESCALE,
            waves=waves,
            log_file=sim_log,
        )
    except (RuntimeError, SystemExit):
        # The results file decides below
        pass
    _judge_results(results_file, sim_log)
    return results_file
