#!/usr/bin/env python3
# ============================================================================
# elab_check.py : judge the Yosys elaboration reports
# ============================================================================
"""Fail on latches, initial values, tables over the flop limit and any
problem that Yosys `check` reports. A report that is missing or has a line
this script does not recognize is a failure too."""

import json
import re
import sys
from pathlib import Path

TABLE_LIMIT_BITS = 4096
STAGING_FILE = Path(__file__).resolve().parents[1] / "syn" / "elab_staging.txt"


def read_staging():
    """Flop storage allowed over the limit: `name bits reason`, one a line."""
    allowed = {}
    for number, line in enumerate(STAGING_FILE.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) != 3 or not fields[1].isdigit():
            raise SystemExit(f"elab: {STAGING_FILE.name}:{number}: cannot parse '{line}'")
        allowed[fields[0]] = (int(fields[1]), fields[2])
    return allowed

LATCH_TYPES = re.compile(r"^\$(_?)(dlatch|adlatch|dlatchsr|sr|DLATCH|SR)")
FLOP_TYPES = re.compile(r"^\$(_?)(dff|adff|aldff|sdff|dffe|adffe|aldffe|sdffe|sdffce|dffsr|dffsre|DFF|SDFF|ALDFF|DFFE|DFFSR)")
MEMORY_TYPES = ("$mem", "$mem_v2")

CHECK_HEADER = re.compile(r"^\d+(\.\d+)*\. Executing CHECK pass")
CHECK_MODULE = re.compile(r"^Checking module \S+\.\.\.$")
CHECK_SUMMARY = re.compile(r"^Found and reported (\d+) problems\.$")


def param(cell, name):
    value = cell["parameters"][name]
    return int(value, 2) if isinstance(value, str) else int(value)


def source(item):
    return item.get("attributes", {}).get("src", "unknown source")


def over_limit(allowed, name, bits):
    """True when storage of this size is neither under the limit nor listed."""
    if bits <= TABLE_LIMIT_BITS:
        return False
    listed = allowed.get(name.lstrip("\\"))
    if listed and bits <= listed[0]:
        print(f"elab: {name} holds {bits} bits of flops as listed: {listed[1]}")
        return False
    return True


def check_netlist(path):
    errors = []
    allowed = read_staging()
    netlist = json.loads(path.read_text())
    for module_name, module in netlist["modules"].items():
        if module.get("attributes", {}).get("blackbox"):
            continue

        # Name of every bit, for grouping flops by the signal they hold
        bit_owner = {}
        for net_name, net in module["netnames"].items():
            if "init" in net.get("attributes", {}) and not net_name.startswith("$"):
                errors.append(f"{module_name}: {net_name} has an initial value ({source(net)})")
            if net.get("hide_name"):
                continue
            for bit in net["bits"]:
                bit_owner.setdefault(bit, net_name)

        flop_bits = {}
        for cell_name, cell in module["cells"].items():
            cell_type = cell["type"]
            if LATCH_TYPES.match(cell_type):
                errors.append(f"{module_name}: latch {cell_name} ({source(cell)})")
            elif cell_type in MEMORY_TYPES:
                bits = param(cell, "WIDTH") * param(cell, "SIZE")
                memory_id = cell["parameters"].get("MEMID", cell_name)
                if over_limit(allowed, memory_id, bits):
                    errors.append(
                        f"{module_name}: memory {memory_id} of {bits} bits is over "
                        f"{TABLE_LIMIT_BITS} and not a macro ({source(cell)})"
                    )
            elif FLOP_TYPES.match(cell_type):
                for bit in cell["connections"]["Q"]:
                    owner = bit_owner.get(bit, cell_name)
                    flop_bits[owner] = flop_bits.get(owner, 0) + 1

        for owner, bits in sorted(flop_bits.items()):
            if over_limit(allowed, owner, bits):
                errors.append(
                    f"{module_name}: flop storage {owner} of {bits} bits is over "
                    f"{TABLE_LIMIT_BITS} and not a macro"
                )
    return errors


def check_report(path):
    errors = []
    summary = None
    in_loop = False
    for line in path.read_text().splitlines():
        stripped = line.strip()
        if not stripped or CHECK_HEADER.match(stripped) or CHECK_MODULE.match(stripped):
            continue
        match = CHECK_SUMMARY.match(stripped)
        if match:
            summary = int(match.group(1))
            continue
        if stripped.startswith("Warning:"):
            in_loop = "logic loop" in stripped
            errors.append(stripped)
            continue
        if line.startswith(" ") and errors:
            # Cells and wires listed under a warning
            if in_loop or len(errors[-1]) < 2000:
                errors[-1] += " | " + stripped
            continue
        errors.append(f"unrecognized line in {path.name}: {stripped}")
    if summary is None:
        errors.append(f"{path.name} has no summary line")
    elif summary and not any(e.startswith("Warning:") for e in errors):
        errors.append(f"{path.name} reports {summary} problems but lists none")
    return errors


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: elab_check.py ELAB_DIR")
    elab_dir = Path(sys.argv[1])
    errors = []
    for name, checker in (("elab.json", check_netlist), ("check.rpt", check_report)):
        path = elab_dir / name
        if not path.is_file():
            errors.append(f"{path} is missing")
            continue
        try:
            errors += checker(path)
        except (ValueError, KeyError) as error:
            errors.append(f"{path} could not be parsed: {error!r}")

    for error in errors:
        print(f"elab: {error}")
    if errors:
        print(f"elab: FAILED with {len(errors)} problems")
        sys.exit(1)
    print("elab: no latch, loop, driver conflict, undriven net or oversized table")


if __name__ == "__main__":
    main()
