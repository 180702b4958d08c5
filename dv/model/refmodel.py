# ============================================================================
# refmodel.py : transaction-level model of controllers and a switch
# ============================================================================
"""Predicts AXI responses and memory effects of controllers joined through a
switch, from their register contents, link state and the AXI requests.

The model applies every effect when the request is predicted. Tests keep
racing accesses apart, except where the specification fixes their order.
"""

from __future__ import annotations

from dataclasses import dataclass, field
from typing import Optional

from . import defs as D
from .memory import SparseMemory, atomic_kind, atomic_returns_data, perform_atomic

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
BUS_BYTES = D.AXI_DATA_W // 8


def worst(*statuses) -> int:
    """DECERR over SLVERR over OKAY."""
    return max(statuses) if statuses else OKAY


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
RO, RW, CLAIM, RC, W1C, RWF, CMD = "RO", "RW", "RWC", "RC", "W1C", "RWF", "CMD"
VOLATILE = ("EVT_STATUS", "LINK_STATUS", "IRQ_STATUS", "FW_STATUS", "CNT")


@dataclass
class Register:
    name: str
    kind: str
    reset: int
    value: int = 0

    def __post_init__(self):
        self.value = self.reset

    @property
    def volatile(self) -> bool:
        return self.name.startswith(VOLATILE)


def register_map() -> dict:
    regs = {}

    def add(addr, name, kind, reset=0):
        regs[addr] = Register(name, kind, reset)

    add(D.REG_DEV_VENDOR, "DEV_VENDOR", RO, (D.DEV_CLASS_VAL << 16) | D.DEV_VENDOR_ID_VAL)
    add(D.REG_DEV_VERSION, "DEV_VERSION", RO, (D.DEV_PORTS_VAL << 16) | D.DEV_VERSION_VAL)
    add(D.REG_DEV_ID, "DEV_ID", RW, D.RST_DEV_ID)
    add(D.REG_PORT_OWNER, "PORT_OWNER", CLAIM, D.RST_PORT_OWNER)
    add(D.REG_EVT_STATUS, "EVT_STATUS", RO)
    add(D.REG_LINK_CTRL, "LINK_CTRL", RW, D.RST_LINK_CTRL)
    add(D.REG_LINK_STATUS, "LINK_STATUS", RO)
    for n in range(D.NTF_ENTRIES):
        add(D.ntf_reg(D.REG_NTF_REG, n), f"NTF_REG{n}", CLAIM, D.RST_NTF_REG)
        for k, offset in enumerate(
            (D.REG_NTF_ROUTE0, D.REG_NTF_ROUTE1, D.REG_NTF_ROUTE2, D.REG_NTF_ROUTE3)
        ):
            add(D.ntf_reg(offset, n), f"NTF_ROUTE{k}_{n}", RW, D.RST_NTF_ROUTE)
        add(D.ntf_reg(D.REG_NTF_TIMING, n), f"NTF_TIMING{n}", RW, D.RST_NTF_TIMING)
    for name in (
        "TMO_TICK ABORT_BOUND QUARANTINE REPLAY_TMO RETRAIN_LIMIT RETRAIN_TMO ACK_COAL "
        "PARAM_INTERVAL IRQ_ENABLE"
    ).split():
        add(D.PARAMS["REG_" + name], name, RW, D.PARAMS["RST_" + name])
    add(D.REG_IRQ_STATUS, "IRQ_STATUS", W1C)
    add(D.REG_FW_ROW, "FW_ROW", RWF)
    add(D.REG_FW_DATA_LO, "FW_DATA_LO", RWF)
    add(D.REG_FW_DATA_HI, "FW_DATA_HI", RWF)
    add(D.REG_FW_CMD, "FW_CMD", CMD)
    add(D.REG_FW_STATUS, "FW_STATUS", RO)
    for i in range(D.CNT_NUM):
        add(D.counter_reg(i), f"CNT{i}", RC)
    for w in range(D.NUM_OB_WIN):
        add(D.obw_reg(D.REG_OBW_CTRL, w), f"OBW_CTRL{w}", RW, D.RST_WIN_CTRL)
        for offset, name in (
            (D.REG_OBW_LBASE_LO, "OBW_LBASE_LO"),
            (D.REG_OBW_LBASE_HI, "OBW_LBASE_HI"),
            (D.REG_OBW_RBASE_LO, "OBW_RBASE_LO"),
            (D.REG_OBW_RBASE_HI, "OBW_RBASE_HI"),
        ):
            add(D.obw_reg(offset, w), f"{name}{w}", RW, D.RST_WIN_BASE)
    for w in range(D.NUM_IB_WIN):
        add(D.ibw_reg(D.REG_IBW_CTRL, w), f"IBW_CTRL{w}", RW, D.RST_WIN_CTRL)
        add(D.ibw_reg(D.REG_IBW_BASE_LO, w), f"IBW_BASE_LO{w}", RW, D.RST_WIN_BASE)
        add(D.ibw_reg(D.REG_IBW_BASE_HI, w), f"IBW_BASE_HI{w}", RW, D.RST_WIN_BASE)
    return regs


