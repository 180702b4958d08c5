# ============================================================================
# ob_trk_model.py : pieces, request format and per-ID response order
# ============================================================================
"""Reference model of the outbound tracker.

Written from the unit's specification: AXI transactions are split into pieces
at 256-byte boundaries, every piece takes a tag, and per AXI ID the R beats
and B responses come back in the order the pieces were accepted, whatever
order the responses arrive in.
"""

from collections import deque
from dataclasses import dataclass, field

# Opcodes and codes of the message format
OPC_RD = 0x10
OPC_WR = 0x11
OPC_WRP = 0x12
OPC_ATM = 0x13
OPC_RD_RSP = 0x20
OPC_WR_RSP = 0x21
OPC_ATM_RSP = 0x22

OKAY = 0
SLVERR = 2
DECERR = 3

ATOP_STORE = 0x10
ATOP_LOAD = 0x20
ATOP_SWAP = 0x30
ATOP_COMPARE = 0x31

BLOCK = 256
PAGE = 4096


def worst(statuses):
    """DECERR > SLVERR > OKAY, which is numeric order of the codes."""
    return max(statuses, default=OKAY)


@dataclass
class Piece:
    seq: int
    write: bool
    atomic: bool
    axi_id: int
    dst: int
    addr: int
    nbm1: int
    full: bool
    line: int
    err: int
    last: bool
    beat_addr: int
    size: int
    beats_m1: int
    wrap_mask: int
    atop: int
    prot: int
    cache: int
    qos: int
    # Filled in as the piece goes through
    requested: bool = False
    outcome: int | None = None
    data: int = 0
    next_beat: int = 0

    @property
    def needs_read_tag(self):
        return (not self.write) or (self.atomic and bool(self.atop & 0x20))

    @property
    def returns_data(self):
        return self.needs_read_tag

    def beat_address(self, index):
        step = 1 << self.size
        mask = self.wrap_mask
        return (self.beat_addr & ~mask & 0xFF) | ((self.beat_addr + index * step) & mask)

    def fields(self):
        return {
            "write": int(self.write),
            "atomic": int(self.atomic),
            "id": self.axi_id,
            "dst": self.dst,
            "addr": self.addr,
            "nbm1": self.nbm1,
            "full": int(self.full),
            "line": self.line,
            "err": self.err,
            "last": int(self.last),
            "beat_addr": self.beat_addr,
            "size": self.size,
            "beats_m1": self.beats_m1,
            "wrap_mask": self.wrap_mask,
            "atop": self.atop,
            "prot": self.prot,
            "cache": self.cache,
            "qos": self.qos,
        }


@dataclass
class Transaction:
    write: bool
    axi_id: int
    pieces: list = field(default_factory=list)


# ----------------------------------------------------------------------------
# Request header
# ----------------------------------------------------------------------------
def expected_request(piece, node_id):
    """Every header field but tag and generation."""
    nq = ((piece.addr & 7) + piece.nbm1 + 1 + 7) >> 3
    if not piece.write:
        opcode, length = OPC_RD, 2
    elif piece.atomic:
        opcode, length = OPC_ATM, 2 + nq
    elif piece.full:
        opcode, length = OPC_WR, 2 + nq
    else:
        opcode, length = OPC_WRP, 2 + nq + 4
    return {
        "opcode": opcode,
        "len": length,
        "dst": piece.dst,
        "src": node_id,
        "nbm1": piece.nbm1,
        "atop": piece.atop if piece.atomic else 0,
        "size": piece.size,
        "prot": piece.prot,
        "addr": piece.addr,
        "cache": piece.cache,
        "qos": piece.qos,
        "zero": 0,
    }


def decode_request(hdr):
    return {
        "opcode": hdr & 0x3F,
        "len": (hdr >> 6) & 0x3F,
        "dst": (hdr >> 12) & 0x3FF,
        "src": (hdr >> 22) & 0x3FF,
        "tag": (hdr >> 32) & 0xFF,
        "gen": (hdr >> 40) & 0xF,
        "nbm1": (hdr >> 44) & 0xFF,
        "atop": (hdr >> 52) & 0x3F,
        "size": (hdr >> 58) & 0x7,
        "prot": (hdr >> 61) & 0x7,
        "addr": (hdr >> 64) & ((1 << 48) - 1),
        "cache": (hdr >> 112) & 0xF,
        "qos": (hdr >> 116) & 0xF,
        "zero": (hdr >> 120) & 0xFF,
    }


