# ============================================================================
# rx_unpk_model.py : message builder, flit packer and delivery model
# ============================================================================
"""Reference model for dsl_rx_unpk written from the message and packing
rules of the interface specification. Messages are built as lists of 64-bit
quanta together with what the unpacker must deliver for them. The packer
places message streams of the three VCs into flit bodies under the three
packing rules, with random placement, padding and credit fields."""

import random
from collections import deque

BODY_QUANTA = 15
LINE_QUANTA = 32
QMASK = (1 << 64) - 1

VC_REQ, VC_RSP, VC_MGT = 1, 2, 3
VCS = (VC_REQ, VC_RSP, VC_MGT)
HEADER_QUANTA = {VC_REQ: 2, VC_RSP: 1, VC_MGT: 4}

OPC_RD, OPC_WR, OPC_WRP, OPC_ATM = 0x10, 0x11, 0x12, 0x13
OPC_RD_RSP, OPC_WR_RSP, OPC_ATM_RSP = 0x20, 0x21, 0x22
OPC_MGT_REQ, OPC_MGT_RSP, OPC_MGT_NTF, OPC_MGT_NTF_ACK = 0x30, 0x31, 0x32, 0x33
LISTED = {
    OPC_RD, OPC_WR, OPC_WRP, OPC_ATM,
    OPC_RD_RSP, OPC_WR_RSP, OPC_ATM_RSP,
    OPC_MGT_REQ, OPC_MGT_RSP, OPC_MGT_NTF, OPC_MGT_NTF_ACK,
}

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3


def rand_quantum(rng, zero_chance=0.05):
    """A data quantum; data may be all zero, which is not padding there."""
    return 0 if rng.random() < zero_chance else rng.getrandbits(64)


def quanta_of(value, count):
    return [(value >> (64 * i)) & QMASK for i in range(count)]


def q0_fields(opcode, length, dst, src):
    return opcode | (length << 6) | (dst << 12) | (src << 22)


def range_mask(lo, nbytes):
    return ((1 << nbytes) - 1) << lo


class Message:
    """quanta: the message as sent. expect: the delivery the consumer must
    see, or None when the unpacker drops it. malformed: count it adds."""

    def __init__(self, vc, quanta, expect, malformed=0, note=""):
        self.vc = vc
        self.quanta = quanta
        self.expect = expect
        self.malformed = malformed
        self.note = note

    def __len__(self):
        return len(self.quanta)


# ----------------------------------------------------------------------------
# Requests
# ----------------------------------------------------------------------------
def req_header(opcode, length, nbytes, addr, rng, size=0, atop=0):
    hdr = q0_fields(opcode, length, rng.getrandbits(10), rng.getrandbits(10))
    hdr |= rng.getrandbits(8) << 32  # tag
    hdr |= rng.getrandbits(4) << 40  # gen
    hdr |= (nbytes - 1) << 44
    hdr |= atop << 52
    hdr |= size << 58
    hdr |= rng.getrandbits(3) << 61  # prot
    hdr |= addr << 64
    hdr |= rng.getrandbits(4) << 112  # cache
    hdr |= rng.getrandbits(4) << 116  # qos
    return hdr


def make_request(rng, opcode=None, nbytes=None, offset=None, size=None):
    opcode = opcode if opcode is not None else rng.choice([OPC_RD, OPC_WR, OPC_WRP, OPC_ATM])
    block = rng.getrandbits(40) << 8
    if opcode == OPC_ATM:
        size = size if size is not None else rng.randint(0, 5)
        nbytes = 1 << size
        atop = rng.choice([0b010000, 0b100000, 0b110000, 0b110001])
        base = rng.randrange(0, 256, nbytes)
        addr8 = base
        if atop == 0b110001 and nbytes > 1 and rng.random() < 0.5:
            addr8 = base + nbytes // 2
        lo = base
    else:
        atop = 0
        size = rng.randint(0, 7)
        if offset is None:
            offset = rng.randrange(256)
        if nbytes is None:
            nbytes = rng.randint(1, 256 - offset)
            if rng.random() < 0.3:
                nbytes = 256 - offset
        addr8 = offset
        lo = offset
    addr = block | addr8
    nq = ((lo & 7) + nbytes + 7) >> 3
    dq = 0 if opcode == OPC_RD else nq
    length = 2 + dq + (4 if opcode == OPC_WRP else 0)
    hdr = req_header(opcode, length, nbytes, addr, rng, size=size, atop=atop)
    data = [rand_quantum(rng) for _ in range(dq)]
    rmask = range_mask(lo, nbytes)
    if opcode == OPC_WRP:
        mmask = rng.getrandbits(256) & rmask
        mask_quanta = quanta_of(mmask, 4)
        expect_mask = mmask
    else:
        mask_quanta = []
        expect_mask = 0 if opcode == OPC_RD else rmask
    quanta = quanta_of(hdr, 2) + data + mask_quanta
    line = {(lo >> 3) + i: q for i, q in enumerate(data)}
    expect = {"hdr": hdr, "err": 0, "line": line, "mask": expect_mask}
    return Message(VC_REQ, quanta, expect, note=f"req {opcode:#x} lo {lo} n {nbytes}")


