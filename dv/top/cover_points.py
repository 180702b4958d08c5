# ============================================================================
# cover_points.py : transaction-level cover points of one AXI request
# ============================================================================
from model import defs as D
from model.refmodel import OKAY, split_pieces

BURST_NAMES = {D.AXI_BURST_INCR: "INCR", D.AXI_BURST_WRAP: "WRAP", D.AXI_BURST_FIXED: "FIXED"}
ATOMIC_OPS = ("add", "clr", "eor", "set", "smax", "smin", "umax", "umin")


def atomic_name(atop):
    """Operation of an AWATOP value, without its endianness bit."""
    if atop == D.ATOP_SWAP:
        return "swap"
    if atop == D.ATOP_COMPARE:
        return "compare"
    kind = {D.ATOP_STORE: "store", D.ATOP_LOAD: "load"}.get(atop >> 4)
    if kind is None:
        return None
    return f"{kind} {ATOMIC_OPS[atop & 7]}"


def txn_points(txn):
    """Points of one completed request at s_axi. Only requests answered OKAY
    count, because only those went over the link whole."""
    burst = txn.burst
    statuses = list(txn.r_resp) + ([txn.b_resp] if txn.b_resp is not None else [])
    if not statuses or any(status != OKAY for status in statuses):
        return []
    if burst.atop:
        name = atomic_name(burst.atop)
        return [f"atomic {name} size {1 << burst.size}"] if name else []
    kind = "write" if burst.write else "read"
    burst_name = BURST_NAMES.get(burst.burst)
    if burst_name is None:
        return []
    if burst.burst == D.AXI_BURST_FIXED:
        return [f"{burst_name} {kind} one beat"] if burst.len == 0 else []
    if len(split_pieces(burst)) > 1:
        return [f"{burst_name} {kind} split at 256 bytes"]
    return []


def rejected_points(txn):
    """A FIXED burst of more than one beat is answered SLVERR whole."""
    burst = txn.burst
    if burst.atop or burst.burst != D.AXI_BURST_FIXED or burst.len == 0:
        return []
    kind = "write" if burst.write else "read"
    statuses = list(txn.r_resp) + ([txn.b_resp] if txn.b_resp is not None else [])
    if statuses and all(status == D.AXI_RESP_SLVERR for status in statuses):
        return [f"FIXED {kind} of several beats rejected"]
    return []