def response_header(opcode, dst, src, tag, gen, status, offset, nq):
    length = 1 + (nq if opcode != OPC_WR_RSP and status == OKAY else 0)
    return (
        opcode
        | (length << 6)
        | (dst << 12)
        | (src << 22)
        | (tag << 32)
        | (gen << 40)
        | (status << 44)
        | ((offset & 0xFF) << 46)
    )


# ----------------------------------------------------------------------------
# Reset quarantine
# ----------------------------------------------------------------------------
def reset_quarantine_end(quarantine_before):
    """Index m of the edge Em at which the reset quarantine ends. E2 is the
    first edge at which registers leave their reset values, and
    quarantine_before(m) is QUARANTINE in the cycle before Em. The quarantine
    ends at the first Em with m - 2 >= QUARANTINE, and pieces are taken for
    tag allocation from E(m + 1) on."""
    m = 2
    while m - 2 < quarantine_before(m):
        m += 1
    return m


def reset_first_request(quarantine_before):
    """Index of the edge that begins the cycle in which a piece waiting at
    the end of the reset quarantine is offered to tx_pack. It takes its tags
    in the cycle that begins at E(m + 1), and the request register presents
    it from E(m + 2)."""
    return reset_quarantine_end(quarantine_before) + 1


# ----------------------------------------------------------------------------
# Per-ID order
# ----------------------------------------------------------------------------
class OrderModel:
    """Expected R beats and B responses per AXI ID, in acceptance order."""

    def __init__(self):
        self.reads = {}
        self.writes = {}
        self.r_beats = 0
        self.b_count = 0

    def accept(self, piece, transaction):
        if piece.returns_data:
            self.reads.setdefault(piece.axi_id, deque()).append(piece)
        if piece.write and piece is transaction.pieces[-1]:
            self.writes.setdefault(piece.axi_id, deque()).append(transaction)

    def settle(self, piece, allow_local):
        """A piece delivered without a request seen failed locally."""
        if piece.outcome is not None:
            return
        assert not piece.requested, f"piece {piece.seq} delivered before its response"
        assert allow_local, f"piece {piece.seq} delivered without request or response"
        piece.outcome = SLVERR

    def r_beat(self, rid, data, resp, last, allow_local):
        queue = self.reads.get(rid)
        assert queue, f"R beat for ID {rid:#x} with nothing outstanding"
        piece = queue[0]
        self.settle(piece, allow_local)
        index = piece.next_beat
        assert resp == piece.outcome, (
            f"R ID {rid:#x} piece {piece.seq} beat {index}: resp {resp}, expected {piece.outcome}"
        )
        expect_last = piece.last and index == piece.beats_m1
        assert bool(last) == expect_last, (
            f"R ID {rid:#x} piece {piece.seq} beat {index}: last {last}, expected {expect_last}"
        )
        if piece.outcome == OKAY:
            address = piece.beat_address(index)
            step = 1 << piece.size
            count = step - (address & (step - 1))
            lane = address & 0x7F
            mask = (1 << (8 * count)) - 1
            got = (data >> (8 * lane)) & mask
            want = (piece.data >> (8 * address)) & mask
            assert got == want, (
                f"R ID {rid:#x} piece {piece.seq} beat {index} at {address:#x}: data mismatch"
            )
        piece.next_beat += 1
        self.r_beats += 1
        if piece.next_beat > piece.beats_m1:
            queue.popleft()

    def b_resp(self, bid, resp, allow_local):
        queue = self.writes.get(bid)
        assert queue, f"B for ID {bid:#x} with nothing outstanding"
        transaction = queue.popleft()
        for piece in transaction.pieces:
            self.settle(piece, allow_local)
        expect = worst(p.outcome for p in transaction.pieces)
        assert resp == expect, f"B ID {bid:#x}: resp {resp}, expected {expect}"
        self.b_count += 1

    def pending(self):
        reads = sum(len(q) for q in self.reads.values())
        writes = sum(len(q) for q in self.writes.values())
        return reads, writes


