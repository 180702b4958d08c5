#!/usr/bin/env python3
# ============================================================================
# flop_count.py : flip-flops outside macros in a synthesis report
# ============================================================================
"""Count ASAP7 flip-flops in the flat Yosys `stat` report that the OpenROAD
flow writes (synth_stat.txt), and fail above the limit. Latches fail too."""

import argparse
import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^=== (\S+) ===$")
CELLS_LINE = re.compile(r"^(\d+)\s+(\S+)\s+cells$")
CELL_LINE = re.compile(r"^(\d+)\s+(\S+)\s+([A-Za-z_][A-Za-z0-9_]*)$")
OTHER_LINE = re.compile(r"^(\d+)\s+(\S+\s+)?(wires|wire bits|public wires|public wire bits|ports|port bits|memories|memory bits|processes)$")

FLOP_CELL = re.compile(r"^(DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
MACRO_CELL = re.compile(r"^fake")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--limit", type=int, required=True)
    parser.add_argument("report", type=Path)
    args = parser.parse_args()

    if not args.report.is_file():
        sys.exit(f"flop count: report {args.report} is missing")

    modules = []
    cell_total = None
    counts = {}
    for line in args.report.read_text().splitlines():
        stripped = line.strip()
        match = MODULE_LINE.match(stripped)
        if match:
            modules.append(match.group(1))
            continue
        if not modules:
            continue
        match = CELLS_LINE.match(stripped)
        if match:
            cell_total = int(match.group(1))
            continue
        match = CELL_LINE.match(stripped)
        if match and cell_total is not None:
            counts[match.group(3)] = counts.get(match.group(3), 0) + int(match.group(1))

    if len(modules) != 1:
        sys.exit(f"flop count: expected one flat module in {args.report}, found {modules}")
    if cell_total is None or sum(counts.values()) != cell_total:
        sys.exit(
            f"flop count: cell lines of {args.report} add up to {sum(counts.values())}, "
            f"not the stated total {cell_total}"
        )

    flops = sum(n for cell, n in counts.items() if FLOP_CELL.match(cell))
    latches = sum(n for cell, n in counts.items() if LATCH_CELL.match(cell))
    macros = {cell: n for cell, n in counts.items() if MACRO_CELL.match(cell)}

    print(f"flop count: {modules[0]} has {flops} flip-flops outside macros (limit {args.limit})")
    for cell, n in sorted(macros.items()):
        print(f"flop count: {n} x {cell}")
    failed = False
    if latches:
        print(f"flop count: {latches} latches in the netlist")
        failed = True
    if flops > args.limit:
        print(f"flop count: {flops} is over the limit of {args.limit}")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
