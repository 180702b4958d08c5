# ============================================================================
# mgt_model.py : management packets and the register outcome model
# ============================================================================
"""Reference model for dsl_mgt, written from the management and register
map chapters of the specification: packet layout, the outcome of each
operation on each register type, and the response the agent must send."""

import re
from pathlib import Path

OPC_MGT_REQ, OPC_MGT_RSP, OPC_MGT_NTF, OPC_MGT_NTF_ACK = 0x30, 0x31, 0x32, 0x33
READ, WRITE, CWRITE, RESET = 0, 1, 2, 3
OK, FAILED, DENIED, BADADDR = 0, 1, 2, 3
NODE_MASK = 0x3FF
RESET_ID = 0xFFFFFFFF

DEV_VENDOR, DEV_VERSION, DEV_ID, PORT_OWNER = 0x0000, 0x0004, 0x0008, 0x000C
LINK_CTRL, TMO_TICK, QUARANTINE = 0x0014, 0x0200, 0x0208


def ntf(entry, word):
    return 0x0100 + 0x20 * entry + 4 * word


def _reset_values():
    """RST_* values of the register header, the register map's own list."""
    header = Path(__file__).resolve().parents[3] / "rtl" / "include" / "dsl_regs.vh"
    values = {}
    pattern = re.compile(r"localparam\s+\[31:0\]\s+(RST_\w+)\s*=\s*32'h([0-9A-Fa-f_]+)")
    for match in pattern.finditer(header.read_text()):
        values[match.group(1)] = int(match.group(2).replace("_", ""), 16)
    return values


RST = _reset_values()

# Registers used by the tests: (reset value, type, writable bits). The
# read-only device words are the register map's fixed values.
REGISTERS = {
    DEV_VENDOR: (0x00030D51, "RO", 0),
    DEV_VERSION: (0x00010100, "RO", 0),
    DEV_ID: (RST["RST_DEV_ID"], "RW", 0xFFFFFFFF),
    PORT_OWNER: (RST["RST_PORT_OWNER"], "RWC", 0xFFFFFFFF),
    LINK_CTRL: (RST["RST_LINK_CTRL"], "RW", 0x1),
    TMO_TICK: (RST["RST_TMO_TICK"], "RW", 0xFFFFFF),
    QUARANTINE: (RST["RST_QUARANTINE"], "RW", 0xFFFF),
}
for _n in range(4):
    REGISTERS[ntf(_n, 0)] = (RST["RST_NTF_REG"], "RWC", 0xFFFFFFFF)
    for _w in range(1, 5):
        REGISTERS[ntf(_n, _w)] = (RST["RST_NTF_ROUTE"], "RW", 0xFFFFFFFF)
    REGISTERS[ntf(_n, 5)] = (RST["RST_NTF_TIMING"], "RW", 0xFFFFFFFF)

UNMAPPED = [0x0002, 0x0050, 0x00F0, 0x0ABC, 0xF000]


class RegisterModel:
    def __init__(self):
        self.values = {addr: spec[0] for addr, spec in REGISTERS.items()}

    def node_id(self):
        return self.values[DEV_ID] & NODE_MASK

    def apply(self, op, addr, wdata, mgr):
        """(status, value held after the operation)."""
        if addr not in REGISTERS:
            return (FAILED if op > RESET else BADADDR), 0
        reset, kind, bits = REGISTERS[addr]
        current = self.values[addr]
        if op > RESET:
            return FAILED, current
        if op == READ:
            return OK, current
        if kind == "RO":
            return BADADDR, current
        if op == WRITE:
            if kind == "RWC":
                return DENIED, current
            self.values[addr] = wdata & bits
        elif op == CWRITE:
            if current != reset:
                return FAILED, current
            self.values[addr] = wdata & bits
        else:
            if kind == "RWC" and mgr != current:
                return DENIED, current
            self.values[addr] = reset
        return OK, self.values[addr]


class Request:
    """A management packet as it leaves rx_unpk."""

    def __init__(self, rng, op, addr, wdata=0, mgr=1, path=None, opcode=OPC_MGT_REQ):
        self.opcode = opcode
        self.op = op
        self.addr = addr
        self.wdata = wdata
        self.mgr = mgr
        self.path = rng.getrandbits(1) if path is None else path
        self.tid = rng.getrandbits(16)
        self.src = rng.getrandbits(10)
        self.dst = rng.getrandbits(10)
        self.route_len = rng.randint(0, 15)
        self.route = rng.getrandbits(8 * self.route_len) if self.route_len else 0

    def message(self):
        q0 = self.opcode | (5 << 6) | (self.dst << 12) | (self.src << 22)
        q0 |= self.path << 32
        q0 |= self.op << 33
        q0 |= self.tid << 48
        q1 = self.mgr | (self.addr << 32)
        q23 = self.route_len | (self.route << 8)
        q4 = self.wdata
        return q0 | (q1 << 64) | (q23 << 128) | (q4 << 256)

    def response(self, status, value, node_id):
        """The MGT_RSP the agent must send for this request."""
        q0 = OPC_MGT_RSP | (5 << 6) | (self.src << 12) | (node_id << 22)
        q0 |= self.path << 32
        q0 |= self.op << 33
        q0 |= status << 36
        q0 |= self.tid << 48
        q1 = self.mgr | (self.addr << 32)
        q23 = (self.route_len | (self.route << 8)) if self.path else 0
        return q0 | (q1 << 64) | (q23 << 128) | (value << 256)

    def __repr__(self):
        return f"op {self.op} addr {self.addr:#06x} wdata {self.wdata:#x} mgr {self.mgr:#x}"


