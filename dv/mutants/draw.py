#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines into the mutant table
# ============================================================================
"""Draw RTL lines of the given units with `shuf` and append one mutant per
line to mutants.csv. Earlier rows are never changed, and a line already in
the table, by number or by text, is not drawn again. New rows number on
from the highest id the table has ever held in git, so a row that left
never passes its id to another.

A unit's files are the entries of the file list (rtl/dsl_top.f unless
--filelist names another) whose name is the unit or starts with the unit and
an underscore, plus every .v file in
rtl/<unit without dsl_>/ if that folder exists. Lines inside `ifdef
SYNTHESIS are skipped, because simulation never runs them. A wire declared
with an assignment counts as logic, and ranges, part selects and replication
counts are never mutated. Loop headers are skipped too, because a changed bound or step
unrolls the loop forever or past its range instead of changing the logic.

A line counts as control logic when it holds an if, a case item, a
conditional operator, or an assignment to a signal whose name looks like
control state (valid, ready, enable, state, count, pointer, full, empty,
stall, request, grant, select, flags and the like). Every other line with an
operator is data logic. Half of the table is taken from each class: each
unit's share is split so that the table, with this unit's rows added, is as
close to half control as it can be, and a class that runs short is topped up
from the other. Each unit and class draws from a random source of its own,
made from the seed.

A unit may carry its own count as UNIT:COUNT. Each row's test is then
narrowed by hand to the one pytest node that must catch it, before the table
is committed and before any run.

Usage: draw.py --units dsl_tx_pack dsl_crd:2 --count 3 [--seed 1] [--test NODE]
       [--filelist rtl/dsl_top.f]
"""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
FILELIST = REPO_ROOT / "rtl" / "dsl_top.f"

HEADER_COMMENT = (
    "# Deliberate test bugs. Each row is applied to a copy of the repository "
    "only, never to rtl/ itself.\n"
)
COLUMNS = ["id", "unit", "file", "line", "old_text", "new_text", "operator", "class", "test", "waiver"]

CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "en", "enable", "state", "cnt", "count", "ptr",
    "pointer", "full", "empty", "stall", "req", "request", "ack", "gnt", "grant", "sel",
    "select", "last", "first", "busy", "err", "error", "flag", "credit", "push", "pop",
    "hit", "match", "done", "start", "stop", "kill", "flush", "abort", "timeout", "retry",
    "nak", "lock", "we", "re", "wr", "rd", "go", "pending", "active", "hold",
}
ASSIGN_LHS = re.compile(
    r"^\s*(assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?([A-Za-z_]\w*)(\[[^\]]*\])?\s*(<=|=)(?!=)"
)
SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|wire(?![^=]*=[^=])|reg|integer|genvar|localparam|parameter|module|"
    r"endmodule|`|function|endfunction|task|endtask|generate|endgenerate|initial|for\b|"
    r"begin|end\b(?!\s+else\s+if\b)|endcase|else\s*$|else\s+begin|default\s*:\s*;|\)|\);)"
)


# ----------------------------------------------------------------------------
# Operators, in a fixed order
# ----------------------------------------------------------------------------
def _sub_first(pattern, replacement):
    regex = re.compile(pattern)

    def apply(text):
        new_text, count = regex.subn(replacement, text, count=1)
        return new_text if count else None

    return apply


def _invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            condition = text[start + 1 : index]
            return text[: start + 1] + "!(" + condition + ")" + text[index:]
    return None


def _lt_in_condition(text):
    match = re.search(r"\bif\s*\((.*)\)", text)
    if not match or "<=" not in match.group(1):
        return None
    inner = match.group(1).replace("<=", "<", 1)
    return text[: match.start(1)] + inner + text[match.end(1) :]


