#!/usr/bin/env python3
# ============================================================================
# coverage_check.py : line, branch and cover point check
# ============================================================================
"""Merge the coverage of every test run under a folder and check it.

The folder holds the coverage.dat of each Verilator run and the cover.json
of each top-level run. The check fails when a unit or the whole RTL has
less than 90% of its lines or branches covered, when a cover point of the
test plan has a count of zero and is not a known issue, or when the test
plan and the data disagree on which points or exclusions exist.
"""

import json
import re
import subprocess
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[1]
RTL_DIR = REPO_ROOT / "rtl"
PLAN = REPO_ROOT / "doc" / "verification.rst"
TARGET_PERCENT = 90.0

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
PRAGMA = re.compile(r"//\s*verilator\s+coverage_(off|on)\b")

# Verilator marks straight-line code as a block; every other kind of point
# is one arm of a decision (if, else, elsif, case item, ?: arm)
BLOCK_KIND = "block"

# Section titles of the test plan that this check reads
SECTION_POINTS = "Cover points"
SECTION_KNOWN = "Cover points not hit"
SECTION_EXCLUDED = "Coverage exclusions"


class CheckError(Exception):
    """The data or the test plan cannot be read, so nothing was checked."""


# ----------------------------------------------------------------------------
# Test plan tables
# ----------------------------------------------------------------------------
def section_text(text, title):
    """Body of a section whose title is over- and underlined with '=', up to
    the overline of the next such title."""
    lines = text.splitlines()
    rule = re.compile(r"=+$")
    starts = [
        index
        for index in range(1, len(lines) - 1)
        if rule.match(lines[index - 1]) and rule.match(lines[index + 1]) and lines[index].strip()
    ]
    for position, index in enumerate(starts):
        if lines[index].strip() == title:
            stop = starts[position + 1] - 1 if position + 1 < len(starts) else len(lines)
            return "\n".join(lines[index + 2 : stop])
    raise CheckError(f"{PLAN.name} has no section '{title}'")


def first_column(section, title):
    """First-column cells of the body rows of every simple table in a
    section. A row whose first cell is empty continues the row above."""
    rows = []
    rulers = 0
    width = 0
    for line in section.splitlines():
        if re.fullmatch(r"=+( +=+)+", line.rstrip()):
            rulers += 1
            width = len(line.split(" ", 1)[0])
            continue
        # Body rows lie between the second and third ruler of each table
        if rulers % 3 == 2:
            cell = line[:width].strip()
            if cell:
                rows.append(cell)
    if rulers == 0 or rulers % 3:
        raise CheckError(f"section '{title}' of {PLAN.name} holds no complete table")
    return rows


def expand(cell):
    """Names of a table cell, with every {a,b} group expanded."""
    match = re.search(r"\{([^{}]*)\}", cell)
    if not match:
        return [cell]
    names = []
    for option in match.group(1).split(","):
        names += expand(cell[: match.start()] + option.strip() + cell[match.end() :])
    return names


def plan_tables():
    if not PLAN.is_file():
        raise CheckError(f"test plan {PLAN} is missing")
    text = PLAN.read_text()
    points = [n for c in first_column(section_text(text, SECTION_POINTS), SECTION_POINTS) for n in expand(c)]
    known = [n for c in first_column(section_text(text, SECTION_KNOWN), SECTION_KNOWN) for n in expand(c)]
    excluded = []
    for cell in first_column(section_text(text, SECTION_EXCLUDED), SECTION_EXCLUDED):
        if cell == "None":
            continue
        match = re.fullmatch(r"(rtl/\S+\.v) (\d+)(?:-(\d+))?", cell)
        if not match:
            raise CheckError(f"exclusion '{cell}' is not 'rtl/<file>.v <first>-<last>'")
        first = int(match.group(2))
        excluded.append((match.group(1), first, int(match.group(3) or first)))
    if not points:
        raise CheckError(f"section '{SECTION_POINTS}' of {PLAN.name} lists no point")
    return points, [k for k in known if k != "None"], excluded


# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
def unit_of(source):
    """Group of an RTL file: rtl/common on its own, otherwise the shortest
    top-level dsl_<unit> file name that prefixes it."""
    path = Path(source)
    if path.parts[:2] == ("rtl", "common"):
        return "common"
    stem = path.stem
    stems = sorted((p.stem for p in RTL_DIR.glob("dsl_*.v")), key=len)
    for candidate in stems:
        if stem == candidate or stem.startswith(candidate + "_"):
            return candidate[len("dsl_") :]
    return stem


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        name, _, value = item.partition("\x02")
        if name:
            fields[name] = value
    return fields