def describe(msg):
    q0 = msg & ((1 << 64) - 1)
    return (
        f"opc {q0 & 0x3F:#x} len {(q0 >> 6) & 0x3F} dst {(q0 >> 12) & 0x3FF} "
        f"src {(q0 >> 22) & 0x3FF} path {(q0 >> 32) & 1} op {(q0 >> 33) & 7} "
        f"st {(q0 >> 36) & 3} tid {(q0 >> 48) & 0xFFFF:#x} mgr {(msg >> 64) & 0xFFFFFFFF:#x} "
        f"paddr {(msg >> 96) & 0xFFFF:#x} route {(msg >> 128) & ((1 << 128) - 1):#x} "
        f"value {(msg >> 256):#x}"
    )


# ----------------------------------------------------------------------------
# Notifications
# ----------------------------------------------------------------------------
EVT_STATUS = 0x0010
NTF_UNIT = 1024
DETACH, ATTACH = 0, 1


class NtfEntry:
    """One registered notification entry as the test programs it."""

    def __init__(self, index, registrant, interval, timeout, route=None, node=None):
        self.index = index
        self.registrant = registrant
        self.interval = interval
        self.timeout = timeout
        # A path route is a list of bytes, an ID route a node ID
        self.route = list(route or [])
        self.node = node or 0

    def route_words(self):
        """NTF_ROUTE0..3 values: length byte, then route bytes, or with length
        zero the node ID in bits [17:8] of NTF_ROUTE0."""
        if self.route:
            data = bytes([len(self.route)] + self.route).ljust(16, b"\0")
        else:
            data = bytes([0]) + (self.node & NODE_MASK).to_bytes(2, "little") + bytes(13)
        return [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(4)]

    def timing(self):
        return self.interval | (self.timeout << 16)

    def first_resend_units(self):
        """Elapsed units at which resends fall, before the timeout."""
        limit = max(self.timeout, 1)
        if self.interval == 0:
            return []
        return list(range(self.interval, limit, self.interval))

    def examination(self, attach_edge, unit):
        """Cycle in which the entry is examined in the given unit of its round."""
        return attach_edge + 1 + NTF_UNIT * unit + self.index

    def round_loads(self, attach_edge, kinds, order, change_edge=None):
        """Loads of the entry's notifications in a round without acks, as
        (cycle, kind, unit), and the cycle of its timeout or None. It holds
        when no other message competes for the output register in the cycles
        concerned and tx_pack is always ready, so a due notification is
        loaded in the cycle after its examination. order is the number of
        first sends ahead of the entry's first one.

        change_edge is the first cycle in which NTF_REG reads a different
        manager. From that cycle nothing more is loaded for the entry, the
        pending resends and the ack wait are dropped, and the entry does not
        time out if that cycle is no later than its timeout examination. The
        new manager gets nothing in this round."""
        loads = [(attach_edge + 1 + order + k, kind, 0) for k, kind in enumerate(kinds)]
        for unit in self.first_resend_units():
            exam = self.examination(attach_edge, unit)
            loads += [(exam + 1 + k, kind, unit) for k, kind in enumerate(kinds)]
        limit_exam = self.examination(attach_edge, max(self.timeout, 1))
        timeout = limit_exam + 1
        if change_edge is not None:
            loads = [load for load in loads if load[0] < change_edge]
            if change_edge <= limit_exam:
                timeout = None
        return loads, timeout

    def notification(self, kind, attach_count, detach_count, node_id):
        """The MGT_NTF for an event, from the counts after that event."""
        attach = attach_count & 0xFF
        detach = detach_count & 0xFF
        tid = attach | (detach << 8)
        path = 1 if self.route else 0
        dst = 0 if path else self.node & NODE_MASK
        q0 = OPC_MGT_NTF | (5 << 6) | (dst << 12) | (node_id << 22)
        q0 |= path << 32
        q0 |= tid << 48
        q1 = self.registrant | (EVT_STATUS << 32)
        q23 = (len(self.route) | (int.from_bytes(bytes(self.route), "little") << 8)) if path else 0
        value = tid | (kind << 16)
        return q0 | (q1 << 64) | (q23 << 128) | (value << 256)


def ntf_tid(msg):
    return (msg >> 48) & 0xFFFF


def ntf_manager(msg):
    return (msg >> 64) & 0xFFFFFFFF


def ntf_kind(msg):
    return (msg >> (256 + 16)) & 1
