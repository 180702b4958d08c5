# ============================================================================
# test_regmap.py : register chapter against constant files and APB
# ============================================================================
import re
import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from regmap_doc import (  # noqa: E402
    bit_range,
    doc_fields,
    doc_registers,
    doc_text,
    header_constants,
    include_constants,
    list_tables,
    number,
    read_back_range,
    reads_as_zero,
    table_with,
)
from model import refmodel  # noqa: E402

# ----------------------------------------------------------------------------
# Names of the constant files for the document's registers and fields
# ----------------------------------------------------------------------------
# Address constant, stride constant and reset constant of each table row.
# The status registers have no reset constant, because their value follows
# the hardware state, so their reset is checked over APB only.
REGISTER_NAMES = {
    "DEV_VENDOR":     ("REG_DEV_VENDOR", None, None),
    "DEV_VERSION":    ("REG_DEV_VERSION", None, None),
    "DEV_ID":         ("REG_DEV_ID", None, "RST_DEV_ID"),
    "PORT_OWNER":     ("REG_PORT_OWNER", None, "RST_PORT_OWNER"),
    "EVT_STATUS":     ("REG_EVT_STATUS", None, None),
    "LINK_CTRL":      ("REG_LINK_CTRL", None, "RST_LINK_CTRL"),
    "LINK_STATUS":    ("REG_LINK_STATUS", None, None),
    "NTF_REG":        ("REG_NTF_REG", "REG_NTF_STRIDE", "RST_NTF_REG"),
    "NTF_ROUTE0":     ("REG_NTF_ROUTE0", "REG_NTF_STRIDE", "RST_NTF_ROUTE"),
    "NTF_ROUTE1":     ("REG_NTF_ROUTE1", "REG_NTF_STRIDE", "RST_NTF_ROUTE"),
    "NTF_ROUTE2":     ("REG_NTF_ROUTE2", "REG_NTF_STRIDE", "RST_NTF_ROUTE"),
    "NTF_ROUTE3":     ("REG_NTF_ROUTE3", "REG_NTF_STRIDE", "RST_NTF_ROUTE"),
    "NTF_TIMING":     ("REG_NTF_TIMING", "REG_NTF_STRIDE", "RST_NTF_TIMING"),
    "TMO_TICK":       ("REG_TMO_TICK", None, "RST_TMO_TICK"),
    "ABORT_BOUND":    ("REG_ABORT_BOUND", None, "RST_ABORT_BOUND"),
    "QUARANTINE":     ("REG_QUARANTINE", None, "RST_QUARANTINE"),
    "REPLAY_TMO":     ("REG_REPLAY_TMO", None, "RST_REPLAY_TMO"),
    "RETRAIN_LIMIT":  ("REG_RETRAIN_LIMIT", None, "RST_RETRAIN_LIMIT"),
    "RETRAIN_TMO":    ("REG_RETRAIN_TMO", None, "RST_RETRAIN_TMO"),
    "ACK_COAL":       ("REG_ACK_COAL", None, "RST_ACK_COAL"),
    "PARAM_INTERVAL": ("REG_PARAM_INTERVAL", None, "RST_PARAM_INTERVAL"),
    "IRQ_STATUS":     ("REG_IRQ_STATUS", None, "RST_IRQ_STATUS"),
    "IRQ_ENABLE":     ("REG_IRQ_ENABLE", None, "RST_IRQ_ENABLE"),
    "FW_ROW":         ("REG_FW_ROW", None, "RST_FW_ROW"),
    "FW_DATA_LO":     ("REG_FW_DATA_LO", None, "RST_FW_DATA"),
    "FW_DATA_HI":     ("REG_FW_DATA_HI", None, "RST_FW_DATA"),
    "FW_CMD":         ("REG_FW_CMD", None, "RST_FW_CMD"),
    "FW_STATUS":      ("REG_FW_STATUS", None, None),
    "CNT_*":          ("REG_CNT_CRC", None, "RST_CNT"),
    "OBW_CTRL":       ("REG_OBW_CTRL", "REG_OBW_STRIDE", "RST_WIN_CTRL"),
    "OBW_LBASE_LO":   ("REG_OBW_LBASE_LO", "REG_OBW_STRIDE", "RST_WIN_BASE"),
    "OBW_LBASE_HI":   ("REG_OBW_LBASE_HI", "REG_OBW_STRIDE", "RST_WIN_BASE"),
    "OBW_RBASE_LO":   ("REG_OBW_RBASE_LO", "REG_OBW_STRIDE", "RST_WIN_BASE"),
    "OBW_RBASE_HI":   ("REG_OBW_RBASE_HI", "REG_OBW_STRIDE", "RST_WIN_BASE"),
    "IBW_CTRL":       ("REG_IBW_CTRL", "REG_IBW_STRIDE", "RST_WIN_CTRL"),
    "IBW_BASE_LO":    ("REG_IBW_BASE_LO", "REG_IBW_STRIDE", "RST_WIN_BASE"),
    "IBW_BASE_HI":    ("REG_IBW_BASE_HI", "REG_IBW_STRIDE", "RST_WIN_BASE"),
}

