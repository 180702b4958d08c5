# ============================================================================
# csr_model.py : register map reference model of dsl_csr
# ============================================================================
"""Register map, access rules and management semantics of the register
chapter of the datasheet, with no timing. csr_env adds the cycle rules."""

from __future__ import annotations

from dataclasses import dataclass

MASK32 = 0xFFFF_FFFF

# Access types of the register chapter
RO, RW, RWC, RC, W1C, RWF, CMD = "RO", "RW", "RWC", "RC", "W1C", "RWF", "CMD"

# Management operations and status values
OP_READ, OP_WRITE, OP_CWRITE, OP_RESET = 0, 1, 2, 3
ST_OK, ST_FAILED, ST_DENIED, ST_BADADDR = 0, 1, 2, 3

NTF_ENTRIES = 4
NTF_STRIDE = 0x20
OB_WINDOWS = 32
OB_STRIDE = 0x20
IB_WINDOWS = 32
IB_STRIDE = 0x10
WIN_SIZE_MIN = 12
WIN_SIZE_MAX = 47
BASE_BITS = 36

# Counters in address order (index, name, event input)
COUNTERS = [
    ("CNT_CRC", "chk_evt_crc"),
    ("CNT_SEQ", "chk_evt_seq"),
    ("CNT_DUP", "chk_evt_dup"),
    ("CNT_REPLAY", "rply_evt_replay"),
    ("CNT_RETRAIN", "rply_evt_retrain"),
    ("CNT_MALFORMED", "unpk_evt_malformed"),
    ("CNT_TRK_STALE", "trk_evt_stale"),
    ("CNT_TIMEOUT", "trk_evt_timeout"),
    ("CNT_DENIED", "exe_evt_denied"),
    ("CNT_NOWIN", "exe_evt_nowin"),
    ("CNT_DSTMIS", "exe_evt_dstmis"),
    ("CNT_EXE_STALE", "exe_evt_stale"),
    ("CNT_MGT_BAD", "mgt_evt_bad"),
    ("CNT_DECERR", "axi_evt_decerr"),
    ("CNT_SLVERR", "axi_evt_slverr"),
    ("CNT_ATTACH", "lnk_attach"),
    ("CNT_DETACH", "lnk_detach"),
    ("CNT_STRAY", "exe_evt_stray"),
    ("CNT_NTF_SENT", "mgt_evt_ntf_sent"),
    ("CNT_NTF_RESENT", "mgt_evt_ntf_resent"),
    ("CNT_NTF_TMO", "mgt_evt_ntf_tmo"),
]
CNT_BASE = 0x0400
CNT_MAX = 0xFFFF

# Event inputs: one per counter, then the flushed-response count (0 to 2 per
# cycle, added to CNT_EXE_STALE) and the abort pulse, which only sets an
# interrupt status bit
FLUSH_INPUT = "pack_evt_rsp_flush"
EVENT_INPUTS = [event for _, event in COUNTERS] + [FLUSH_INPUT, "trk_evt_abort"]
COUNTER_OF_INPUT = {event: index for index, (_, event) in enumerate(COUNTERS)}
COUNTER_OF_INPUT[FLUSH_INPUT] = [name for name, _ in COUNTERS].index("CNT_EXE_STALE")

# Interrupt bits: name -> (bit, event inputs that set it)
IRQ_BITS = {
    "ATTACH": (0, ["lnk_attach"]),
    "DETACH": (1, ["lnk_detach"]),
    "RETRAIN": (2, ["rply_evt_retrain"]),
    "FW_DONE": (3, []),
    "TIMEOUT": (4, ["trk_evt_timeout"]),
    "DENIED": (5, ["exe_evt_denied"]),
    "NOWIN": (6, ["exe_evt_nowin"]),
    "DSTMIS": (7, ["exe_evt_dstmis"]),
    "MALFORMED": (8, ["unpk_evt_malformed"]),
    "MGT_BAD": (9, ["mgt_evt_bad"]),
    "AXI_ERR": (10, ["axi_evt_decerr", "axi_evt_slverr"]),
    "CRC": (11, ["chk_evt_crc"]),
    "NTF_TMO": (12, ["mgt_evt_ntf_tmo"]),
    "ABORT": (13, ["trk_evt_abort"]),
    "STALE": (14, ["trk_evt_stale", "exe_evt_stale", FLUSH_INPUT]),
}
IRQ_MASK = 0x7FFF

