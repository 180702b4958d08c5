# ============================================================================
# gap_tests.py : top-level tests of behaviours the plan left open
# ============================================================================
from __future__ import annotations

import random

import cocotb

from top_env import INBOUND_BASE, LOCAL, NODE, PEER_NODES, UNMAPPED, BenchError, Env, seeded_random
from top_axi import AxiDriver, Txn
from model import defs as D
from model import flit as F
from model.linkend import LinkConfig
from model.refmodel import DECERR, OKAY, SLVERR, Burst, Outcome, split_pieces, translate, window_hit

TIMEOUT_US = 2000
BUS_BYTES = 128
BURST_RESERVED = 3


def top_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def report(dut, text):
    dut._log.info(text)


# ----------------------------------------------------------------------------
# Stimulus builders
# ----------------------------------------------------------------------------
def beat_lanes(addr, size, beat):
    """Lanes of one beat at INCR addresses, the first beat from addr."""
    step = 1 << size
    aligned = addr & ~(step - 1)
    start = addr if beat == 0 else aligned + beat * step
    end = (start & ~(step - 1)) + step
    return [a % BUS_BYTES for a in range(start, end)]


def raw_burst(write, axi_id, addr, length, size, burst, seed=0, atop=0):
    """A burst built without the reference model's beat rules, so that
    illegal burst types and lengths can be driven."""
    b = Burst(write, axi_id, addr, length, size, burst, atop=atop)
    if write:
        rng = random.Random(seed)
        for beat in range(length + 1):
            b.data.append(bytes(rng.randrange(256) for _ in range(BUS_BYTES)))
            b.strb.append(sum(1 << lane for lane in beat_lanes(addr, size, beat)))
    return b


def whole_outcome(burst, status, note):
    """A burst answered as a whole at the subordinate port: every R beat and
    the B carry the status, and no target is touched."""
    returns_data = burst.write and burst.atop and burst.atop >> 4 != D.ATOP_STORE
    beats = 1 if burst.write else burst.len + 1
    out = Outcome(write=burst.write, id=burst.id, note=note)
    out.has_r = (not burst.write) or bool(returns_data)
    if burst.write:
        out.bresp = status
    if out.has_r:
        out.rresp = [status] * beats
        out.rdata = [{} for _ in range(beats)]
        out.atomic_rresp = status
    return out


def legality_status(burst, hit):
    """Local error of a burst by the local errors table, or OKAY."""
    if not hit:
        return DECERR
    beats = burst.len + 1
    step = 1 << burst.size
    if burst.burst == D.AXI_BURST_FIXED and beats > 1:
        return SLVERR
    if burst.burst == BURST_RESERVED:
        return SLVERR
    if burst.burst == D.AXI_BURST_WRAP and (beats not in (2, 4, 8, 16) or burst.addr % step):
        return SLVERR
    if burst.burst == D.AXI_BURST_INCR:
        last = (burst.addr & ~(step - 1)) + burst.len * step + step - 1
        if burst.addr >> 12 != last >> 12:
            return SLVERR
    if burst.atop and burst.len != 0:
        return SLVERR
    return OKAY


def requests_from(env, node):
    return [(cycle, port, msg) for cycle, port, msg in env.switch.log
            if isinstance(msg, F.Request) and msg.src == node]