# Writable bits of registers whose unused bits read as zero
FIELD_MASKS = {
    "LINK_CTRL": 1,
    "TMO_TICK": (1 << D.TMO_TICK_W) - 1,
    "ABORT_BOUND": (1 << D.ABORT_BOUND_W) - 1,
    "QUARANTINE": (1 << D.QUARANTINE_W) - 1,
    "REPLAY_TMO": (1 << D.REPLAY_TMO_W) - 1,
    "RETRAIN_LIMIT": (1 << D.RETRAIN_LIMIT_W) - 1,
    "RETRAIN_TMO": (1 << D.RETRAIN_TMO_W) - 1,
    "ACK_COAL": 0xFFFF,
    "PARAM_INTERVAL": (1 << D.PARAM_INTERVAL_W) - 1,
    "IRQ_ENABLE": (1 << D.IRQ_W) - 1,
    "FW_ROW": (1 << D.FW_ROW_IDX_W) - 1,
    "OBW_CTRL": 1 | (0x3F << 8) | (0x3FF << 16),
    "IBW_CTRL": 1 | (0x3F << 8),
    "OBW_LBASE_LO": 0xFFFFF000,
    "OBW_RBASE_LO": 0xFFFFF000,
    "IBW_BASE_LO": 0xFFFFF000,
    "OBW_LBASE_HI": 0xFFFF,
    "OBW_RBASE_HI": 0xFFFF,
    "IBW_BASE_HI": 0xFFFF,
}


def field_mask(name: str) -> int:
    stem = name.rstrip("0123456789_")
    for key, mask in FIELD_MASKS.items():
        if name == key or stem == key:
            return mask
    return 0xFFFFFFFF


class CsrModel:
    """Register space of one controller as APB and management see it."""

    def __init__(self):
        self.regs = register_map()
        self.firewall = {}

    def reset(self):
        for reg in self.regs.values():
            reg.value = reg.reset
        self.firewall = {}

    def value(self, addr: int) -> int:
        return self.regs[addr].value

    def _store(self, reg: Register, value: int):
        reg.value = value & field_mask(reg.name)
        if reg.name.startswith(("OBW_CTRL", "IBW_CTRL")):
            # SIZE holds the size in effect, limited to 12 to 47
            size = (reg.value >> D.WIN_CTRL_SIZE_LSB) & 0x3F
            size = min(max(size, D.WIN_SIZE_MIN), D.WIN_SIZE_MAX)
            reg.value = (reg.value & ~(0x3F << D.WIN_CTRL_SIZE_LSB)) | (size << D.WIN_CTRL_SIZE_LSB)
        if reg.name == "FW_CMD":
            self._fw_cmd(value)
            reg.value = 0

    def _fw_cmd(self, value: int):
        if not value & (1 << D.FW_CMD_START):
            return
        row = self.value(D.REG_FW_ROW)
        if value & (1 << D.FW_CMD_WRITE):
            self.firewall[row] = self.value(D.REG_FW_DATA_LO) | (self.value(D.REG_FW_DATA_HI) << 32)
        else:
            data = self.firewall.get(row, 0)
            self.regs[D.REG_FW_DATA_LO].value = data & 0xFFFFFFFF
            self.regs[D.REG_FW_DATA_HI].value = data >> 32

    def apb_write(self, addr: int, value: int, strobes: int = 0xF) -> bool:
        """Returns the expected PSLVERR (firewall never busy in the model)."""
        reg = self.regs.get(addr)
        if reg is None or reg.kind == RO:
            return True
        lanes = sum(0xFF << (8 * i) for i in range(4) if strobes >> i & 1)
        if reg.kind == RC:
            reg.value &= ~lanes
        elif reg.kind == W1C:
            reg.value &= ~(value & lanes)
        else:
            self._store(reg, (reg.value & ~lanes) | (value & lanes))
        return False

    def apb_read(self, addr: int):
        """(expected PSLVERR, expected value or None when it changes by itself)."""
        reg = self.regs.get(addr)
        if reg is None:
            return True, 0
        return False, None if reg.volatile else reg.value

    def mgt(self, op: int, addr: int, wdata: int, manager: int):
        """(status, value after, or None for a volatile register)."""
        reg = self.regs.get(addr)
        if op > D.MGT_OP_RESET:
            if reg is None:
                return D.MGT_ST_FAILED, 0
            return D.MGT_ST_FAILED, None if reg.volatile else reg.value
        if reg is None:
            return D.MGT_ST_BADADDR, 0
        after = lambda: None if reg.volatile else reg.value  # noqa: E731
        if op == D.MGT_OP_READ:
            return D.MGT_ST_OK, after()
        if reg.kind == RO:
            return D.MGT_ST_BADADDR, after()
        if reg.kind == CLAIM:
            if op == D.MGT_OP_WRITE:
                return D.MGT_ST_DENIED, after()
            if op == D.MGT_OP_RESET:
                if manager == reg.value:
                    reg.value = reg.reset
                    return D.MGT_ST_OK, after()
                return D.MGT_ST_DENIED, after()
        if op == D.MGT_OP_WRITE:
            self.apb_write(addr, wdata)
            return D.MGT_ST_OK, after()
        if op == D.MGT_OP_CWRITE:
            if reg.value == reg.reset:
                self.apb_write(addr, wdata)
                return D.MGT_ST_OK, after()
            return D.MGT_ST_FAILED, after()
        if reg.kind in (RC, W1C):
            reg.value = 0
        elif reg.kind != CMD:
            self._store(reg, reg.reset)
        return D.MGT_ST_OK, after()

    # ------------------------------------------------------------------
    # Derived configuration
    # ------------------------------------------------------------------
    @property
    def id_set(self) -> bool:
        return self.value(D.REG_DEV_ID) != D.RST_DEV_ID

    @property
    def node_id(self) -> int:
        return self.value(D.REG_DEV_ID) & ((1 << D.NODE_W) - 1)

    @staticmethod
    def _mask(ctrl: int) -> int:
        size = min(max((ctrl >> D.WIN_CTRL_SIZE_LSB) & 0x3F, D.WIN_SIZE_MIN), D.WIN_SIZE_MAX)
        return sum(1 << b for b in range(D.WIN_W) if 12 + b >= size)

    def outbound_windows(self):
        out = []
        for w in range(D.NUM_OB_WIN):
            ctrl = self.value(D.obw_reg(D.REG_OBW_CTRL, w))
            base = (self.value(D.obw_reg(D.REG_OBW_LBASE_LO, w)) >> 12) | (
                self.value(D.obw_reg(D.REG_OBW_LBASE_HI, w)) << 20
            )
            rbase = (self.value(D.obw_reg(D.REG_OBW_RBASE_LO, w)) >> 12) | (
                self.value(D.obw_reg(D.REG_OBW_RBASE_HI, w)) << 20
            )
            out.append((ctrl & 1, base, self._mask(ctrl), (ctrl >> 16) & 0x3FF, rbase))
        return out

    def inbound_windows(self):
        out = []
        for w in range(D.NUM_IB_WIN):
            ctrl = self.value(D.ibw_reg(D.REG_IBW_CTRL, w))
            base = (self.value(D.ibw_reg(D.REG_IBW_BASE_LO, w)) >> 12) | (
                self.value(D.ibw_reg(D.REG_IBW_BASE_HI, w)) << 20
            )
            out.append((ctrl & 1, base, self._mask(ctrl)))
        return out


