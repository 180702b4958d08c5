# ============================================================================
# test_regmap.py : register chapter against dsl_regs.vh and dsl_regs.h
# ============================================================================
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from regmap_doc import (  # noqa: E402
    bit_range,
    doc_registers,
    doc_text,
    header_constants,
    include_constants,
    list_tables,
    number,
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