# ----------------------------------------------------------------------------
# Burst legality
# ----------------------------------------------------------------------------
@top_test()
async def axi_burst_legality(dut):
    """Bursts that the local errors table rejects: the reserved burst type,
    WRAP bursts of an unlisted length or an unaligned address, INCR bursts
    across 4 KB, atomics with AWLEN set, and window misses that are also
    illegal (DECERR wins). Each is answered whole without link traffic, in
    per-ID order behind a slow remote request of its ID and ahead of a
    later one, and writes leave every memory unchanged."""
    env = Env(dut, peer_latency=500)
    await env.start()
    await env.bring_up()
    for side in env.sides.values():
        side.axi.rready_chance = 0.7
        side.axi.bready_chance = 0.7

    peer_base = LOCAL[1][0]
    cases = [
        # (write, addr, len, size, burst, atop)
        (False, peer_base + 0x0100, 1, 7, BURST_RESERVED, 0),
        (True, peer_base + 0x1100, 3, 3, BURST_RESERVED, 0),
        (False, peer_base + 0x0200, 2, 3, D.AXI_BURST_WRAP, 0),
        (True, peer_base + 0x1200, 4, 4, D.AXI_BURST_WRAP, 0),
        (False, peer_base + 0x0300, 31, 2, D.AXI_BURST_WRAP, 0),
        (False, peer_base + 0x0404, 3, 4, D.AXI_BURST_WRAP, 0),
        (True, peer_base + 0x1402, 7, 2, D.AXI_BURST_WRAP, 0),
        (False, peer_base + 0x2F80, 1, 7, D.AXI_BURST_INCR, 0),
        (True, peer_base + 0x3FFC, 3, 2, D.AXI_BURST_INCR, 0),
        (True, peer_base + 0x4FC1, 8, 3, D.AXI_BURST_INCR, 0),
        (False, UNMAPPED + 0x100, 2, 3, D.AXI_BURST_WRAP, 0),
        (True, UNMAPPED + 0xF80, 1, 7, D.AXI_BURST_INCR, 0),
        (False, UNMAPPED + 0x200, 3, 5, BURST_RESERVED, 0),
        (True, peer_base + 0x5040, 1, 3, D.AXI_BURST_INCR, 0x20),
        (True, peer_base + 0x5080, 1, 3, D.AXI_BURST_INCR, 0x10),
    ]

    txns, triples, remote_pieces = [], [], 0
    for index, (write, addr, length, size, burst_type, atop) in enumerate(cases):
        burst = raw_burst(write, 0x60 + index if atop else index % 6, addr, length, size, burst_type,
                          seed=index, atop=atop)
        hit = addr >> 20 != UNMAPPED >> 20
        status = legality_status(burst, hit)
        if status == OKAY:
            raise BenchError(f"case {index} is legal, the test needs an illegal burst")
        name = "W" if write else "R"
        label = f"{name} case {index} burst {burst_type} len {length} size {size} at {addr:#x}"
        rejected = Txn(burst, whole_outcome(burst, status, "local error"), label)

        # An atomic's ID is unique among outstanding transactions
        if atop:
            txns.append(env.sides["a"].axi.submit(rejected))
            continue
        ahead_addr = peer_base + 0x8000 + 0x200 * index
        if write:
            ahead = env.write("a", ahead_addr, 300 + index, 1, 7, axi_id=burst.id, label=f"W ahead of case {index}")
        else:
            ahead = env.read("a", ahead_addr, 1, 7, axi_id=burst.id, label=f"R ahead of case {index}")
        env.sides["a"].axi.submit(rejected)
        if write:
            behind = env.write("a", ahead_addr + 0x100, 500 + index, 0, 7, axi_id=burst.id,
                               label=f"W behind case {index}")
        else:
            behind = env.read("a", ahead_addr + 0x100, 0, 7, axi_id=burst.id, label=f"R behind case {index}")
        remote_pieces += len(split_pieces(ahead.burst)) + len(split_pieces(behind.burst))
        triples.append((ahead, rejected, behind))
        txns += [ahead, rejected, behind]

    await env.wait_done(txns, limit=40000)

    # Order behind the slow request of each ID, as seen at the port
    for ahead, rejected, behind in triples:
        if not ahead.done_cycle < rejected.done_cycle < behind.done_cycle:
            env.errors.append(f"{rejected.label}: completed in cycle {rejected.done_cycle}, the request "
                              f"ahead in {ahead.done_cycle} and the one behind in {behind.done_cycle}")
    sent = requests_from(env, NODE["a"])
    if len(sent) != remote_pieces:
        env.errors.append(f"{len(sent)} request messages left a, expected {remote_pieces} "
                          f"(the rejected bursts must not use the link)")
    report(dut, f"{len(cases)} rejected bursts answered in order, {len(sent)} request messages")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Piece statuses of one burst
# ----------------------------------------------------------------------------
@top_test()
async def piece_status_mix(dut):
    """Bursts whose pieces meet OKAY, SLVERR and DECERR blocks at the target.
    Every R beat carries the status of its own piece and the data of the
    OKAY pieces, each B carries the worst status (DECERR over SLVERR over
    OKAY), INCR and WRAP bursts alike, to the other instance and to a peer,
    and only the OKAY pieces change memory."""
    env = Env(dut, peer_latency=48)
    await env.start()
    await env.bring_up()
    for side in env.sides.values():
        side.tx_ready_chance = 0.8
        side.axi.rready_chance = 0.8

    # Status per 256-byte block of every 4 KB page: 1 SLVERR, 2 DECERR, 5 SLVERR
    block_status = {1: SLVERR, 2: DECERR, 5: SLVERR}
    peer = env.peers[PEER_NODES[0]]
    targets = (
        (0, INBOUND_BASE, [env.sides["b"].mem.error_ranges, env.system.nodes["b"].error_ranges]),
        (1, LOCAL[1][2], [peer.error_ranges]),
    )
    for window, remote, lists in targets:
        for page in range(8):
            for block, status in block_status.items():
                lo = remote + 0x1000 * page + 0x100 * block
                for ranges in lists:
                    ranges.append((lo, lo + 0x100, status))

    def expected_statuses(burst):
        statuses = [block_status.get((piece.start >> 8) & 0xF, OKAY) for piece in split_pieces(burst)]
        return statuses

    shapes = [
        # (offset in page, len, size, burst, strobe chance)
        (0x000, 7, 7, D.AXI_BURST_INCR, 1.0),
        (0x1E0, 15, 5, D.AXI_BURST_INCR, 1.0),
        (0x0F4, 100, 2, D.AXI_BURST_INCR, 0.7),
        (0x280, 7, 7, D.AXI_BURST_WRAP, 1.0),
        (0x3C0, 15, 6, D.AXI_BURST_WRAP, 0.6),
        (0x400, 5, 6, D.AXI_BURST_INCR, 1.0),
        (0x080, 3, 7, D.AXI_BURST_INCR, 0.5),
    ]
    mixed_b = 0
    for window, _, _ in targets:
        base = LOCAL[window][0]
        writes = []
        for page, (offset, length, size, burst_type, chance) in enumerate(shapes):
            addr = base + 0x1000 * page + offset
            txn = env.write("a", addr, 40 + page, length, size, burst_type, axi_id=page % 3,
                            strobe_chance=chance, label=f"W page {page} window {window}")
            statuses = expected_statuses(txn.burst)
            worst = DECERR if DECERR in statuses else SLVERR if SLVERR in statuses else OKAY
            if txn.outcome.bresp != worst:
                raise BenchError(f"{txn.label}: the model gives BRESP {txn.outcome.bresp}, "
                                 f"the pieces {statuses} give {worst}")
            if DECERR in statuses and SLVERR in statuses:
                mixed_b += 1
            writes.append(txn)
        await env.wait_done(writes)
        reads = []
        for page, (offset, length, size, burst_type, _) in enumerate(shapes):
            addr = base + 0x1000 * page + offset
            txn = env.read("a", addr, length, size, burst_type, axi_id=page % 3,
                           label=f"R page {page} window {window}")
            per_beat = []
            for status, piece in zip(expected_statuses(txn.burst), split_pieces(txn.burst)):
                per_beat += [status] * len(piece.beats)
            if txn.outcome.rresp != per_beat:
                raise BenchError(f"{txn.label}: the model's R statuses differ from the pieces'")
            reads.append(txn)
        # Whole pages read back, so OKAY blocks show what the writes left
        for page in range(len(shapes)):
            reads.append(env.read("a", base + 0x1000 * page, 15, 7, axi_id=3 + page % 2,
                                  label=f"page {page} window {window} read back"))
        await env.wait_done(reads)
    if mixed_b < 2:
        raise BenchError("fewer than two writes mix SLVERR and DECERR pieces")
    report(dut, f"{mixed_b} writes mixed SLVERR and DECERR pieces")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Manager-port fields
