# ============================================================================
# flit.py : flit, CTRL body and message encoding, packing rules
# ============================================================================
"""Flits and messages as the interface specification defines them.

A flit is 128 bytes with byte i on bus bits [8i+7:8i]. Message encodings are
plain integers of len * 64 bits split into 64-bit quanta.
"""

from __future__ import annotations

import zlib
from dataclasses import dataclass, field as dc_field
from typing import Optional

from . import defs as D

QUANTUM_MASK = (1 << 64) - 1
BODY_Q = D.BODY_QUANTA


class FormatError(Exception):
    """A message or CTRL body does not follow the specification."""


class PackingViolation(Exception):
    """A flit body breaks a packing rule."""


# ----------------------------------------------------------------------------
# Flit header and CRC
# ----------------------------------------------------------------------------
@dataclass
class Header:
    kind: int = D.KIND_DATA
    seq: int = 0
    ack: int = 0
    nak: int = 0
    cvc: int = D.VC_NONE
    ccnt: int = 0

    def encode(self) -> int:
        return (
            D.put(self.kind, D.FH_KIND, 1)
            | D.put(self.seq, D.FH_SEQ_LSB, D.SEQ_W)
            | D.put(self.ack, D.FH_ACK_LSB, D.SEQ_W)
            | D.put(self.nak, D.FH_NAK, 1)
            | D.put(self.cvc, D.FH_CVC_LSB, D.VC_W)
            | D.put(self.ccnt, D.FH_CCNT_LSB, D.CCNT_W)
        )

    @classmethod
    def decode(cls, word: int) -> "Header":
        return cls(
            kind=D.field(word, D.FH_KIND, 1),
            seq=D.field(word, D.FH_SEQ_LSB, D.SEQ_W),
            ack=D.field(word, D.FH_ACK_LSB, D.SEQ_W),
            nak=D.field(word, D.FH_NAK, 1),
            cvc=D.field(word, D.FH_CVC_LSB, D.VC_W),
            ccnt=D.field(word, D.FH_CCNT_LSB, D.CCNT_W),
        )


def crc_of(flit: bytes) -> int:
    return zlib.crc32(bytes(flit[0 : D.FLIT_BYTES - 4]))


def crc_ok(flit: bytes) -> bool:
    return crc_of(flit) == int.from_bytes(flit[D.FLIT_BYTES - 4 :], "little")


def build_flit(header: Header, quanta) -> bytes:
    quanta = list(quanta)
    if len(quanta) > BODY_Q:
        raise FormatError(f"{len(quanta)} quanta do not fit in a body")
    quanta += [0] * (BODY_Q - len(quanta))
    raw = header.encode().to_bytes(4, "little")
    raw += b"".join((q & QUANTUM_MASK).to_bytes(8, "little") for q in quanta)
    return raw + crc_of(raw + b"\0\0\0\0").to_bytes(4, "little")


def split_flit(flit: bytes):
    """Return (header, fifteen body quanta)."""
    if len(flit) != D.FLIT_BYTES:
        raise FormatError(f"flit of {len(flit)} bytes")
    header = Header.decode(int.from_bytes(flit[0:4], "little"))
    quanta = [int.from_bytes(flit[4 + 8 * i : 12 + 8 * i], "little") for i in range(BODY_Q)]
    return header, quanta


def flit_to_int(flit: bytes) -> int:
    return int.from_bytes(flit, "little")


def int_to_flit(value: int) -> bytes:
    return value.to_bytes(D.FLIT_BYTES, "little")