OPERATORS = [
    ("eq_to_ne", _sub_first(r"==", "!=")),
    ("ne_to_eq", _sub_first(r"!=", "==")),
    ("land_to_lor", _sub_first(r"&&", "||")),
    ("lor_to_land", _sub_first(r"\|\|", "&&")),
    ("and_to_or", _sub_first(r"(?<![&|])\s&\s(?![&|])", " | ")),
    ("or_to_and", _sub_first(r"(?<![&|])\s\|\s(?![&|])", " & ")),
    ("plus_one_to_minus_one", _sub_first(r"\+\s*(1'b1|1'd1|1)\b", r"- \1")),
    ("minus_one_to_plus_one", _sub_first(r"-\s*(1'b1|1'd1|1)\b", r"+ \1")),
    ("lt_to_le", _sub_first(r"(?<![<=])\s<\s", " <= ")),
    ("gt_to_ge", _sub_first(r"(?<![>=-])\s>\s", " >= ")),
    ("ge_to_gt", _sub_first(r"\s>=\s", " > ")),
    ("le_to_lt_in_condition", _lt_in_condition),
    ("invert_condition", _invert_condition),
    ("zero_to_one", _sub_first(r"1'b0", "1'b1")),
    ("one_to_zero", _sub_first(r"1'b1", "1'b0")),
    ("drop_and_term", _sub_first(r"\s*&&\s*!?[A-Za-z_][\w.]*(\[[^\]]*\])?", "")),
    ("drop_or_term", _sub_first(r"\s*\|\|\s*!?[A-Za-z_][\w.]*(\[[^\]]*\])?", "")),
]


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
def unit_files(unit, filelist):
    files = set()
    if filelist.is_file():
        for raw in filelist.read_text().splitlines():
            entry = raw.split("//", 1)[0].strip()
            if entry and not entry.startswith("+"):
                stem = Path(entry).stem
                if stem == unit or stem.startswith(unit + "_"):
                    files.add(entry)
    folder = REPO_ROOT / "rtl" / unit.removeprefix("dsl_")
    if folder.is_dir():
        files.update(str(p.relative_to(REPO_ROOT)) for p in folder.glob("*.v"))
    return sorted(files)


def classify(code):
    if re.search(r"\b(if|case)\b|\?", code) or re.match(r"^\s*[\w'{}, ]+\s*:", code):
        return "control"
    match = ASSIGN_LHS.match(code)
    if match and CONTROL_WORDS & set(match.group(2).lower().split("_")):
        return "control"
    return "data"


# A range or part select, or the count of a replication ({COUNT{...}})
WIDTH = re.compile(r"\[[^\[\]]*:[^\[\]]*\]|(?<=\{)[^{},]*[^{},\s][^{},]*(?=\{)")


def mutate(code, function):
    """Apply one operator with every range, part select ([msb:lsb],
    [lsb+:width]) and replication count masked, because a changed width is no
    logic fault and mostly fails to build."""
    widths = []

    def hide(match):
        widths.append(match.group(0))
        return f"@{len(widths) - 1}@"

    masked = WIDTH.sub(hide, code)
    result = function(masked)
    if result is None:
        return None
    for index, text in enumerate(widths):
        result = result.replace(f"@{index}@", text, 1)
    return result


def candidates(unit, files):
    found = []
    for name in files:
        synthesis_only = []
        for number, text in enumerate((REPO_ROOT / name).read_text().splitlines(), 1):
            code = text.split("//", 1)[0].rstrip()
            directive = code.strip()
            if directive.startswith(("`ifdef", "`ifndef")):
                synthesis_only.append(directive == "`ifdef SYNTHESIS")
                continue
            if directive.startswith("`else") and synthesis_only:
                synthesis_only[-1] = not synthesis_only[-1]
                continue
            if directive.startswith("`endif") and synthesis_only:
                synthesis_only.pop()
                continue
            if any(synthesis_only) or not directive or SKIP_LINE.match(code):
                continue
            operators = [(op, mutate(code, fn)) for op, fn in OPERATORS]
            operators = [(op, new) for op, new in operators if new and new != code]
            if operators:
                found.append((name, number, text, code, operators, classify(code)))
    return found