# (register cell, field) -> (lsb constant or a number, width constant or a number)
FIELD_NAMES = {
    ("DEV_VENDOR", "VENDOR_ID"):      ("DEV_VENDOR_ID_LSB", "DEV_VENDOR_ID_W"),
    ("DEV_VENDOR", "CLASS"):          ("DEV_CLASS_LSB", "DEV_CLASS_W"),
    ("DEV_VERSION", "VERSION"):       ("DEV_VERSION_LSB", "DEV_VERSION_W"),
    ("DEV_VERSION", "PORTS"):         ("DEV_PORTS_LSB", "DEV_PORTS_W"),
    ("DEV_ID", "ID"):                 (0, "REG_DATA_W"),
    ("PORT_OWNER", "OWNER"):          (0, "REG_DATA_W"),
    ("NTF_REG", "MANAGER"):           (0, "REG_DATA_W"),
    ("EVT_STATUS", "ATTACH"):         ("EVT_ATTACH_LSB", "EVT_ATTACH_W"),
    ("EVT_STATUS", "DETACH"):         ("EVT_DETACH_LSB", "EVT_DETACH_W"),
    ("EVT_STATUS", "STATE"):          ("EVT_STATE_LSB", "EVT_STATE_W"),
    ("LINK_CTRL", "EN"):              ("LINK_CTRL_EN", 1),
    ("LINK_STATUS", "STATE"):         ("LINK_STATUS_STATE_LSB", "LINK_STATUS_STATE_W"),
    ("NTF_ROUTE0", "LEN"):            ("NTF_ROUTE_LEN_LSB", "NTF_ROUTE_LEN_W"),
    ("NTF_ROUTE0", "NODE"):           ("NTF_ROUTE_NODE_LSB", "NTF_ROUTE_NODE_W"),
    ("NTF_TIMING", "INTERVAL"):       ("NTF_TIMING_INTERVAL_LSB", "NTF_TIMING_INTERVAL_W"),
    ("NTF_TIMING", "TIMEOUT"):        ("NTF_TIMING_TIMEOUT_LSB", "NTF_TIMING_TIMEOUT_W"),
    ("OBW_CTRL, IBW_CTRL", "EN"):     ("WIN_CTRL_EN", 1),
    ("OBW_CTRL, IBW_CTRL", "SIZE"):   ("WIN_CTRL_SIZE_LSB", "WIN_CTRL_SIZE_W"),
    ("OBW_CTRL", "DST"):              ("OBW_CTRL_DST_LSB", "OBW_CTRL_DST_W"),
    ("\\*BASE_LO", "ADDR_LO"):        ("WIN_BASE_LO_LSB", "WIN_BASE_LO_W"),
    ("\\*BASE_HI", "ADDR_HI"):        ("WIN_BASE_HI_LSB", "WIN_BASE_HI_W"),
    ("FW_ROW", "ROW"):                (0, "FW_ROW_IDX_W"),
    ("FW_DATA_LO, FW_DATA_HI", "DATA"): (0, "REG_DATA_W"),
    ("FW_CMD", "START"):              ("FW_CMD_START", 1),
    ("FW_CMD", "WRITE"):              ("FW_CMD_WRITE", 1),
    ("FW_STATUS", "BUSY"):            ("FW_STATUS_BUSY", 1),
    ("FW_STATUS", "DONE"):            ("FW_STATUS_DONE", 1),
}

# Fields whose description gives a constant value
FIELD_VALUES = {
    ("DEV_VENDOR", "VENDOR_ID"):   "DEV_VENDOR_ID_VAL",
    ("DEV_VENDOR", "CLASS"):       "DEV_CLASS_VAL",
    ("DEV_VERSION", "VERSION"):    "DEV_VERSION_VAL",
    ("DEV_VERSION", "PORTS"):      "DEV_PORTS_VAL",
}

# Timing table rows: (register, bits) -> (lsb, width constant)
TIMING_FIELDS = {
    ("TMO_TICK", "[23:0]"):        (0, "TMO_TICK_W"),
    ("ABORT_BOUND", "[23:0]"):     (0, "ABORT_BOUND_W"),
    ("QUARANTINE", "[15:0]"):      (0, "QUARANTINE_W"),
    ("REPLAY_TMO", "[15:0]"):      (0, "REPLAY_TMO_W"),
    ("RETRAIN_LIMIT", "[3:0]"):    (0, "RETRAIN_LIMIT_W"),
    ("RETRAIN_TMO", "[23:0]"):     (0, "RETRAIN_TMO_W"),
    ("ACK_COAL", "[7:0]"):         ("ACK_COAL_COUNT_LSB", "ACK_COAL_COUNT_W"),
    ("ACK_COAL", "[15:8]"):        ("ACK_COAL_TIMER_LSB", "ACK_COAL_TIMER_W"),
    ("PARAM_INTERVAL", "[11:0]"):  (0, "PARAM_INTERVAL_W"),
}