# ----------------------------------------------------------------------------
class ManagerWatch:
    """Every AW, W and AR handshake at one instance's manager port."""

    def __init__(self, env, name):
        self.mem = env.sides[name].mem
        self.aw, self.w, self.ar = [], [], []
        env.hooks.append(self.sample)

    def sample(self, cycle):
        mem = self.mem
        if mem.in_reset:
            return
        s = mem.sig
        if mem.awready and s.get("awvalid"):
            self.aw.append({k: s.get(f"aw{k}") for k in ("id", "addr", "len", "size", "cache", "prot", "qos", "atop")})
        if mem.wready and s.get("wvalid"):
            self.w.append((s.get("wstrb"), s.get("wlast")))
        if mem.arready and s.get("arvalid"):
            self.ar.append({k: s.get(f"ar{k}") for k in ("id", "addr", "len", "size", "cache", "prot", "qos")})


def manager_id(src, atomic=False):
    return None if atomic else (src & 0x7F) ^ (src >> 7 & 0x7)


def axlen_of(addr, nbytes, size):
    step = 1 << size
    return ((addr % step) + nbytes + step - 1) // step - 1


# Overlapping outbound windows of a: (window, local base, log2 size, destination, remote base)
OVERLAP_WINDOWS = (
    (5, 0x5000_0000, 12, NODE["b"], INBOUND_BASE + 0x60000),
    (6, 0x5000_0000, 20, PEER_NODES[1], 0x4020_0000),
    (7, 0x5000_2000, 12, NODE["b"], INBOUND_BASE + 0x70000),
)


async def program_overlap(env):
    for w, local, size, dst, remote in OVERLAP_WINDOWS:
        await env.reg_write("a", D.obw_reg(D.REG_OBW_LBASE_LO, w), local & 0xFFFFF000)
        await env.reg_write("a", D.obw_reg(D.REG_OBW_LBASE_HI, w), local >> 32)
        await env.reg_write("a", D.obw_reg(D.REG_OBW_RBASE_LO, w), remote & 0xFFFFF000)
        await env.reg_write("a", D.obw_reg(D.REG_OBW_RBASE_HI, w), remote >> 32)
        ctrl = 1 | (size << D.WIN_CTRL_SIZE_LSB) | (dst << D.OBW_CTRL_DST_LSB)
        await env.reg_write("a", D.obw_reg(D.REG_OBW_CTRL, w), ctrl)


