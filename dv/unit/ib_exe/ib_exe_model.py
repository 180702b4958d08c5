# ============================================================================
# ib_exe_model.py : reference model of inbound checks and responses
# ============================================================================
"""Expected behaviour of the inbound executor, from the interface
specification: the order of the checks, the inbound windows, the firewall
rows, the response opcode, length, offset and data, and the memory effect of
every request that reaches the manager port."""

from __future__ import annotations

import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import defs as D  # noqa: E402
from model import memory as M  # noqa: E402

OKAY, SLVERR, DECERR = 0, 2, 3
NUM_WINDOWS = 32
PAGE_BITS = 36

# exe_csr_fw_done follows csr_exe_fw_req by at most four cycles, under any
# inbound traffic
FW_ACCESS_LIMIT = 4

# Encodings for atomics, AWATOP
ATOP_STORE_ADD = 0b010000
ATOP_LOAD_ADD = 0b100000
ATOP_LOAD_UMAX = 0b100110
ATOP_SWAP = 0b110000
ATOP_COMPARE = 0b110001


def bucket(src: int) -> int:
    """The manager ID of the plain writes and reads of one source."""
    return (src & 0x7F) ^ ((src >> 7) & 0x7)


@dataclass
class Request:
    opcode: int
    src: int
    dst: int
    tag: int
    gen: int
    addr: int
    nbytes: int
    size: int = 7
    atop: int = 0
    prot: int = 0
    cache: int = 0
    qos: int = 0
    data: bytes = b""
    strobes: list = field(default_factory=list)
    err: bool = False

    # Filled by the model
    status: int = OKAY
    expect: dict = field(default_factory=dict)

    @property
    def key(self):
        return (self.src, self.tag, self.gen)

    @property
    def block(self) -> int:
        return self.addr & ~0xFF

    # ------------------------------------------------------------------------
    # The signals rx_unpk presents
    # ------------------------------------------------------------------------
    def header(self) -> int:
        nq = ((self.addr & 7) + self.nbytes + 7) // 8
        if self.opcode == D.OPC_RD:
            length = 2
        elif self.opcode == D.OPC_WRP:
            length = 2 + nq + 4
        else:
            length = 2 + nq
        if self.opcode == D.OPC_ATM:
            container = self.addr & ~((1 << self.size) - 1)
            length = 2 + (((container & 7) + self.nbytes + 7) // 8)
        value = 0
        value |= D.put(self.opcode, D.MQ_OPC_LSB, 6)
        value |= D.put(length & 0x3F, D.MQ_LEN_LSB, 6)
        value |= D.put(self.dst, D.MQ_DST_LSB, 10)
        value |= D.put(self.src, D.MQ_SRC_LSB, 10)
        value |= D.put(self.tag, D.RQ_TAG_LSB, 8)
        value |= D.put(self.gen, D.RQ_GEN_LSB, 4)
        value |= D.put(self.nbytes - 1, D.RQ_NBM1_LSB, 8)
        value |= D.put(self.atop, D.RQ_ATOP_LSB, 6)
        value |= D.put(self.size, D.RQ_SIZE_LSB, 3)
        value |= D.put(self.prot, D.RQ_PROT_LSB, 3)
        value |= D.put(self.addr, D.RQ_ADDR_LSB, 48)
        value |= D.put(self.cache, D.RQ_CACHE_LSB, 4)
        value |= D.put(self.qos, D.RQ_QOS_LSB, 4)
        return value

    def line_and_mask(self, rng) -> tuple[int, int]:
        """Data at block positions with random bytes elsewhere, and the byte
        mask as rx_unpk derives it."""
        line = bytearray(rng.getrandbits(8) for _ in range(256))
        mask = 0
        start = self.addr & 0xFF
        if self.opcode == D.OPC_ATM:
            container = self.addr & ~((1 << self.size) - 1)
            cstart = container & 0xFF
            line[cstart : cstart + self.nbytes] = self.data
            for i in range(self.nbytes):
                if start + i < 256:
                    mask |= 1 << (start + i)
        elif self.opcode in (D.OPC_WR, D.OPC_WRP):
            line[start : start + self.nbytes] = self.data
            for i in range(self.nbytes):
                if self.opcode == D.OPC_WR or self.strobes[i]:
                    mask |= 1 << (start + i)
        return int.from_bytes(bytes(line), "little"), mask


class ExeModel:
    """The checks of the interface specification (Inbound execution) and
    the response each request gets."""

    def __init__(self, node_id: int, memory_node: int, error_ranges=()):
        self.node_id = node_id
        self.id_set = True
        self.windows = [(False, 0, 0)] * NUM_WINDOWS
        self.firewall = {}
        self.memory = M.SparseMemory(memory_node)
        self.error_ranges = list(error_ranges)

    # ------------------------------------------------------------------------
    # Configuration
    # ------------------------------------------------------------------------
    def set_window(self, index: int, enable: bool, base_addr: int, size_log2: int):
        mask = ((1 << PAGE_BITS) - 1) & ~((1 << (size_log2 - 12)) - 1)
        self.windows[index] = (enable, (base_addr >> 12) & ((1 << PAGE_BITS) - 1), mask)

    def grant(self, src: int, window: int, read: bool, write: bool):
        row = self.firewall.get(src, 0)
        row &= ~(3 << (2 * window))
        row |= (int(read) << (2 * window)) | (int(write) << (2 * window + 1))
        self.firewall[src] = row

    def window_of(self, addr: int):
        page = addr >> 12
        for index, (enable, base, mask) in enumerate(self.windows):
            if enable and ((page ^ base) & mask) == 0:
                return index
        return None

    # ------------------------------------------------------------------------
    # Checks in the specified order
    # ------------------------------------------------------------------------
    def check(self, req: Request):
        """(status, event) of the inbound checks; event names the counter."""
        if not self.id_set or req.dst != self.node_id:
            return DECERR, "dstmis"
        if req.err:
            return SLVERR, None
        window = self.window_of(req.addr)
        if window is None:
            return DECERR, "nowin"
        row = self.firewall.get(req.src, 0)
        may_read = (row >> (2 * window)) & 1
        may_write = (row >> (2 * window + 1)) & 1
        if req.opcode == D.OPC_RD:
            allowed = may_read
        elif req.opcode in (D.OPC_WR, D.OPC_WRP):
            allowed = may_write
        else:
            allowed = may_read and may_write
        if not allowed:
            return SLVERR, "denied"
        return OKAY, None

    def in_error_range(self, lo: int, hi: int) -> bool:
        return any(lo < end and start < hi for start, end in self.error_ranges)

    # ------------------------------------------------------------------------
    # Expected response, applying the memory effect in arrival order
    # ------------------------------------------------------------------------
    def expect(self, req: Request) -> dict:
        status, event = self.check(req)
        issued = status == OKAY
        is_atm = req.opcode == D.OPC_ATM
        returns_data = req.opcode == D.OPC_RD or (is_atm and M.atomic_returns_data(req.atop))
        if req.opcode == D.OPC_RD:
            opcode = D.OPC_RD_RSP
        elif is_atm and M.atomic_returns_data(req.atop):
            opcode = D.OPC_ATM_RSP
        else:
            opcode = D.OPC_WR_RSP
        if is_atm:
            offset = (req.addr & ~((1 << req.size) - 1)) & 0xFF
        else:
            offset = req.addr & 0xFF
        data = None
        performed = False
        if status == OKAY:
            # The memory fails an access whose beats touch an error range
            lo = req.addr & ~((1 << req.size) - 1)
            if is_atm:
                hi = lo + req.nbytes
            else:
                hi = ((req.addr + req.nbytes - 1) | ((1 << req.size) - 1)) + 1
            if self.in_error_range(lo, hi):
                status = SLVERR
            else:
                performed = True
                if req.opcode == D.OPC_RD:
                    data = self.memory.read(req.addr, req.nbytes)
                elif req.opcode in (D.OPC_WR, D.OPC_WRP):
                    strobes = req.strobes if req.opcode == D.OPC_WRP else None
                    self.memory.write(req.addr, req.data, strobes)
                elif req.atop == 0:
                    # AWATOP 0 makes the one container beat a plain write
                    self.memory.write(lo, req.data)
                else:
                    original = M.perform_atomic(self.memory, req.addr, req.size, req.atop, req.data)
                    if returns_data:
                        data = original
        if status != OKAY or not returns_data:
            length = 1
            data = None
        else:
            length = 1 + ((offset & 7) + req.nbytes + 7) // 8
        req.status = status
        req.expect = {
            "issued": issued,
            "opcode": opcode,
            "len": length,
            "dst": req.src,
            "src": self.node_id,
            "tag": req.tag,
            "gen": req.gen,
            "status": status,
            "offset": offset,
            "data": data,
            "event": event,
            "performed": performed,
        }
        return req.expect


def expected_axi(req: Request) -> dict:
    """The AR or AW an issued request becomes at the manager port."""
    if req.opcode == D.OPC_ATM:
        length = 0
    else:
        span = (req.addr & ((1 << req.size) - 1)) + req.nbytes - 1
        length = span >> req.size
    return {
        "addr": req.addr,
        "len": length,
        "size": req.size,
        "cache": req.cache,
        "prot": req.prot,
        "qos": req.qos,
        "atop": req.atop if req.opcode == D.OPC_ATM else 0,
        "id": None if req.opcode == D.OPC_ATM else bucket(req.src),
    }


def decode_response(hdr: int) -> dict:
    return {
        "opcode": D.field(hdr, D.MQ_OPC_LSB, 6),
        "len": D.field(hdr, D.MQ_LEN_LSB, 6),
        "dst": D.field(hdr, D.MQ_DST_LSB, 10),
        "src": D.field(hdr, D.MQ_SRC_LSB, 10),
        "tag": D.field(hdr, D.RS_TAG_LSB, 8),
        "gen": D.field(hdr, D.RS_GEN_LSB, 4),
        "status": D.field(hdr, D.RS_STAT_LSB, 2),
        "offset": D.field(hdr, D.RS_OFFS_LSB, 8),
        "zero": D.field(hdr, 54, 10),
    }


def compare_response(expect: dict, hdr: int, line: bytes) -> list:
    """Differences between an expected and an observed response."""
    got = decode_response(hdr)
    errors = []
    for name in ("opcode", "len", "dst", "src", "tag", "gen", "status", "offset"):
        if got[name] != expect[name]:
            errors.append(f"{name} {got[name]:#x} != expected {expect[name]:#x}")
    if got["zero"]:
        errors.append("bits [63:54] not zero")
    if expect["data"] is not None:
        start = expect["offset"]
        observed = line[start : start + len(expect["data"])]
        if observed != expect["data"]:
            errors.append(f"data {observed.hex()} != expected {expect['data'].hex()}")
    return errors
