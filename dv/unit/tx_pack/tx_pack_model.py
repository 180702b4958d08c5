# ============================================================================
# tx_pack_model.py : message encoding, packing rules and flit parser
# ============================================================================
"""Reference model of the transmit packer, written from the message and packing
rules of the specification. It builds the expected quanta of every message,
plans flit bodies for messages that are all staged, and parses emitted bodies
back into messages while checking the packing rules."""

from collections import deque

QUANT_BITS = 64
QUANT_MASK = (1 << QUANT_BITS) - 1
BODY_QUANTA = 15
LINE_QUANTA = 32

VC_REQ, VC_RSP, VC_MGT = 1, 2, 3
VCS = (VC_REQ, VC_RSP, VC_MGT)
VC_NAMES = {VC_REQ: "REQ", VC_RSP: "RSP", VC_MGT: "MGT"}
HEADER_QUANTA = {VC_REQ: 2, VC_RSP: 1, VC_MGT: 4}
# Strict priority, highest first
PRIORITY = (VC_MGT, VC_RSP, VC_REQ)

OPC_RD, OPC_WR, OPC_WRP, OPC_ATM = 0x10, 0x11, 0x12, 0x13
OPC_RD_RSP, OPC_WR_RSP, OPC_ATM_RSP = 0x20, 0x21, 0x22
OPC_MGT_REQ, OPC_MGT_RSP, OPC_MGT_NTF, OPC_MGT_NTF_ACK = 0x30, 0x31, 0x32, 0x33
ATOP_STORE = 0b01


class PackingError(AssertionError):
    """An emitted body breaks a packing rule."""


def quanta_of(value, count):
    return [(value >> (QUANT_BITS * i)) & QUANT_MASK for i in range(count)]


def data_quanta(addr, nbytes):
    return ((addr & 7) + nbytes + 7) >> 3


# ----------------------------------------------------------------------------
# Messages
# ----------------------------------------------------------------------------
class Message:
    """One message: its VC, its quanta as they must appear on the link, and
    the fields a test needs (tag, write flag, line)."""

    def __init__(self, vc, quanta, **fields):
        self.vc = vc
        self.quanta = list(quanta)
        self.tag = fields.get("tag")
        self.write = fields.get("write", False)
        self.line = fields.get("line")
        self.needs_line = fields.get("needs_line", False)
        self.hdr = fields.get("hdr")
        self.data = fields.get("data")
        self.msg = fields.get("msg")
        self.uid = fields.get("uid")
        self.accepted = None
        self.presented = None

    def __len__(self):
        return len(self.quanta)

    def __repr__(self):
        return f"{VC_NAMES[self.vc]}#{self.uid}(len {len(self.quanta)})"


def q0_common(opcode, length, dst, src):
    return opcode | (length << 6) | (dst << 12) | (src << 22)


def make_request(opcode, addr, nbytes, tag, line, line_value, rng, atop=0, size=0):
    """Request header and expected body. line_value = (data 2048 bits, mask
    256 bits) of the outbound write line; only WR, WRP and ATM use it."""
    nq = data_quanta(addr, nbytes) if opcode != OPC_RD else 0
    length = 2 + nq + (4 if opcode == OPC_WRP else 0)
    dst, src = rng.randrange(1024), rng.randrange(1024)
    q0 = q0_common(opcode, length, dst, src)
    q0 |= (tag << 32) | (rng.randrange(16) << 40) | ((nbytes - 1) << 44)
    q0 |= (atop << 52) | (size << 58) | (rng.randrange(8) << 61)
    q1 = addr | (rng.randrange(16) << 48) | (rng.randrange(16) << 52)
    hdr = q0 | (q1 << 64)
    quanta = [q0, q1]
    if opcode != OPC_RD:
        data, mask = line_value
        first = (addr >> 3) & 31
        assert first + nq <= LINE_QUANTA
        line_quanta = quanta_of(data, LINE_QUANTA)
        quanta += line_quanta[first : first + nq]
        if opcode == OPC_WRP:
            quanta += quanta_of(mask, 4)
    write = opcode in (OPC_WR, OPC_WRP) or (opcode == OPC_ATM and (atop >> 4) == ATOP_STORE)
    return Message(
        VC_REQ,
        quanta,
        tag=tag,
        write=write,
        line=line,
        needs_line=opcode != OPC_RD,
        hdr=hdr,
    )


def make_response(opcode, offset, nbytes, tag, rng, status=0):
    """Response header and its line; data quanta start at offset[7:3]."""
    data = rng.getrandbits(LINE_QUANTA * QUANT_BITS)
    nq = data_quanta(offset, nbytes) if (opcode != OPC_WR_RSP and status == 0) else 0
    length = 1 + nq
    q0 = q0_common(opcode, length, rng.randrange(1024), rng.randrange(1024))
    q0 |= (tag << 32) | (rng.randrange(16) << 40) | (status << 44) | (offset << 46)
    first = (offset >> 3) & 31
    quanta = [q0] + quanta_of(data, LINE_QUANTA)[first : first + nq]
    return Message(VC_RSP, quanta, tag=tag, hdr=q0, data=data)


def make_management(rng, opcode=None):
    opcode = opcode if opcode is not None else rng.choice(
        (OPC_MGT_REQ, OPC_MGT_RSP, OPC_MGT_NTF, OPC_MGT_NTF_ACK)
    )
    q0 = q0_common(opcode, 5, rng.randrange(1024), rng.randrange(1024))
    q0 |= rng.randrange(2) << 32 | rng.randrange(4) << 33 | rng.randrange(1 << 16) << 48
    rest = [rng.getrandbits(64) for _ in range(4)]
    quanta = [q0] + rest
    msg = sum(q << (64 * i) for i, q in enumerate(quanta))
    return Message(VC_MGT, quanta, msg=msg)