# ----------------------------------------------------------------------------
# Responses
# ----------------------------------------------------------------------------
def rsp_header(opcode, length, status, offset, rng):
    hdr = q0_fields(opcode, length, rng.getrandbits(10), rng.getrandbits(10))
    hdr |= rng.getrandbits(8) << 32
    hdr |= rng.getrandbits(4) << 40
    hdr |= status << 44
    hdr |= offset << 46
    return hdr


def make_response(rng, opcode=None, nbytes=None, status=None, offset=None):
    opcode = opcode if opcode is not None else rng.choice([OPC_RD_RSP, OPC_WR_RSP, OPC_ATM_RSP])
    if status is None:
        status = OKAY if rng.random() < 0.85 else rng.choice([SLVERR, DECERR])
    if offset is None:
        offset = rng.randrange(256)
    if opcode == OPC_WR_RSP or status != OKAY:
        dq = 0
    else:
        if nbytes is None:
            nbytes = rng.randint(1, 256 - offset)
            if rng.random() < 0.3:
                nbytes = 256 - offset
        dq = ((offset & 7) + nbytes + 7) >> 3
    hdr = rsp_header(opcode, 1 + dq, status, offset, rng)
    data = [rand_quantum(rng) for _ in range(dq)]
    line = {(offset >> 3) + i: q for i, q in enumerate(data)}
    expect = {"hdr": hdr, "line": line}
    return Message(VC_RSP, [hdr] + data, expect, note=f"rsp {opcode:#x} len {1 + dq}")


# ----------------------------------------------------------------------------
# Management
# ----------------------------------------------------------------------------
def make_management(rng, opcode=None):
    opcode = opcode if opcode is not None else rng.choice(
        [OPC_MGT_REQ, OPC_MGT_RSP, OPC_MGT_NTF, OPC_MGT_NTF_ACK]
    )
    q0 = q0_fields(opcode, 5, rng.getrandbits(10), rng.getrandbits(10))
    q0 |= rng.getrandbits(1) << 32
    q0 |= rng.getrandbits(3) << 33
    q0 |= rng.getrandbits(16) << 48
    q1 = rng.getrandbits(48)
    route_len = rng.randint(0, 15)
    route = rng.getrandbits(8 * route_len) if route_len else 0
    q23 = route_len | (route << 8)
    q4 = rng.getrandbits(32)
    quanta = [q0, q1, q23 & QMASK, q23 >> 64, q4]
    msg = sum(q << (64 * i) for i, q in enumerate(quanta))
    return Message(VC_MGT, quanta, {"msg": msg}, note=f"mgt {opcode:#x}")


def make_message(rng, vc):
    if vc == VC_REQ:
        return make_request(rng)
    if vc == VC_RSP:
        return make_response(rng)
    return make_management(rng)