def corrupt(flit: bytes, bit: int) -> bytes:
    raw = bytearray(flit)
    raw[bit // 8] ^= 1 << (bit % 8)
    return bytes(raw)


# ----------------------------------------------------------------------------
# CTRL bodies
# ----------------------------------------------------------------------------
@dataclass
class Ctrl:
    type: int = D.CTRL_IDLE
    state: int = D.LST_UP
    epoch: int = 0
    peer_epoch: int = 0
    version: int = D.LINK_VERSION
    capabilities: int = 0
    free: dict = dc_field(default_factory=dict)
    resume_ack: int = 0
    round: int = 0
    echo: int = 0

    def quanta(self) -> list:
        q0 = (
            D.put(self.type, D.CQ_TYPE_LSB, 4)
            | D.put(self.state, D.CQ_STATE_LSB, D.LST_W)
            | D.put(self.epoch, D.CQ_EPOCH_LSB, D.EPOCH_W)
            | D.put(self.peer_epoch, D.CQ_PEPOCH_LSB, D.EPOCH_W)
            | D.put(D.CTRL_MAGIC, D.CQ_MAGIC_LSB, 16)
        )
        body = q0
        if self.type == D.CTRL_PARAM:
            body |= (
                D.put(self.version, D.CP_VER_LSB, 8)
                | D.put(self.capabilities, D.CP_CAP_LSB, 8)
                | D.put(self.free.get(D.VC_REQ, 0), D.CP_ADV_REQ_LSB, D.ADV_W)
                | D.put(self.free.get(D.VC_RSP, 0), D.CP_ADV_RSP_LSB, D.ADV_W)
                | D.put(self.free.get(D.VC_MGT, 0), D.CP_ADV_MGT_LSB, D.ADV_W)
            )
        elif self.type == D.CTRL_RESUME:
            body |= (
                D.put(self.resume_ack, D.CR_ACK_LSB, D.SEQ_W)
                | D.put(self.round, D.CR_ROUND, 1)
                | D.put(self.echo, D.CR_ECHO, 1)
            )
        return [body & QUANTUM_MASK, body >> 64] + [0] * (BODY_Q - 2)

    @classmethod
    def decode(cls, quanta) -> Optional["Ctrl"]:
        """None for a body the receiver must ignore (magic or type wrong)."""
        q0 = quanta[0]
        body = q0 | (quanta[1] << 64)
        ctrl_type = D.field(q0, D.CQ_TYPE_LSB, 4)
        if D.field(q0, D.CQ_MAGIC_LSB, 16) != D.CTRL_MAGIC:
            return None
        if ctrl_type not in (D.CTRL_IDLE, D.CTRL_PARAM, D.CTRL_RESUME):
            return None
        ctrl = cls(
            type=ctrl_type,
            state=D.field(q0, D.CQ_STATE_LSB, D.LST_W),
            epoch=D.field(q0, D.CQ_EPOCH_LSB, D.EPOCH_W),
            peer_epoch=D.field(q0, D.CQ_PEPOCH_LSB, D.EPOCH_W),
        )
        if ctrl_type == D.CTRL_PARAM:
            ctrl.version = D.field(body, D.CP_VER_LSB, 8)
            ctrl.capabilities = D.field(body, D.CP_CAP_LSB, 8)
            ctrl.free = {
                D.VC_REQ: D.field(body, D.CP_ADV_REQ_LSB, D.ADV_W),
                D.VC_RSP: D.field(body, D.CP_ADV_RSP_LSB, D.ADV_W),
                D.VC_MGT: D.field(body, D.CP_ADV_MGT_LSB, D.ADV_W),
            }
        elif ctrl_type == D.CTRL_RESUME:
            ctrl.resume_ack = D.field(body, D.CR_ACK_LSB, D.SEQ_W)
            ctrl.round = D.field(body, D.CR_ROUND, 1)
            ctrl.echo = D.field(body, D.CR_ECHO, 1)
        return ctrl

    def reserved_clear(self, quanta) -> bool:
        """True when every bit the specification leaves unlisted is zero."""
        return all(q == e for q, e in zip(quanta, self.quanta()))


# ----------------------------------------------------------------------------
# Messages
# ----------------------------------------------------------------------------
def data_quanta(addr: int, nbytes: int) -> int:
    return ((addr % 8) + nbytes + 7) // 8


def _bytes_to_quanta(data: bytes, start: int, nquanta: int, fill: int = 0) -> list:
    """Place data (bytes from byte address start) on 8-byte lanes."""
    base = start & ~7
    raw = bytearray([fill]) * (8 * nquanta)
    raw[start - base : start - base + len(data)] = data
    return [int.from_bytes(raw[8 * i : 8 * i + 8], "little") for i in range(nquanta)]


def _quanta_to_bytes(quanta, start: int, nbytes: int) -> bytes:
    raw = b"".join(q.to_bytes(8, "little") for q in quanta)
    off = start & 7
    return bytes(raw[off : off + nbytes])


def _q0(opcode: int, length: int, dst: int, src: int) -> int:
    return (
        D.put(opcode, D.MQ_OPC_LSB, D.MQ_OPC_W)
        | D.put(length, D.MQ_LEN_LSB, D.QLEN_W)
        | D.put(dst, D.MQ_DST_LSB, D.NODE_W)
        | D.put(src, D.MQ_SRC_LSB, D.NODE_W)
    )


def _split(value: int, nquanta: int) -> list:
    return [(value >> (64 * i)) & QUANTUM_MASK for i in range(nquanta)]


def _join(quanta) -> int:
    value = 0
    for i, q in enumerate(quanta):
        value |= q << (64 * i)
    return value


@dataclass
class Request:
    opcode: int
    dst: int
    src: int
    tag: int
    gen: int
    addr: int
    nbytes: int
    size: int = 0
    atop: int = 0
    prot: int = 0
    cache: int = 0
    qos: int = 0
    data: bytes = b""
    mask: int = 0
    fill: int = 0

    vc = D.VC_REQ

    @property
    def data_start(self) -> int:
        if self.opcode == D.OPC_ATM:
            return self.addr & ~((1 << self.size) - 1)
        return self.addr

    @property
    def nq(self) -> int:
        if self.opcode == D.OPC_RD:
            return 0
        return data_quanta(self.data_start, self.nbytes)

    @property
    def length(self) -> int:
        extra = D.REQ_MASK_QUANTA if self.opcode == D.OPC_WRP else 0
        return D.REQ_HDR_QUANTA + self.nq + extra

    @property
    def read_tag(self) -> bool:
        """RD and data-returning atomics hold read tags."""
        return self.opcode == D.OPC_RD or (
            self.opcode == D.OPC_ATM and (self.atop >> 4) != D.ATOP_STORE
        )

    def quanta(self) -> list:
        header = (
            _q0(self.opcode, self.length, self.dst, self.src)
            | D.put(self.tag, D.RQ_TAG_LSB, D.TAG_W)
            | D.put(self.gen, D.RQ_GEN_LSB, D.GEN_W)
            | D.put(self.nbytes - 1, D.RQ_NBM1_LSB, 8)
            | D.put(self.atop, D.RQ_ATOP_LSB, 6)
            | D.put(self.size, D.RQ_SIZE_LSB, 3)
            | D.put(self.prot, D.RQ_PROT_LSB, 3)
            | D.put(self.addr, D.RQ_ADDR_LSB, D.ADDR_W)
            | D.put(self.cache, D.RQ_CACHE_LSB, 4)
            | D.put(self.qos, D.RQ_QOS_LSB, 4)
        )
        out = _split(header, D.REQ_HDR_QUANTA)
        if self.opcode != D.OPC_RD:
            if len(self.data) != self.nbytes:
                raise FormatError(f"request data of {len(self.data)} bytes, nbytes {self.nbytes}")
            out += _bytes_to_quanta(self.data, self.data_start, self.nq, self.fill)
        if self.opcode == D.OPC_WRP:
            out += _split(self.mask, D.REQ_MASK_QUANTA)
        return out


@dataclass
class Response:
    opcode: int
    dst: int
    src: int
    tag: int
    gen: int
    status: int = 0
    offset: int = 0
    data: bytes = b""  # bytes of whole quanta from block offset (offset & ~7)

    vc = D.VC_RSP

    @property
    def length(self) -> int:
        return 1 + len(self.data) // 8

    def quanta(self) -> list:
        if len(self.data) % 8:
            raise FormatError("response data must be whole quanta")
        header = (
            _q0(self.opcode, self.length, self.dst, self.src)
            | D.put(self.tag, D.RS_TAG_LSB, D.TAG_W)
            | D.put(self.gen, D.RS_GEN_LSB, D.GEN_W)
            | D.put(self.status, D.RS_STAT_LSB, 2)
            | D.put(self.offset, D.RS_OFFS_LSB, 8)
        )
        data = [int.from_bytes(self.data[i : i + 8], "little") for i in range(0, len(self.data), 8)]
        return [header] + data

    def range_bytes(self, addr: int, nbytes: int) -> bytes:
        """The bytes of [addr, addr + nbytes) from the data quanta."""
        start = (addr & 0xFF) - (self.offset & ~7)
        return self.data[start : start + nbytes]


@dataclass
class Mgt:
    opcode: int
    dst: int = 0
    src: int = 0
    path: int = 0
    op: int = 0
    status: int = 0
    tid: int = 0
    manager: int = 0
    paddr: int = 0
    route: list = dc_field(default_factory=list)
    value: int = 0

    vc = D.VC_MGT
    length = D.MGT_MSG_QUANTA

    def quanta(self) -> list:
        if len(self.route) > D.MG_ROUTE_BYTES:
            raise FormatError("route longer than 15 bytes")
        route = 0
        for k, byte in enumerate(self.route):
            route |= (byte & 0xFF) << (8 * k)
        word = (
            _q0(self.opcode, self.length, self.dst, self.src)
            | D.put(self.path, D.MG_PATH, 1)
            | D.put(self.op, D.MG_OP_LSB, 3)
            | D.put(self.status, D.MG_STAT_LSB, 2)
            | D.put(self.tid, D.MG_TID_LSB, 16)
            | D.put(self.manager, D.MG_MGR_LSB, D.MG_MGR_W)
            | D.put(self.paddr, D.MG_PADDR_LSB, D.MG_PADDR_W)
            | D.put(len(self.route), D.MG_RLEN_LSB, 8)
            | (route << D.MG_ROUTE_LSB)
            | D.put(self.value, D.MG_VALUE_LSB, 64)
        )
        return _split(word, D.MGT_MSG_QUANTA)


REQ_OPCODES = (D.OPC_RD, D.OPC_WR, D.OPC_WRP, D.OPC_ATM)
RSP_OPCODES = (D.OPC_RD_RSP, D.OPC_WR_RSP, D.OPC_ATM_RSP)
MGT_OPCODES = (D.OPC_MGT_REQ, D.OPC_MGT_RSP, D.OPC_MGT_NTF, D.OPC_MGT_NTF_ACK)
LISTED_OPCODES = REQ_OPCODES + RSP_OPCODES + MGT_OPCODES

ATOMIC_CLASSES = (D.ATOP_STORE, D.ATOP_LOAD)


def atop_valid(atop: int) -> bool:
    return (atop >> 4) in ATOMIC_CLASSES or atop in (D.ATOP_SWAP, D.ATOP_COMPARE)


def message_length(q0: int) -> int:
    return D.field(q0, D.MQ_LEN_LSB, D.QLEN_W)


def decode_message(quanta):
    """Decode one whole message. Raises FormatError for a malformed one."""
    q0 = quanta[0]
    opcode = D.field(q0, D.MQ_OPC_LSB, D.MQ_OPC_W)
    length = message_length(q0)
    if len(quanta) != length:
        raise FormatError(f"message of {len(quanta)} quanta, len {length}")
    dst = D.field(q0, D.MQ_DST_LSB, D.NODE_W)
    src = D.field(q0, D.MQ_SRC_LSB, D.NODE_W)
    word = _join(quanta)
    if opcode in REQ_OPCODES:
        if length < D.REQ_HDR_QUANTA:
            raise FormatError("request shorter than its header")
        msg = Request(
            opcode=opcode,
            dst=dst,
            src=src,
            tag=D.field(word, D.RQ_TAG_LSB, D.TAG_W),
            gen=D.field(word, D.RQ_GEN_LSB, D.GEN_W),
            nbytes=D.field(word, D.RQ_NBM1_LSB, 8) + 1,
            atop=D.field(word, D.RQ_ATOP_LSB, 6),
            size=D.field(word, D.RQ_SIZE_LSB, 3),
            prot=D.field(word, D.RQ_PROT_LSB, 3),
            addr=D.field(word, D.RQ_ADDR_LSB, D.ADDR_W),
            cache=D.field(word, D.RQ_CACHE_LSB, 4),
            qos=D.field(word, D.RQ_QOS_LSB, 4),
        )
        problem = request_problem(msg, length)
        if problem:
            raise FormatError(problem)
        if opcode != D.OPC_RD:
            body = quanta[D.REQ_HDR_QUANTA : D.REQ_HDR_QUANTA + msg.nq]
            msg.data = _quanta_to_bytes(body, msg.data_start, msg.nbytes)
        if opcode == D.OPC_WRP:
            msg.mask = _join(quanta[D.REQ_HDR_QUANTA + msg.nq :])
        return msg
    if opcode in RSP_OPCODES:
        msg = Response(
            opcode=opcode,
            dst=dst,
            src=src,
            tag=D.field(word, D.RS_TAG_LSB, D.TAG_W),
            gen=D.field(word, D.RS_GEN_LSB, D.GEN_W),
            status=D.field(word, D.RS_STAT_LSB, 2),
            offset=D.field(word, D.RS_OFFS_LSB, 8),
        )
        msg.data = b"".join(q.to_bytes(8, "little") for q in quanta[1:])
        if opcode == D.OPC_WR_RSP and length != 1:
            raise FormatError("WR_RSP with data")
        if msg.status != 0 and length != 1:
            raise FormatError("error response with data")
        if (msg.offset >> 3) + length - 1 > D.LINE_QUANTA:
            raise FormatError("response data past its 256-byte block")
        return msg
    if opcode in MGT_OPCODES:
        if length != D.MGT_MSG_QUANTA:
            raise FormatError(f"management message of len {length}")
        rlen = D.field(word, D.MG_RLEN_LSB, 8)
        if rlen > D.MG_ROUTE_BYTES:
            raise FormatError(f"route length {rlen}")
        route = [D.field(word, D.MG_ROUTE_LSB + 8 * k, 8) for k in range(rlen)]
        return Mgt(
            opcode=opcode,
            dst=dst,
            src=src,
            path=D.field(word, D.MG_PATH, 1),
            op=D.field(word, D.MG_OP_LSB, 3),
            status=D.field(word, D.MG_STAT_LSB, 2),
            tid=D.field(word, D.MG_TID_LSB, 16),
            manager=D.field(word, D.MG_MGR_LSB, D.MG_MGR_W),
            paddr=D.field(word, D.MG_PADDR_LSB, D.MG_PADDR_W),
            route=route,
            value=D.field(word, D.MG_VALUE_LSB, 64),
        )
    raise FormatError(f"opcode {opcode:#x} is not listed")


def request_problem(msg: Request, length: int) -> str:
    """Why a request is not well formed (step 2 of inbound execution), or ''."""
    if msg.opcode == D.OPC_ATM:
        if not atop_valid(msg.atop):
            return f"AWATOP {msg.atop:#04x} not supported"
        if msg.size > 5 or msg.nbytes != 1 << msg.size:
            return "atomic nbytes is not 2^size"
    elif msg.atop != 0:
        return "atop set on a plain request"
    start = msg.data_start
    if (start % 256) + msg.nbytes > 256:
        return "range crosses a 256-byte block"
    if length != msg.length:
        return f"len {length} does not match {msg.length}"
    return ""


# ----------------------------------------------------------------------------
# Packing
# ----------------------------------------------------------------------------
class Packer:
    """Packs messages of three VCs into DATA flit bodies under the three rules.

    Placement is free within the rules. With an rng the packer also stops
    early, pads, and rotates the VC order, so a receiver meets many legal
    placements.
    """

    ORDER = (D.VC_MGT, D.VC_RSP, D.VC_REQ)

    def __init__(self, rng=None, pad_chance=0.0, shuffle=False):
        self.queues = {vc: [] for vc in D.VCS}
        self.current = None  # (vc, message, quanta, position)
        self.rng = rng
        self.pad_chance = pad_chance
        self.shuffle = shuffle

    def push(self, msg):
        self.queues[msg.vc].append((msg, msg.quanta()))

    def pending(self) -> bool:
        return self.current is not None or any(self.queues.values())

    def in_progress(self) -> bool:
        return self.current is not None

    def drop_all(self, keep=()):
        """Loss clean-up: drop the message in progress and queued VCs not in keep."""
        dropped = []
        if self.current is not None:
            dropped.append(self.current[1])
            self.current = None
        for vc in D.VCS:
            if vc not in keep:
                dropped += [m for m, _ in self.queues[vc]]
                self.queues[vc] = []
        return dropped

    def next_body(self, credits: dict):
        """Fill one body. Consumes credits in place. Returns (quanta, started, completed)."""
        body = []
        starts, completes = set(), set()
        started, completed = [], []
        if self.current is not None:
            vc, msg, quanta, position = self.current
            take = quanta[position : position + BODY_Q]
            body += take
            if position + len(take) == len(quanta):
                completes.add(vc)
                completed.append(msg)
                self.current = None
            else:
                self.current = (vc, msg, quanta, position + len(take))
                return body, started, completed
        order = list(self.ORDER)
        if self.shuffle and self.rng is not None:
            self.rng.shuffle(order)
        while len(body) < BODY_Q:
            if self.rng is not None and body and self.rng.random() < self.pad_chance:
                break
            placed = False
            for vc in order:
                if not self.queues[vc] or credits.get(vc, 0) <= 0 or vc in starts:
                    continue
                msg, quanta = self.queues[vc][0]
                if len(body) + D.HDR_QUANTA[vc] > BODY_Q:
                    continue
                fits = len(body) + len(quanta) <= BODY_Q
                if fits and vc in completes:
                    continue
                self.queues[vc].pop(0)
                credits[vc] -= 1
                starts.add(vc)
                started.append(msg)
                room = BODY_Q - len(body)
                body += quanta[:room]
                if fits:
                    completes.add(vc)
                    completed.append(msg)
                else:
                    self.current = (vc, msg, quanta, room)
                placed = True
                break
            if not placed or self.current is not None:
                break
        return body, started, completed



class Unpacker:
    """Splits DATA flit bodies into messages and checks the packing rules.

    violations collects rule breaks, malformed collects dropped messages.
    """

    def __init__(self, strict=False):
        self.current = None  # (quanta so far, length)
        self.violations = []
        self.malformed = []
        self.strict = strict

    def reset(self):
        self.current = None

    def _violate(self, text):
        self.violations.append(text)
        if self.strict:
            raise PackingViolation(text)

    def feed(self, quanta) -> list:
        """Parse one body. Returns the messages completed in it."""
        out = []
        starts, completes = set(), set()
        pos = 0
        if self.current is not None:
            done, length = self.current
            take = quanta[: length - len(done)]
            done = done + take
            pos = len(take)
            if len(done) == length:
                self.current = None
                self._emit(done, out)
                completes.add(D.opcode_vc(done[0] & 0x3F))
            else:
                self.current = (done, length)
                return out
        while pos < BODY_Q:
            q = quanta[pos]
            if q == 0:
                if any(quanta[pos:]):
                    self._violate(f"nonzero quantum after padding at {pos}")
                break
            opcode = q & 0x3F
            if opcode not in LISTED_OPCODES:
                self.malformed.append(("opcode", opcode))
                break
            vc = D.opcode_vc(opcode)
            length = message_length(q)
            hdr = D.HDR_QUANTA[vc]
            if pos + hdr > BODY_Q:
                self._violate(f"{D.VC_NAMES[vc]} header at {pos} does not fit")
            if vc in starts:
                self._violate(f"second {D.VC_NAMES[vc]} start in one flit")
            starts.add(vc)
            if length < hdr:
                self.malformed.append(("len", length))
                self._violate(f"len {length} shorter than its header")
                break
            if pos + length <= BODY_Q:
                if vc in completes:
                    self._violate(f"second {D.VC_NAMES[vc]} completion in one flit")
                completes.add(vc)
                self._emit(quanta[pos : pos + length], out)
                pos += length
            else:
                self.current = (list(quanta[pos:]), length)
                break
        return out

    def _emit(self, quanta, out):
        try:
            out.append(decode_message(list(quanta)))
        except FormatError as error:
            out.append(MalformedMessage(list(quanta), str(error)))


@dataclass
class MalformedMessage:
    quanta: list
    reason: str

    @property
    def vc(self):
        return D.opcode_vc(self.quanta[0] & 0x3F)