def random_request(rng, tag, line, line_value, kind=None):
    kind = kind or rng.choice(("RD", "WR", "WRP", "ATM"))
    if kind == "ATM":
        size = rng.randrange(4)
        nbytes = 1 << size
        addr = rng.randrange(1 << 40) & ~0xFF | (rng.randrange(256 // nbytes) * nbytes)
        atop = rng.choice((0x10 | rng.randrange(16), 0x20 | rng.randrange(16), 0x30, 0x31))
        return make_request(OPC_ATM, addr, nbytes, tag, line, line_value, rng, atop, size)
    block = rng.randrange(1 << 40) & ~0xFF
    start = rng.randrange(256)
    nbytes = rng.randint(1, 256 - start)
    opcode = {"RD": OPC_RD, "WR": OPC_WR, "WRP": OPC_WRP}[kind]
    return make_request(opcode, block | start, nbytes, tag, line, line_value, rng)


def random_response(rng, tag):
    opcode = rng.choice((OPC_RD_RSP, OPC_WR_RSP, OPC_ATM_RSP))
    offset = rng.randrange(256)
    nbytes = rng.randint(1, 256 - offset)
    status = 0 if rng.random() < 0.85 else rng.choice((2, 3))
    return make_response(opcode, offset, nbytes, tag, rng, status)


# ----------------------------------------------------------------------------
# Placement rules
# ----------------------------------------------------------------------------
def eligible(vc, length, position, started, completed):
    """A new message of vc may start at position of the current body."""
    if vc in started:
        return False
    if position + HEADER_QUANTA[vc] > BODY_QUANTA:
        return False
    if vc in completed and position + length <= BODY_QUANTA:
        return False
    return True


def plan_flits(queues, credits):
    """Bodies for messages that are all staged from the start, with the given
    credits per VC and no new arrivals. Returns a list of lists of quanta."""
    queues = {vc: deque(queues.get(vc, ())) for vc in VCS}
    credits = dict(credits)
    flits = []
    progress = None  # (vc, remaining quanta)
    while progress or any(queues[vc] and credits[vc] > 0 for vc in VCS):
        body, started, completed = [], set(), set()
        if progress:
            vc, rest = progress
            take = rest[:BODY_QUANTA]
            body += take
            progress = (vc, rest[BODY_QUANTA:]) if len(rest) > BODY_QUANTA else None
            if progress is None:
                completed.add(vc)
        while progress is None and len(body) < BODY_QUANTA:
            pick = None
            for vc in PRIORITY:
                if queues[vc] and credits[vc] > 0 and eligible(
                    vc, len(queues[vc][0]), len(body), started, completed
                ):
                    pick = vc
                    break
            if pick is None:
                break
            message = queues[pick].popleft()
            credits[pick] -= 1
            started.add(pick)
            room = BODY_QUANTA - len(body)
            body += message.quanta[:room]
            if len(message) > room:
                progress = (pick, message.quanta[room:])
            else:
                completed.add(pick)
        flits.append(body + [0] * (BODY_QUANTA - len(body)))
    return flits


# ----------------------------------------------------------------------------
# Parser of emitted bodies
# ----------------------------------------------------------------------------
class Segment:
    def __init__(self, vc, position, continuation, header):
        self.vc = vc
        self.position = position
        self.continuation = continuation
        self.header = header


class FlitParser:
    """Splits bodies into messages and checks every packing rule: header fits,
    one start and one completion per VC per flit, continuation first, zero
    padding only after the last segment."""

    def __init__(self):
        self.progress = None  # [vc, quanta so far, total length]
        self.flits = 0

    def reset(self):
        self.progress = None

    def feed(self, body):
        """body: list of 15 quanta. Returns (completed messages as (vc, quanta),
        list of Segment starts in this flit, set of VCs completed)."""
        self.flits += 1
        done, starts = [], []
        started, completed = set(), set()
        position = 0
        if self.progress:
            vc, quanta, total = self.progress
            take = min(total - len(quanta), BODY_QUANTA)
            quanta += body[:take]
            position = take
            if len(quanta) == total:
                done.append((vc, quanta))
                completed.add(vc)
                self.progress = None
        while self.progress is None and position < BODY_QUANTA:
            q0 = body[position]
            if q0 == 0:
                if any(body[position:]):
                    raise PackingError(
                        f"flit {self.flits}: nonzero quantum after padding at {position}"
                    )
                break
            opcode = q0 & 0x3F
            vc = opcode >> 4
            length = (q0 >> 6) & 0x3F
            if vc not in VCS:
                raise PackingError(f"flit {self.flits}: bad opcode {opcode:#x} at {position}")
            if length < HEADER_QUANTA[vc]:
                raise PackingError(f"flit {self.flits}: length {length} shorter than header")
            if position + HEADER_QUANTA[vc] > BODY_QUANTA:
                raise PackingError(
                    f"flit {self.flits}: {VC_NAMES[vc]} header at {position} does not fit"
                )
            if vc in started:
                raise PackingError(f"flit {self.flits}: second {VC_NAMES[vc]} start")
            started.add(vc)
            starts.append(Segment(vc, position, False, q0))
            take = min(length, BODY_QUANTA - position)
            quanta = list(body[position : position + take])
            position += take
            if take == length:
                if vc in completed:
                    raise PackingError(f"flit {self.flits}: second {VC_NAMES[vc]} completion")
                completed.add(vc)
                done.append((vc, quanta))
            else:
                self.progress = [vc, quanta, length]
        return done, starts, completed


def body_quanta(value):
    return quanta_of(value, BODY_QUANTA)
