# ============================================================================
# test_header.py : C register header compiled against the register chapter
# ============================================================================
import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import test_regmap as regmap  # noqa: E402
from regmap_doc import (  # noqa: E402
    C_HEADER,
    REPO_ROOT,
    bit_range,
    doc_registers,
    doc_text,
    list_tables,
    number,
    table_with,
)

INTERFACE_DOC = REPO_ROOT / "doc" / "interface.rst"
GUARD = "DSL_REGS_H"
CC_FLAGS = ("-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic")

# Access and reset macro of each register table row. Status registers keep
# a reset macro too, so software can compare a whole register after reset.
REGISTER_MACROS = {
    "DEV_VENDOR":     ("ACC_DEV_VENDOR", "RST_DEV_VENDOR"),
    "DEV_VERSION":    ("ACC_DEV_VERSION", "RST_DEV_VERSION"),
    "DEV_ID":         ("ACC_DEV_ID", "RST_DEV_ID"),
    "PORT_OWNER":     ("ACC_PORT_OWNER", "RST_PORT_OWNER"),
    "EVT_STATUS":     ("ACC_EVT_STATUS", "RST_EVT_STATUS"),
    "LINK_CTRL":      ("ACC_LINK_CTRL", "RST_LINK_CTRL"),
    "LINK_STATUS":    ("ACC_LINK_STATUS", "RST_LINK_STATUS"),
    "NTF_REG":        ("ACC_NTF_REG", "RST_NTF_REG"),
    "NTF_ROUTE0":     ("ACC_NTF_ROUTE", "RST_NTF_ROUTE"),
    "NTF_ROUTE1":     ("ACC_NTF_ROUTE", "RST_NTF_ROUTE"),
    "NTF_ROUTE2":     ("ACC_NTF_ROUTE", "RST_NTF_ROUTE"),
    "NTF_ROUTE3":     ("ACC_NTF_ROUTE", "RST_NTF_ROUTE"),
    "NTF_TIMING":     ("ACC_NTF_TIMING", "RST_NTF_TIMING"),
    "TMO_TICK":       ("ACC_TMO_TICK", "RST_TMO_TICK"),
    "ABORT_BOUND":    ("ACC_ABORT_BOUND", "RST_ABORT_BOUND"),
    "QUARANTINE":     ("ACC_QUARANTINE", "RST_QUARANTINE"),
    "REPLAY_TMO":     ("ACC_REPLAY_TMO", "RST_REPLAY_TMO"),
    "RETRAIN_LIMIT":  ("ACC_RETRAIN_LIMIT", "RST_RETRAIN_LIMIT"),
    "RETRAIN_TMO":    ("ACC_RETRAIN_TMO", "RST_RETRAIN_TMO"),
    "ACK_COAL":       ("ACC_ACK_COAL", "RST_ACK_COAL"),
    "PARAM_INTERVAL": ("ACC_PARAM_INTERVAL", "RST_PARAM_INTERVAL"),
    "IRQ_STATUS":     ("ACC_IRQ_STATUS", "RST_IRQ_STATUS"),
    "IRQ_ENABLE":     ("ACC_IRQ_ENABLE", "RST_IRQ_ENABLE"),
    "FW_ROW":         ("ACC_FW_ROW", "RST_FW_ROW"),
    "FW_DATA_LO":     ("ACC_FW_DATA", "RST_FW_DATA"),
    "FW_DATA_HI":     ("ACC_FW_DATA", "RST_FW_DATA"),
    "FW_CMD":         ("ACC_FW_CMD", "RST_FW_CMD"),
    "FW_STATUS":      ("ACC_FW_STATUS", "RST_FW_STATUS"),
    "CNT_*":          ("ACC_CNT", "RST_CNT"),
    "OBW_CTRL":       ("ACC_WIN_CTRL", "RST_WIN_CTRL"),
    "OBW_LBASE_LO":   ("ACC_WIN_BASE", "RST_WIN_BASE"),
    "OBW_LBASE_HI":   ("ACC_WIN_BASE", "RST_WIN_BASE"),
    "OBW_RBASE_LO":   ("ACC_WIN_BASE", "RST_WIN_BASE"),
    "OBW_RBASE_HI":   ("ACC_WIN_BASE", "RST_WIN_BASE"),
    "IBW_CTRL":       ("ACC_WIN_CTRL", "RST_WIN_CTRL"),
    "IBW_BASE_LO":    ("ACC_WIN_BASE", "RST_WIN_BASE"),
    "IBW_BASE_HI":    ("ACC_WIN_BASE", "RST_WIN_BASE"),
}