@top_test()
async def target_issue_rules(dut):
    """Exclusive reads and writes are performed and answered OKAY. AxCACHE,
    AxPROT and AxQOS of every burst are carried in each request header and
    issued at the target's manager port, with AxADDR, AxSIZE and AxLEN by the
    issue rule, the manager IDs of the ID table for a and for two peers, and
    atomics issued with their AWATOP, one beat and the whole container's
    strobes. Overlapping outbound windows send each burst through the
    lowest-numbered window that it hits."""
    env = Env(dut, peer_latency=40)
    await env.start()
    await env.bring_up()
    await program_overlap(env)
    watch = ManagerWatch(env, "b")
    rng = seeded_random(11)

    def attributes():
        return dict(cache=rng.randrange(16), prot=rng.randrange(8), qos=rng.randrange(16))

    # INCR requests of a: (write, window, offset, len, size, strobe chance, lock).
    # The reads follow every write, because a read and a write of one source
    # on one address are unordered.
    # Windows 5 and 6 overlap in their first 4 KB, window 5 wins. Window 7
    # lies inside window 6, which wins.
    writes, reads = [], []
    for size in range(8):
        first = LOCAL[0][0] + 0x10000 + 0x800 * size + (1 << size) // 2 + 1
        second = LOCAL[0][0] + 0x18000 + 0x400 * size + 3
        third = LOCAL[1][0] + 0x10000 + 0x400 * size + 5
        writes.append((True, first, 5, size, 1.0, size % 2))
        writes.append((True, second, 2, size, 0.6, 1))
        writes.append((True, third, 3, size, 0.8, 1))
        reads.append((False, first, 5, size, 1.0, 1))
        reads.append((False, third, 3, size, 1.0, size % 2))
    for local in (0x5000_0100, 0x5000_0F80, 0x5000_1100, 0x5000_2100):
        writes.append((True, local + 1, 1, 6, 0.7, 0))
        reads.append((False, local, 1, 6, 1.0, 0))
    plan = writes + reads
    if sum(1 for p in plan if p[5]) < 10:
        raise BenchError("too few exclusive bursts in the plan")

    txns = []
    for index, (write, addr, length, size, chance, lock) in enumerate(plan):
        if index == len(writes):
            await env.wait_done(txns)
        b = Burst(write, index % 5, addr, length, size, D.AXI_BURST_INCR, lock=lock, **attributes())
        if write:
            seed = seeded_random(index)
            for beat, beat_addr in enumerate(b.beat_addrs()):
                lanes = [x % BUS_BYTES for x in b.beat_bytes(beat, beat_addr)]
                b.data.append(bytes(seed.randrange(256) for _ in range(BUS_BYTES)))
                b.strb.append(sum(1 << lane for lane in lanes if chance >= 1.0 or seed.random() < chance))
        txns.append(env.submit("a", b, f"{'W' if write else 'R'}{index} size {size} lock {lock}"))

    # Atomics of every kind to b, one at a time
    atomics = []
    for k, (atop, size) in enumerate(((0x10, 2), (0x20, 3), (0x28 | 4, 1), (0x30, 0), (0x31, 4))):
        addr = LOCAL[0][0] + 0x30000 + 0x40 * k + (1 << size) * (k % 2)
        nbytes = 1 << size
        container = addr & ~(nbytes - 1)
        beat = bytearray(BUS_BYTES)
        beat[container % BUS_BYTES : container % BUS_BYTES + nbytes] = bytes(rng.randrange(256) for _ in range(nbytes))
        b = Burst(True, 0x70 + k, addr, 0, size, D.AXI_BURST_INCR, data=[bytes(beat)],
                  strb=[((1 << nbytes) - 1) << (container % BUS_BYTES)], atop=atop, **attributes())
        atomics.append(env.submit("a", b, f"ATM{atop:#04x} size {size}"))
        await env.wait_done(atomics)
    txns += atomics
    await env.wait_done(txns)

    # Reads and a write from both peers into b
    peer_msgs = []
    for n, node_id in enumerate(PEER_NODES):
        peer = env.peers[node_id]
        for k in range(3):
            size = (2 * k + n) % 8
            addr = INBOUND_BASE + 0x40000 + 0x1000 * n + 0x300 * k + 3
            nbytes = 40 + 17 * k
            msg = F.Request(D.OPC_RD, NODE["b"], 0, 0, k + 1, addr, nbytes, size=size, **attributes())
            peer_msgs.append((peer, env.peer_request(peer, msg), msg))
        addr = INBOUND_BASE + 0x48000 + 0x100 * n + 0x10
        data = bytes(rng.randrange(256) for _ in range(24))
        msg = F.Request(D.OPC_WR, NODE["b"], 0, 0, 5, addr, len(data), size=3, data=data, **attributes())
        env.system.nodes["b"].memory.write(addr, data)
        peer_msgs.append((peer, env.peer_request(peer, msg), msg))
    for peer, tag, msg in peer_msgs:
        rsp = await env.peer_wait(peer, tag)
        if rsp.status != OKAY:
            env.errors.append(f"peer {peer.node_id:#x} request at {msg.addr:#x}: status {rsp.status}")
        if msg.opcode == D.OPC_RD and rsp.status == OKAY:
            start = msg.addr & ~7
            want = env.system.nodes["b"].memory.read(msg.addr, msg.nbytes)
            got = rsp.data[msg.addr - start : msg.addr - start + msg.nbytes]
            if got != want:
                env.errors.append(f"peer {peer.node_id:#x} read at {msg.addr:#x}: data differ")

    # Expected request messages and manager-port bursts, routed by the
    # register model's windows
    windows = env.system.nodes["a"].csr.outbound_windows()

    def route(addr):
        entry = windows[window_hit(windows, addr)]
        return entry[3], translate(entry, addr)

    expected_msgs = {}
    expected_aw, expected_ar = [], []
    for txn in txns:
        b = txn.burst
        attrs = (b.cache, b.prot, b.qos)
        if b.atop:
            nbytes = 1 << b.size
            dst, remote = route(b.addr)
            expected_msgs[(dst, remote, "W")] = (D.OPC_ATM, nbytes, b.size, b.atop, attrs)
            lanes = ((1 << nbytes) - 1) << ((b.addr & ~(nbytes - 1)) % BUS_BYTES)
            expected_aw.append((None, remote, 0, b.size, b.atop, attrs, [lanes]))
            continue
        for piece in split_pieces(b):
            dst, remote = route(piece.start)
            opcode = D.OPC_RD
            if b.write:
                covered = all(b.strb[i] >> (a % BUS_BYTES) & 1
                              for i, beat_addr in piece.beats for a in b.beat_bytes(i, beat_addr))
                opcode = D.OPC_WR if covered else D.OPC_WRP
            expected_msgs[(dst, remote, "W" if b.write else "R")] = (opcode, piece.nbytes, b.size, 0, attrs)
            if dst == NODE["b"]:
                entry = (manager_id(NODE["a"]), remote, axlen_of(remote, piece.nbytes, b.size), b.size, 0, attrs)
                (expected_aw if b.write else expected_ar).append(entry + ((None,) if b.write else ()))
    for peer, tag, msg in peer_msgs:
        entry = (manager_id(peer.node_id), msg.addr, axlen_of(msg.addr, msg.nbytes, msg.size), msg.size, 0,
                 (msg.cache, msg.prot, msg.qos))
        (expected_aw if msg.opcode == D.OPC_WR else expected_ar).append(entry + ((None,) if msg.opcode == D.OPC_WR else ()))

    # Request headers as they left a
    seen_msgs = 0
    for _, _, msg in requests_from(env, NODE["a"]):
        key = (msg.dst, msg.addr, "R" if msg.opcode == D.OPC_RD else "W")
        want = expected_msgs.pop(key, None)
        got = (msg.opcode, msg.nbytes, msg.size, msg.atop, (msg.cache, msg.prot, msg.qos))
        seen_msgs += 1
        if want != got:
            env.errors.append(f"request to {msg.dst:#x} at {msg.addr:#x}: header {got}, expected {want}")
    if expected_msgs:
        env.errors.append(f"{len(expected_msgs)} expected request messages not seen, first {next(iter(expected_msgs))}")

    # Manager-port bursts of b, matched by address
    def check_port(kind, seen, expected):
        pending = {e[1]: e for e in expected}
        if len(pending) != len(expected):
            raise BenchError(f"two expected {kind} bursts share an address")
        for burst in seen:
            want = pending.pop(burst["addr"], None)
            if want is None:
                env.errors.append(f"{kind} at {burst['addr']:#x} matches no request")
                continue
            want_id, _, want_len, want_size, want_atop, attrs = want[:6]
            got_attrs = (burst["cache"], burst["prot"], burst["qos"])
            problems = []
            if want_id is None:
                if not burst["id"] >> 7:
                    problems.append(f"atomic ID {burst['id']:#x} without bit 7")
            elif burst["id"] != want_id:
                problems.append(f"ID {burst['id']:#x}, expected {want_id:#x}")
            if burst["len"] != want_len or burst["size"] != want_size:
                problems.append(f"len {burst['len']} size {burst['size']}, expected {want_len} {want_size}")
            if burst.get("atop", 0) != want_atop:
                problems.append(f"AWATOP {burst.get('atop'):#x}, expected {want_atop:#x}")
            if got_attrs != attrs:
                problems.append(f"cache, prot, qos {got_attrs}, expected {attrs}")
            if problems:
                env.errors.append(f"{kind} at {burst['addr']:#x}: " + ", ".join(problems))
        if pending:
            env.errors.append(f"{len(pending)} {kind} bursts never issued, first at {next(iter(pending)):#x}")

    check_port("AR", watch.ar, expected_ar)
    check_port("AW", watch.aw, expected_aw)

    # W beats follow AW order, so an atomic's one beat is found by position
    position = 0
    for burst in watch.aw:
        beats = watch.w[position : position + burst["len"] + 1]
        position += burst["len"] + 1
        if burst["atop"]:
            nbytes = 1 << burst["size"]
            lanes = ((1 << nbytes) - 1) << ((burst["addr"] & ~(nbytes - 1)) % BUS_BYTES)
            if beats != [(lanes, 1)]:
                env.errors.append(f"atomic at {burst['addr']:#x}: W beats {[(hex(s), l) for s, l in beats]}, "
                                  f"expected one beat with strobes {lanes:#x}")
    if position != len(watch.w):
        env.errors.append(f"{len(watch.w)} W beats at b for AW bursts of {position} beats")
    report(dut, f"{len(txns)} bursts of a, {seen_msgs} request messages, {len(watch.ar)} AR and "
                f"{len(watch.aw)} AW at b checked")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Withheld write data