FW_BUSY, FW_DONE = 0x1, 0x2
FW_START, FW_WRITE = 0x1, 0x2


@dataclass(frozen=True)
class Reg:
    addr: int
    name: str
    access: str
    reset: int
    # Bits that hold state and read back (zero for RO and RC)
    stored: int


def _build_map() -> dict[int, Reg]:
    regs = [
        Reg(0x0000, "DEV_VENDOR", RO, 0x0003_0D51, 0),
        Reg(0x0004, "DEV_VERSION", RO, 0x0001_0100, 0),
        Reg(0x0008, "DEV_ID", RW, 0xFFFF_FFFF, MASK32),
        Reg(0x000C, "PORT_OWNER", RWC, 0, MASK32),
        Reg(0x0010, "EVT_STATUS", RO, 0, 0),
        Reg(0x0014, "LINK_CTRL", RW, 1, 0x1),
        Reg(0x0018, "LINK_STATUS", RO, 0, 0),
        Reg(0x0200, "TMO_TICK", RW, 0x4000, 0xFF_FFFF),
        Reg(0x0204, "ABORT_BOUND", RW, 0x1_0000, 0xFF_FFFF),
        Reg(0x0208, "QUARANTINE", RW, 0x1000, 0xFFFF),
        Reg(0x020C, "REPLAY_TMO", RW, 0x400, 0xFFFF),
        Reg(0x0210, "RETRAIN_LIMIT", RW, 0x8, 0xF),
        Reg(0x0214, "RETRAIN_TMO", RW, 480000, 0xFF_FFFF),
        Reg(0x0218, "ACK_COAL", RW, 0x4020, 0xFFFF),
        Reg(0x021C, "PARAM_INTERVAL", RW, 0x100, 0xFFF),
        Reg(0x0300, "IRQ_STATUS", W1C, 0, 0),
        Reg(0x0304, "IRQ_ENABLE", RW, 0, IRQ_MASK),
        Reg(0x0380, "FW_ROW", RWF, 0, 0x3FF),
        Reg(0x0384, "FW_DATA_LO", RWF, 0, MASK32),
        Reg(0x0388, "FW_DATA_HI", RWF, 0, MASK32),
        Reg(0x038C, "FW_CMD", CMD, 0, FW_WRITE),
        Reg(0x0390, "FW_STATUS", RO, 0, 0),
    ]
    for n in range(NTF_ENTRIES):
        base = 0x0100 + NTF_STRIDE * n
        regs.append(Reg(base + 0x00, f"NTF_REG{n}", RWC, 0, MASK32))
        for k in range(4):
            regs.append(Reg(base + 0x04 + 4 * k, f"NTF_ROUTE{k}_{n}", RW, 0, MASK32))
        regs.append(Reg(base + 0x14, f"NTF_TIMING{n}", RW, 0x0400_0040, MASK32))
    for i, (name, _) in enumerate(COUNTERS):
        regs.append(Reg(CNT_BASE + 4 * i, name, RC, 0, 0))
    for w in range(OB_WINDOWS):
        base = 0x0800 + OB_STRIDE * w
        regs.append(Reg(base + 0x00, f"OBW_CTRL{w}", RW, 0x0C00, 0x03FF_3F01))
        regs.append(Reg(base + 0x04, f"OBW_LBASE_LO{w}", RW, 0, 0xFFFF_F000))
        regs.append(Reg(base + 0x08, f"OBW_LBASE_HI{w}", RW, 0, 0xFFFF))
        regs.append(Reg(base + 0x0C, f"OBW_RBASE_LO{w}", RW, 0, 0xFFFF_F000))
        regs.append(Reg(base + 0x10, f"OBW_RBASE_HI{w}", RW, 0, 0xFFFF))
    for w in range(IB_WINDOWS):
        base = 0x0C00 + IB_STRIDE * w
        regs.append(Reg(base + 0x00, f"IBW_CTRL{w}", RW, 0x0C00, 0x3F01))
        regs.append(Reg(base + 0x04, f"IBW_BASE_LO{w}", RW, 0, 0xFFFF_F000))
        regs.append(Reg(base + 0x08, f"IBW_BASE_HI{w}", RW, 0, 0xFFFF))
    return {reg.addr: reg for reg in regs}


REGS = _build_map()
BY_NAME = {reg.name: reg for reg in REGS.values()}


def strobe_mask(strobe: int) -> int:
    return sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)