def window_hit(windows, addr: int) -> Optional[int]:
    page = addr >> D.PAGE_LSB
    for w, entry in enumerate(windows):
        en, base, mask = entry[0], entry[1], entry[2]
        if en and ((page ^ base) & mask) == 0:
            return w
    return None


def translate(entry, addr: int) -> int:
    _, _, mask, _, rbase = entry
    page = ((rbase & mask) | ((addr >> 12) & ~mask)) & ((1 << D.WIN_W) - 1)
    return (page << 12) | (addr & 0xFFF)


# ----------------------------------------------------------------------------
# Bursts and pieces
# ----------------------------------------------------------------------------
@dataclass
class Burst:
    """One AXI request at a subordinate port."""

    write: bool
    id: int
    addr: int
    len: int = 0
    size: int = 7
    burst: int = D.AXI_BURST_INCR
    data: list = field(default_factory=list)  # per beat, 128 bytes
    strb: list = field(default_factory=list)  # per beat, 128-bit int
    atop: int = 0
    lock: int = 0
    cache: int = 0
    prot: int = 0
    qos: int = 0

    def beat_addrs(self):
        nbytes = 1 << self.size
        beats = self.len + 1
        aligned = self.addr & ~(nbytes - 1)
        if self.burst == D.AXI_BURST_FIXED:
            return [self.addr] * beats
        if self.burst == D.AXI_BURST_WRAP:
            total = nbytes * beats
            low = self.addr & ~(total - 1)
            return [low + ((self.addr - low + i * nbytes) % total) for i in range(beats)]
        return [self.addr if i == 0 else aligned + i * nbytes for i in range(beats)]

    def beat_bytes(self, i: int, beat_addr: int):
        """Byte addresses of beat i (first beat of an unaligned burst is short)."""
        nbytes = 1 << self.size
        aligned = beat_addr & ~(nbytes - 1)
        start = beat_addr if (i == 0 or self.burst == D.AXI_BURST_FIXED) else aligned
        return list(range(start, aligned + nbytes))


@dataclass
class Piece:
    beats: list  # (beat index, beat address)
    start: int
    nbytes: int


def split_pieces(burst: Burst):
    addrs = burst.beat_addrs()
    container = (1 << burst.size) * (burst.len + 1)
    split_wrap = burst.burst == D.AXI_BURST_WRAP and container > 256
    pieces, current = [], []
    for i, a in enumerate(addrs):
        if current and (a >> 8) != (current[-1][1] >> 8):
            pieces.append(current)
            current = []
        if current and split_wrap and a < current[-1][1]:
            pieces.append(current)
            current = []
        current.append((i, a))
    if current:
        pieces.append(current)
    out = []
    for beats in pieces:
        covered = [b for i, a in beats for b in burst.beat_bytes(i, a)]
        lo, hi = min(covered), max(covered)
        out.append(Piece(beats, lo, hi - lo + 1))
    return out


# ----------------------------------------------------------------------------
# Expected outcome of one burst
# ----------------------------------------------------------------------------
@dataclass
class Outcome:
    """resp per R beat (reads) or the B status (writes); rdata per beat maps
    byte lane to value for the lanes that are checked."""

    write: bool
    id: int
    bresp: int = OKAY
    rresp: list = field(default_factory=list)
    rdata: list = field(default_factory=list)
    has_r: bool = False
    note: str = ""
    atomic_rresp: int = OKAY
    effects: list = field(default_factory=list)  # (memory, addr, value before, value after)