# Mapped words of each register group, by the first address of the group
GROUP_WORDS = {
    "REG_DEV_WORDS": (0x0000, 0x0100),
    "REG_NTF_WORDS": (0x0100, 0x0120),
    "REG_TMR_WORDS": (0x0200, 0x0300),
    "REG_IRQ_WORDS": (0x0300, 0x0380),
    "REG_FW_WORDS":  (0x0380, 0x0400),
    "REG_OBW_WORDS": (0x0800, 0x0820),
    "REG_IBW_WORDS": (0x0C00, 0x0C10),
}

COUNTER_HEADER = ("Address", "Index", "Name", "Event input")

# Access types of the document and their codes for the management port
ACCESS_CODES = {"RO": "ACC_RO", "RW": "ACC_RW", "RWC": "ACC_CLAIM", "RC": "ACC_RC",
                "W1C": "ACC_W1C", "RWF": "ACC_FW", "CMD": "ACC_FWCMD"}


# ----------------------------------------------------------------------------
# Comparison
# ----------------------------------------------------------------------------
class Audit:
    """Compares one document value with the include file and the C header."""

    def __init__(self):
        self.include = include_constants()
        self.header = header_constants()
        self.problems = []

    def value(self, name_or_number):
        if isinstance(name_or_number, int):
            return name_or_number
        return self.include.get(name_or_number)

    def check(self, what, name, documented):
        if isinstance(name, int):
            if name != documented:
                self.problems.append(f"{what}: the document gives {documented:#x}, the files fix {name:#x}")
            return
        for label, table, key in (("dsl_regs.vh", self.include, name), ("dsl_regs.h", self.header, name)):
            got = table.get(key)
            if got is None:
                self.problems.append(f"{what}: {label} has no {'DSL_' if label.endswith('.h') else ''}{key}")
            elif got != documented:
                self.problems.append(f"{what}: {label} {key} = {got:#x}, the document gives {documented:#x}")

    def field_value(self, reset_name, lsb, width):
        value = self.include.get(reset_name)
        lsb, width = self.value(lsb), self.value(width)
        if value is None or lsb is None or width is None:
            return None
        return (value >> lsb) & ((1 << width) - 1)

    def done(self):
        assert not self.problems, f"{len(self.problems)} disagreements:\n" + "\n".join(self.problems)


def index_ranges(text):
    """Entries of n and windows of w, as the register table states them."""
    match = re.search(r"n is the notification entry\s+\((\d+) to (\d+)\) and w the window \((\d+) to (\d+)\)", text)
    assert match, "registers.rst does not give the ranges of n and w"
    low_n, high_n, low_w, high_w = (int(group) for group in match.groups())
    assert low_n == 0 and low_w == 0, "n and w do not start at 0"
    return {"": 1, "n": high_n + 1, "w": high_w + 1}