# ----------------------------------------------------------------------------
# Malformed messages whose header parses
# ----------------------------------------------------------------------------
def bad_request(rng, kind):
    """A request the unpacker must deliver with err = 1."""
    if kind == "rd_len":
        msg = make_request(rng, opcode=OPC_RD)
        hdr = msg.expect["hdr"]
        extra = rng.randint(1, 4)
        hdr = (hdr & ~(0x3F << 6)) | ((2 + extra) << 6)
        quanta = quanta_of(hdr, 2) + [rand_quantum(rng) for _ in range(extra)]
    elif kind == "wr_short":
        msg = make_request(rng, opcode=OPC_WR, nbytes=64, offset=rng.randrange(0, 192))
        hdr = msg.expect["hdr"]
        length = (hdr >> 6) & 0x3F
        hdr = (hdr & ~(0x3F << 6)) | ((length - 1) << 6)
        quanta = quanta_of(hdr, 2) + msg.quanta[2 : length - 1]
    elif kind == "cross":
        offset = rng.randrange(200, 256)
        nbytes = rng.randint(257 - offset, 64)
        lo = offset
        nq = ((lo & 7) + nbytes + 7) >> 3
        hdr = req_header(OPC_WR, 2 + nq, nbytes, (rng.getrandbits(40) << 8) | offset, rng)
        quanta = quanta_of(hdr, 2) + [rand_quantum(rng) for _ in range(nq)]
    elif kind == "atm_size":
        # nbytes of 24 is no power of two
        nbytes = 24
        hdr = req_header(OPC_ATM, 2 + 3, nbytes, (rng.getrandbits(40) << 8) | 0x40, rng,
                         size=3, atop=0b110000)
        quanta = quanta_of(hdr, 2) + [rand_quantum(rng) for _ in range(3)]
    else:
        raise ValueError(kind)
    return Message(VC_REQ, quanta, {"hdr": hdr, "err": 1}, malformed=1, note=f"bad req {kind}")


def bad_response(rng, kind):
    """A response delivered with status forced to SLVERR."""
    if kind == "wr_len":
        hdr = rsp_header(OPC_WR_RSP, 2, OKAY, rng.randrange(256), rng)
        quanta = [hdr, rand_quantum(rng)]
    elif kind == "exokay":
        hdr = rsp_header(OPC_RD_RSP, 2, EXOKAY, 0, rng)
        quanta = [hdr, rand_quantum(rng)]
    elif kind == "rd_nodata":
        hdr = rsp_header(OPC_RD_RSP, 1, OKAY, rng.randrange(256), rng)
        quanta = [hdr]
    elif kind == "err_data":
        hdr = rsp_header(OPC_ATM_RSP, 3, DECERR, 0, rng)
        quanta = [hdr, rand_quantum(rng), rand_quantum(rng)]
    elif kind == "overflow":
        hdr = rsp_header(OPC_RD_RSP, 6, OKAY, 0xE0, rng)
        quanta = [hdr] + [rand_quantum(rng) for _ in range(5)]
    else:
        raise ValueError(kind)
    forced = (hdr & ~(3 << 44)) | (SLVERR << 44)
    return Message(VC_RSP, quanta, {"hdr": forced, "line": {}}, malformed=1,
                   note=f"bad rsp {kind}")


def bad_management(rng, length):
    msg = make_management(rng)
    q0 = (msg.quanta[0] & ~(0x3F << 6)) | (length << 6)
    quanta = [q0] + msg.quanta[1:]
    quanta = (quanta + [rand_quantum(rng) for _ in range(length)])[:length]
    full = (quanta + [0] * 5)[:5]
    value = sum(q << (64 * i) for i, q in enumerate(full))
    value &= ~0x3F
    expect = {"msg": value, "mask_quanta": min(length, 5)}
    return Message(VC_MGT, quanta, expect, malformed=1, note=f"bad mgt len {length}")


BAD_REQ_KINDS = ["rd_len", "wr_short", "cross", "atm_size"]
BAD_RSP_KINDS = ["wr_len", "exokay", "rd_nodata", "err_data", "overflow"]


# ----------------------------------------------------------------------------
# Packer
# ----------------------------------------------------------------------------
class Flit:
    def __init__(self, body, cvc, ccnt):
        self.body = body
        self.cvc = cvc
        self.ccnt = ccnt
        self.completes = []
        self.starts = []
        self.malformed = 0

    def value(self, seq=0):
        header = (seq & 0x3FF) << 1
        header |= (self.cvc & 3) << 22
        header |= (self.ccnt & 0xFF) << 24
        body = sum(q << (64 * i) for i, q in enumerate(self.body))
        return header | (body << 32)