def stored_value(reg: Reg, value: int) -> int:
    """What a register holds after a write of value: its stored bits, and a
    window SIZE limited to the range in effect."""
    value &= reg.stored
    if reg.name.startswith(("OBW_CTRL", "IBW_CTRL")):
        size = min(max(value >> 8 & 0x3F, WIN_SIZE_MIN), WIN_SIZE_MAX)
        value = (value & ~(0x3F << 8)) | (size << 8)
    return value


def window_mask(size: int) -> int:
    """Compare mask of a window from its SIZE field."""
    limited = min(max(size, WIN_SIZE_MIN), WIN_SIZE_MAX)
    return sum(1 << b for b in range(BASE_BITS) if 12 + b >= limited)


class CsrModel:
    """State of every register and the effect of one access."""

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.values = {addr: reg.reset for addr, reg in REGS.items() if reg.stored}
        self.counters = [0] * len(COUNTERS)
        self.irq_status = 0
        self.fw_busy = False
        self.fw_done = False
        self.attach = 0
        self.detach = 0

    # ------------------------------------------------------------------------
    # Reads
    # ------------------------------------------------------------------------
    @staticmethod
    def mapped(addr: int) -> bool:
        return addr in REGS

    def read(self, addr: int, lnk_state: int) -> int:
        reg = REGS.get(addr)
        if reg is None:
            return 0
        if reg.access == RC:
            return self.counters[(addr - CNT_BASE) // 4]
        if reg.name == "DEV_VENDOR" or reg.name == "DEV_VERSION":
            return reg.reset
        if reg.name == "EVT_STATUS":
            return self.attach | self.detach << 8 | lnk_state << 16
        if reg.name == "LINK_STATUS":
            return lnk_state
        if reg.name == "IRQ_STATUS":
            return self.irq_status
        if reg.name == "FW_STATUS":
            return (FW_BUSY if self.fw_busy else 0) | (FW_DONE if self.fw_done else 0)
        return self.values[addr]

    # ------------------------------------------------------------------------
    # Writes
    # ------------------------------------------------------------------------
    def apb_error(self, addr: int, write: bool, busy: bool) -> bool:
        reg = REGS.get(addr)
        if reg is None:
            return True
        if write and reg.access == RO:
            return True
        return write and reg.access in (RWF, CMD) and busy

    def write(self, addr: int, data: int, mask: int) -> bool:
        """Apply an accepted write. Returns True when it starts a firewall
        access."""
        reg = REGS[addr]
        if reg.access == RC:
            index = (addr - CNT_BASE) // 4
            self.counters[index] &= ~mask & MASK32
            return False
        if reg.access == W1C:
            self.irq_status &= ~(data & mask) & IRQ_MASK
            return False
        old = self.values[addr]
        self.values[addr] = stored_value(reg, (old & ~mask) | (data & mask))
        if reg.access == CMD and (data & mask & FW_START):
            self.fw_busy = True
            self.fw_done = False
            return True
        return False

    def mgt_decide(self, op: int, addr: int, cur: int, mgr: int, busy: bool):
        """Status, write flag and write value of a management operation that
        read cur and commits while the firewall busy flag is busy."""
        reg = REGS.get(addr)
        if op == OP_READ:
            return (ST_OK if reg else ST_BADADDR), False, 0
        if op not in (OP_WRITE, OP_CWRITE, OP_RESET):
            return ST_FAILED, False, 0
        if reg is None or reg.access == RO:
            return ST_BADADDR, False, 0
        claim = reg.access == RWC
        fw = reg.access in (RWF, CMD)
        if op == OP_WRITE:
            if claim:
                return ST_DENIED, False, 0
            if fw and busy:
                return ST_FAILED, False, 0
            return ST_OK, True, None
        if op == OP_CWRITE:
            if fw and busy:
                return ST_FAILED, False, 0
            reset_value = 0 if reg.access in (RC, W1C, CMD) else reg.reset
            if cur != reset_value:
                return ST_FAILED, False, 0
            return ST_OK, True, None
        if claim and mgr != cur:
            return ST_DENIED, False, 0
        if fw and busy:
            return ST_FAILED, False, 0
        if reg.access == W1C:
            return ST_OK, True, MASK32
        return ST_OK, True, reg.reset

    # ------------------------------------------------------------------------
    # Events and the firewall
    # ------------------------------------------------------------------------
    def count(self, index: int, amount: int = 1) -> None:
        self.counters[index] = min(self.counters[index] + amount, CNT_MAX)

    def fw_finish(self, rdata: int) -> None:
        if not self.values[BY_NAME["FW_CMD"].addr] & FW_WRITE:
            self.values[BY_NAME["FW_DATA_LO"].addr] = rdata & MASK32
            self.values[BY_NAME["FW_DATA_HI"].addr] = rdata >> 32 & MASK32
        self.fw_busy = False
        self.fw_done = True
        self.irq_status |= 1 << IRQ_BITS["FW_DONE"][0]

    def fw_request(self):
        """(we, row, wdata) presented while busy."""
        cmd = self.values[BY_NAME["FW_CMD"].addr]
        row = self.values[BY_NAME["FW_ROW"].addr]
        data = self.values[BY_NAME["FW_DATA_LO"].addr] | (
            self.values[BY_NAME["FW_DATA_HI"].addr] << 32
        )
        return bool(cmd & FW_WRITE), row, data

    # ------------------------------------------------------------------------
    # Configuration outputs
    # ------------------------------------------------------------------------
    def cfg(self) -> dict[str, int]:
        value = lambda name: self.values[BY_NAME[name].addr]  # noqa: E731
        dev_id = value("DEV_ID")
        cfg = {
            "cfg_node_id": dev_id & 0x3FF,
            "cfg_id_set": int(dev_id != 0xFFFF_FFFF),
            "cfg_link_en": value("LINK_CTRL") & 1,
            "cfg_tmo_tick": value("TMO_TICK"),
            "cfg_abort_bound": value("ABORT_BOUND"),
            "cfg_quarantine": value("QUARANTINE"),
            "cfg_replay_tmo": value("REPLAY_TMO"),
            "cfg_retrain_limit": value("RETRAIN_LIMIT"),
            "cfg_retrain_tmo": value("RETRAIN_TMO"),
            "cfg_ack_count": value("ACK_COAL") & 0xFF,
            "cfg_ack_timer": value("ACK_COAL") >> 8 & 0xFF,
            "cfg_param_interval": value("PARAM_INTERVAL"),
        }
        ob = {"cfg_obw_en": 0, "cfg_obw_base": 0, "cfg_obw_mask": 0, "cfg_obw_dst": 0,
              "cfg_obw_rbase": 0}
        for w in range(OB_WINDOWS):
            ctrl = value(f"OBW_CTRL{w}")
            base = value(f"OBW_LBASE_LO{w}") >> 12 | value(f"OBW_LBASE_HI{w}") << 20
            rbase = value(f"OBW_RBASE_LO{w}") >> 12 | value(f"OBW_RBASE_HI{w}") << 20
            ob["cfg_obw_en"] |= (ctrl & 1) << w
            ob["cfg_obw_base"] |= base << (36 * w)
            ob["cfg_obw_mask"] |= window_mask(ctrl >> 8 & 0x3F) << (36 * w)
            ob["cfg_obw_dst"] |= (ctrl >> 16 & 0x3FF) << (10 * w)
            ob["cfg_obw_rbase"] |= rbase << (36 * w)
        ib = {"cfg_ibw_en": 0, "cfg_ibw_base": 0, "cfg_ibw_mask": 0}
        for w in range(IB_WINDOWS):
            ctrl = value(f"IBW_CTRL{w}")
            base = value(f"IBW_BASE_LO{w}") >> 12 | value(f"IBW_BASE_HI{w}") << 20
            ib["cfg_ibw_en"] |= (ctrl & 1) << w
            ib["cfg_ibw_base"] |= base << (36 * w)
            ib["cfg_ibw_mask"] |= window_mask(ctrl >> 8 & 0x3F) << (36 * w)
        cfg.update(ob)
        cfg.update(ib)
        ntf = {"cfg_ntf_registrant": 0, "cfg_ntf_route": 0, "cfg_ntf_interval": 0,
               "cfg_ntf_timeout": 0}
        for n in range(NTF_ENTRIES):
            route = sum(value(f"NTF_ROUTE{k}_{n}") << (32 * k) for k in range(4))
            timing = value(f"NTF_TIMING{n}")
            ntf["cfg_ntf_registrant"] |= value(f"NTF_REG{n}") << (32 * n)
            ntf["cfg_ntf_route"] |= route << (128 * n)
            ntf["cfg_ntf_interval"] |= (timing & 0xFFFF) << (16 * n)
            ntf["cfg_ntf_timeout"] |= (timing >> 16) << (16 * n)
        cfg.update(ntf)
        return cfg