# ----------------------------------------------------------------------------
class HoldingDriver(AxiDriver):
    """The bench driver with two requester options: an AW held back while
    its W beats are offered, and W beats held back after their AW."""

    def setup_holds(self):
        self.held_aw = set()
        self.held_w = set()
        self.aw_masked = False

    def pre(self, cycle):
        super().pre(cycle)
        self.aw_masked = False
        if self.in_reset or self.master is not None:
            return
        if self.aw_current is not None and id(self.aw_current) in self.held_aw:
            self.aw_masked = True
            self.sig.set("awvalid", 0)
        if self.w_current is not None and id(self.w_current) in self.held_w:
            if len(self.w_current.w_beats) != self.w_current.burst.len + 1:
                raise BenchError(f"{self.w_current.label}: W held after its first beat")
            self.w_current = None
            self.sig.set("wvalid", 0)

    def post(self, cycle):
        # A held AW is hidden, so that AWREADY without AWVALID takes nothing
        held = self.aw_current if self.aw_masked else None
        if held is not None:
            self.aw_current = None
        super().post(cycle)
        if held is not None:
            self.aw_current = held


def holding_driver(env, name):
    driver = env.sides[name].axi
    driver.__class__ = HoldingDriver
    driver.setup_holds()
    return driver


class WriteChannelWatch:
    """AW and W handshakes and W offers at one instance's subordinate port."""

    def __init__(self, env, name):
        self.side = env.sides[name]
        self.sig = self.side.axi.sig
        self.aw = []  # (cycle, beats)
        self.w = []  # cycles
        self.w_offered_early = 0
        env.hooks.append(self.sample)

    def accepted_beats(self, before):
        return sum(beats for cycle, beats in self.aw if cycle < before)

    def sample(self, cycle):
        if self.side.in_reset:
            return
        s = self.sig
        if s.get("wvalid") and self.accepted_beats(cycle + 1) <= len(self.w):
            self.w_offered_early += 1
        if s.get("wvalid") and s.get("wready"):
            self.w.append(cycle)
        if s.get("awvalid") and s.get("awready"):
            self.aw.append((cycle, s.get("awlen") + 1))

    def check(self, errors):
        for index, cycle in enumerate(self.w):
            allowed = self.accepted_beats(cycle)
            if index + 1 > allowed:
                errors.append(f"W beat {index} accepted in cycle {cycle}, when AW bursts accepted "
                              f"before it hold only {allowed} beats")
                return