def field_rows(text):
    rows = []
    for table in list_tables(text):
        if table and tuple(table[0]) == ("Register", "Bits", "Field", "Description"):
            rows += table[1:]
    assert rows, "registers.rst has no field table"
    return rows


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def test_register_table():
    """Address, stride, index range and reset value of every row of the
    register table."""
    audit = Audit()
    text = doc_text()
    registers = doc_registers(text)
    names = [reg.name for reg in registers]
    missing = sorted(set(REGISTER_NAMES) - set(names))
    unknown = sorted(set(names) - set(REGISTER_NAMES))
    assert not unknown, f"register table rows with no constant named in this test: {unknown}"
    assert not missing, f"registers of this test missing from the register table: {missing}"
    for reg in registers:
        address, stride, reset = REGISTER_NAMES[reg.name]
        audit.check(f"{reg.name} address", address, reg.base)
        if stride is not None:
            audit.check(f"{reg.name} stride", stride, reg.stride)
        if reset is not None:
            audit.check(f"{reg.name} reset", reset, reg.reset)
    audit.check("notification entries", "NTF_ENTRIES", index_ranges(text)["n"])
    for name in ("NUM_OB_WIN", "NUM_IB_WIN"):
        if refmodel.D.PARAMS.get(name) != index_ranges(text)["w"]:
            audit.problems.append(f"dsl_defs.vh {name} = {refmodel.D.PARAMS.get(name)}, the register table has "
                                  f"{index_ranges(text)['w']} windows")

    # Composed reset values of the descriptor registers
    fields = {(row[0], row[2]): row for row in field_rows(text)}
    for reg_name, parts in (("DEV_VENDOR", ("VENDOR_ID", "CLASS")), ("DEV_VERSION", ("VERSION", "PORTS"))):
        documented = next(reg.reset for reg in registers if reg.name == reg_name)
        composed = 0
        for part in parts:
            lsb, _ = bit_range(fields[(reg_name, part)][1])
            value = number(fields[(reg_name, part)][3].split(",")[0])
            composed |= value << lsb
        if composed != documented:
            audit.problems.append(f"{reg_name}: reset {documented:#x} in the register table, the fields give "
                                  f"{composed:#x}")

    # Mapped words per group
    for constant, (first, end) in GROUP_WORDS.items():
        words = 0
        for reg in registers:
            if first <= reg.base < end:
                words = max(words, (reg.base - first) // 4 + 1)
        audit.check(f"mapped words from {first:#06x}", constant, words)
    audit.done()


def test_register_access():
    """Every access type of the table is defined in the document, has a code
    in both files, and is the type the bench's register model applies."""
    audit = Audit()
    text = doc_text()
    types = [row[0] for row in table_with(list_tables(text), ("Type", "Behaviour"))]
    assert sorted(types) == sorted(ACCESS_CODES), f"access types {types}, this test knows {list(ACCESS_CODES)}"
    codes = {}
    for kind, name in ACCESS_CODES.items():
        audit.check(f"access type {kind}", name, audit.include.get(name, -1))
        codes.setdefault(audit.include.get(name), []).append(kind)
    shared = {code: kinds for code, kinds in codes.items() if len(kinds) > 1}
    if shared:
        audit.problems.append(f"access types share a code: {shared}")

    model = refmodel.register_map()
    for reg in doc_registers(text):
        if reg.access not in ACCESS_CODES:
            audit.problems.append(f"{reg.name}: access {reg.access} is not defined in the document")
        counts = dict(index_ranges(text), i=len(table_with(list_tables(text), COUNTER_HEADER)))
        for k in range(counts[reg.index]):
            addr = reg.base + k * reg.stride
            entry = model.get(addr)
            if entry is None:
                audit.problems.append(f"{reg.name} at {addr:#06x}: missing from the bench's register model")
                continue
            if entry.kind != reg.access:
                audit.problems.append(f"{reg.name} at {addr:#06x}: access {reg.access}, the bench's model has "
                                      f"{entry.kind}")
            if not entry.volatile and entry.reset != reg.reset:
                audit.problems.append(f"{reg.name} at {addr:#06x}: reset {reg.reset:#x}, the bench's model has "
                                      f"{entry.reset:#x}")
    audit.done()


def test_register_fields():
    """Position and width of every field, and the constant values the field
    tables give."""
    audit = Audit()
    text = doc_text()
    seen = set()
    for register, bits, field, description in field_rows(text):
        if field == "route bytes":
            # Sixteen route bytes, four to a word
            audit.check("route words", "NTF_ROUTE_WORDS", 16 // 4)
            continue
        key = (register, field)
        assert key in FIELD_NAMES, f"field {key} has no constant named in this test"
        seen.add(key)
        lsb, width = bit_range(bits)
        lsb_name, width_name = FIELD_NAMES[key]
        audit.check(f"{register}.{field} position", lsb_name, lsb)
        audit.check(f"{register}.{field} width", width_name, width)
        if key in FIELD_VALUES:
            audit.check(f"{register}.{field} value", FIELD_VALUES[key], number(description.split(",")[0]))
    assert seen == set(FIELD_NAMES), f"fields not in the document: {sorted(set(FIELD_NAMES) - seen)}"

    # Node ID bits of DEV_ID, SIZE range and the resets given in the text
    fields = {(row[0], row[2]): row[3] for row in field_rows(text)}
    node = re.search(r"Bits \[(\d+):(\d+)\] drive cfg_node_id", fields[("DEV_ID", "ID")])
    assert node, "DEV_ID does not give the node ID bits"
    audit.check("DEV_ID node ID position", "DEV_ID_NODE_LSB", int(node.group(2)))
    audit.check("DEV_ID node ID width", "DEV_ID_NODE_W", int(node.group(1)) - int(node.group(2)) + 1)
    size = re.search(r"(\d+) to (\d+) \(reset (\d+),", fields[("OBW_CTRL, IBW_CTRL", "SIZE")])
    assert size, "SIZE does not give its range and reset"
    audit.check("window size minimum", "WIN_SIZE_MIN", int(size.group(1)))
    audit.check("window size maximum", "WIN_SIZE_MAX", int(size.group(2)))
    field_reset = audit.field_value("RST_WIN_CTRL", "WIN_CTRL_SIZE_LSB", "WIN_CTRL_SIZE_W")
    if field_reset != int(size.group(3)):
        audit.problems.append(f"RST_WIN_CTRL holds SIZE {field_reset}, the document gives {size.group(3)}")
    for name in ("INTERVAL", "TIMEOUT"):
        reset = re.search(r"\(reset (\d+)\)", fields[("NTF_TIMING", name)])
        assert reset, f"NTF_TIMING.{name} does not give its reset"
        got = audit.field_value("RST_NTF_TIMING", f"NTF_TIMING_{name}_LSB", f"NTF_TIMING_{name}_W")
        if got != int(reset.group(1)):
            audit.problems.append(f"RST_NTF_TIMING holds {name} {got}, the document gives {reset.group(1)}")
    state = re.search(r"Link state: (.*)", fields[("LINK_STATUS", "STATE")])
    assert state, "LINK_STATUS does not list the states"
    for code, name in re.findall(r"(\d+) (\w+)", state.group(1)):
        value = refmodel.D.PARAMS.get(f"LST_{name}")
        if value != int(code):
            audit.problems.append(f"link state {name}: code {code} in the document, LST_{name} = {value}")
    audit.done()


def test_timing_fields():
    """Widths, positions and reset values of the timing registers, which the
    register table gives as whole words and this table in decimal."""
    audit = Audit()
    text = doc_text()
    registers = {reg.name: reg for reg in doc_registers(text)}
    rows = table_with(list_tables(text), ("Register", "Bits", "Output", "Reset"))
    seen = set()
    for register, bits, _, reset in rows:
        key = (register, bits)
        assert key in TIMING_FIELDS, f"timing field {key} has no constant named in this test"
        seen.add(key)
        lsb, width = bit_range(bits)
        lsb_name, width_name = TIMING_FIELDS[key]
        audit.check(f"{register}{bits} position", lsb_name, lsb)
        audit.check(f"{register}{bits} width", width_name, width)
        word = registers[register].reset
        if (word >> lsb) & ((1 << width) - 1) != number(reset):
            audit.problems.append(f"{register}{bits}: reset {number(reset)} in the timing table, the register "
                                  f"table gives {word:#x}")
        got = audit.field_value(f"RST_{register}", lsb, width)
        if got != number(reset):
            audit.problems.append(f"{register}{bits}: RST_{register} holds {got}, the document gives {reset}")
    assert seen == set(TIMING_FIELDS), f"timing fields not in the document: {sorted(set(TIMING_FIELDS) - seen)}"
    audit.done()


def test_counters_and_interrupts():
    """Address and index of every counter, the counter width, and the bit of
    every interrupt class."""
    audit = Audit()
    text = doc_text()
    counters = table_with(list_tables(text), COUNTER_HEADER)
    base = next(reg for reg in doc_registers(text) if reg.name == "CNT_*")
    for address, index, name, _ in counters:
        index = number(index)
        if number(address) != base.base + base.stride * index:
            audit.problems.append(f"{name}: address {address} is not {base.base:#x} + {base.stride} x {index}")
        audit.check(f"{name} address", f"REG_{name}", number(address))
        audit.check(f"{name} index", name, index)
    audit.check("counter count", "CNT_NUM", len(counters))
    width = re.search(r"Each counter is (\d+) bits wide", text)
    assert width, "registers.rst does not give the counter width"
    audit.check("counter width", "CNT_W", int(width.group(1)))
    listed = {f"REG_{name}" for _, _, name, _ in counters} | {name for _, _, name, _ in counters}
    extra = [name for name in audit.include if re.fullmatch(r"(REG_)?CNT_(?!NUM$|W$|CRC$)\w+", name)
             and name not in listed]
    if extra:
        audit.problems.append(f"counters in dsl_regs.vh that the document does not list: {extra}")

    bits = table_with(list_tables(text), ("Bit", "Name", "Set by"))
    for bit, name, _ in bits:
        audit.check(f"interrupt {name}", f"IRQ_{name}", number(bit))
    audit.check("interrupt width", "IRQ_W", max(number(bit) for bit, _, _ in bits) + 1)
    extra = [name for name in audit.include if name.startswith("IRQ_") and name != "IRQ_W"
             and name[len("IRQ_"):] not in {row[1] for row in bits}]
    if extra:
        audit.problems.append(f"interrupt bits in dsl_regs.vh that the document does not list: {extra}")
    audit.done()


def test_every_register_has_fields():
    """Every register of the register table holds at least one documented
    field, so the bits checked over APB cover the whole table."""
    text = doc_text()
    fields = doc_fields(text)
    empty = [reg.name for reg in doc_registers(text) if not any(f.register == reg.name for f in fields)]
    assert not empty, f"registers with no field in the document: {empty}"


# ----------------------------------------------------------------------------
# Fields over APB
# ----------------------------------------------------------------------------
# Every register of the document is driven over APB on instance a of the
# two-instance bench, and every expected value is taken from the document's
# tables: reset values, the bits of every field, the access type and the
# firewall, interrupt and counter fields used to make status bits change.
APB_PATTERNS = (0xFFFF_FFFF, 0x0000_0000, 0xA5A5_A5A5, 0x5A5A_5A5A)
PARTIAL_WRITES = ((0x3C3C_3C3C, 0b0101), (0xC3C3_C3C3, 0b1010), (0x9696_9696, 0b0001))
WRITABLE = ("RW", "RWC", "RWF")
FW_ROW_WRITTEN = 0x155
FW_DATA_WRITTEN = (0x1234_5678, 0x9ABC_DEF0)
APB_WAIT_LIMIT = 8
FW_LIMIT = 4000


class DocMap:
    """The register chapter as the APB audit uses it."""

    def __init__(self, text):
        self.registers = doc_registers(text)
        self.fields = doc_fields(text)
        ranges = dict(index_ranges(text), i=len(table_with(list_tables(text), COUNTER_HEADER)))
        self.instances = []  # (address, label, DocRegister)
        for reg in self.registers:
            for k in range(ranges[reg.index]):
                label = f"{reg.name}({k})" if reg.index else reg.name
                self.instances.append((reg.base + k * reg.stride, label, reg))
        self.by_name = {reg.name: reg for reg in self.registers}

    def field(self, register, name):
        found = [f for f in self.fields if f.register == register and f.name == name]
        assert len(found) == 1, f"{register}.{name}: {len(found)} fields in the document"
        return found[0]

    def bit(self, register, name):
        return 1 << self.field(register, name).lsb

    def mask(self, register):
        value = 0
        for f in self.fields:
            if f.register == register:
                value |= f.mask
        return value

    def stored(self, register, value):
        """Value read back after value was written to a writable register."""
        result = 0
        for f in self.fields:
            if f.register != register or reads_as_zero(f):
                continue
            part = (value & f.mask) >> f.lsb
            limits = read_back_range(f)
            if limits is not None:
                part = min(max(part, limits[0]), limits[1])
            result |= part << f.lsb
        return result

    def state_code(self, name):
        description = self.field("LINK_STATUS", "STATE").description
        codes = {state: int(code) for code, state in re.findall(r"(\d+) (\w+)", description)}
        assert name in codes, f"LINK_STATUS does not list {name}"
        return codes[name]


def byte_mask(strobes):
    return sum(0xFF << (8 * k) for k in range(4) if strobes >> k & 1)


def other_lanes(bit):
    """PSTRB of the three bytes that do not hold bit."""
    return 0xF & ~(1 << ((bit.bit_length() - 1) // 8))


async def apb(env, addr, write=False, value=0, strobes=0xF):
    """One APB access of instance a driven pin by pin, returning (prdata,
    pslverr). Writes with a partial strobe keep the other bytes."""
    from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

    dut = env.dut
    pins = {pin: getattr(dut, f"a_apb_{pin}") for pin in
            ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "pready", "prdata", "pslverr")}
    await FallingEdge(dut.clk)
    pins["pwrite"].value = int(write)
    pins["paddr"].value = addr
    pins["pwdata"].value = value if write else 0
    pins["pstrb"].value = strobes if write else 0
    pins["pprot"].value = 0
    pins["penable"].value = 0
    pins["psel"].value = 1
    await FallingEdge(dut.clk)
    pins["penable"].value = 1
    for _ in range(APB_WAIT_LIMIT):
        await ReadOnly()
        if int(pins["pready"].value):
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError(f"APB access of {addr:#06x} never completed")
    data, error = int(pins["prdata"].value), int(pins["pslverr"].value)
    await RisingEdge(dut.clk)
    pins["psel"].value = 0
    pins["penable"].value = 0
    if write:
        env.system.nodes["a"].csr.apb_write(addr, value, strobes)
    return data, error


class ApbAudit:
    def __init__(self, env, doc):
        self.env = env
        self.doc = doc
        self.errors = env.errors

    async def read(self, addr, label, register):
        value, error = await apb(self.env, addr)
        if error:
            self.errors.append(f"{label}: PSLVERR on a read")
        extra = value & ~self.doc.mask(register.name)
        if extra:
            self.errors.append(f"{label}: bits {extra:#010x} outside the documented fields read as 1")
        return value

    async def write(self, addr, label, value, refused, strobes=0xF):
        _, error = await apb(self.env, addr, write=True, value=value, strobes=strobes)
        if bool(error) != refused:
            self.errors.append(f"{label}: write of {value:#010x} with PSTRB {strobes:#x} gave PSLVERR {error}, "
                               f"expected {int(refused)}")

    async def wait_state(self, state, limit=20000):
        """Polls LINK_STATUS over the bench's own APB driver."""
        addr, _, reg = next(entry for entry in self.doc.instances if entry[1] == "LINK_STATUS")
        field = self.doc.field("LINK_STATUS", "STATE")
        for _ in range(limit // 16):
            value = await self.read(addr, "LINK_STATUS", reg)
            if (value & field.mask) >> field.lsb == state:
                return
            await self.env.cycles(16)
        raise AssertionError(f"LINK_STATUS did not reach state {state}")

    def expect(self, label, what, got, expected):
        if got != expected:
            self.errors.append(f"{label}: {what} read {got:#010x}, expected {expected:#010x}")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def regmap_fields_apb(dut):
    """Reset value, writable and read-only bits, byte strobes, write-1-to-
    clear and clear-on-write of every register of the register chapter."""
    from release_tests import start_at_reset
    from top_env import BenchError, Env

    env = Env(dut)
    doc = DocMap(doc_text())
    audit = ApbAudit(env, doc)
    regs = doc.by_name
    instances = doc.instances
    at = {label: (addr, reg) for addr, label, reg in instances}
    live_states = (doc.state_code("DISABLED"), doc.state_code("WAIT_PCS"))
    await start_at_reset(env)

    # Link held down first, so no event changes a register
    addr, reg = at["LINK_CTRL"]
    audit.expect("LINK_CTRL", "after reset", await audit.read(addr, "LINK_CTRL", reg), reg.reset)
    link_en = doc.bit("LINK_CTRL", "EN")
    await audit.write(addr, "LINK_CTRL", 0, refused=False)

    # Firewall registers before the first access
    firewall = ("FW_ROW", "FW_DATA_LO", "FW_DATA_HI", "FW_CMD", "FW_STATUS", "IRQ_STATUS")
    for label in firewall:
        addr, reg = at[label]
        audit.expect(label, "after reset", await audit.read(addr, label, reg), reg.reset)

    # An access started just after reset waits for the firewall clear, so
    # every firewall register can be written while BUSY is high
    busy, done = doc.bit("FW_STATUS", "BUSY"), doc.bit("FW_STATUS", "DONE")
    start, fw_write = doc.bit("FW_CMD", "START"), doc.bit("FW_CMD", "WRITE")
    fw_done = doc.bit("IRQ_STATUS", "FW_DONE")
    row_mask = doc.mask("FW_ROW")
    held = {"FW_ROW": FW_ROW_WRITTEN & row_mask, "FW_DATA_LO": FW_DATA_WRITTEN[0],
            "FW_DATA_HI": FW_DATA_WRITTEN[1]}
    for label, value in held.items():
        await audit.write(at[label][0], label, value, refused=False)
    await audit.write(at["FW_CMD"][0], "FW_CMD", start | fw_write, refused=False)
    status = await audit.read(at["FW_STATUS"][0], "FW_STATUS", regs["FW_STATUS"])
    if not status & busy:
        raise BenchError(f"FW_STATUS {status:#x} right after an access started after reset, BUSY expected")
    for label, value in held.items():
        addr, reg = at[label]
        await audit.write(addr, label, ~value & 0xFFFF_FFFF, refused=True)
        audit.expect(label, "after a write while BUSY", await audit.read(addr, label, reg), value)
    addr, reg = at["FW_CMD"]
    before = await audit.read(addr, "FW_CMD", reg)
    await audit.write(addr, "FW_CMD", start, refused=True)
    audit.expect("FW_CMD", "after a write while BUSY", await audit.read(addr, "FW_CMD", reg), before)
    status = await audit.read(at["FW_STATUS"][0], "FW_STATUS", regs["FW_STATUS"])
    if not status & busy:
        raise BenchError("the firewall access completed before the refused writes were checked")

    # Reset values of the other registers, the link state aside
    for addr, label, reg in instances:
        if label in firewall or label == "LINK_CTRL":
            continue
        value = await audit.read(addr, label, reg)
        if reg.name in ("LINK_STATUS", "EVT_STATUS"):
            state = doc.field(reg.name, "STATE")
            if (value & state.mask) >> state.lsb in live_states:
                value &= ~state.mask
        audit.expect(label, "after reset", value, reg.reset)

    # Completion, FW_DONE and its write-1-to-clear under byte strobes
    for _ in range(FW_LIMIT // 4):
        status = await audit.read(at["FW_STATUS"][0], "FW_STATUS", regs["FW_STATUS"])
        if status & done and not status & busy:
            break
    else:
        raise BenchError("the firewall write access never completed")
    addr, reg = at["IRQ_STATUS"]
    irq_mask = doc.mask("IRQ_STATUS")
    audit.expect("IRQ_STATUS", "after the firewall access", await audit.read(addr, "IRQ_STATUS", reg), fw_done)
    await audit.write(addr, "IRQ_STATUS", irq_mask & ~fw_done, refused=False)
    audit.expect("IRQ_STATUS", "after writing 0 to FW_DONE", await audit.read(addr, "IRQ_STATUS", reg), fw_done)
    await audit.write(addr, "IRQ_STATUS", 0xFFFF_FFFF, refused=False, strobes=other_lanes(fw_done))
    audit.expect("IRQ_STATUS", "after writing 1 without its byte strobe", await audit.read(addr, "IRQ_STATUS", reg),
                 fw_done)
    await audit.write(addr, "IRQ_STATUS", fw_done, refused=False)
    audit.expect("IRQ_STATUS", "after writing 1 to FW_DONE", await audit.read(addr, "IRQ_STATUS", reg), 0)

    # A read access returns the row written above
    for label in ("FW_DATA_LO", "FW_DATA_HI"):
        await audit.write(at[label][0], label, 0, refused=False)
    await audit.write(at["FW_CMD"][0], "FW_CMD", start, refused=False)
    for _ in range(FW_LIMIT // 4):
        status = await audit.read(at["FW_STATUS"][0], "FW_STATUS", regs["FW_STATUS"])
        if status & done and not status & busy:
            break
    else:
        raise BenchError("the firewall read access never completed")
    for label, value in zip(("FW_DATA_LO", "FW_DATA_HI"), FW_DATA_WRITTEN):
        addr, reg = at[label]
        audit.expect(label, "after reading the row back", await audit.read(addr, label, reg), value)
    await audit.write(at["IRQ_STATUS"][0], "IRQ_STATUS", 0xFFFF_FFFF, refused=False)
    await audit.wait_state(doc.state_code("DISABLED"))

    # Every register with whole and partial writes
    for addr, label, reg in instances:
        access = reg.access
        value = await audit.read(addr, label, reg)
        writes = [(pattern, 0xF) for pattern in APB_PATTERNS] + list(PARTIAL_WRITES)
        if access in WRITABLE:
            writes.append((reg.reset, 0xF))
        for pattern, strobes in writes:
            if reg.name == "LINK_CTRL":
                pattern &= ~link_en
            if access == "CMD":
                pattern &= ~start
            lanes = byte_mask(strobes)
            await audit.write(addr, label, pattern, refused=access == "RO", strobes=strobes)
            if access in WRITABLE or access == "CMD":
                expected = doc.stored(reg.name, (value & ~lanes) | (pattern & lanes))
            elif access == "RO":
                expected = value
            elif access == "RC":
                expected = value & ~lanes
            elif access == "W1C":
                expected = value & ~(pattern & lanes)
            else:
                raise BenchError(f"{label}: access {access} has no rule in this test")
            value = await audit.read(addr, label, reg)
            audit.expect(label, f"after writing {pattern:#010x} with PSTRB {strobes:#x}", value, expected)

    # Link up: ATTACH is set and counted, then cleared by byte
    await audit.write(at["LINK_CTRL"][0], "LINK_CTRL", link_en, refused=False)
    await audit.wait_state(doc.state_code("UP"))
    attach = doc.bit("IRQ_STATUS", "ATTACH")
    addr, reg = at["IRQ_STATUS"]
    value = await audit.read(addr, "IRQ_STATUS", reg)
    audit.expect("IRQ_STATUS", "once UP", value & attach, attach)
    await audit.write(addr, "IRQ_STATUS", attach, refused=False, strobes=other_lanes(attach))
    value = await audit.read(addr, "IRQ_STATUS", reg)
    audit.expect("IRQ_STATUS", "ATTACH after writing 1 without its byte strobe", value & attach, attach)
    await audit.write(addr, "IRQ_STATUS", attach, refused=False, strobes=0xF & ~other_lanes(attach))
    value = await audit.read(addr, "IRQ_STATUS", reg)
    audit.expect("IRQ_STATUS", "ATTACH after writing 1", value & attach, 0)
    counters = table_with(list_tables(doc_text()), COUNTER_HEADER)
    address = next(number(row[0]) for row in counters if row[2] == "CNT_ATTACH")
    label = next(label for addr, label, _ in instances if addr == address)
    reg = regs["CNT_*"]
    count = await audit.read(address, label, reg)
    evt = regs["EVT_STATUS"]
    events = await audit.read(at["EVT_STATUS"][0], "EVT_STATUS", evt)
    attach_count = doc.field("EVT_STATUS", "ATTACH")
    if count == 0 or (events & attach_count.mask) >> attach_count.lsb != count & 0xFF:
        audit.errors.append(f"CNT_ATTACH {count}, EVT_STATUS {events:#x} once UP, one attach count expected in both")
    await audit.write(address, label, 0, refused=False, strobes=0b1110)
    audit.expect(label, "after a write without byte 0", await audit.read(address, label, reg), count & 0xFF)
    await audit.write(address, label, 0, refused=False, strobes=0b0001)
    audit.expect(label, "after a write of byte 0", await audit.read(address, label, reg), 0)

    await audit.write(at["LINK_CTRL"][0], "LINK_CTRL", 0, refused=False)
    await audit.wait_state(doc.state_code("DISABLED"))
    dut._log.info("measured: %d register instances, %d fields of %d registers checked by mask",
                  len(instances), len(doc.fields), len(doc.registers))
    await env.finish(memories=False)


def test_regmap_apb():
    """Runs regmap_fields_apb on the two-instance bench."""
    from sim import BuildError, build_and_test, read_filelist

    try:
        sources, includes, defines = read_filelist("rtl/dsl_top.f")
        build_and_test(
            toplevel="tb_dual",
            sources=[str(s) for s in sources] + ["dv/top/tb_dual.sv"],
            defines=defines,
            extra_args=[f"-I{d}" for d in includes] + ["-Wno-fatal"],
            test_module="test_regmap",
            test_dir=HERE,
            testcase="regmap_fields_apb",
        )
    except BuildError as error:
        pytest.fail(f"top-level bench did not build: {error}", pytrace=False)