@dataclass
class Node:
    """A target node: an RTL controller or a Python peer."""

    name: str
    memory: SparseMemory
    csr: Optional[CsrModel] = None
    link_up: bool = True
    error_ranges: list = field(default_factory=list)  # (lo, hi, status)

    @property
    def is_rtl(self) -> bool:
        return self.csr is not None

    def memory_status(self, addr: int, nbytes: int) -> int:
        for lo, hi, status in self.error_ranges:
            if addr < hi and addr + nbytes > lo:
                return status
        return OKAY


class System:
    """Controllers and Python peers joined through one switch."""

    def __init__(self):
        self.nodes = {}  # name -> Node
        self.peer_ids = {}  # node id -> name of a Python peer

    def add_controller(self, name):
        node = Node(name, SparseMemory(0), csr=CsrModel(), link_up=False)
        self.nodes[name] = node
        return node

    def add_peer(self, name, node_id):
        node = Node(name, SparseMemory(node_id))
        self.nodes[name] = node
        self.peer_ids[node_id] = name
        return node

    def set_controller_memory_node(self, name):
        """Controller memories use their node ID in the initial pattern."""
        node = self.nodes[name]
        node.memory.node = node.csr.node_id if node.csr.id_set else 0

    def target_of(self, node_id):
        for name, node in self.nodes.items():
            if node.is_rtl and node.csr.id_set and node.csr.node_id == node_id:
                return node
        name = self.peer_ids.get(node_id)
        return self.nodes[name] if name else None

    # ------------------------------------------------------------------
    # Inbound execution
    # ------------------------------------------------------------------
    def inbound_status(self, target: Node, src: int, dst: int, addr: int, nbytes: int, kind: str) -> int:
        """Steps 1 to 5 of inbound execution. kind is 'R', 'W' or 'A'."""
        if not target.is_rtl:
            return target.memory_status(addr, nbytes)
        csr = target.csr
        if not csr.id_set or csr.node_id != dst:
            return DECERR
        w = window_hit(csr.inbound_windows(), addr)
        if w is None:
            return DECERR
        row = csr.firewall.get(src, 0)
        read_ok = bool(row >> (2 * w) & 1)
        write_ok = bool(row >> (2 * w + 1) & 1)
        allowed = {"R": read_ok, "W": write_ok, "A": read_ok and write_ok}[kind]
        if not allowed:
            return SLVERR
        return target.memory_status(addr, nbytes)

    # ------------------------------------------------------------------
    # Outbound prediction
    # ------------------------------------------------------------------
    def predict(self, requester: str, burst: Burst, link_data_allowed: Optional[bool] = None) -> Outcome:
        """The outcome of one burst, with the memory bytes it changed, so that
        a reset of its target can make them uncertain."""
        memories = [node.memory for node in self.nodes.values()]
        for memory in memories:
            memory.journal = []
        try:
            out = self._predict(requester, burst, link_data_allowed)
        finally:
            effects = [(memory, *entry) for memory in memories for entry in memory.journal]
            for memory in memories:
                memory.journal = None
        out.effects = effects
        return out

    def _predict(self, requester: str, burst: Burst, link_data_allowed: Optional[bool] = None) -> Outcome:
        node = self.nodes[requester]
        csr = node.csr
        beats = burst.len + 1
        out = Outcome(write=burst.write, id=burst.id)
        is_atomic = burst.write and burst.atop != 0
        returns_data = is_atomic and atomic_returns_data(burst.atop)
        out.has_r = (not burst.write) or returns_data

        def whole(status, note):
            out.note = note
            if burst.write:
                out.bresp = status
                if returns_data:
                    out.rresp = [status]
                    out.rdata = [{}]
                    out.atomic_rresp = status
            else:
                out.rresp = [status] * beats
                out.rdata = [{} for _ in range(beats)]
            return out

        windows = csr.outbound_windows()
        w = window_hit(windows, burst.addr)
        if w is None:
            return whole(DECERR, "window miss")
        if burst.burst == D.AXI_BURST_FIXED and beats > 1:
            return whole(SLVERR, "fixed burst")
        if is_atomic:
            if not atomic_kind(burst.atop):
                out.has_r = False
                return whole(SLVERR, "atop not supported")
            if burst.len != 0:
                return whole(SLVERR, "atomic with awlen")
        entry = windows[w]
        dst = entry[3]
        up = node.link_up if link_data_allowed is None else link_data_allowed
        local_ok = up and csr.id_set
        src = csr.node_id
        target = self.target_of(dst)

        if is_atomic:
            return self._predict_atomic(out, burst, entry, dst, src, local_ok, target, returns_data)

        statuses = []
        for piece in split_pieces(burst):
            remote = translate(entry, piece.start)
            if not local_ok:
                status = SLVERR
            elif target is None:
                status = SLVERR
            else:
                status = self.inbound_status(
                    target, src, dst, remote, piece.nbytes, "W" if burst.write else "R"
                )
            statuses.append(status)
            for i, a in piece.beats:
                lanes = burst.beat_bytes(i, a)
                if burst.write:
                    if status == OKAY:
                        for b in lanes:
                            lane = b % BUS_BYTES
                            if burst.strb[i] >> lane & 1:
                                target.memory.write(translate(entry, b), bytes([burst.data[i][lane]]))
                else:
                    out.rresp.append(status)
                    if status == OKAY:
                        raw = {b % BUS_BYTES: target.memory.expect(translate(entry, b)) for b in lanes}
                    else:
                        raw = {}
                    out.rdata.append(raw)
        if burst.write:
            out.bresp = worst(*statuses)
        if not local_ok:
            out.note = "link down or identifier unset"
        return out

    def _predict_atomic(self, out, burst, entry, dst, src, local_ok, target, returns_data):
        nbytes = 1 << burst.size
        container = burst.addr & ~(nbytes - 1)
        remote = translate(entry, burst.addr)
        if not local_ok or target is None:
            status = SLVERR
        else:
            status = self.inbound_status(target, src, dst, remote & ~(nbytes - 1), nbytes, "A")
        out.bresp = status
        if returns_data:
            out.atomic_rresp = status
            out.rresp = [status]
            out.rdata = [{}]
        if status == OKAY:
            lane0 = container % BUS_BYTES
            wdata = bytes(burst.data[0][lane0 : lane0 + nbytes])
            target_container = remote & ~(nbytes - 1)
            if not target.memory.certain(target_container, nbytes):
                # An operand byte is uncertain, so are the result and the R data
                perform_atomic(target.memory, remote, burst.size, burst.atop, wdata)
                target.memory.make_unknown(target_container, nbytes)
                return out
            original = perform_atomic(target.memory, remote, burst.size, burst.atop, wdata)
            if returns_data:
                if atomic_kind(burst.atop) == "COMPARE":
                    half = nbytes // 2
                    first = (burst.addr & ~(half - 1)) - container
                    lanes = range(first, first + half)
                else:
                    lanes = range(nbytes)
                out.rdata = [{lane0 + k: original[k] for k in lanes}]
        return out

    # ------------------------------------------------------------------
    # Management
    # ------------------------------------------------------------------
    def management(self, name: str, op: int, paddr: int, value: int, manager: int):
        return self.nodes[name].csr.mgt(op, paddr, value, manager)


