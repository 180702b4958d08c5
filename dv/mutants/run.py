#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
"""Run the rows of mutants.csv whose unit is enabled. Every mutant is applied
to its own copy of the repository under --work, and its test is run there.

Outcomes: killed (the test failed, including an assertion or the cycle
watchdog of the testbench), survived (the test passed), build error, time-out,
line gone (the old text is no longer on that line, nor on exactly one other
line of the file, where edits above it would have moved it) and error (pytest
could not run). Lines are compared with every run of white space made one
blank and the ends stripped, so a line that was only reformatted keeps its
row. Only killed counts, and a survivor passes only when its row carries a
waiver. At most two rows of the table may be waived.

A waived row may carry an equivalence proof, proofs/<id>.eqy, an eqy
configuration in which @GOLD@ and @GATE@ stand for the unchanged and the
mutated copy. The proof is run whenever the row survives, and the row
passes only if eqy proves the two copies equivalent.
"""

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

REPO_ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
PROOFS = Path(__file__).resolve().parent / "proofs"
COPY_ITEMS = ["rtl", "dv", "syn", "scripts", "Makefile", "pytest.ini"]
MAX_WAIVERS = 2


def read_rows(path):
    with path.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def read_enabled(path):
    if not path.is_file():
        sys.exit(f"mutants: {path} is missing")
    units = []
    for raw in path.read_text().splitlines():
        entry = raw.split("#", 1)[0].strip()
        if entry:
            units.append(entry)
    return units


def copy_repo(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "build", "*.pyc")
    for item in COPY_ITEMS:
        source = REPO_ROOT / item
        if source.is_dir():
            shutil.copytree(source, destination / item, ignore=ignore)
        elif source.is_file():
            shutil.copy2(source, destination / item)


def normalized(text):
    return " ".join(text.split())


def apply_mutant(copy, row):
    """Apply the row on its line, or on the one line that now holds its old
    text when edits above it have moved it. Return False if the line is gone."""
    path = copy / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().split("\n")
    old_text = normalized(row["old_text"])

    def holds_old_text(number):
        if not 0 <= number < len(lines):
            return False
        return normalized(lines[number].partition("//")[0]) == old_text

    index = int(row["line"]) - 1
    if not holds_old_text(index):
        matches = [number for number in range(len(lines)) if holds_old_text(number)]
        if len(matches) != 1:
            return False
        index = matches[0]
    text = lines[index]
    code, _, comment = text.partition("//")
    indent = text[: len(text) - len(text.lstrip())]
    lines[index] = indent + row["new_text"] + (" //" + comment if comment else "")
    path.write_text("\n".join(lines))
    return True


def run_test(copy, test, timeout, log_path):
    """Return killed, survived, build error, time-out or error."""
    junit = log_path.with_suffix(".xml")
    junit.unlink(missing_ok=True)
    environment = dict(os.environ, DSL_BUILD_DIR=str(copy / "build"), DSL_BUILD_JOBS="1")
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
               f"--junitxml={junit}", test]
    # The simulator is a child of pytest, so a time-out ends the whole group
    with log_path.open("w") as log:
        process = subprocess.Popen(command, cwd=copy, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out"
    if process.returncode == 0:
        return "survived"
    if process.returncode != 1 or not junit.is_file():
        return "error"
    root = ElementTree.parse(junit).getroot()
    messages = [
        (element.get("message") or "") + (element.text or "")
        for element in root.iter()
        if element.tag in ("failure", "error")
    ]
    if not messages:
        return "error"
    if all("BuildError" in message for message in messages):
        return "build error"
    return "killed"


def run_proof(row, gold, gate, work, timeout):
    """Return None without a proof, else proved, not proved or time-out."""
    template = PROOFS / f"{row['id']}.eqy"
    if not template.is_file():
        return None
    config = work / f"{row['id']}.eqy"
    config.write_text(template.read_text().replace("@GOLD@", str(gold)).replace("@GATE@", str(gate)))
    log_path = work / f"{row['id']}_eqy.log"
    command = ["eqy", "-f", "-d", str(work / f"{row['id']}_eqy"), str(config)]
    with log_path.open("w") as log:
        try:
            process = subprocess.Popen(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except FileNotFoundError:
            log.write("eqy is not on PATH\n")
            return "not proved"
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out"
    # eqy ends with DONE (PASS, rc=0) only when every partition is proved
    if process.returncode == 0 and "DONE (PASS" in log_path.read_text():
        return "proved"
    return "not proved"


def main():
    parser = argparse.ArgumentParser(description="run the enabled mutants")
    parser.add_argument("--enabled", type=Path, required=True)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    args = parser.parse_args()

    if not args.table.is_file():
        sys.exit(f"mutants: {args.table} is missing")
    rows = read_rows(args.table)
    waived = [row for row in rows if row.get("waiver", "").strip()]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waived)} rows are waived, at most {MAX_WAIVERS} are allowed")

    enabled = read_enabled(args.enabled)
    selected = [row for row in rows if row["unit"] in enabled]
    if args.ids:
        selected = [row for row in selected if row["id"] in args.ids]
    if not selected:
        sys.exit("mutants: no row of an enabled unit to run")

    # Each test must pass on the unchanged design, or a kill means nothing.
    # The baselines share one copy, so each configuration is built once.
    args.work.mkdir(parents=True, exist_ok=True)
    tests = sorted({row["test"] for row in selected})
    copy_repo(args.work / "baseline")

    def run_baseline(indexed):
        index, test = indexed
        return test, run_test(args.work / "baseline", test, args.timeout,
                              args.work / f"baseline{index}.log")

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        baseline = dict(pool.map(run_baseline, enumerate(tests)))
    for index, test in enumerate(tests):
        outcome = baseline[test]
        print(f"mutants: baseline{index} {test}: {'passes' if outcome == 'survived' else outcome}")

    def run_row(row):
        if baseline[row["test"]] != "survived":
            return row, "baseline fails"
        copy = args.work / row["id"]
        copy_repo(copy)
        if not apply_mutant(copy, row):
            return row, "line gone"
        outcome = run_test(copy, row["test"], args.timeout, args.work / f"{row['id']}.log")
        if outcome == "survived" and row.get("waiver", "").strip():
            proof = run_proof(row, args.work / "baseline", copy, args.work, args.timeout)
            if proof is not None:
                outcome = "survived, " + proof
        if outcome == "killed":
            shutil.rmtree(copy, ignore_errors=True)
        return row, outcome

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(run_row, selected))

    failures = 0
    for row, outcome in results:
        verdict = outcome
        if outcome in ("survived", "survived, proved") and row.get("waiver", "").strip():
            verdict = outcome + ", waived: " + row["waiver"].strip()
        elif outcome != "killed":
            failures += 1
        print(f"{row['id']:6} {row['unit']:14} {row['file']}:{row['line']:<5} "
              f"{row['operator']:24} {verdict}")
    killed = sum(1 for _, outcome in results if outcome == "killed")
    print(f"mutants: {killed} killed, {failures} not killed, of {len(results)}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