@top_test()
async def w_withheld_reads(dut):
    """W beats offered ahead of their AW are not accepted until the AW has
    been accepted. A write whose W beats the requester holds back, and a
    second write behind it, never hold reads: reads issued after them, of
    the same and of other IDs, to b and to a peer, complete while the W
    beats are withheld. The writes then complete and read back."""
    env = Env(dut, peer_latency=40)
    await env.start()
    await env.bring_up()
    driver = holding_driver(env, "a")
    watch = WriteChannelWatch(env, "a")
    peer_base = LOCAL[1][0]

    # W offered ahead of a held AW
    early = []
    for index, (base, length) in enumerate(((LOCAL[0][0], 3), (peer_base, 0), (LOCAL[0][0], 7))):
        txn = env.write("a", base + 0x1000 * index + 0x80, 70 + index, length, 7, axi_id=index,
                        label=f"W with AW held {index}")
        driver.held_aw.add(id(txn))
        await env.cycles(40 + 10 * index)
        driver.held_aw.discard(id(txn))
        early.append(txn)
        await env.wait_done([txn])
    if watch.w_offered_early < 40:
        raise BenchError(f"W was offered ahead of its AW in only {watch.w_offered_early} cycles")

    # W withheld after the AW
    withheld = env.write("a", LOCAL[0][0] + 0x10000, 90, 7, 7, axi_id=1, label="W withheld")
    driver.held_w.add(id(withheld))
    behind = env.write("a", peer_base + 0x10000, 91, 3, 7, axi_id=2, label="W behind the withheld one")
    for _ in range(2000):
        if withheld.accepted is not None and behind.accepted is not None:
            break
        await env.cycles(1)
    else:
        raise BenchError("the AW of a withheld write was not accepted")
    reads = []
    for index in range(8):
        base = LOCAL[0][0] if index % 2 else peer_base
        reads.append(env.read("a", base + 0x20000 + 0x1000 * index, index % 4, 7, axi_id=index % 3,
                              label=f"R behind withheld W {index}"))
    await env.wait_done(reads, limit=20000)
    if withheld.done or behind.done:
        env.errors.append("a write completed while its W beats were withheld")
    driver.held_w.discard(id(withheld))
    await env.wait_done([withheld, behind])
    checks = [env.read("a", t.burst.addr, t.burst.len, 7, axi_id=5, label=f"{t.label} read back")
              for t in early + [withheld, behind]]
    await env.wait_done(checks)
    watch.check(env.errors)
    report(dut, f"W offered ahead of AW in {watch.w_offered_early} cycles, {len(reads)} reads done "
                f"while W was withheld, {len(watch.w)} W beats checked")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Receive view and transmit log of one instance
# ----------------------------------------------------------------------------
class RxWatch:
    """Every flit presented on one instance's pcs_rx, classified by the
    receive rules for a link that stays UP: accepted, duplicate, or
    sequence gap, with the discard condition tracked."""

    def __init__(self, env, name):
        side = env.sides[name]
        self.env = env
        self.expected = 0
        self.discarding = False
        self.accepted = []  # (cycle, seq)
        self.duplicates = 0
        self.gap_flits = 0
        self.gap_entries = 0
        self.bad_flits = 0
        original = side.pre

        def pre(cycle):
            if side.rx_next is not None and side.locked:
                self.on_flit(cycle, *side.rx_next)
            original(cycle)

        side.pre = pre

    @property
    def ack(self):
        return D.seq_add(self.expected, -1)

    def on_flit(self, cycle, flit, uncorr):
        if uncorr or not F.crc_ok(flit):
            self.bad_flits += 1
            self.discarding = True
            return
        header, _ = F.split_flit(flit)
        if header.kind != D.KIND_DATA:
            return
        distance = D.seq_diff(header.seq, self.expected)
        if distance == 0:
            self.accepted.append((cycle, header.seq))
            self.expected = D.seq_add(self.expected, 1)
            self.discarding = False
        elif distance >= D.SEQ_MOD - D.RPLY_DEPTH:
            self.duplicates += 1
        else:
            self.gap_flits += 1
            if not self.discarding:
                self.gap_entries += 1
            self.discarding = True

    def ack_at(self, cycle):
        """The receiver's ack at the end of cycle."""
        seqs = [seq for when, seq in self.accepted if when <= cycle]
        return seqs[-1] if seqs else D.SEQ_MOD - 1


class TxLog:
    """Every flit one instance's PCS takes, decoded, and pcs_tx_valid."""

    def __init__(self, env, name):
        side = env.sides[name]
        self.side = side
        self.flits = []  # (cycle, header, ctrl or None)
        self.valid = {}
        monitor = side.monitor
        original = monitor.on_flit

        def on_flit(cycle, flit):
            header, quanta = F.split_flit(flit)
            ctrl = F.Ctrl.decode(quanta) if header.kind == D.KIND_CTRL else None
            self.flits.append((cycle, header, ctrl))
            original(cycle, flit)

        monitor.on_flit = on_flit
        env.hooks.append(self.sample)

    def sample(self, cycle):
        self.valid[cycle] = self.side.pcs.get("pcs_tx_valid")

    def after(self, cycle):
        return [entry for entry in self.flits if entry[0] >= cycle]


def is_ack_only(header, ctrl):
    return header.kind == D.KIND_CTRL and ctrl is not None and ctrl.type == D.CTRL_IDLE and not header.nak


# ----------------------------------------------------------------------------
# Sequence-gap and duplicate counters
# ----------------------------------------------------------------------------
def data_ordinals(ordinals):
    """Matches the DATA flits whose ordinal from now, counting replays, is in ordinals."""
    seen = [0]

    def match(flit):
        if F.Header.decode(int.from_bytes(flit[:4], "little")).kind != D.KIND_DATA:
            return False
        seen[0] += 1
        return seen[0] in ordinals

    return match


def every_flit(flit):
    return True


