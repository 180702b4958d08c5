# ============================================================================
# ob_axi_model.py : reference model of window decode and burst split
# ============================================================================
"""Expected pieces of an AXI burst, from the AXI burst address rules and the
piece contract of the outbound tracker interface."""

from dataclasses import dataclass, field

BUS_BYTES = 128
BLOCK = 256
PAGE_SHIFT = 12
WIN_BITS = 36
WIN_ALL = (1 << WIN_BITS) - 1
NUM_WINDOWS = 32

FIXED, INCR, WRAP = 0, 1, 2
OKAY, SLVERR, DECERR = 0, 2, 3

ATOP_SWAP = 0b110000
ATOP_COMPARE = 0b110001


def atop_store(op=0):
    return 0b010000 | op


def atop_load(op=0):
    return 0b100000 | op


def atop_returns_data(atop):
    return atop != 0 and (atop >> 4) != 0b01


def atop_listed(atop):
    """AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare encodings."""
    return (atop >> 4) in (0b01, 0b10) or atop in (ATOP_SWAP, ATOP_COMPARE)


# ----------------------------------------------------------------------------
# Windows
# ----------------------------------------------------------------------------
@dataclass
class Window:
    enable: bool = False
    base: int = 0
    mask: int = 0
    dst: int = 0
    rbase: int = 0


def window_mask(size_log2):
    """Compare mask of a naturally aligned window of 2**size_log2 bytes."""
    return WIN_ALL & ~((1 << (size_log2 - PAGE_SHIFT)) - 1)


def decode(windows, addr):
    """Return (window index, remote address) of the lowest hitting window,
    or (None, None) on a miss."""
    page = addr >> PAGE_SHIFT
    for index, win in enumerate(windows):
        if win.enable and ((page ^ win.base) & win.mask) == 0:
            remote_page = (win.rbase & win.mask) | (page & ~win.mask & WIN_ALL)
            return index, (remote_page << PAGE_SHIFT) | (addr & 0xFFF)
    return None, None