# ----------------------------------------------------------------------------
# Tag timeout, link-loss abort and quarantine
# ----------------------------------------------------------------------------
ABORT_EPOCHS = 2
ABORT_SETTLE = 16  # cycles from the last abort completion to the port, owed beats excluded
ABORT_SWEEP_MARGIN = 526  # the deadline lies this far ahead of t_L + ABORT_BOUND
ABORT_BOUND_MIN = 528
ABORT_DEADLINE_MIN = 2
ATOMIC_READ_TAGS = 4  # read tags that plain reads leave to data-returning atomics
PLAIN_READ_TAGS = D.NUM_RTAGS - ATOMIC_READ_TAGS
QUARANTINE_SLACK = 16
SWEEP_CYCLES = 256
GEN_MOD = 1 << D.GEN_W


def timeout_window(start: int, tick: int, higher: int = 0):
    """First and last cycle in which a tag whose request message started in
    cycle `start` can time out. higher counts completions of higher priority
    taken meanwhile."""
    return start + 2 * tick + 2, start + 3 * tick + SWEEP_CYCLES + higher


def quarantine_window(completion: int, quarantine: int, accepted: Optional[int] = None):
    """First cycle in which a tag completed by timeout or abort may be
    allocated again, and the cycle by which it is back on its free list.
    accepted is the cycle its last R beat or its B was accepted."""
    later = completion if accepted is None else max(completion, accepted)
    return completion + quarantine, later + 2 * quarantine + QUARANTINE_SLACK


def abort_deadline(loss: int, abort_bound: int) -> int:
    return loss + max(abort_bound - ABORT_SWEEP_MARGIN, ABORT_DEADLINE_MIN)


def abort_sweep_end(loss: int, abort_bound: int, higher: int = 0) -> int:
    """Latest abort completion of the epoch started by the loss in `loss`."""
    return loss + max(abort_bound, ABORT_BOUND_MIN) + higher


def abort_completion_bound(loss: int, abort_bound: int, channel: str, owed: int, higher: int = 0) -> int:
    """Latest cycle of the last aborted R beat (owed = R beats owed at the
    loss) or B (owed = write tags held plus B owed at the loss)."""
    if channel not in ("R", "B"):
        raise ValueError(f"channel {channel!r}")
    per_owed = 2 if channel == "R" else 1
    return abort_sweep_end(loss, abort_bound, higher) + ABORT_SETTLE + per_owed * owed


def piece_statuses_to_outcome(burst: Burst, outcome: Outcome, statuses) -> Outcome:
    """The outcome of a burst whose pieces completed with `statuses` (one per
    piece of split_pieces). R data is kept for OKAY pieces only."""
    pieces = split_pieces(burst)
    if len(statuses) != len(pieces):
        raise ValueError(f"{len(statuses)} statuses for {len(pieces)} pieces")
    out = Outcome(write=outcome.write, id=outcome.id, has_r=outcome.has_r, note="abort")
    if burst.write:
        out.bresp = worst(*statuses)
        if outcome.has_r:
            out.rresp = [statuses[0]]
            out.rdata = [outcome.rdata[0] if statuses[0] == OKAY else {}]
            out.atomic_rresp = statuses[0]
        return out
    for piece, status in zip(pieces, statuses):
        for i, _ in piece.beats:
            out.rresp.append(status)
            out.rdata.append(outcome.rdata[i] if status == OKAY else {})
    return out


@dataclass
class TagState:
    key: object
    sent: bool = False
    deadline: Optional[int] = None
    epoch: Optional["Epoch"] = None
    joined: Optional[int] = None  # loss that gave the deadline
    end: Optional[str] = None  # "response", "dropped" or "aborted"
    status: int = OKAY
    cycle: Optional[int] = None