@top_test()
async def seq_dup_counters(dut):
    """DATA flits toward a are dropped singly and in a run, and CTRL flits
    of a carrying its acks are corrupted, so a sees sequence gaps, flits
    dropped while discarding and replayed duplicates without leaving UP.
    CNT_DUP must equal the CRC-good DATA flits up to 256 behind the
    expected seq, and CNT_SEQ the CRC-good DATA flits ahead of it, the
    one that starts a discard condition and those dropped while it lasts,
    both counted from the flits presented at a's pcs_rx."""
    env = Env(dut, wire_latency=16, link_config=LinkConfig(param_interval=256, retrain_tmo=6000, replay_tmo=250))
    watch = RxWatch(env, "a")
    await env.start()
    await env.bring_up()
    to_a, from_a = env.channels("a")

    # Sequence gaps, one alone and then a run of three
    for batch, dropped in enumerate(({3}, {4, 5, 6})):
        to_a.drop_filter = data_ordinals(dropped)
        txns = [env.read("a", LOCAL[0][0] + 0x8000 * batch + 0x1000 * k, 3, 7, axi_id=k % 4) for k in range(8)]
        await env.wait_done(txns)
        to_a.drop_filter = None
        await env.cycles(200)

    # Every flit of a is lost for a while, so its acks, the credit returns
    # included, never arrive and the switch port replays by its timer. The
    # gap stays below the loss limit.
    port = env.ends["a"]
    received = port.stats["msgs_rx"]
    txns = [env.read("a", LOCAL[0][0] + 0x800 + 0x1000 * k, 1, 7, axi_id=k % 4) for k in range(4)]
    for _ in range(2000):
        if port.stats["msgs_rx"] >= received + len(txns):
            break
        await env.cycles(1)
    else:
        raise BenchError("the reads never reached the switch")
    from_a.drop_filter = every_flit
    await env.wait_done(txns)
    await env.cycles(600)
    from_a.drop_filter = None
    await env.quiesce()

    if env.ends["a"].detach_count or env.sides["a"].monitor.resumes:
        raise BenchError("the link left UP, the receive view assumes one session in UP")
    if not (watch.duplicates and watch.gap_entries and watch.gap_flits > watch.gap_entries):
        raise BenchError(f"stimulus too weak: {watch.duplicates} duplicates, {watch.gap_entries} gap entries, "
                         f"{watch.gap_flits} gap flits")
    seq_count = await env.reg_read("a", D.REG_CNT_SEQ, check=False)
    dup_count = await env.reg_read("a", D.REG_CNT_DUP, check=False)
    if dup_count != watch.duplicates:
        env.errors.append(f"CNT_DUP {dup_count}, expected {watch.duplicates} duplicate DATA flits")
    if seq_count != watch.gap_flits:
        env.errors.append(f"CNT_SEQ {seq_count}, expected {watch.gap_flits} DATA flits ahead of the expected seq")
    report(dut, f"CNT_SEQ {seq_count} (entries {watch.gap_entries}, gap flits {watch.gap_flits}), "
                f"CNT_DUP {dup_count} (duplicates {watch.duplicates}), {watch.bad_flits} bad flits")
    await env.finish()


# ----------------------------------------------------------------------------
# Keepalive
# ----------------------------------------------------------------------------
@top_test()
async def keepalive_spacing(dut):
    """With no traffic after bring-up, every instance's PCS takes an IDLE
    CTRL flit before 256 cycles pass without a taken flit."""
    env = Env(dut)
    logs = {name: TxLog(env, name) for name in ("a", "b")}
    await env.start()
    await env.bring_up()
    await env.wait_done([env.read("a", LOCAL[0][0], 0, 7), env.read("b", LOCAL[0][0], 0, 7)])
    await env.quiesce()
    start = env.cycle
    await env.cycles(3000)
    end = env.cycle
    for name, log in logs.items():
        before = [cycle for cycle, _, _ in log.flits if cycle < start]
        window = [(c, h, ctrl) for c, h, ctrl in log.flits if start <= c <= end]
        cycles = before[-1:] + [c for c, _, _ in window] + [end + 1]
        gaps = [later - earlier - 1 for earlier, later in zip(cycles, cycles[1:])]
        longest = max(gaps)
        if longest > D.KEEPALIVE_IDLE:
            env.errors.append(f"{name}: {longest} cycles without a taken flit, the limit is {D.KEEPALIVE_IDLE}")
        others = [(c, h.kind) for c, h, ctrl in window if ctrl is None or ctrl.type != D.CTRL_IDLE]
        if others:
            env.errors.append(f"{name}: {len(others)} flits other than IDLE on an idle link, first {others[0]}")
        report(dut, f"{name}: {len(window)} flits in {end - start} idle cycles, longest gap {longest}")
    await env.finish()