# ----------------------------------------------------------------------------
# AXI beats
# ----------------------------------------------------------------------------
def burst_beats(addr, length, size, burst):
    """(address, lower lane, upper lane) of every beat, as the AXI burst
    address pseudocode gives them."""
    number_bytes = 1 << size
    burst_length = length + 1
    aligned_address = (addr // number_bytes) * number_bytes
    aligned = aligned_address == addr
    lower_wrap = upper_wrap = 0
    if burst == WRAP:
        dtsize = number_bytes * burst_length
        lower_wrap = (addr // dtsize) * dtsize
        upper_wrap = lower_wrap + dtsize
    beats = []
    current = addr
    for _ in range(burst_length):
        lane_base = (current // BUS_BYTES) * BUS_BYTES
        lower = current - lane_base
        if aligned:
            upper = lower + number_bytes - 1
        else:
            upper = aligned_address + number_bytes - 1 - lane_base
        beats.append((current, lower, upper))
        if burst != FIXED:
            if aligned:
                current += number_bytes
                if burst == WRAP and current >= upper_wrap:
                    current = lower_wrap
            else:
                current = aligned_address + number_bytes
                aligned = True
    return beats


def atomic_beat(addr, size):
    """An atomic's single beat carries the whole 2**size container, so an
    AtomicCompare has its compare and swap values in their AXI lanes."""
    number_bytes = 1 << size
    container = addr & ~(number_bytes - 1)
    lower = container % BUS_BYTES
    return [(addr, lower, lower + number_bytes - 1)]


# ----------------------------------------------------------------------------
# Transactions and pieces
# ----------------------------------------------------------------------------
@dataclass
class Burst:
    write: bool
    id: int
    addr: int
    length: int
    size: int
    burst: int
    lock: int = 0
    cache: int = 0
    prot: int = 0
    qos: int = 0
    atop: int = 0
    data: list = field(default_factory=list)  # per beat (data int, strobe int)


@dataclass
class Piece:
    write: int
    atomic: int
    id: int
    dst: int
    addr: int
    nbm1: int
    full: int
    err: int
    last: int
    beat_addr: int
    size: int
    beats_m1: int
    wrap_mask: int
    atop: int
    prot: int
    cache: int
    qos: int
    line_data: dict = field(default_factory=dict)  # block byte -> value
    line_mask: int = 0
    beats_through: int = 0  # W beats of the stream up to this piece's last beat

    FIELDS_ALWAYS = ("write", "atomic", "id", "err", "last", "size", "beats_m1",
                     "atop", "prot", "cache", "qos")
    FIELDS_OK = ("dst", "addr", "nbm1", "beat_addr", "wrap_mask")

    def compare(self, got):
        """List of mismatching fields against a dict read from the DUT."""
        names = self.FIELDS_ALWAYS + (self.FIELDS_OK if self.err == OKAY else ())
        if self.write and self.err == OKAY:
            names = names + ("full",)
        return [
            f"{name}: got {got[name]:#x}, expected {getattr(self, name):#x}"
            for name in names
            if got[name] != getattr(self, name)
        ]


def burst_error(burst, hit):
    if not hit:
        return DECERR
    if burst.write and burst.atop:
        return SLVERR if burst.length != 0 or not atop_listed(burst.atop) else OKAY
    if burst.burst == 3:
        return SLVERR
    if burst.burst == FIXED and burst.length != 0:
        return SLVERR
    number_bytes = 1 << burst.size
    if burst.burst == WRAP:
        if burst.length + 1 not in (2, 4, 8, 16) or burst.addr % number_bytes:
            return SLVERR
        return OKAY
    aligned = burst.addr & ~(number_bytes - 1)
    last_byte = aligned + (burst.length + 1) * number_bytes - 1
    if (last_byte >> PAGE_SHIFT) != (burst.addr >> PAGE_SHIFT):
        return SLVERR
    return OKAY


def split(burst, windows, beats_before=0):
    """Expected pieces of one burst. beats_before is the number of W beats of
    earlier bursts in the write stream."""
    index, remote = decode(windows, burst.addr)
    err = burst_error(burst, index is not None)
    atomic = int(burst.write and burst.atop != 0)
    if atomic and not atop_listed(burst.atop):
        # A reserved AWATOP is refused as a plain write, answered on B only
        atomic = 0
    common = dict(write=int(burst.write), atomic=atomic, id=burst.id, size=burst.size,
                  atop=burst.atop if atomic else 0, prot=burst.prot, cache=burst.cache,
                  qos=burst.qos)
    if err != OKAY:
        # A refused atomic owes one R beat however many W beats it had
        return [Piece(dst=0, addr=burst.addr, nbm1=0, full=0, err=err, last=1,
                      beat_addr=burst.addr & 0xFF, beats_m1=0 if atomic else burst.length,
                      wrap_mask=0xFF,
                      beats_through=beats_before + burst.length + 1, **common)]

    offset = remote - burst.addr
    dst = windows[index].dst
    number_bytes = 1 << burst.size
    if atomic:
        beats = atomic_beat(burst.addr, burst.size)
    else:
        beats = burst_beats(burst.addr, burst.length, burst.size,
                            INCR if burst.burst == FIXED else burst.burst)
    wrap_mask = 0xFF
    if burst.burst == WRAP and not atomic:
        container = number_bytes * (burst.length + 1)
        if container <= BLOCK:
            wrap_mask = container - 1

    # Consecutive beats in one 256-byte block form a piece
    groups = []
    for number, beat in enumerate(beats):
        if groups and groups[-1][-1][1][0] // BLOCK == beat[0] // BLOCK:
            groups[-1].append((number, beat))
        else:
            groups.append([(number, beat)])

    pieces = []
    for group_index, group in enumerate(groups):
        data, mask, low, high = {}, 0, None, None
        for number, (address, lower, upper) in group:
            lane_base = (address // BUS_BYTES) * BUS_BYTES
            beat_data, beat_strobe = burst.data[number] if burst.write else (0, 0)
            for lane in range(lower, upper + 1):
                byte_address = lane_base + lane
                low = byte_address if low is None else min(low, byte_address)
                high = byte_address if high is None else max(high, byte_address)
                if beat_strobe >> lane & 1:
                    position = byte_address % BLOCK
                    data[position] = beat_data >> (8 * lane) & 0xFF
                    mask |= 1 << position
        if atomic:
            low = burst.addr
            high = burst.addr + number_bytes - 1
        range_mask = sum(1 << (position % BLOCK) for position in range(low, high + 1))
        if atomic:
            container = burst.addr & ~(number_bytes - 1)
            range_mask = sum(1 << ((container + k) % BLOCK) for k in range(number_bytes))
        first_beat = group[0][1][0]
        piece = Piece(dst=dst, addr=low + offset, nbm1=high - low, full=int(mask == range_mask),
                      err=OKAY, last=int(group_index == len(groups) - 1),
                      beat_addr=first_beat & 0xFF, beats_m1=len(group) - 1,
                      wrap_mask=wrap_mask, line_data=data, line_mask=mask,
                      beats_through=beats_before + group[-1][0] + 1, **common)
        if not atomic:
            check_beat_formula(piece, [beat for _, beat in group])
        pieces.append(piece)
    return pieces


def check_beat_formula(piece, beats):
    """The tracker rebuilds beat addresses from beat_addr and wrap_mask. Make
    sure the contract formula lands on the same aligned beat addresses."""
    number_bytes = 1 << piece.size
    for i, (address, _, _) in enumerate(beats):
        formula = (piece.beat_addr & ~piece.wrap_mask) | (
            (piece.beat_addr + i * number_bytes) & piece.wrap_mask)
        assert formula & ~(number_bytes - 1) & 0xFF == address & ~(number_bytes - 1) & 0xFF, (
            f"beat formula gives {formula:#x} for beat {i} at {address:#x}")