# ----------------------------------------------------------------------------
# Drawing with shuf
# ----------------------------------------------------------------------------
def random_source(seed, directory):
    path = Path(directory) / hashlib.sha256(seed.encode()).hexdigest()[:16]
    blocks = [hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(32768)]
    path.write_bytes(b"".join(blocks))
    return path


def shuf(items, count, source):
    if count <= 0 or not items:
        return []
    keys = [f"{name}:{number}" for name, number, *_ in items]
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    chosen = result.stdout.split()
    index = {key: item for key, item in zip(keys, items)}
    return [index[key] for key in chosen]


def read_table():
    if not TABLE.is_file():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def used_ids(rows):
    """Every id the table has held, so a row that left is never reused.
    Committed versions of the table come from git, when the tree is a clone."""
    numbers = {int(row["id"].lstrip("M")) for row in rows}
    result = subprocess.run(
        ["git", "log", "-p", "--format=", "--", str(TABLE.relative_to(REPO_ROOT))],
        cwd=REPO_ROOT,
        capture_output=True,
        text=True,
    )
    if result.returncode == 0:
        numbers.update(int(n) for n in re.findall(r"^[-+ ]M(\d+),", result.stdout, re.M))
    return numbers


def default_test(unit):
    for name in (unit, unit.removeprefix("dsl_")):
        path = REPO_ROOT / "dv" / "unit" / name / f"test_{name}.py"
        if path.is_file():
            return str(path.relative_to(REPO_ROOT))
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=3, help="lines per unit")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--test", help="pytest node that must catch the mutants")
    parser.add_argument("--filelist", type=Path, default=FILELIST, help="RTL file list")
    args = parser.parse_args()
    if not args.filelist.is_file():
        sys.exit(f"draw: file list {args.filelist} is missing")

    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken_text = {(row["file"], row["old_text"]) for row in rows}
    next_id = 1 + max(used_ids(rows), default=0)
    new_rows = []

    classes = [row["class"] for row in rows]
    with tempfile.TemporaryDirectory() as directory:
        for item in args.units:
            unit, _, count = item.partition(":")
            count = int(count) if count else args.count
            files = unit_files(unit, args.filelist)
            if not files:
                sys.exit(f"draw: no RTL files found for {unit}")
            test = args.test or default_test(unit)
            if not test:
                sys.exit(f"draw: no dv/unit test for {unit}; give --test")
            pool = [
                c
                for c in candidates(unit, files)
                if (c[0], c[1]) not in taken and (c[0], c[3].strip()) not in taken_text
            ]
            control = [c for c in pool if c[5] == "control"]
            data = [c for c in pool if c[5] == "data"]
            half = (len(classes) + count + 1) // 2
            want_control = max(0, min(count, half - classes.count("control")))
            want_control = min(len(control), want_control)
            want_data = min(len(data), count - want_control)
            want_control = min(len(control), count - want_data)
            drawn = shuf(
                control, want_control, random_source(f"{args.seed}:{unit}:control", directory)
            ) + shuf(data, want_data, random_source(f"{args.seed}:{unit}:data", directory))
            classes += [c[5] for c in drawn]
            if len(drawn) < count:
                sys.exit(f"draw: {unit} has only {len(drawn)} candidate lines left")

            for name, number, text, code, operators, kind in drawn:
                pick = int(hashlib.sha256(f"{args.seed}:{name}:{number}".encode()).hexdigest(), 16)
                operator, new_code = operators[pick % len(operators)]
                new_rows.append(
                    {
                        "id": f"M{next_id:03d}",
                        "unit": unit,
                        "file": name,
                        "line": number,
                        "old_text": code.strip(),
                        "new_text": new_code.strip(),
                        "operator": operator,
                        "class": kind,
                        "test": test,
                        "waiver": "",
                    }
                )
                next_id += 1

    new_table = not TABLE.is_file()
    with TABLE.open("a", newline="") as handle:
        if new_table:
            handle.write(HEADER_COMMENT)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        if new_table:
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']} ({row['class']})")


if __name__ == "__main__":
    main()
