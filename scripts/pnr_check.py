#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : judge one OpenROAD flow run
# ============================================================================
"""Fail unless every net is routed, the router left no DRC violation, and
setup and hold slack are not negative at either corner. A missing report or
metric is a failure."""

import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_check.py FLOW_DIR DESIGN")
    flow_dir, design = Path(sys.argv[1]), sys.argv[2]
    logs = flow_dir / "logs" / "asap7" / design / "base"
    reports = flow_dir / "reports" / "asap7" / design / "base"
    results = flow_dir / "results" / "asap7" / design / "base"

    problems = []
    metrics = {}
    for stage in ("5_1_grt", "5_2_route", "6_report"):
        path = logs / f"{stage}.json"
        try:
            metrics.update(json.loads(path.read_text()))
        except (OSError, ValueError) as error:
            problems.append(f"{path} is unreadable: {error}")

    def metric(name):
        if name not in metrics:
            problems.append(f"metric {name} is missing")
            return None
        return float(metrics[name])

    checks = [
        ("detailedroute__route__drc_errors", lambda v: v == 0, "router DRC violations"),
        ("finish__timing__setup__ws", lambda v: v >= 0, "worst setup slack (ps)"),
        ("finish__timing__hold__ws", lambda v: v >= 0, "worst hold slack (ps)"),
        ("finish__timing__setup__tns", lambda v: v == 0, "total negative setup slack (ps)"),
        ("finish__timing__hold__tns", lambda v: v == 0, "total negative hold slack (ps)"),
    ]
    for name, good, label in checks:
        value = metric(name)
        if value is not None:
            print(f"pnr {design}: {label:34} {value:g}")
            if not good(value):
                problems.append(f"{label} is {value:g}")

    global_nets = metric("globalroute__route__net")
    detail_nets = metric("detailedroute__route__net")
    if global_nets is not None and detail_nets is not None and detail_nets < global_nets:
        problems.append(f"{global_nets:g} nets globally routed but {detail_nets:g} detail routed")

    finish_report = reports / "6_finish.rpt"
    text = finish_report.read_text() if finish_report.is_file() else ""
    for corner in CORNERS:
        if f"Corner: {corner}" not in text:
            problems.append(f"{finish_report.name} has no timing of corner {corner}")
    for name in ("6_final.odb", "6_final.v"):
        if not (results / name).is_file():
            problems.append(f"{results / name} is missing")

    for problem in problems:
        print(f"pnr {design}: {problem}")
    if problems:
        print(f"pnr {design}: FAILED")
        sys.exit(1)
    print(f"pnr {design}: routed and timed clean at {' and '.join(CORNERS)}")


if __name__ == "__main__":
    main()