# ----------------------------------------------------------------------------
# Ack coalescing under a held transmitter
# ----------------------------------------------------------------------------
@top_test()
async def ack_coal_forced(dut):
    """pcs_tx_ready of a is held low while new write requests fill its
    transmitter and, after them, read responses from a slow peer arrive.
    After the release, the flits placed before the responses leave first
    with the old ack. With ACK_COAL's count reached, or its timer run out,
    the next flit is an ack-only IDLE acknowledging the responses, ahead of
    the new DATA. With neither, the next flit is new DATA carrying the
    current ack."""
    env = Env(dut, peer_latency=120)
    watch = RxWatch(env, "a")
    log = TxLog(env, "a")
    await env.start()
    await env.bring_up()
    side = env.sides["a"]
    port = env.ends["a"]
    hold = 230
    cases = (
        # (count, timer, forced)
        (2, 255, True),
        (255, 30, True),
        (255, 255, False),
        (4, 255, True),
    )
    for index, (count, timer, forced) in enumerate(cases):
        await env.reg_write("a", D.REG_ACK_COAL, count | timer << 8)
        await env.quiesce(limit=20000)
        received = port.stats["msgs_rx"]
        reads = [env.read("a", LOCAL[1][0] + 0x4000 * index + 0x400 * k, 0, 7, axi_id=k % 4,
                          label=f"case {index} read {k}") for k in range(6)]
        for _ in range(2000):
            if port.stats["msgs_rx"] >= received + len(reads):
                break
            await env.cycles(1)
        else:
            raise BenchError("the reads never reached the switch")

        # The switch port's credit returns and their acks go by first
        await env.cycles(30)
        side.tx_ready_chance = 0.0
        accepted_before = len(watch.accepted)
        old_ack = watch.ack
        writes = [env.write("a", LOCAL[0][0] + 0x4000 * index + 0x2000 + 0x200 * k, k, 3, 7, axi_id=4 + k,
                            label=f"case {index} write {k}") for k in range(8)]
        await env.cycles(hold)
        side.tx_ready_chance = 1.0
        released = env.cycle + 1
        during = [seq for when, seq in watch.accepted[accepted_before:] if when < released]
        late = [when for when, _ in watch.accepted[accepted_before:] if released - 8 <= when < released]
        await env.wait_done(reads + writes)
        if late or len(during) < min(count, 2):
            raise BenchError(f"case {index}: {len(during)} response flits accepted while held, "
                             f"{len(late)} of them in the last 8 cycles")

        # Flits placed before the responses carry the old ack and leave first
        flits = log.after(released)
        placed_before = 0
        while placed_before < len(flits) and flits[placed_before][1].ack == old_ack:
            placed_before += 1
        if not placed_before or flits[0][1].kind != D.KIND_DATA:
            shown = [(c - released, h.kind, h.ack) for c, h, _ in flits[:6]]
            raise BenchError(f"case {index}: no new DATA flit was waiting before the responses, old ack "
                             f"{old_ack}, responses {during} in cycles "
                             f"{[w - released for w, _ in watch.accepted[accepted_before:]][:len(during)]}, "
                             f"flits after the release {shown}")
        if placed_before == len(flits):
            env.errors.append(f"case {index}: no flit after the release acknowledges the responses")
            continue
        cycle, header, ctrl = flits[placed_before]
        kind = "ack-only IDLE" if is_ack_only(header, ctrl) else "DATA" if header.kind == D.KIND_DATA else "CTRL"
        covering = (during[count - 1 :] if count <= len(during) else during)
        if forced and (kind != "ack-only IDLE" or header.ack not in covering):
            env.errors.append(f"case {index} (count {count}, timer {timer}, {len(during)} flits accepted while "
                              f"held): first flit with a new ack is {kind} with ack {header.ack}, expected "
                              f"an ack-only IDLE with an ack in {covering}")
        if not forced and (kind != "DATA" or header.ack != during[-1]):
            env.errors.append(f"case {index} (count {count}, timer {timer}, {len(during)} flits accepted while "
                              f"held): first flit with a new ack is {kind} with ack {header.ack}, expected "
                              f"new DATA with ack {during[-1]}")
        shown = [(c - released, "D" if h.kind == D.KIND_DATA else "I" if is_ack_only(h, x) else "C", h.ack)
                 for c, h, x in flits[: placed_before + 3]]
        report(dut, f"case {index}: old ack {old_ack}, DATA flits accepted while held {during} in cycles "
                    f"{[w - released for w, _ in watch.accepted[accepted_before:]][:len(during)]}, "
                    f"first flits {shown}")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 256-beat bursts
# ----------------------------------------------------------------------------
@top_test()
async def incr_256_beats(dut):
    """INCR bursts with AxLEN 255 at AxSIZE 4, 3 and 2, aligned and not,
    fully and partly strobed, to b and to a peer, written and read back
    against the reference model."""
    env = Env(dut, peer_latency=40)
    await env.start()
    await env.bring_up()
    for side in env.sides.values():
        side.axi.rready_chance = 0.8
        side.tx_ready_chance = 0.9
    shapes = (
        # (window, offset, size, strobe chance)
        (0, 0x3000, 4, 1.0),
        (0, 0x5800, 3, 1.0),
        (1, 0x7402, 2, 0.6),
        (1, 0x9000, 4, 0.8),
    )
    writes = [env.write("a", LOCAL[window][0] + offset, 200 + index, 255, size, axi_id=index,
                        strobe_chance=chance, label=f"W 256 beats size {size} at {offset:#x}")
              for index, (window, offset, size, chance) in enumerate(shapes)]
    for txn in writes:
        if txn.burst.len != 255 or len(split_pieces(txn.burst)) < 4:
            raise BenchError(f"{txn.label}: not a 256-beat burst of several pieces")
    await env.wait_done(writes)
    reads = [env.read("a", LOCAL[window][0] + offset, 255, size, axi_id=index,
                      label=f"R 256 beats size {size} at {offset:#x}")
             for index, (window, offset, size, _) in enumerate(shapes)]
    reads.append(env.read("b", LOCAL[0][0] + 0x3000, 255, 4, axi_id=7, label="R 256 beats of b's own window"))
    await env.wait_done(reads)
    beats = sum(len(t.r_resp) for t in reads)
    if beats != 256 * len(reads):
        env.errors.append(f"{beats} R beats for {len(reads)} bursts of 256")
    report(dut, f"{len(writes)} writes and {len(reads)} reads of 256 beats")
    await env.quiesce()
    await env.finish()