@dataclass
class Epoch:
    loss: int  # t_L of the loss that started it
    deadline: int
    serial: int
    higher: int = 0  # completions of responses and drops after the deadline


class AbortModel:
    """Outcome of outstanding tags across link losses.

    A tag is identified by a key chosen by the caller (one per piece). Events
    must be given in cycle order: issue, sent (the request message has been
    handed whole to the link layer), response commits and losses. Deadlines
    live in two abort epochs. The sweep completes a tag somewhere between its
    deadline and the end of the epoch's sweep: sweep="first" takes the
    earliest cycle and sweep="last" the latest.
    """

    def __init__(self, abort_bound: int, sweep: str = "first"):
        if sweep not in ("first", "last"):
            raise ValueError(f"sweep {sweep!r}")
        self.abort_bound = abort_bound
        self.sweep = sweep
        self.epochs = [None] * ABORT_EPOCHS
        self.started = 0
        self.tags = {}
        self.losses = []  # (cycle, deadline given, dropped keys)

    def issue(self, key):
        if key in self.tags and self.tags[key].end is None:
            raise ValueError(f"tag {key!r} issued twice")
        self.tags[key] = TagState(key)

    def sent(self, key):
        self.tags[key].sent = True

    def outstanding(self):
        return [t for t in self.tags.values() if t.end is None]

    def abort_span(self, tag: TagState):
        """Earliest and latest cycle of the sweep's completion of the tag. A
        tag that joined after its deadline is reached from its join on."""
        epoch = tag.epoch
        first = max(epoch.deadline, tag.joined)
        last = max(first, abort_sweep_end(epoch.loss, self.abort_bound, epoch.higher))
        return first, last

    def _took_slot(self, cycle: int, count: int = 1):
        for epoch in self.epochs:
            if epoch is not None and cycle >= epoch.deadline:
                epoch.higher += count

    def advance(self, cycle: int):
        """Abort every tag whose sweep completion lies before `cycle`. A
        response that commits in the same cycle as the sweep wins."""
        for tag in self.outstanding():
            if tag.epoch is None:
                continue
            first, last = self.abort_span(tag)
            when = first if self.sweep == "first" else last
            if when < cycle:
                tag.end, tag.status, tag.cycle = "aborted", SLVERR, when
        for index, epoch in enumerate(self.epochs):
            if epoch is not None and not any(t.epoch is epoch for t in self.outstanding()):
                self.epochs[index] = None

    def loss(self, cycle: int):
        """A loss in `cycle`. Returns (dropped keys, deadline given or None)."""
        self.advance(cycle)
        dropped = []
        waiting = []
        for tag in self.outstanding():
            if not tag.sent:
                tag.end, tag.status, tag.cycle = "dropped", SLVERR, cycle
                dropped.append(tag.key)
            elif tag.deadline is None:
                waiting.append(tag)
        self._took_slot(cycle, len(dropped))
        epoch = None
        if waiting:
            idle = [i for i, e in enumerate(self.epochs) if e is None]
            if idle:
                self.started += 1
                epoch = Epoch(cycle, abort_deadline(cycle, self.abort_bound), self.started)
                self.epochs[idle[0]] = epoch
            else:
                epoch = max(self.epochs, key=lambda e: e.serial)
            for tag in waiting:
                tag.deadline, tag.epoch, tag.joined = epoch.deadline, epoch, cycle
        deadline = epoch.deadline if epoch is not None else None
        self.losses.append((cycle, deadline, dropped))
        return dropped, deadline

    def commit(self, key, cycle: int, status: int = OKAY) -> bool:
        """A response for `key` commits in `cycle`. False means it is stale."""
        self.advance(cycle)
        tag = self.tags.get(key)
        if tag is None or tag.end is not None:
            return False
        tag.end, tag.status, tag.cycle = "response", status, cycle
        self._took_slot(cycle)
        return True

    def commit_window(self, key, first: int, last: int) -> str:
        """How a response that commits somewhere in [first, last] ends:
        "commit", "stale" or "either". Nothing is changed."""
        tag = self.tags.get(key)
        if tag is None or tag.end is not None:
            return "stale"
        if tag.epoch is None:
            return "commit"
        earliest, latest = self.abort_span(tag)
        if last <= earliest:
            return "commit"
        if first > latest:
            return "stale"
        return "either"

    def status(self, key) -> Optional[int]:
        tag = self.tags[key]
        return tag.status if tag.end is not None else None


class QuarantineModel:
    """Reuse rules of tag indexes as seen in request messages: every
    completion bumps the generation, and a tag completed by timeout or abort
    is not allocated again for QUARANTINE cycles."""

    def __init__(self, quarantine: int):
        self.quarantine = quarantine
        self.last = {}  # (kind, index) -> (gen, cycle seen)
        self.held = {}  # (kind, index) -> earliest completion of its timeout or abort

    def completed_by_timer(self, kind: str, index: int, earliest: int):
        """The tag's last use ended by timeout or abort, no earlier than
        `earliest`."""
        self.held[(kind, index)] = earliest

    def use(self, kind: str, index: int, gen: int, cycle: int, strict_gen: bool = True):
        """A request message carrying the tag was seen in `cycle`. Returns
        the list of rule breaks."""
        problems = []
        key = (kind, index)
        if key in self.last and strict_gen:
            previous = self.last[key][0]
            if gen != (previous + 1) % GEN_MOD:
                problems.append(f"{kind} tag {index}: gen {gen} after gen {previous}")
        if key in self.held:
            first, _ = quarantine_window(self.held[key], self.quarantine)
            if cycle < first:
                problems.append(
                    f"{kind} tag {index} reused in cycle {cycle}, before {first} "
                    f"(completion no earlier than {self.held[key]} plus QUARANTINE)"
                )
            del self.held[key]
        self.last[key] = (gen, cycle)
        return problems