# Entry address macros of the indexed registers, by the index letter
INDEX_MACROS = {"n": "DSL_NTF", "w_ob": "DSL_OBW", "w_ib": "DSL_IBW", "i": "DSL_CNT"}


# ----------------------------------------------------------------------------
# Values the document gives
# ----------------------------------------------------------------------------
def documented_values(text):
    """{macro without DSL_: value} for every value the register chapter
    states, and a list of rows that cannot be placed."""
    values, problems = {}, []

    def put(name, value, what):
        if name in values and values[name] != value:
            problems.append(f"{what}: DSL_{name} would be both {values[name]:#x} and {value:#x}")
        values[name] = value

    registers = doc_registers(text)
    ranges = regmap.index_ranges(text)
    counters = table_with(list_tables(text), regmap.COUNTER_HEADER)
    access_types = {row[0] for row in table_with(list_tables(text), ("Type", "Behaviour"))}

    # Register table
    for reg in registers:
        if reg.name not in regmap.REGISTER_NAMES or reg.name not in REGISTER_MACROS:
            problems.append(f"register {reg.name} has no macro named in this test")
            continue
        address, stride, _ = regmap.REGISTER_NAMES[reg.name]
        access, reset = REGISTER_MACROS[reg.name]
        put(address, reg.base, f"{reg.name} address")
        if stride is not None:
            put(stride, reg.stride, f"{reg.name} stride")
        put(reset, reg.reset, f"{reg.name} reset")
        if reg.access not in access_types:
            problems.append(f"{reg.name}: access {reg.access} is not a type of the document")
        else:
            values.setdefault(f"@{access}", set()).add(reg.access)
    put("NTF_ENTRIES", ranges["n"], "notification entries")
    match = re.search(r"Addresses are (\d+)-bit byte addresses\s+of (\d+)-bit registers", text)
    if match is None:
        problems.append("the address and register widths are not stated")
    else:
        put("REG_ADDR_W", int(match.group(1)), "address width")
        put("REG_DATA_W", int(match.group(2)), "register width")
    for constant, (first, end) in regmap.GROUP_WORDS.items():
        words = max(((reg.base - first) // 4 + 1 for reg in registers if first <= reg.base < end), default=0)
        put(constant, words, f"mapped words from {first:#06x}")

    # Fields of the device, link, notification, window and firewall tables
    fields = regmap.field_rows(text)
    for register, bits, field, description in fields:
        if field == "route bytes":
            put("NTF_ROUTE_WORDS", 16 // 4, "route words")
            continue
        key = (register, field)
        if key not in regmap.FIELD_NAMES:
            problems.append(f"field {register}.{field} has no macro named in this test")
            continue
        lsb, width = bit_range(bits)
        lsb_name, width_name = regmap.FIELD_NAMES[key]
        for name, value in ((lsb_name, lsb), (width_name, width)):
            if isinstance(name, int):
                if name != value:
                    problems.append(f"{register}.{field}: the document gives {value}, this test fixes {name}")
            else:
                put(name, value, f"{register}.{field}")
        if isinstance(width_name, int) and width != 1:
            problems.append(f"{register}.{field}: {width} bits with no width macro")
        if key in regmap.FIELD_VALUES:
            put(regmap.FIELD_VALUES[key], number(description.split(",")[0]), f"{register}.{field} value")
    described = {(row[0], row[2]): row[3] for row in fields}
    node = re.search(r"Bits \[(\d+):(\d+)\] drive cfg_node_id", described[("DEV_ID", "ID")])
    if node is None:
        problems.append("DEV_ID does not give the node ID bits")
    else:
        put("DEV_ID_NODE_LSB", int(node.group(2)), "node ID")
        put("DEV_ID_NODE_W", int(node.group(1)) - int(node.group(2)) + 1, "node ID")
    size = re.search(r"(\d+) to (\d+) \(reset (\d+),", described[("OBW_CTRL, IBW_CTRL", "SIZE")])
    if size is None:
        problems.append("SIZE does not give its range")
    else:
        put("WIN_SIZE_MIN", int(size.group(1)), "window size")
        put("WIN_SIZE_MAX", int(size.group(2)), "window size")
    units = {int(unit) for unit in re.findall(r"in units of (\d+) clock cycles", text)}
    unit = units.pop() if len(units) == 1 else 0
    if unit < 1 or unit & (unit - 1):
        problems.append(f"NTF_TIMING units {sorted(units | {unit})}, expected one power of two")
    else:
        put("NTF_TIME_UNIT_W", unit.bit_length() - 1, "notification time unit")

    # Timing table
    for register, bits, _, _ in table_with(list_tables(text), ("Register", "Bits", "Output", "Reset")):
        key = (register, bits)
        if key not in regmap.TIMING_FIELDS:
            problems.append(f"timing field {register}{bits} has no macro named in this test")
            continue
        lsb, width = bit_range(bits)
        lsb_name, width_name = regmap.TIMING_FIELDS[key]
        if isinstance(lsb_name, int):
            if lsb_name != lsb:
                problems.append(f"{register}{bits}: this test fixes bit {lsb_name}")
        else:
            put(lsb_name, lsb, f"{register}{bits}")
        put(width_name, width, f"{register}{bits}")

    # Counters and interrupts
    for address, index, name, _ in counters:
        put(f"REG_{name}", number(address), f"{name} address")
        put(name, number(index), f"{name} index")
    put("CNT_NUM", len(counters), "counters")
    width = re.search(r"Each counter is (\d+) bits wide", text)
    if width is None:
        problems.append("the counter width is not stated")
    else:
        put("CNT_W", int(width.group(1)), "counter width")
    bits = table_with(list_tables(text), ("Bit", "Name", "Set by"))
    for bit, name, _ in bits:
        put(f"IRQ_{name}", number(bit), f"interrupt {name}")
    put("IRQ_W", max(number(bit) for bit, _, _ in bits) + 1, "interrupt width")

    # Notification value layout, stated in the interface specification
    event = re.search(r"Bit (\d+) is 1 for an attach and 0 for a detach", INTERFACE_DOC.read_text())
    if event is None:
        problems.append("interface.rst does not give the event bit of a notification value")
    else:
        put("NTF_VALUE_EVENT", int(event.group(1)), "notification value")
    return values, problems


def expected_addresses(text):
    """Every register instance of the document as (name, address)."""
    ranges = dict(regmap.index_ranges(text), i=len(table_with(list_tables(text), regmap.COUNTER_HEADER)))
    for reg in doc_registers(text):
        for k in range(ranges[reg.index]):
            yield reg, k, reg.base + k * reg.stride


# ----------------------------------------------------------------------------
# Header as the compiler sees it
# ----------------------------------------------------------------------------
def compiler():
    found = shutil.which("gcc")
    if found is None:
        pytest.fail("gcc is not installed, so sw/dsl_regs.h cannot be compiled")
    return found


def header_macros(gcc):
    """Names of every DSL_ macro the header defines, object and function."""
    run = subprocess.run([gcc, "-dM", "-E", "-x", "c", str(C_HEADER)], capture_output=True, text=True)
    assert run.returncode == 0, f"preprocessing dsl_regs.h failed:\n{run.stderr}"
    objects, functions = [], []
    for line in run.stdout.splitlines():
        match = re.match(r"#define (DSL_\w+)(\()?", line)
        if match:
            (functions if match.group(2) else objects).append(match.group(1))
    return sorted(objects), sorted(functions)


def evaluate(gcc, tmp_path, expressions):
    """Values of C expressions, each computed by a program that includes
    the header and compiled with warnings as errors."""
    source = ["#include <stdio.h>", '#include "dsl_regs.h"', "", "int main(void)", "{"]
    for label, expression in expressions:
        source.append(f'    printf("%s %llu\\n", "{label}", (unsigned long long)({expression}));')
    source += ["    return 0;", "}", ""]
    program = tmp_path / "regs.c"
    program.write_text("\n".join(source))
    binary = tmp_path / "regs"
    build = subprocess.run([gcc, *CC_FLAGS, f"-I{C_HEADER.parent}", "-o", str(binary), str(program)],
                           capture_output=True, text=True)
    assert build.returncode == 0, f"the header does not compile cleanly:\n{build.stderr}"
    run = subprocess.run([str(binary)], capture_output=True, text=True, timeout=60)
    assert run.returncode == 0, f"the header program failed:\n{run.stderr}"
    values = {}
    for line in run.stdout.splitlines():
        label, value = line.split()
        values[label] = int(value)
    assert len(values) == len(expressions), "the header program printed fewer values than asked"
    return values


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def test_header_macros(tmp_path):
    """Every value of the register chapter has its macro with that value,
    and every macro of the header is a value of the chapter."""
    gcc = compiler()
    text = doc_text()
    documented, problems = documented_values(text)
    objects, _ = header_macros(gcc)
    macros = [name for name in objects if name != GUARD]
    got = evaluate(gcc, tmp_path, [(name, name) for name in macros])

    # Access codes are the header's own numbering, so only their use is compared
    codes = {kind: got.get(f"DSL_{regmap.ACCESS_CODES[kind]}") for kind in regmap.ACCESS_CODES}
    if None in codes.values() or len(set(codes.values())) != len(codes):
        problems.append(f"access type codes missing or shared: {codes}")
    width = got.get("DSL_ACC_W")
    if width is None or max((c for c in codes.values() if c is not None), default=0) >= (1 << width):
        problems.append(f"DSL_ACC_W {width} does not hold the access codes {codes}")
    for name, value in documented.items():
        if name.startswith("@"):
            kinds = sorted(value)
            if len(kinds) != 1:
                problems.append(f"DSL_{name[1:]} serves registers of the access types {kinds}")
            elif got.get(f"DSL_{name[1:]}") is None:
                problems.append(f"the header has no DSL_{name[1:]}")
            elif got[f"DSL_{name[1:]}"] != codes.get(kinds[0]):
                problems.append(f"DSL_{name[1:]} = {got[f'DSL_{name[1:]}']}, the document gives {kinds[0]} "
                                f"(DSL_{regmap.ACCESS_CODES[kinds[0]]} = {codes.get(kinds[0])})")
            continue
        if f"DSL_{name}" not in got:
            problems.append(f"the header has no DSL_{name} (the document gives {value:#x})")
        elif got[f"DSL_{name}"] != value:
            problems.append(f"DSL_{name} = {got[f'DSL_{name}']:#x}, the document gives {value:#x}")

    # Reverse direction
    known = {f"DSL_{name.lstrip('@')}" for name in documented}
    known |= {f"DSL_{code}" for code in regmap.ACCESS_CODES.values()} | {"DSL_ACC_W"}
    extra = [name for name in macros if name not in known]
    if extra:
        problems.append(f"header macros that the register chapter does not give: {extra}")
    assert not problems, f"{len(problems)} disagreements:\n" + "\n".join(problems)


def test_header_addresses(tmp_path):
    """The address of every register instance, computed by the header's
    entry macros, is the document's address."""
    gcc = compiler()
    text = doc_text()
    _, functions = header_macros(gcc)
    assert sorted(INDEX_MACROS.values()) == sorted(set(functions)), \
        f"entry macros {functions}, this test knows {sorted(INDEX_MACROS.values())}"
    expressions, expected = [], {}
    for reg, k, address in expected_addresses(text):
        base = regmap.REGISTER_NAMES[reg.name][0]
        if reg.index == "":
            expression = f"DSL_{base}"
        elif reg.index == "i":
            expression = f"DSL_CNT({k})"
        elif reg.index == "n":
            expression = f"DSL_NTF(DSL_{base}, {k})"
        else:
            expression = f"{INDEX_MACROS['w_ob' if reg.name.startswith('OBW') else 'w_ib']}(DSL_{base}, {k})"
        label = f"{reg.name}_{k}".replace("*", "X")
        expressions.append((label, expression))
        expected[label] = address
    got = evaluate(gcc, tmp_path, expressions)
    wrong = [f"{label}: header {got[label]:#06x}, document {address:#06x}"
             for label, address in expected.items() if got[label] != address]
    assert not wrong, f"{len(wrong)} addresses disagree:\n" + "\n".join(wrong[:20])
    assert len(set(expected.values())) == len(expected), "two register instances share an address"