# ----------------------------------------------------------------------------
# AXI transactions to pieces, as ob_axi splits them
# ----------------------------------------------------------------------------
# IDs 0xE8 to 0xEB, none of which the tests use for reads
ATOMIC_ID_BASE = 0xE8
ATOMIC_IDS = 4


class PieceMaker:
    def __init__(self, rng):
        self.rng = rng
        self.seq = 0
        self.page = 1

    def _piece(self, transaction, **kw):
        piece = Piece(seq=self.seq, **kw)
        self.seq += 1
        transaction.pieces.append(piece)
        return piece

    def _attrs(self):
        rng = self.rng
        return {"prot": rng.randrange(8), "cache": rng.randrange(16), "qos": rng.randrange(16)}

    def burst(self, write, axi_id, dst, size, length, wrap=False, unaligned=False,
              err=0, full=True, line_source=None):
        """An INCR or WRAP burst of `length` beats of 2^size bytes in a fresh
        4 KB page, split at every 256-byte boundary."""
        rng = self.rng
        step = 1 << size
        total = step * length
        base = self.page * PAGE
        self.page += 1
        transaction = Transaction(write=write, axi_id=axi_id)
        attrs = self._attrs()

        if wrap:
            start = base + rng.randrange(0, PAGE, total) + rng.randrange(length) * step
            container = start & ~(total - 1)
            if total < BLOCK:
                segments = [(start, container + total, total - 1, [start])]
            else:
                segments = []
                for low, high in ((start, container + total), (container, start)):
                    segments.append((low, high, 0xFF, None))
        else:
            room = PAGE - total
            offset = rng.randrange(0, room + 1, step) if room >= 0 else 0
            start = base + offset
            if unaligned and step > 1:
                start += rng.randrange(1, step)
            segments = [(start, (start & ~(step - 1)) + total, 0xFF, None)]

        beats = []
        for low, high, mask, _ in segments:
            if mask != 0xFF:
                # One piece, the whole container, beats in wrap order
                beats.append((low & ~mask, high - 1, low, length, mask))
                continue
            address = low
            while address < high:
                block_end = (address & ~(BLOCK - 1)) + BLOCK
                end = min(high, block_end)
                first = address
                count = ((end - 1) - (first & ~(step - 1))) // step + 1
                beats.append((first, end - 1, first, count, 0xFF))
                address = end

        for index, (first, last_byte, beat_start, count, mask) in enumerate(beats):
            line = line_source() if (write and not err and line_source) else 0
            self._piece(
                transaction,
                write=write,
                atomic=False,
                axi_id=axi_id,
                dst=dst,
                addr=first,
                nbm1=last_byte - first,
                full=full,
                line=line,
                err=err,
                last=index == len(beats) - 1,
                beat_addr=beat_start & 0xFF,
                size=size,
                beats_m1=count - 1,
                wrap_mask=mask,
                atop=0,
                **attrs,
            )
        return transaction

    def atomic(self, axi_id, dst, atop, size, err=0, line_source=None):
        """AXI5 requires the ID of an atomic to be unique among outstanding
        transactions, and the order of its R beat against reads of its ID is
        not specified, so atomics are moved to IDs that no read uses."""
        axi_id = ATOMIC_ID_BASE | (axi_id % ATOMIC_IDS)
        rng = self.rng
        step = 1 << size
        base = self.page * PAGE
        self.page += 1
        addr = base + rng.randrange(0, PAGE, step)
        transaction = Transaction(write=True, axi_id=axi_id)
        self._piece(
            transaction,
            write=True,
            atomic=True,
            axi_id=axi_id,
            dst=dst,
            addr=addr,
            nbm1=step - 1,
            full=True,
            line=line_source() if (not err and line_source) else 0,
            err=err,
            last=True,
            beat_addr=addr & 0xFF,
            size=size,
            beats_m1=0,
            wrap_mask=0xFF,
            atop=atop,
            **self._attrs(),
        )
        return transaction
