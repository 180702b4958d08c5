# ============================================================================
# defs.py : encodings mirrored from the RTL include files
# ============================================================================
"""Localparams of rtl/include/dsl_defs.vh and dsl_regs.vh, parsed at import.

Every name becomes a module attribute, so the model and the RTL share one
source of widths, opcodes, field positions and register addresses.
"""

from __future__ import annotations

import re
from pathlib import Path

INCLUDE_DIR = Path(__file__).resolve().parents[2] / "rtl" / "include"
INCLUDE_FILES = ("dsl_defs.vh", "dsl_regs.vh")

_LOCALPARAM = re.compile(
    r"^\s*localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", re.MULTILINE
)
_SIZED = re.compile(r"(\d*)\s*'\s*([sS]?)([hHdDbBoO])\s*([0-9a-fA-F_xXzZ]+)")
_BASES = {"h": 16, "d": 10, "b": 2, "o": 8}


class DefsError(Exception):
    """An include file is missing or holds an expression the parser cannot read."""


def _to_python(expr: str) -> str:
    def sized(match):
        base = _BASES[match.group(3).lower()]
        digits = match.group(4).replace("_", "")
        if re.search(r"[xXzZ]", digits):
            raise DefsError(f"unknown bits in {match.group(0)}")
        return str(int(digits, base))

    text = _SIZED.sub(sized, expr)
    text = re.sub(r"(?<=\d)_(?=\d)", "", text)
    return text


def parse_include(path: Path, namespace: dict) -> dict:
    """Evaluate every localparam of one include file into `namespace`."""
    if not path.is_file():
        raise DefsError(f"include file {path} is missing")
    text = re.sub(r"//[^\n]*", "", path.read_text())
    found = {}
    for name, expr in _LOCALPARAM.findall(text):
        try:
            value = int(eval(_to_python(expr), {"__builtins__": {}}, namespace))
        except Exception as error:  # noqa: BLE001
            raise DefsError(f"{path.name}: cannot evaluate {name} = {expr}: {error}") from None
        namespace[name] = value
        found[name] = value
    return found


PARAMS: dict[str, int] = {}
for _file in INCLUDE_FILES:
    parse_include(INCLUDE_DIR / _file, PARAMS)
globals().update(PARAMS)

# ----------------------------------------------------------------------------
# Names the model relies on
# ----------------------------------------------------------------------------
_REQUIRED = (
    "FLIT_BYTES BODY_QUANTA SEQ_MOD RPLY_DEPTH FH_KIND FH_SEQ_LSB FH_ACK_LSB FH_NAK "
    "FH_CVC_LSB FH_CCNT_LSB OPC_RD OPC_WR OPC_WRP OPC_ATM OPC_RD_RSP OPC_WR_RSP "
    "OPC_ATM_RSP OPC_MGT_REQ OPC_MGT_RSP OPC_MGT_NTF OPC_MGT_NTF_ACK CTRL_MAGIC "
    "CTRL_IDLE CTRL_PARAM CTRL_RESUME LOSS_LIMIT KEEPALIVE_IDLE RESET_QUIET "
    "REQ_SLOTS RSP_SLOTS MGT_SLOTS REG_DEV_ID REG_PORT_OWNER REG_LINK_CTRL "
    "REG_OBW_CTRL REG_IBW_CTRL REG_FW_CMD RST_DEV_ID"
).split()
_missing = [name for name in _REQUIRED if name not in PARAMS]
if _missing:
    raise DefsError(f"include files lack {', '.join(_missing)}")

# ----------------------------------------------------------------------------
# Derived values and helpers
# ----------------------------------------------------------------------------
VC_NAMES = {VC_REQ: "REQ", VC_RSP: "RSP", VC_MGT: "MGT"}  # noqa: F821
VCS = (VC_REQ, VC_RSP, VC_MGT)  # noqa: F821
HDR_QUANTA = {VC_REQ: REQ_HDR_QUANTA, VC_RSP: 1, VC_MGT: MGT_MSG_QUANTA - 1}  # noqa: F821
RX_SLOTS = {VC_REQ: REQ_SLOTS, VC_RSP: RSP_SLOTS, VC_MGT: MGT_SLOTS}  # noqa: F821

LST_NAMES = {
    LST_DISABLED: "DISABLED",  # noqa: F821
    LST_WAIT_PCS: "WAIT_PCS",  # noqa: F821
    LST_PARAM: "PARAM",  # noqa: F821
    LST_UP: "UP",  # noqa: F821
    LST_RETRAIN: "RETRAIN",  # noqa: F821
}

OPCODES = {
    value: name[len("OPC_") :]
    for name, value in PARAMS.items()
    if name.startswith("OPC_") and name != "OPC_PAD"
}


def opcode_vc(opcode: int) -> int:
    return (opcode >> 4) & 3


def field(value: int, lsb: int, width: int) -> int:
    return (value >> lsb) & ((1 << width) - 1)


def put(value: int, lsb: int, width: int) -> int:
    if value < 0 or value >> width:
        raise ValueError(f"{value:#x} does not fit in {width} bits")
    return value << lsb


def obw_reg(offset: int, window: int) -> int:
    return offset + window * REG_OBW_STRIDE  # noqa: F821


def ibw_reg(offset: int, window: int) -> int:
    return offset + window * REG_IBW_STRIDE  # noqa: F821


def ntf_reg(offset: int, entry: int) -> int:
    return offset + entry * REG_NTF_STRIDE  # noqa: F821


def counter_reg(index: int) -> int:
    return REG_CNT_CRC + 4 * index  # noqa: F821


def seq_add(seq: int, delta: int) -> int:
    return (seq + delta) % SEQ_MOD  # noqa: F821


def seq_diff(a: int, b: int) -> int:
    """Distance from b forward to a, modulo the sequence space."""
    return (a - b) % SEQ_MOD  # noqa: F821