# ----------------------------------------------------------------------------
# Tags after reset
# ----------------------------------------------------------------------------
def first_tag_after_reset(first_cycle: int, quarantine_writes=(), reset_value: int = D.RST_QUARANTINE) -> int:
    """First cycle in which a tag can be handed out after a reset whose first
    cycle is `first_cycle`. Tags leave reset quarantined, and the cycles since
    the reset are compared against the live QUARANTINE register.
    quarantine_writes lists (cycle, value), each in force from cycle + 1."""
    segments = []
    start, value = first_cycle, reset_value
    for cycle, written in sorted(quarantine_writes):
        if cycle + 1 > start:
            segments.append((start, cycle + 1, value))
            start = cycle + 1
        value = written & ((1 << D.QUARANTINE_W) - 1)
    segments.append((start, None, value))
    for begin, end, quarantine in segments:
        candidate = max(begin, first_cycle + quarantine)
        if end is None or candidate < end:
            return candidate
    raise AssertionError("unreachable")


class ResponseMatcher:
    """Which responses commit and which are stale. A response commits only
    when its tag is outstanding with the same generation and its source is
    the tag's destination. Requests and responses must be given in cycle
    order (responses at their commit cycle). A reset forgets every tag."""

    def __init__(self):
        self.outstanding = {}  # (kind, tag) -> (gen, dst)
        self.stale = []
        self.committed = []

    def reset(self):
        self.outstanding.clear()

    @staticmethod
    def request_kind(msg) -> str:
        return "R" if msg.read_tag else "W"

    @staticmethod
    def response_kind(msg) -> str:
        return "W" if msg.opcode == D.OPC_WR_RSP else "R"

    def request(self, msg) -> list:
        """A request message left with its tag. Returns rule breaks."""
        key = (self.request_kind(msg), msg.tag)
        problems = []
        if key in self.outstanding:
            problems.append(f"{key[0]} tag {msg.tag} sent again while outstanding")
        self.outstanding[key] = (msg.gen, msg.dst)
        return problems

    def response(self, msg) -> bool:
        key = (self.response_kind(msg), msg.tag)
        if self.outstanding.get(key) == (msg.gen, msg.src):
            del self.outstanding[key]
            self.committed.append(msg)
            return True
        self.stale.append(msg)
        return False


# ----------------------------------------------------------------------------
# Retrain bound
# ----------------------------------------------------------------------------
RETRAIN_ENTRY_SLACK = 2  # the entry into RETRAIN can follow the fall of pcs_locked
RETRAIN_LOSS_SLACK = 16


def retrain_loss_window(lock_fall: int, retrain_tmo: int):
    """Earliest and latest cycle of the loss when the link left UP because
    pcs_locked fell in `lock_fall` and never returned to UP. New rounds of
    the peer do not extend the count."""
    return lock_fall + retrain_tmo - RETRAIN_ENTRY_SLACK, lock_fall + retrain_tmo + RETRAIN_LOSS_SLACK


# ----------------------------------------------------------------------------
# Notifications
# ----------------------------------------------------------------------------
NTF_UNIT = 1024
# An ack whose last flit was on pcs_rx this many cycles before an
# examination has reached the agent by then
ACK_PATH_MAX = 32


@dataclass
class Notice:
    entry: int
    manager: int
    kind: str  # "detach" or "attach"
    value: int
    attach_cycle: int
    units: list = field(default_factory=list)  # units of the round with a copy
    optional: list = field(default_factory=list)  # units whose copy depends on the ack path
    end: Optional[str] = None  # "acked", "timeout", "dropped", "stopped" or "round"

    @property
    def tid(self) -> int:
        return self.value & 0xFFFF

    def copy_cycle(self, unit: int) -> int:
        """Earliest cycle the copy of `unit` is offered to tx_pack."""
        if unit == 0:
            return self.attach_cycle + 2
        return self.attach_cycle + 1 + NTF_UNIT * unit + self.entry + 2


