#!/usr/bin/env python3
# ============================================================================
# flop_count.py : flip-flops outside macros in a synthesis report
# ============================================================================
"""Count ASAP7 flip-flops in the Yosys `stat` report that the OpenROAD flow
writes (synth_stat.txt), flat or hierarchical, and fail above the limit.
Latches fail too."""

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

    lines = [line.strip() for line in args.report.read_text().splitlines()]
    modules = [m.group(1) for m in map(MODULE_LINE.match, lines) if m]

    # A hierarchical run ends with a design hierarchy section whose last block
    # totals the whole design, so only that block is read. A flat run has one
    # module and its own block.
    if "=== design hierarchy ===" in lines:
        start = lines.index("=== design hierarchy ===")
    elif len(modules) == 1:
        start = 0
    else:
        sys.exit(f"flop count: no flat module and no design hierarchy in {args.report}: {modules}")

    cell_total = None
    counts = {}
    for stripped in lines[start:]:
        match = CELLS_LINE.match(stripped)
        if match:
            cell_total = int(match.group(1))
            counts = {}
            continue
        match = CELL_LINE.match(stripped)
        if match and cell_total is not None and match.group(3) != "submodules":
            counts[match.group(3)] = counts.get(match.group(3), 0) + int(match.group(1))

    if cell_total is None or sum(counts.values()) != cell_total:
        sys.exit(
            f"flop count: cell lines of {args.report} add up to {sum(counts.values())}, "
            f"not the stated total {cell_total}"
        )

    flops = sum(n for cell, n in counts.items() if FLOP_CELL.match(cell))
    latches = sum(n for cell, n in counts.items() if LATCH_CELL.match(cell))
    macros = {cell: n for cell, n in counts.items() if MACRO_CELL.match(cell)}

    print(f"flop count: the design has {flops} flip-flops outside macros (limit {args.limit})")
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