class Packer:
    """Places queued messages into bodies under the packing rules."""

    def __init__(self, rng, stop_chance=0.1, junk_chance=0.0):
        self.rng = rng
        self.queues = {vc: deque() for vc in VCS}
        self.cont = None  # (message, next quantum)
        self.stop_chance = stop_chance
        self.junk_chance = junk_chance
        self.coverage = set()

    def push(self, message):
        self.queues[message.vc].append(message)

    def pending(self):
        return self.cont is not None or any(self.queues[vc] for vc in VCS)

    def credit_field(self):
        if self.rng.random() < 0.5:
            return 0, 0
        return self.rng.choice(VCS), self.rng.getrandbits(8)

    def next_flit(self):
        body = []
        started = set()
        completed = set()
        flit = Flit(None, *self.credit_field())
        if self.cont is not None:
            message, index = self.cont
            take = min(len(message) - index, BODY_QUANTA)
            body += message.quanta[index : index + take]
            if index + take == len(message):
                completed.add(message.vc)
                flit.completes.append(message)
                self.cont = None
            else:
                self.cont = (message, index + take)
        while len(body) < BODY_QUANTA and self.cont is None:
            if body and self.rng.random() < self.stop_chance:
                break
            pos = len(body)
            eligible = []
            for vc in VCS:
                if vc in started or not self.queues[vc]:
                    continue
                message = self.queues[vc][0]
                if pos + HEADER_QUANTA[vc] > BODY_QUANTA:
                    continue
                if pos + len(message) <= BODY_QUANTA and vc in completed:
                    continue
                eligible.append(vc)
            if not eligible:
                break
            vc = self.rng.choice(eligible)
            message = self.queues[vc].popleft()
            started.add(vc)
            flit.starts.append((message, pos))
            self.coverage.add((vc, pos, pos + len(message) <= BODY_QUANTA))
            take = min(len(message), BODY_QUANTA - pos)
            body += message.quanta[:take]
            if take == len(message):
                completed.add(vc)
                flit.completes.append(message)
            else:
                self.cont = (message, take)
        if len(body) < BODY_QUANTA and self.cont is None and self.rng.random() < self.junk_chance:
            # An unlisted opcode ends the parse of the body and is counted
            junk = self.rng.choice([0x01, 0x14, 0x23, 0x3F, 0x0F]) | (self.rng.randint(1, 8) << 6)
            body.append(junk | (self.rng.getrandbits(40) << 24))
            flit.malformed += 1
            body += [self.rng.getrandbits(64) for _ in range(BODY_QUANTA - len(body))]
        body += [0] * (BODY_QUANTA - len(body))
        flit.body = body
        return flit


# ----------------------------------------------------------------------------
# Expected deliveries
# ----------------------------------------------------------------------------
def expected_deliveries(flits):
    """Per-VC ordered list of delivered messages, the malformed count and the
    credit returns, for a list of flits that all reach the unpacker."""
    out = {vc: [] for vc in VCS}
    malformed = 0
    credits = []
    for flit in flits:
        malformed += flit.malformed
        if flit.cvc:
            credits.append((flit.cvc, flit.ccnt))
        for message in flit.completes:
            malformed += message.malformed
            if message.expect is not None:
                out[message.vc].append(message)
    return out, malformed, credits


def all_start_spots():
    """Every (vc, position, completes) a conforming packer can produce."""
    spots = set()
    for vc in (VC_REQ, VC_RSP):
        for pos in range(BODY_QUANTA - HEADER_QUANTA[vc] + 1):
            spots.add((vc, pos, True))
            spots.add((vc, pos, False))
    # Management messages are five quanta, so only the last spot spills
    for pos in range(BODY_QUANTA - 4):
        spots.add((VC_MGT, pos, True))
    spots.add((VC_MGT, BODY_QUANTA - 4, False))
    return spots


def random_messages(rng, count, weights=(0.4, 0.4, 0.2)):
    messages = []
    for _ in range(count):
        vc = rng.choices(VCS, weights=weights)[0]
        messages.append(make_message(rng, vc))
    return messages


def new_rng(seed, salt):
    return random.Random(f"{seed}-{salt}")