class NotificationModel:
    """Notifications of one controller, from its attach and detach events,
    the writes of its NTF_REG and NTF_TIMING registers and the managers'
    acknowledgement policies (ack_after: None never, k after k resends).

    An acknowledgement is taken to reach the agent before the next
    examination of its entry, unless the arrivals of the acks at pcs_rx are
    given (ack_arrived). An ack that arrives within ACK_PATH_MAX cycles
    before an examination may or may not count there, so the copy of that
    unit is optional, and so is a timeout decided there.

    A change of NTF_REG to another nonzero manager drops the entry's
    pending notifications and their acknowledgement wait, so the new
    manager hears of the next event only.
    """

    def __init__(self, attach_count: int = 0, detach_count: int = 0, detach_pending: bool = False):
        self.attach_count = attach_count
        self.detach_count = detach_count
        self.detach_pending = detach_pending
        self.events = []  # (cycle, order, what, args)
        self.order = 0
        self.ack_after = {}
        self.notices = []
        self.timeouts = []  # (entry, attach cycle)
        self.optional_timeouts = []  # those that depend on the ack path
        self.ack_arrivals = None  # (manager, tid) -> cycles on pcs_rx
        self.done_until = None

    def _add(self, cycle, what, *args):
        self.order += 1
        self.events.append((cycle, self.order, what, args))

    def write_manager(self, cycle: int, entry: int, manager: int):
        self._add(cycle, "manager", entry, manager)

    def write_timing(self, cycle: int, entry: int, interval: int, timeout: int):
        self._add(cycle, "timing", entry, interval, timeout)

    def attach(self, cycle: int):
        self._add(cycle, "attach")

    def detach(self, cycle: int):
        self._add(cycle, "detach")

    def policy(self, manager: int, ack_after: Optional[int]):
        self.ack_after[manager] = ack_after

    def ack_arrived(self, cycle: int, manager: int, tid: int):
        """The last flit of an MGT_NTF_ACK was accepted on pcs_rx in cycle."""
        if self.ack_arrivals is None:
            self.ack_arrivals = {}
        self.ack_arrivals.setdefault((manager, tid), []).append(cycle)

    def _ack_state(self, notice, exam):
        """"acked", "maybe" or None for a notice at an examination."""
        if self.ack_arrivals is None:
            policy = self.ack_after.get(notice.manager)
            return "acked" if policy is not None and len(notice.units) > policy else None
        arrivals = [c for c in self.ack_arrivals.get((notice.manager, notice.tid), []) if c > notice.attach_cycle]
        if not arrivals or min(arrivals) >= exam:
            return None
        return "acked" if min(arrivals) + ACK_PATH_MAX <= exam else "maybe"

    def run(self, until: int) -> list:
        """Every notification of the rounds that start before `until`, with
        its copies up to `until`."""
        entries = [{"manager": 0, "interval": D.RST_NTF_TIMING & 0xFFFF, "timeout": D.RST_NTF_TIMING >> 16}
                   for _ in range(D.NTF_ENTRIES)]
        events = sorted(self.events)
        index = 0
        pending = []  # notices of the current round not yet ended
        next_resend = {}
        attach_cycle = None
        round_end = None

        def apply(event):
            _, _, what, args = event
            if what == "manager":
                entry, manager = args
                old = entries[entry]["manager"]
                entries[entry]["manager"] = manager
                if manager != old:
                    for notice in pending:
                        if notice.entry == entry and notice.end is None:
                            notice.end = "stopped" if manager == 0 else "dropped"
            elif what == "timing":
                entry, interval, timeout = args
                entries[entry]["interval"] = interval
                entries[entry]["timeout"] = timeout

        while index < len(events):
            event = events[index]
            index += 1
            cycle, _, what, _ = event
            if what in ("manager", "timing"):
                apply(event)
                continue
            if what == "detach":
                for notice in pending:
                    if notice.end is None:
                        notice.end = "round"
                pending = []
                self.detach_count = (self.detach_count + 1) & 0xFF
                self.detach_pending = True
                continue

            # An attach starts a round
            attach_cycle = cycle
            self.attach_count = (self.attach_count + 1) & 0xFF
            counts = self.detach_count << 8
            pending = []
            for entry, state in enumerate(entries):
                if state["manager"] == 0:
                    continue
                kinds = []
                if self.detach_pending:
                    kinds.append(("detach", counts | ((self.attach_count - 1) & 0xFF)))
                kinds.append(("attach", 1 << D.NTF_VALUE_EVENT | counts | self.attach_count))
                for kind, value in kinds:
                    notice = Notice(entry, state["manager"], kind, value, cycle, [0])
                    pending.append(notice)
                    self.notices.append(notice)
                next_resend[entry] = state["interval"]
            self.detach_pending = False
            later = [e for e in events[index:] if e[2] in ("attach", "detach")]
            round_end = later[0][0] if later else until

            # Examinations of the round, with the register writes between them
            unit = 1
            while pending:
                for entry in range(D.NTF_ENTRIES):
                    exam = attach_cycle + 1 + NTF_UNIT * unit + entry
                    if exam >= round_end:
                        continue
                    while index < len(events) and events[index][2] in ("manager", "timing") and events[index][0] < exam:
                        apply(events[index])
                        index += 1
                    mine = [n for n in pending if n.entry == entry and n.end is None]
                    maybe = []
                    for notice in mine:
                        ack = self._ack_state(notice, exam)
                        if ack == "acked":
                            notice.end = "acked"
                        elif ack == "maybe":
                            maybe.append(notice)
                    mine = [n for n in mine if n.end is None]
                    if not mine:
                        continue
                    state = entries[entry]
                    if unit >= max(state["timeout"], 1):
                        for notice in mine:
                            notice.end = "timeout"
                        self.timeouts.append((entry, attach_cycle))
                        if len(maybe) == len(mine):
                            self.optional_timeouts.append((entry, attach_cycle))
                    elif state["interval"] and unit == next_resend[entry]:
                        for notice in mine:
                            notice.units.append(unit)
                            if any(notice is other for other in maybe):
                                notice.optional.append(unit)
                        next_resend[entry] += state["interval"]
                pending = [n for n in pending if n.end is None]
                if attach_cycle + 1 + NTF_UNIT * unit >= round_end:
                    break
                unit += 1
        self.done_until = until
        return self.notices
