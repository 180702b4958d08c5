#!/usr/bin/env python3
# ============================================================================
# coverage_check.py : line, branch and cover point totals
# ============================================================================
"""Merge the Verilator coverage files under a folder and fail when the RTL
has less than 90% of its lines or branches covered, or when a cover point
of the checkers was never hit. Lines excluded with `verilator coverage_off`
never reach the data, so their reason stays next to the pragma."""

import re
import subprocess
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[1]
TARGET_PERCENT = 90.0
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        name, _, value = item.partition("\x02")
        if name:
            fields[name] = value
    return fields


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: coverage_check.py COVERAGE_DIR")
    folder = Path(sys.argv[1])
    data_files = sorted(folder.rglob("coverage.dat"))
    if not data_files:
        sys.exit(f"coverage: no coverage.dat under {folder}")

    info = folder / "merged.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(f) for f in data_files],
                   check=True)

    # Lines and branches of the RTL
    rtl_root = str(REPO_ROOT / "rtl") + "/"
    totals = {"lines": [0, 0], "branches": [0, 0]}
    missed = {}
    source = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            path = str(Path(line[3:]).resolve())
            source = path[len(str(REPO_ROOT)) + 1 :] if path.startswith(rtl_root) else None
        elif source and line.startswith("DA:"):
            number, hits = line[3:].split(",")[:2]
            totals["lines"][0] += 1
            totals["lines"][1] += int(hits) > 0
            if int(hits) == 0:
                missed.setdefault(source, []).append(number)
        elif source and line.startswith("BRDA:"):
            totals["branches"][0] += 1
            totals["branches"][1] += line.rsplit(",", 1)[1] not in ("0", "-")

    # Cover points of the checkers
    points = {}
    for data_file in data_files:
        for line in data_file.read_text(errors="replace").splitlines():
            match = POINT_LINE.match(line)
            if not match:
                continue
            fields = parse_point(match.group(1))
            if fields.get("t") != "user":
                continue
            name = f"{fields.get('h', '?')} {Path(fields.get('f', '?')).name}:{fields.get('l', '?')}"
            points[name] = points.get(name, 0) + int(match.group(2))

    failed = False
    for kind, (total, hit) in totals.items():
        if total == 0:
            print(f"coverage: no RTL {kind} in the data")
            failed = True
            continue
        percent = 100.0 * hit / total
        print(f"coverage: {kind:8} {hit:6} of {total:6} ({percent:5.1f}%)")
        failed |= percent < TARGET_PERCENT
    for source, numbers in sorted(missed.items()):
        print(f"coverage: {source} misses lines {', '.join(numbers[:20])}")
    unhit = sorted(name for name, count in points.items() if count == 0)
    print(f"coverage: cover points {len(points) - len(unhit)} of {len(points)} hit")
    for name in unhit:
        print(f"coverage: cover point never hit: {name}")
    failed |= bool(unhit)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
