#!/usr/bin/env python3
# ============================================================================
# equiv_mutant.py : netlist copy with one AND gate made an OR
# ============================================================================
"""Only an AND gate that drives a flop's D pin or an output port, directly
or through one more cell, is changed, so that the change reaches state or an
output within a cycle. An AND2 is taken where one qualifies, and an AND3 to
AND5 otherwise, because a netlist mapped without ABC can have no AND2 near its
flops. In a flattened netlist the cells of an inner block are told by the
instance path in the name of the flop they drive. The candidates are
numbered from 1 in that order, and one netlist is written for each number
asked for.
"""

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(.*?^endmodule", re.MULTILINE | re.DOTALL)
CELL = re.compile(r"^\s*(\w+)\s+(\\\S+\s|\w+)\s*\((.*?)\);", re.MULTILINE | re.DOTALL)
PIN = re.compile(r"\.(\w+)\(\s*(\\\S+\s|[^()\s]+(?:\s*\[\d+\])?)\s*\)")
OUTPUT = re.compile(r"^\s*output\s+(?:\[[^\]]*\]\s*)?(\\\S+\s|\w+)\s*;", re.MULTILINE)
AND = re.compile(r"AND([2-5])x(\d+)_ASAP7_75t_R")
FLOP = re.compile(r"^(DFF|ASYNC_DFF)")


def net_name(text):
    return re.sub(r"\s+", "", text).lstrip("\\")


def candidates(text, inside, inside_paths, outside):
    for module in MODULE.finditer(text):
        name = module.group(1).lstrip("\\")
        inner_module = any(name.startswith(prefix) for prefix in inside)
        body = module.group(0)
        outputs = {net_name(port) for port in OUTPUT.findall(body)}

        # Loads: flop D pins by flop output name, and output ports
        target = {}
        cells = []
        for cell in CELL.finditer(body):
            pins = {pin: net_name(net) for pin, net in PIN.findall(cell.group(3))}
            cells.append((cell, pins))
            if FLOP.match(cell.group(1)) and "D" in pins:
                target[pins["D"]] = pins.get("Q") or pins.get("QN") or ""
        for _, pins in cells:
            net = pins.get("Y")
            if net and net.split("[")[0] in outputs:
                target.setdefault(net, "")

        # One cell before a load
        near = {}
        for cell, pins in cells:
            if pins.get("Y") in target:
                for pin, net in pins.items():
                    if pin != "Y":
                        near.setdefault(net, target[pins["Y"]])

        taken = set()
        for rank in (target, near):
            for cell, pins in cells:
                net = pins.get("Y")
                if not AND.fullmatch(cell.group(1)) or net not in rank or cell.start() in taken:
                    continue
                inner = inner_module or any(rank[net].startswith(path) for path in inside_paths)
                if inner == outside:
                    continue
                taken.add(cell.start())
                yield name, module.start() + cell.start(1), cell.group(1), net_name(cell.group(2)), net


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("target", help="path of each changed netlist, {} standing for its number")
    parser.add_argument("--inside", action="append", default=[])
    parser.add_argument("--inside-path", action="append", default=[])
    parser.add_argument("--outside", action="store_true")
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--count", type=int, default=1)
    args = parser.parse_args()

    text = open(args.netlist).read()
    found = list(candidates(text, args.inside, args.inside_path, args.outside))
    found.sort(key=lambda candidate: AND.fullmatch(candidate[2]).group(1))
    if len(found) < args.first:
        sys.exit(f"equiv_mutant: no AND candidate number {args.first} ({len(found)} found)")

    for number in range(args.first, min(args.first + args.count, len(found) + 1)):
        module, start, cell_type, instance, net = found[number - 1]
        new_type = AND.sub(r"OR\1x\2_ASAP7_75t_R", cell_type)
        target = args.target.replace("{}", str(number))
        open(target, "w").write(text[:start] + new_type + text[start + len(cell_type) :])
        print(f"{number} {instance} in {module} driving {net} from {cell_type} to {new_type}")


if __name__ == "__main__":
    main()