def rtl_name(path_text):
    """Repository path of an RTL source, or None for the bench and checkers."""
    path = Path(path_text)
    if not path.is_absolute():
        path = REPO_ROOT / path
    path = path.resolve()
    try:
        relative = path.relative_to(RTL_DIR)
    except ValueError:
        return None
    return str(Path("rtl") / relative)


def read_data(folder, data_files):
    """Merge the runs with verilator_coverage, then read lines from its
    .info output and branches and user points from the merged raw data."""
    merged = folder / "merged.dat"
    info = folder / "merged.info"
    command = ["verilator_coverage", "--write", str(merged), "--write-info", str(info)]
    try:
        subprocess.run(command + [str(f) for f in data_files], check=True)
    except (OSError, subprocess.CalledProcessError) as error:
        raise CheckError(f"verilator_coverage failed: {error}") from None

    lines = {}
    source = None
    for raw in info.read_text().splitlines():
        if raw.startswith("SF:"):
            source = rtl_name(raw[3:])
        elif raw.startswith("DA:"):
            if source:
                number, hits = raw[3:].split(",")[:2]
                key = (source, int(number))
                lines[key] = lines.get(key, 0) + int(hits)
        elif raw.startswith(("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "FN", "end_of_record")):
            continue
        elif raw.strip():
            raise CheckError(f"{info.name}: unexpected line {raw!r}")

    branches = {}
    points = {}
    for raw in merged.read_text(errors="replace").splitlines():
        if not raw.startswith("C "):
            continue
        match = POINT_LINE.match(raw)
        if not match:
            raise CheckError(f"{merged.name}: unparsed line {raw[:80]!r}")
        fields = parse_point(match.group(1))
        count = int(match.group(2))
        kind = fields.get("t", "")
        if kind == "user":
            name = fields.get("o", "")
            if not name:
                raise CheckError(f"user point without a name at {fields.get('f')}:{fields.get('l')}")
            # Unnamed cover properties get "cover" and are told apart by line
            if not re.fullmatch(r"c_\w+", name):
                name = f"{Path(fields.get('f', '?')).name}:{fields.get('l', '?')}"
            points[name] = points.get(name, 0) + count
            continue
        source = rtl_name(fields.get("f", ""))
        if source is None or fields.get("o") == BLOCK_KIND:
            continue
        key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        branches[key] = branches.get(key, 0) + count
    return lines, branches, points


def read_bench_points(folder):
    """Transaction-level points of the top-level runs (cover.json)."""
    points = {}
    for path in sorted(folder.rglob("cover.json")):
        try:
            counts = json.loads(path.read_text())
        except json.JSONDecodeError as error:
            raise CheckError(f"{path} is unreadable: {error}") from None
        for name, count in counts.items():
            points[name] = points.get(name, 0) + int(count)
    return points


def built_sources(folder):
    """RTL files of every build under the folder, from its config.json."""
    built = set()
    configs = sorted(folder.glob("sim/*/config.json"))
    if not configs:
        raise CheckError(f"no build configuration under {folder}/sim")
    for path in configs:
        try:
            config = json.loads(path.read_text())
        except json.JSONDecodeError as error:
            raise CheckError(f"{path} is unreadable: {error}") from None
        for source in config.get("sources", []):
            name = rtl_name(source)
            if name:
                built.add(name)
    return built


def rtl_exclusions():
    """Every coverage_off region of the RTL as (file, first line, last line)."""
    regions = []
    for path in sorted(RTL_DIR.rglob("*.v")):
        start = None
        for number, line in enumerate(path.read_text().splitlines(), 1):
            match = PRAGMA.search(line)
            if not match:
                continue
            name = str(path.relative_to(REPO_ROOT))
            if match.group(1) == "off":
                start = number
            elif start is not None:
                regions.append((name, start, number))
                start = None
        if start is not None:
            raise CheckError(f"{path.name}: coverage_off at line {start} is never closed")
    return regions


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: coverage_check.py COVERAGE_DIR")
    folder = Path(sys.argv[1])
    try:
        failed = check(folder)
    except CheckError as error:
        print(f"coverage: error: {error}")
        sys.exit(1)
    print("coverage: FAIL" if failed else "coverage: PASS")
    sys.exit(1 if failed else 0)


def check(folder):
    data_files = sorted(folder.rglob("coverage.dat"))
    if not data_files:
        raise CheckError(f"no coverage.dat under {folder}")
    plan_points, known, plan_excluded = plan_tables()
    lines, branches, sv_points = read_data(folder, data_files)
    bench_points = read_bench_points(folder)
    failed = False

    # Every RTL file must be built with coverage at least once. A file
    # compiled without a point holds only structure (instances and assigns).
    sources = sorted(str(p.relative_to(REPO_ROOT)) for p in RTL_DIR.rglob("*.v"))
    built = built_sources(folder)
    seen = {source for source, _ in lines}
    for source in sources:
        if source not in built:
            print(f"coverage: {source} is in no instrumented build")
            failed = True
        elif source not in seen:
            print(f"coverage: {source} has no coverage point (structure only)")

    # Lines and branches per unit
    units = {}
    for (source, number), hits in lines.items():
        entry = units.setdefault(unit_of(source), [0, 0, 0, 0, []])
        entry[0] += 1
        entry[1] += hits > 0
        if not hits:
            entry[4].append(f"{Path(source).name}:{number}")
    for (source, number, _, _), hits in branches.items():
        entry = units.setdefault(unit_of(source), [0, 0, 0, 0, []])
        entry[2] += 1
        entry[3] += hits > 0

    print(f"{'Unit':10} {'Lines':>15} {'%':>6}  {'Branches':>15} {'%':>6}  Result")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        line_total, line_hit, branch_total, branch_hit, _ = units[unit]
        for index, value in enumerate(units[unit][:4]):
            totals[index] += value
        ok = (
            line_total
            and branch_total
            and percent(line_hit, line_total) >= TARGET_PERCENT
            and percent(branch_hit, branch_total) >= TARGET_PERCENT
        )
        failed |= not ok
        print(
            f"{unit:10} {line_hit:>6} of {line_total:>6} {percent(line_hit, line_total):6.1f}  "
            f"{branch_hit:>6} of {branch_total:>6} {percent(branch_hit, branch_total):6.1f}  "
            f"{'pass' if ok else 'FAIL'}"
        )
    ok = (
        percent(totals[1], totals[0]) >= TARGET_PERCENT
        and percent(totals[3], totals[2]) >= TARGET_PERCENT
    )
    failed |= not ok
    print(
        f"{'design':10} {totals[1]:>6} of {totals[0]:>6} {percent(totals[1], totals[0]):6.1f}  "
        f"{totals[3]:>6} of {totals[2]:>6} {percent(totals[3], totals[2]):6.1f}  "
        f"{'pass' if ok else 'FAIL'}"
    )
    for unit in sorted(units):
        missed = units[unit][4]
        if missed:
            shown = ", ".join(missed[:40]) + (" ..." if len(missed) > 40 else "")
            print(f"coverage: {unit} misses {len(missed)} lines: {shown}")
    for (source, number, column, kind), hits in sorted(branches.items()):
        if not hits:
            print(f"coverage: branch never taken: {source}:{number} column {column} {kind}")

    # Exclusions must match the test plan's table
    regions = rtl_exclusions()
    for region in regions:
        if region not in plan_excluded:
            print(f"coverage: exclusion {region[0]} {region[1]}-{region[2]} is not in the test plan")
            failed = True
    for region in plan_excluded:
        if region not in regions:
            print(f"coverage: the test plan lists {region[0]} {region[1]}-{region[2]}, "
                  "which is no coverage_off region")
            failed = True
    print(f"coverage: {len(regions)} excluded regions")

    # Cover points
    counts = dict(sv_points)
    for name, count in bench_points.items():
        counts[name] = counts.get(name, 0) + count
    for name in sorted(sv_points):
        if name.startswith("c_") and name not in plan_points:
            print(f"coverage: cover point {name} is not in the test plan")
            failed = True
    hit = 0
    for name in plan_points:
        count = counts.get(name)
        state = "hit" if count else "never hit"
        if name in known:
            state += " (known issue)"
        elif not count:
            failed = True
        hit += bool(count)
        print(f"coverage: point {name:40} {count if count is not None else 'absent':>10}  {state}")
    for name in known:
        if name not in plan_points:
            raise CheckError(f"known issue {name} is no cover point of the test plan")
    unnamed = sorted(n for n in sv_points if not n.startswith("c_"))
    for name in unnamed:
        if not sv_points[name]:
            print(f"coverage: unnamed cover property never hit: {name}")
            failed = True
    print(f"coverage: cover points {hit} of {len(plan_points)} hit, "
          f"{len(unnamed)} unnamed checker covers "
          f"{sum(1 for n in unnamed if sv_points[n])} hit")
    return failed


if __name__ == "__main__":
    main()
