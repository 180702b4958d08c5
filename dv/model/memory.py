# ============================================================================
# memory.py : sparse byte memory and AXI5 atomic operations
# ============================================================================
"""Byte memory with a known initial pattern, and the atomic operations that a
network-on-chip performs for AWATOP."""

from __future__ import annotations

from . import defs as D


def initial_byte(node: int, addr: int) -> int:
    return (addr * 131 + (addr >> 8) * 17 + node * 59 + 0x5A) & 0xFF


ANY = None


class SparseMemory:
    """Bytes not yet written read as initial_byte(node, addr).

    A byte whose last write may or may not have been performed (its target
    was reset in between) holds a set of values it may have, or ANY. A later
    write makes it certain again.
    """

    def __init__(self, node: int = 0):
        self.node = node
        self.data = {}
        self.choices = {}  # addr -> frozenset of possible values, or ANY
        self.journal = None  # (addr, value before, value after) while recording

    def read(self, addr: int, nbytes: int) -> bytes:
        get = self.data.get
        return bytes(
            get(a, initial_byte(self.node, a)) for a in range(addr, addr + nbytes)
        )

    def write(self, addr: int, data: bytes, strobes=None):
        """strobes is a list of booleans per byte, or None for all."""
        for i, byte in enumerate(data):
            if strobes is None or strobes[i]:
                a = addr + i
                if self.journal is not None:
                    self.journal.append((a, self.expect(a), byte))
                self.data[a] = byte
                self.choices.pop(a, None)

    # ------------------------------------------------------------------
    # Uncertain bytes
    # ------------------------------------------------------------------
    def expect(self, addr: int):
        """The value of one byte: an int, a frozenset of values or ANY."""
        if addr in self.choices:
            return self.choices[addr]
        return self.data.get(addr, initial_byte(self.node, addr))

    def certain(self, addr: int, nbytes: int) -> bool:
        return not any(a in self.choices for a in range(addr, addr + nbytes))

    def allows(self, addr: int, value: int) -> bool:
        return byte_allowed(value, self.expect(addr))

    def mark_uncertain(self, addr: int, before, after=ANY):
        """The write that took the byte from before to after may not have
        been performed, nor any write recorded after it."""
        current = self.expect(addr)
        values = set()
        for value in (current, before, after):
            if value is ANY:
                self.choices[addr] = ANY
                return
            values |= value if isinstance(value, frozenset) else {value}
        self.choices[addr] = frozenset(values)

    def make_unknown(self, addr: int, nbytes: int):
        for a in range(addr, addr + nbytes):
            self.choices[a] = ANY


def byte_allowed(value: int, expected) -> bool:
    if expected is ANY:
        return True
    if isinstance(expected, frozenset):
        return value in expected
    return value == expected


def byte_text(expected) -> str:
    if expected is ANY:
        return "any value"
    if isinstance(expected, frozenset):
        return " or ".join(f"{v:#04x}" for v in sorted(expected))
    return f"{expected:#04x}"


# ----------------------------------------------------------------------------
# Atomics
# ----------------------------------------------------------------------------
ATOMIC_OPS = ("ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN")


def atomic_kind(atop: int) -> str:
    if atop == D.ATOP_SWAP:
        return "SWAP"
    if atop == D.ATOP_COMPARE:
        return "COMPARE"
    if (atop >> 4) == D.ATOP_STORE:
        return "STORE"
    if (atop >> 4) == D.ATOP_LOAD:
        return "LOAD"
    return ""


def atomic_returns_data(atop: int) -> bool:
    return atomic_kind(atop) in ("LOAD", "SWAP", "COMPARE")


def _arith(op: int, old: int, operand: int, nbytes: int) -> int:
    bits = 8 * nbytes
    mask = (1 << bits) - 1

    def signed(v):
        return v - (1 << bits) if v >> (bits - 1) else v

    name = ATOMIC_OPS[op]
    if name == "ADD":
        return (old + operand) & mask
    if name == "CLR":
        return old & ~operand & mask
    if name == "EOR":
        return old ^ operand
    if name == "SET":
        return old | operand
    if name == "SMAX":
        return old if signed(old) >= signed(operand) else operand
    if name == "SMIN":
        return old if signed(old) <= signed(operand) else operand
    if name == "UMAX":
        return max(old, operand)
    return min(old, operand)


def atomic_operand(addr: int, size: int, atop: int):
    """(address, bytes) of the memory operand an atomic changes."""
    nbytes = 1 << size
    if atomic_kind(atop) == "COMPARE":
        half = nbytes // 2
        return addr & ~(half - 1), half
    return addr & ~(nbytes - 1), nbytes


def perform_atomic(memory: SparseMemory, addr: int, size: int, atop: int, wdata: bytes) -> bytes:
    """Perform an atomic on memory. wdata holds the container bytes
    (2^size bytes from the container address). Returns the original
    container bytes as the target's R beat carries them."""
    nbytes = 1 << size
    container = addr & ~(nbytes - 1)
    kind = atomic_kind(atop)
    original = memory.read(container, nbytes)
    if kind == "COMPARE":
        half = nbytes // 2
        upper = (addr - container) >= half
        low, high = wdata[:half], wdata[half:]
        compare, swap = (high, low) if upper else (low, high)
        target = container + (half if upper else 0)
        current = memory.read(target, half)
        if current == compare:
            memory.write(target, swap)
        return original
    if kind == "SWAP":
        memory.write(container, wdata)
        return original
    big = (atop >> 3) & 1
    order = "big" if big else "little"
    old = int.from_bytes(original, order)
    operand = int.from_bytes(wdata, order)
    new = _arith(atop & 7, old, operand, nbytes)
    memory.write(container, new.to_bytes(nbytes, order))
    return original
