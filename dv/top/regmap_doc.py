# ============================================================================
# regmap_doc.py : register chapter tables and register constant files
# ============================================================================
from __future__ import annotations

import re
from dataclasses import dataclass
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
REGISTERS_DOC = REPO_ROOT / "doc" / "registers.rst"
INCLUDE = REPO_ROOT / "rtl" / "include" / "dsl_regs.vh"
C_HEADER = REPO_ROOT / "sw" / "dsl_regs.h"


class DocError(Exception):
    """A table or constant file that cannot be read as expected."""


# ----------------------------------------------------------------------------
# Document tables
# ----------------------------------------------------------------------------
def list_tables(text: str) -> list:
    """Every list-table of an RST text as a list of rows of cell strings,
    the header row first. Continuation lines join their cell."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if not lines[index].strip().startswith(".. list-table::"):
            index += 1
            continue
        index += 1
        rows = []
        cell = None
        while index < len(lines):
            line = lines[index]
            if line.strip() and not line.startswith(" "):
                break
            stripped = line.strip()
            if stripped.startswith("* - "):
                rows.append([stripped[4:].strip()])
                cell = rows[-1]
            elif stripped.startswith("- ") and cell is not None:
                cell.append(stripped[2:].strip())
            elif stripped and cell is not None and not stripped.startswith(":"):
                cell[-1] = f"{cell[-1]} {stripped}"
            index += 1
        tables.append(rows)
    return tables


def table_with(tables: list, header: tuple) -> list:
    found = [rows for rows in tables if rows and tuple(rows[0]) == header]
    if len(found) != 1:
        raise DocError(f"{len(found)} tables with the header {header}, expected one")
    for row in found[0]:
        if len(row) != len(header):
            raise DocError(f"row {row} of the table {header} has {len(row)} cells")
    return found[0][1:]


def number(text: str) -> int:
    text = text.replace("_", "").replace(",", "").strip()
    if not re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text):
        raise DocError(f"{text!r} is not a number")
    return int(text, 0)


def bit_range(text: str):
    """(lsb, width) of a [msb:lsb] or [bit] cell."""
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text.strip())
    if match is None:
        raise DocError(f"{text!r} is not a bit range")
    msb = int(match.group(1))
    lsb = int(match.group(2)) if match.group(2) is not None else msb
    return lsb, msb - lsb + 1


@dataclass
class DocRegister:
    name: str  # as in the table, with (n) or (w) removed
    base: int
    stride: int  # 0 for a single register
    index: str  # "", "n", "w" or "i"
    access: str
    reset: int


ADDRESS = re.compile(r"(0x[0-9A-Fa-f]+)(?:\s*\+\s*(0x[0-9A-Fa-f]+|\d+)\s*·\s*([nwi]))?")


def doc_registers(text: str) -> list:
    rows = table_with(list_tables(text), ("Address", "Name", "Access", "Reset", "Description"))
    registers = []
    for address, name, access, reset, _ in rows:
        match = ADDRESS.fullmatch(address.strip())
        if match is None:
            raise DocError(f"address {address!r} of {name}")
        stride = int(match.group(2), 0) if match.group(2) else 0
        registers.append(DocRegister(
            name=re.sub(r"\([nwi]\)$", "", name.strip()),
            base=int(match.group(1), 16),
            stride=stride,
            index=match.group(3) or "",
            access=access.strip(),
            reset=number(reset),
        ))
    return registers


def doc_text() -> str:
    if not REGISTERS_DOC.is_file():
        raise DocError(f"{REGISTERS_DOC.name} is missing")
    return REGISTERS_DOC.read_text()


# ----------------------------------------------------------------------------
# Constant files
# ----------------------------------------------------------------------------
def include_constants() -> dict:
    """Every localparam of dsl_regs.vh. A value that is not a plain or sized
    number is an error, so no name escapes the comparison."""
    if not INCLUDE.is_file():
        raise DocError(f"{INCLUDE.name} is missing")
    text = re.sub(r"//[^\n]*", "", INCLUDE.read_text())
    pattern = re.compile(r"localparam\s+(?:integer|\[[^\]]+\])\s+(\w+)\s*=\s*([^;]+);")
    values = {}
    for statement in re.findall(r"\blocalparam\b[^;]*;", text):
        match = pattern.fullmatch(statement.strip())
        if match is None:
            raise DocError(f"{INCLUDE.name}: cannot parse {statement!r}")
        name, value = match.group(1), match.group(2).strip().replace("_", "")
        sized = re.fullmatch(r"\d+'([hdb])([0-9A-Fa-f]+)", value)
        if sized:
            values[name] = int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
        elif re.fullmatch(r"\d+", value):
            values[name] = int(value)
        else:
            raise DocError(f"{INCLUDE.name}: {name} = {value} is not a number")
    return values


def header_constants() -> dict:
    """Every value macro of dsl_regs.h, without the DSL_ prefix."""
    if not C_HEADER.is_file():
        raise DocError(f"{C_HEADER.name} is missing")
    text = re.sub(r"/\*.*?\*/", "", C_HEADER.read_text(), flags=re.DOTALL)
    values = {}
    for line in text.splitlines():
        line = line.strip()
        match = re.fullmatch(r"#define\s+DSL_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?", line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


# ----------------------------------------------------------------------------
# Fields of every register
# ----------------------------------------------------------------------------
FIELD_HEADER = ("Register", "Bits", "Field", "Description")
TIMING_HEADER = ("Register", "Bits", "Output", "Reset")
IRQ_HEADER = ("Bit", "Name", "Set by")
ROUTE_BYTES = "8 bits each"


@dataclass
class DocField:
    register: str  # name of the register table
    name: str
    lsb: int
    width: int
    description: str

    @property
    def mask(self) -> int:
        return ((1 << self.width) - 1) << self.lsb


def register_cell(cell: str, names: list) -> list:
    """Register table names that the register cell of a field row covers:
    one name, names separated by commas, NAME0..3, or *SUFFIX."""
    cell = cell.strip()
    wildcard = re.fullmatch(r"\\?\*(\w+)", cell)
    span = re.fullmatch(r"(\w*?)(\d+)\.\.(\d+)", cell)
    if wildcard:
        found = [name for name in names if name.endswith(wildcard.group(1))]
    elif span:
        found = [f"{span.group(1)}{k}" for k in range(int(span.group(2)), int(span.group(3)) + 1)]
    else:
        found = [part.strip() for part in cell.split(",")]
    missing = [name for name in found if name not in names]
    if not found or missing:
        raise DocError(f"field row of {cell!r} names registers missing from the register table: {missing}")
    return found


def doc_fields(text: str) -> list:
    """Every field of the register chapter, one entry per register of the
    register table that holds it: the field tables, the timing table, the
    interrupt bits of IRQ_STATUS and IRQ_ENABLE and the counter width."""
    names = [reg.name for reg in doc_registers(text)]
    tables = list_tables(text)
    fields = []
    field_tables = [rows for rows in tables if rows and tuple(rows[0]) == FIELD_HEADER]
    if not field_tables:
        raise DocError("no field table")
    for rows in field_tables:
        for register, bits, field, description in rows[1:]:
            for name in register_cell(register, names):
                if bits.strip() == ROUTE_BYTES:
                    fields += [DocField(name, f"{field} {k}", 8 * k, 8, description) for k in range(4)]
                else:
                    lsb, width = bit_range(bits)
                    fields.append(DocField(name, field, lsb, width, description))
    for register, bits, output, reset in table_with(tables, TIMING_HEADER):
        lsb, width = bit_range(bits)
        fields += [DocField(name, output, lsb, width, f"reset {reset}") for name in register_cell(register, names)]
    if "IRQ_STATUS and IRQ_ENABLE share the bit layout" not in " ".join(text.split()):
        raise DocError("the interrupt table does not name its registers")
    for bit, field, set_by in table_with(tables, IRQ_HEADER):
        fields += [DocField(name, field, number(bit), 1, set_by) for name in ("IRQ_STATUS", "IRQ_ENABLE")]
    width = re.search(r"Each counter is (\d+) bits wide", text)
    if width is None:
        raise DocError("the counter width is not stated")
    fields.append(DocField("CNT_*", "COUNT", 0, int(width.group(1)), "event count"))
    for field in fields:
        if field.lsb + field.width > 32:
            raise DocError(f"{field.register}.{field.name} reaches past bit 31")
    return fields


def read_back_range(field: DocField):
    """(low, high) when the field reads back limited to a range, else None."""
    if "reads back limited to that range" not in " ".join(field.description.split()):
        return None
    match = re.search(r"(\d+) to (\d+)", field.description)
    if match is None:
        raise DocError(f"{field.register}.{field.name} gives no range")
    return int(match.group(1)), int(match.group(2))


def reads_as_zero(field: DocField) -> bool:
    return "Reads as 0" in field.description
