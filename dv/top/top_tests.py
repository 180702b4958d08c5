# ============================================================================
# top_tests.py : cocotb tests of two controllers through the switch model
# ============================================================================
from __future__ import annotations

import random

import cocotb

from top_env import (
    INBOUND_BASE,
    LOCAL,
    MANAGER_NODE,
    NODE,
    PEER_NODES,
    PORT,
    UNMAPPED,
    BenchError,
    Env,
    all_okay,
    other,
    seeded_random,
)
from model import defs as D
from model import flit as F
from model.linkend import LinkConfig
from model.refmodel import DECERR, OKAY, SLVERR

TIMEOUT_US = 2000
FAST_TIMING = {
    D.REG_TMO_TICK: 1000,
    D.REG_ABORT_BOUND: 3000,
    D.REG_QUARANTINE: 400,
    D.REG_RETRAIN_TMO: 6000,
}


def top_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def remote_of(window, offset):
    return LOCAL[window][0] + offset


def peer_window(node_id):
    return 1 if node_id == PEER_NODES[0] else 2


# ----------------------------------------------------------------------------
# Bring-up
# ----------------------------------------------------------------------------
@top_test()
async def bringup_switch(dut):
    """Both instances reach UP through the switch, after the quiet period,
    with the specified PARAM contents."""
    env = Env(dut)
    await env.start()
    await env.bring_up()
    for name in ("a", "b"):
        params = env.sides[name].monitor.params
        if not params:
            raise BenchError(f"{name} sent no PARAM flit")
        cycle, first = params[0]
        if first.epoch != 1 or first.version != 1 or first.capabilities != 0:
            env.errors.append(f"{name}: first PARAM epoch {first.epoch} version {first.version}")
        if first.free != D.RX_SLOTS:
            env.errors.append(f"{name}: PARAM advertises {first.free}, expected {D.RX_SLOTS}")
        if env.ends[name].attach_count != 1:
            env.errors.append(f"{name}: switch port attached {env.ends[name].attach_count} times")
        status = await env.reg_read(name, D.REG_EVT_STATUS, check=False)
        if status & 0xFF != 1 or (status >> 16) & 7 != D.LST_UP:
            env.errors.append(f"{name}: EVT_STATUS {status:#x} after one attach")
    txns = [env.read("a", remote_of(0, 0x100), 1, axi_id=3), env.read("b", remote_of(0, 0x200), 0, axi_id=4)]
    await env.wait_done(txns)
    await env.quiesce()
    await env.finish()


@top_test()
async def bringup_peers(dut):
    """One instance attached to a switch that hosts Python peers."""
    env = Env(dut, peer_latency=40)
    await env.start()
    await env.bring_up(names=("a",))
    txns = []
    for k, node_id in enumerate(PEER_NODES):
        window = peer_window(node_id)
        txns.append(env.write("a", remote_of(window, 0x40), 10 + k, 3, 7, axi_id=1))
    await env.wait_done(txns)
    reads = [env.read("a", remote_of(peer_window(n), 0x40), 3, axi_id=2) for n in PEER_NODES]
    await env.wait_done(reads)
    state = await env.reg_read("b", D.REG_LINK_STATUS, check=False)
    if state & 7 != D.LST_DISABLED:
        env.errors.append(f"b left DISABLED without LINK_CTRL.EN ({state})")
    await env.quiesce()
    await env.finish()


@top_test()
async def bringup_direct(dut):
    """The two instances joined flit for flit, then traffic under faults."""
    env = Env(dut, mode="direct", wire_latency=12)
    await env.start()
    await env.bring_up()
    txns = []
    for k in range(8):
        txns.append(env.write("a", remote_of(0, 0x1000 * k), 100 + k, 1, 7, axi_id=k % 3))
        txns.append(env.write("b", remote_of(0, 0x1000 * k), 200 + k, 1, 7, axi_id=k % 3))
    await env.wait_done(txns)
    for channel in env.channels("a") + env.channels("b"):
        channel.corrupt_rate, channel.drop_rate, channel.uncorr_rate = 0.01, 0.005, 0.005
    reads = []
    for k in range(8):
        reads.append(env.read("a", remote_of(0, 0x1000 * k), 1, axi_id=k % 2))
        reads.append(env.read("b", remote_of(0, 0x1000 * k), 1, axi_id=k % 2))
    await env.wait_done(reads, limit=80000)
    for channel in env.channels("a") + env.channels("b"):
        channel.clear_knobs()
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Directed reads and writes
# ----------------------------------------------------------------------------
def rw_cases():
    """(size, offset, length, burst type, strobe chance) for every size,
    alignment and burst type, narrow transfers and partial strobes."""
    cases = []
    for size in range(8):
        step = 1 << size
        for offset in sorted({0, step // 2, 3, 0x7C, 0xF8} if size < 7 else {0, 0x40, 0x7F}):
            offset &= 0xFFF
            for length in (0, 1, 3):
                cases.append((size, offset, length, D.AXI_BURST_INCR, 1.0))
        for length in (1, 3, 7, 15):
            if step * (length + 1) <= 2048:
                cases.append((size, step * 3 % (step * (length + 1)), length, D.AXI_BURST_WRAP, 1.0))
        cases.append((size, 0, 0, D.AXI_BURST_FIXED, 1.0))
        cases.append((size, 0x10 & ~(step - 1), 3, D.AXI_BURST_INCR, 0.6))
    return cases


def incr_case(case):
    return case[3] == D.AXI_BURST_INCR and case[4] >= 1.0


@top_test()
async def rw_directed(dut):
    """INCR bursts of every size and alignment through cocotbext-axi's
    AxiMaster, into its AxiRam at the other instance."""
    env = Env(dut, axi="cocotbext")
    await env.start()
    await env.bring_up()
    for side in env.sides.values():
        side.tx_ready_chance = 0.8
        pause = random.Random(env.rng.random())
        side.axi.master.read_if.r_channel.set_pause_generator(iter(lambda: pause.random() < 0.2, None))
    await rw_run(env, [case for case in rw_cases() if incr_case(case)])
    await env.quiesce()
    await env.finish()


@top_test()
async def rw_directed_bursts(dut):
    """WRAP and FIXED bursts and sparse strobes, which cocotbext-axi cannot
    express, through the bench's own AXI5 driver."""
    env = Env(dut)
    await env.start()
    await env.bring_up()
    for side in env.sides.values():
        side.tx_ready_chance = 0.8
        side.axi.rready_chance = 0.8
    await rw_run(env, [case for case in rw_cases() if not incr_case(case)])
    await env.quiesce()
    await env.finish()


async def rw_run(env, cases):
    targets = [0, peer_window(PEER_NODES[0])]
    for window in targets:
        for chunk in range(0, len(cases), 16):
            writes, reads = [], []
            for k, (size, offset, length, burst, chance) in enumerate(cases[chunk : chunk + 16]):
                index = chunk + k
                base = remote_of(window, 0x1000 * index)
                if burst == D.AXI_BURST_WRAP:
                    offset &= ~((1 << size) - 1)
                writes.append(
                    env.write("a", base + offset, 1000 + index, length, size, burst, axi_id=index % 4,
                              strobe_chance=chance, label=f"W{index} size {size} len {length} burst {burst}")
                )
            await env.wait_done(writes)
            for k, (size, offset, length, burst, chance) in enumerate(cases[chunk : chunk + 16]):
                index = chunk + k
                base = remote_of(window, 0x1000 * index)
                if burst == D.AXI_BURST_WRAP:
                    offset &= ~((1 << size) - 1)
                reads.append(
                    env.read("a", base + offset, length, size, burst, axi_id=index % 4,
                             label=f"R{index} size {size} len {length} burst {burst}")
                )
            await env.wait_done(reads)


@top_test()
async def atomics_all(dut):
    """All four atomic kinds, every operand size, to the other instance and to
    a Python peer."""
    env = Env(dut)
    await env.start()
    await env.bring_up()
    env.sides["a"].tx_ready_chance = 0.7
    rng = seeded_random(7)
    axi_id = 0x40
    for window in (0, peer_window(PEER_NODES[0])):
        slot = 0
        for atop in [0x10 | op for op in range(8)] + [0x20 | op for op in range(8)] + [0x28 | 4, 0x30]:
            for size in range(4):
                addr = remote_of(window, 0x8000 + 0x40 * slot) + (1 << size) * rng.randrange(4)
                operand = bytes(rng.randrange(256) for _ in range(1 << size))
                txn = env.atomic("a", addr, size, atop, operand, axi_id=axi_id)
                axi_id = 0x40 + (axi_id + 1) % 0x30
                slot += 1
                await env.wait_done([txn])
        for size in range(1, 6):
            for upper in (0, 1):
                nbytes = 1 << size
                base = remote_of(window, 0xC000 + 0x40 * slot)
                addr = base + upper * nbytes // 2
                current = env.system.nodes[
                    "b" if window == 0 else f"peer{PEER_NODES[0]:#x}"
                ].memory.read(LOCAL[window][2] + 0xC000 + 0x40 * slot + upper * nbytes // 2, nbytes // 2)
                new = bytes(rng.randrange(256) for _ in range(nbytes // 2))
                compare = current if rng.random() < 0.7 else new
                operand = (new + compare) if upper else (compare + new)
                txn = env.atomic("a", addr, size, 0x31, operand, axi_id=axi_id)
                axi_id = 0x40 + (axi_id + 1) % 0x30
                slot += 1
                await env.wait_done([txn])
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Errors
# ----------------------------------------------------------------------------
@top_test()
async def errors_local(dut):
    """Window miss, traffic before the identifier is set and while the link
    is down, a FIXED burst, an unsupported AWATOP, a missing node."""
    env = Env(dut)
    await env.start()
    await env.configure("a", set_id=False, grant=False, timing=FAST_TIMING)
    txns = [
        env.read("a", UNMAPPED, 0, axi_id=1, label="miss read"),
        env.write("a", UNMAPPED + 0x80, 5, 1, axi_id=1, label="miss write"),
        env.read("a", remote_of(0, 0), 0, axi_id=2, label="read before ID and link"),
    ]
    await env.wait_done(txns)
    await env.reg_write("a", D.REG_DEV_ID, NODE["a"])
    txns = [env.write("a", remote_of(0, 0x100), 6, 0, axi_id=2, label="write with link down")]
    await env.wait_done(txns)
    await env.configure("b")
    await env.link_enable("a")
    await env.link_enable("b")
    for name in ("a", "b"):
        await env.wait_link_state(name, D.LST_UP)
    await env.wait_data_allowed()
    txns = [
        env.read("a", remote_of(0, 0), 1, burst=D.AXI_BURST_FIXED, axi_id=3, label="fixed burst"),
        env.atomic("a", remote_of(0, 0x40), 2, 0x32, b"\x01\x02\x03\x04", axi_id=0x41),
        env.read("a", remote_of(3, 0x40), 0, axi_id=5, label="missing node"),
    ]
    await env.wait_done(txns, limit=20000)
    count = await env.reg_read("a", D.counter_reg(D.CNT_TIMEOUT), check=False)
    if count == 0:
        env.errors.append("CNT_TIMEOUT did not count the timed-out read")
    # one identifier reset value again: pieces fail locally
    await env.reg_write("a", D.REG_DEV_ID, D.RST_DEV_ID)
    await env.wait_done([env.read("a", remote_of(0, 0), 0, axi_id=6, label="read with ID unset")])
    await env.reg_write("a", D.REG_DEV_ID, NODE["a"])
    await env.quiesce()
    await env.finish()


@top_test()
async def errors_target(dut):
    """Firewall denial of a read, a write and an atomic, a source with no
    firewall row, a destination mismatch, a local SLVERR."""
    env = Env(dut)
    await env.start()
    await env.configure("a")
    await env.configure("b", grant=False)
    await env.firewall_write("b", NODE["a"], 0b11)
    for name in ("a", "b"):
        await env.link_enable(name)
    for name in ("a", "b"):
        await env.wait_link_state(name, D.LST_UP)
    await env.wait_data_allowed()

    txns = [
        env.read("a", remote_of(4, 0x100), 0, axi_id=1, label="denied read"),
        env.write("a", remote_of(4, 0x200), 3, 0, axi_id=1, label="denied write"),
        env.atomic("a", remote_of(4, 0x300), 3, 0x20, bytes(8), axi_id=0x42),
    ]
    await env.wait_done(txns)
    await env.firewall_write("b", NODE["a"], 0b01)
    txns = [
        env.read("a", remote_of(0, 0x400), 0, axi_id=2, label="read allowed"),
        env.write("a", remote_of(0, 0x500), 4, 0, axi_id=2, label="write denied by row"),
        env.atomic("a", remote_of(0, 0x600), 3, 0x20, bytes(8), axi_id=0x43),
    ]
    await env.wait_done(txns)
    await env.firewall_write("b", NODE["a"], 0b11)

    peer = env.peers[PEER_NODES[0]]
    tag = env.peer_request(peer, F.Request(D.OPC_RD, NODE["b"], 0, 0, 1, INBOUND_BASE + 0x40, 8, size=3))
    rsp = await env.peer_wait(peer, tag)
    if rsp.status != SLVERR or rsp.length != 1:
        env.errors.append(f"source with no firewall row: status {rsp.status}, len {rsp.length}")

    mismatch = F.Request(D.OPC_RD, 0x123, 0, 0, 2, INBOUND_BASE + 0x40, 8, size=3)
    tag = env.peer_request(peer, mismatch, port=PORT["b"])
    rsp = await env.peer_wait(peer, tag)
    if rsp.status != DECERR or rsp.src != NODE["b"] or rsp.dst != peer.node_id or rsp.gen != 2:
        env.errors.append(f"destination mismatch: {rsp}")

    bad_range = (INBOUND_BASE + 0x8000, INBOUND_BASE + 0x9000, SLVERR)
    env.sides["b"].mem.error_ranges.append(bad_range)
    env.system.nodes["b"].error_ranges.append(bad_range)
    txns = [
        env.read("a", remote_of(0, 0x8000), 1, axi_id=3, label="local SLVERR read"),
        env.write("a", remote_of(0, 0x8100), 5, 0, axi_id=3, label="local SLVERR write"),
    ]
    await env.wait_done(txns)
    for name, index in (("b", D.CNT_DENIED), ("b", D.CNT_DSTMIS)):
        if await env.reg_read(name, D.counter_reg(index), check=False) == 0:
            env.errors.append(f"{name}: counter {index} did not count")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Management
# ----------------------------------------------------------------------------
@top_test()
async def management(dut):
    """Management by path before the identifier exists, then by ID: the
    descriptor, the identifier, claims, back-to-back conditional writes,
    release by a non-owner, configuration writes."""
    env = Env(dut)
    await env.start()
    await env.link_enable("a")
    await env.wait_link_state("a", D.LST_UP)
    await env.cycles(200)
    await env.mgt("a", D.MGT_OP_READ, D.REG_DEV_VENDOR)
    await env.mgt("a", D.MGT_OP_READ, D.REG_DEV_VERSION)
    await env.mgt("a", D.MGT_OP_READ, D.REG_DEV_ID)
    await env.mgt("a", D.MGT_OP_CWRITE, D.REG_DEV_ID, NODE["a"])
    await env.mgt("a", D.MGT_OP_CWRITE, D.REG_DEV_ID, 0x3FF)
    await env.mgt("a", D.MGT_OP_READ, D.REG_DEV_ID, path=False)

    # two claims back to back, the second reads back the first owner
    first = env.mgt_send("a", D.MGT_OP_CWRITE, D.REG_PORT_OWNER, 0x51, manager=0x51)
    second = env.mgt_send("a", D.MGT_OP_CWRITE, D.REG_PORT_OWNER, 0x62, manager=0x62)
    await env.mgt_wait("a", *first)
    await env.mgt_wait("a", *second)
    await env.mgt("a", D.MGT_OP_RESET, D.REG_PORT_OWNER, manager=0x62)
    await env.mgt("a", D.MGT_OP_WRITE, D.REG_PORT_OWNER, 0x62, manager=0x62)
    await env.mgt("a", D.MGT_OP_RESET, D.REG_PORT_OWNER, manager=0x51, path=False)
    await env.mgt("a", D.MGT_OP_CWRITE, D.REG_PORT_OWNER, 0x62, manager=0x62)

    # notification entry claims by ID
    entry = D.ntf_reg(D.REG_NTF_REG, 2)
    first = env.mgt_send("a", D.MGT_OP_CWRITE, entry, 0x51, manager=0x51, path=False)
    second = env.mgt_send("a", D.MGT_OP_CWRITE, entry, 0x62, manager=0x62, path=False)
    await env.mgt_wait("a", *first, path=False)
    await env.mgt_wait("a", *second, path=False)

    # configuration through the register window, seen at APB
    await env.mgt("a", D.MGT_OP_WRITE, D.REG_TMO_TICK, 0x1234)
    await env.reg_read("a", D.REG_TMO_TICK)
    await env.mgt("a", D.MGT_OP_WRITE, D.obw_reg(D.REG_OBW_CTRL, 9), 0x0155_1401)
    await env.reg_read("a", D.obw_reg(D.REG_OBW_CTRL, 9))
    await env.mgt("a", D.MGT_OP_RESET, D.REG_TMO_TICK)
    await env.reg_read("a", D.REG_TMO_TICK)

    # statuses
    await env.mgt("a", D.MGT_OP_READ, 0x0002)
    await env.mgt("a", D.MGT_OP_READ, 0x0FFC)
    await env.mgt("a", D.MGT_OP_WRITE, D.REG_DEV_VENDOR, 1)
    await env.mgt("a", 5, D.REG_DEV_ID)
    await env.mgt("a", D.MGT_OP_READ, D.counter_reg(D.CNT_CRC))
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Random traffic
# ----------------------------------------------------------------------------
@top_test()
async def random_traffic(dut):
    """Mixed reads, writes and atomics from both instances to every node,
    with backpressure everywhere and rare link faults."""
    env = Env(dut, peer_latency=30)
    await env.start()
    await env.bring_up()
    rng = seeded_random(11)
    for side in env.sides.values():
        side.axi.bready_chance = side.axi.rready_chance = 0.7
        side.mem.ready_chance = 0.7
        side.tx_ready_chance = 0.85
    for name in ("a", "b"):
        for channel in env.channels(name):
            channel.corrupt_rate, channel.uncorr_rate, channel.drop_rate = 0.004, 0.002, 0.002
    written = []
    txns = []
    next_slot = {w: 0 for w in (0, 1, 2)}
    atomic_id = {"a": 0x80, "b": 0x80}
    for k in range(240):
        name = rng.choice("ab")
        window = rng.choice((0, 0, 1, 2))
        kind = rng.random()
        axi_id = rng.randrange(6)
        if kind < 0.4:
            slot = next_slot[window]
            next_slot[window] += 1
            size = rng.randrange(8)
            length = rng.randrange(8) if size > 4 else rng.randrange(4)
            offset = rng.randrange(0x400) & ~((1 << size) - 1) if rng.random() < 0.5 else rng.randrange(0x400)
            addr = remote_of(window, 0x1000 * slot + (0x800 if name == "b" else 0) + offset % 0x300)
            txn = env.write(name, addr, k, length, size, axi_id=axi_id, strobe_chance=rng.choice((1.0, 0.7)))
            txns.append(txn)
            written.append((name, addr, length, size, txn))
        elif kind < 0.85 and written:
            done = [w for w in written if w[4].done]
            if done:
                wname, addr, length, size, _ = rng.choice(done)
                txns.append(env.read(wname, addr, length, size, axi_id=axi_id))
            else:
                addr = remote_of(window, 0xF0000 + 0x1000 * rng.randrange(8) + rng.randrange(0x400))
                txns.append(env.read(name, addr, rng.randrange(4), axi_id=axi_id))
        else:
            slot = next_slot[window]
            next_slot[window] += 1
            atop = rng.choice((0x10, 0x23, 0x30))
            size = rng.randrange(4)
            addr = remote_of(window, 0x1000 * slot + (0x800 if name == "b" else 0))
            atomic_id[name] = 0x80 + (atomic_id[name] + 1) % 0x40
            txns.append(env.atomic(name, addr, size, atop, bytes(rng.randrange(256) for _ in range(1 << size)),
                                   axi_id=atomic_id[name]))
        if k % 24 == 23:
            await env.wait_done(txns, limit=100000)
    await env.wait_done(txns, limit=100000)
    for name in ("a", "b"):
        for channel in env.channels(name):
            channel.clear_knobs()
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Link faults
# ----------------------------------------------------------------------------
def ctrl_with_ack(flit):
    header = F.Header.decode(int.from_bytes(flit[:4], "little"))
    return header.kind == D.KIND_CTRL


def data_seq(seq, copy=1):
    """Matches the copy-th transmission of DATA flit seq."""
    seen = [0]

    def match(flit):
        header = F.Header.decode(int.from_bytes(flit[:4], "little"))
        if header.kind == D.KIND_DATA and header.seq == seq % D.SEQ_MOD:
            seen[0] += 1
            return seen[0] == copy
        return False
    return match


@top_test()
async def link_faults(dut):
    """CRC error on the only ack, NAK during replay, a retrain, a loss with
    aborted requests and re-attach, one-way corruption past the loss limit."""
    env = Env(dut, wire_latency=16, link_config=LinkConfig(param_interval=256, retrain_tmo=6000))
    await env.start()
    await env.bring_up(timing=FAST_TIMING)
    to_a, from_a = env.channels("a")

    port = env.ends["a"]
    received = port.stats["msgs_rx"]
    only_ack = env.read("a", remote_of(0, 0x100), 0, axi_id=1)
    for _ in range(2000):
        if port.stats["msgs_rx"] != received:
            break
        await env.cycles(1)
    else:
        raise BenchError("the read request never reached the switch")
    to_a.corrupt_when.append(ctrl_with_ack)
    await env.wait_done([only_ack])

    seq = port.expected
    from_a.corrupt_when += [data_seq(seq + 1), data_seq(seq + 4, copy=2)]
    txns = [env.write("a", remote_of(0, 0x1000 * k), k, 1, 7, axi_id=2) for k in range(8)]
    await env.wait_done(txns)

    txns = [env.read("a", remote_of(0, 0x1000 * k), 1, axi_id=3) for k in range(8)]
    await env.cycles(30)
    env.wires["a"].pcs.cut(env.cycle, 300)
    await env.wait_done(txns)
    if env.ends["a"].detach_count:
        env.errors.append("a short cut ended in a loss instead of a retrain")
    resumes = env.sides["a"].monitor.resumes
    if not any(ctrl.round == 1 and ctrl.echo for _, ctrl in resumes):
        env.errors.append(f"a sent no RESUME of round 1 with echo set ({len(resumes)} RESUME flits)")

    txns = [env.read("a", remote_of(0, 0x1000 * k), 1, axi_id=4) for k in range(8)]
    await env.cycles(20)
    for txn in env.sides["a"].axi.outstanding():
        txn.uncertain = True
    env.wires["a"].pcs.cut(env.cycle, 8000)
    env.system.nodes["a"].link_up = False
    await env.wait_done(txns, limit=30000)
    await env.wait_link_state("a", D.LST_UP)
    await env.wait_data_allowed()
    await env.wait_done([env.read("a", remote_of(0, 0x2000), 1, axi_id=5)])

    from_a.corrupt_rate = 1.0
    await env.cycles(1500)
    from_a.corrupt_rate = 0.0
    env.system.nodes["a"].link_up = False
    await env.wait_link_state("a", D.LST_UP)
    await env.wait_data_allowed()
    await env.wait_done([env.read("a", remote_of(0, 0x3000), 1, axi_id=6)])
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@top_test()
async def reset_mid_traffic(dut):
    """Reset of each instance in mid-traffic, with an APB and an AXI access
    in the first cycle after reset."""
    env = Env(dut)
    await env.start()
    await env.bring_up(timing=FAST_TIMING)
    for victim in ("b", "a"):
        survivor = other(victim)
        settled = [env.write(survivor, remote_of(0, 0x1000 * k + 0x400), 50 + k, 1, 7, axi_id=3) for k in range(4)]
        await env.wait_done(settled)
        txns = [env.write(survivor, remote_of(0, 0x1000 * k), k, 3, 7, axi_id=k % 3) for k in range(12)]
        txns += [env.read(survivor, remote_of(0, 0x1000 * k + 0x800), 1, axi_id=4) for k in range(6)]
        await env.cycles(60)
        await env.reset_side(victim, 40)
        first = env.read(victim, remote_of(0, 0x40), 0, axi_id=7, label="read in the first cycle after reset")
        dev_id = await env.reg_read(victim, D.REG_DEV_ID)
        if dev_id != D.RST_DEV_ID:
            env.errors.append(f"{victim}: DEV_ID {dev_id:#x} after reset")
        await env.wait_done([first] + txns, limit=40000)
        await env.configure(victim, timing=FAST_TIMING)
        await env.link_enable(victim)
        await env.wait_link_state(victim, D.LST_UP)
        await env.wait_link_state(survivor, D.LST_UP)
        await env.wait_data_allowed()
        await env.wait_done([env.read(survivor, remote_of(0, 0x40), 0, axi_id=1),
                             env.read(victim, remote_of(0, 0x40), 0, axi_id=1)])
        # Bytes of abandoned writes may hold old or new data, the rest exactly
        # what was written or never touched
        reads = [env.read(survivor, remote_of(0, 0x1000 * k), 3, axi_id=5, label=f"read-back {k}") for k in range(12)]
        reads += [env.read(survivor, remote_of(0, 0x1000 * k + 0x400), 1, axi_id=6, label=f"settled {k}")
                  for k in range(4)]
        reads += [env.read(survivor, remote_of(0, 0x1000 * k + 0x800), 1, axi_id=6, label=f"untouched {k}")
                  for k in range(12)]
        await env.wait_done(reads)
        uncertain = len(env.system.nodes[victim].memory.choices)
        report(dut, f"{uncertain} bytes of {victim}'s memory uncertain after its reset")
        if not all_okay(reads):
            env.errors.append(f"{survivor}: read-back after the recovery of {victim} not OKAY")
    await env.quiesce()
    await env.finish()


@top_test()
async def short_reset_peer_loss(dut):
    """A controller reset shorter than the loss limit with the PCS still
    locked: the peer must declare a loss before the first new PARAM."""
    env = Env(dut, mode="direct")
    await env.start()
    await env.bring_up(timing=FAST_TIMING)
    await env.reset_side("b", 500, hold_lock=True)
    detach = 0
    for _ in range(200):
        detach = ((await env.reg_read("a", D.REG_EVT_STATUS, check=False)) >> 8) & 0xFF
        if detach:
            break
        await env.cycles(16)
    if detach != 1:
        env.errors.append(f"a counted {detach} detach events after b's short reset")
    env.pcs_link.hold = False
    await env.configure("b", timing=FAST_TIMING)
    await env.link_enable("b")
    await env.wait_link_state("b", D.LST_UP)
    await env.wait_link_state("a", D.LST_UP)
    await env.wait_data_allowed()
    await env.wait_done([env.read("a", remote_of(0, 0x80), 1, axi_id=1), env.read("b", remote_of(0, 0x80), 1, axi_id=1)])
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Second-review cases
# ----------------------------------------------------------------------------
def is_param(flit):
    header, quanta = F.split_flit(flit)
    ctrl = F.Ctrl.decode(quanta) if header.kind == D.KIND_CTRL else None
    return ctrl is not None and ctrl.type == D.CTRL_PARAM


@top_test()
async def credits_after_loss(dut):
    """Inbound writes hold REQ slots of a over a loss, so the next epoch
    advertises fewer than 128. Every PARAM flit of an epoch carries one
    captured count, and the returns that follow make the credits exact."""
    env = Env(dut, link_config=LinkConfig(param_interval=128, retrain_tmo=3000))
    await env.start()
    await env.bring_up(timing={**FAST_TIMING, D.REG_RETRAIN_TMO: 3000, D.REG_PARAM_INTERVAL: 64})
    port = env.ends["a"]
    to_a, _ = env.channels("a")

    # PARAM flits as the switch port receives them
    received = []

    def on_rx(end, flit, good):
        if good and is_param(flit):
            received.append((env.cycle, F.Ctrl.decode(F.split_flit(flit)[1])))

    port.on_flit_rx = on_rx

    # Writes that stay in a's REQ slots, because a's memory takes no W
    memory = env.sides["a"].mem
    memory.hold_aw = memory.hold_w = True
    peer = env.peers[PEER_NODES[0]]
    reference = env.system.nodes["a"].memory
    for k in range(60):
        data = bytes((k + j) % 256 for j in range(256))
        msg = F.Request(D.OPC_WR, NODE["a"], 0, 0, 0, INBOUND_BASE + 0x100 * k, 256, size=7, data=data)
        env.peer_request(peer, msg)
        # A write cut off by the loss is dropped, so each may or may not land
        reference.journal = []
        reference.write(INBOUND_BASE + 0x100 * k, data)
        for addr, before, after in reference.journal:
            reference.mark_uncertain(addr, before, after)
        reference.journal = None
    await env.cycles(300)

    # Loss by RETRAIN_TMO, then a new epoch whose handshake the switch
    # delays, so a sends several PARAM flits with its captured counts
    first_epoch = port.epoch
    env.wires["a"].pcs.cut(env.cycle, 5000)
    to_a.drop_when += [is_param] * 3
    await env.cycles(5200)
    await env.wait_link_state("a", D.LST_UP, limit=40000)
    await env.wait_data_allowed(("a",))
    if port.epoch == first_epoch or port.detach_count == 0:
        env.errors.append("no loss and new epoch at the switch port")
    advertised = port.peer_free[D.VC_REQ]
    if advertised >= D.REQ_SLOTS:
        env.errors.append(f"a advertises {advertised} REQ slots although writes hold slots")

    by_epoch = {}
    for _, ctrl in received:
        by_epoch.setdefault(ctrl.epoch, set()).add(tuple(sorted(ctrl.free.items())))
    for epoch, values in sorted(by_epoch.items()):
        if len(values) != 1:
            env.errors.append(f"switch port: epoch {epoch} PARAM flits advertise {sorted(values)}")
    last = [ctrl for _, ctrl in received if ctrl.epoch == port.peer_epoch]
    if len(last) < 3:
        env.errors.append(f"switch port received {len(last)} PARAM flits in the new epoch, the test needs 3")
    by_epoch = {}
    for _, ctrl in env.sides["a"].monitor.params:
        by_epoch.setdefault(ctrl.epoch, set()).add(tuple(sorted(ctrl.free.items())))
    for epoch, values in sorted(by_epoch.items()):
        if len(values) != 1:
            env.errors.append(f"a: epoch {epoch} PARAM flits advertise {sorted(values)}")

    # Release the writes. Their slots come back as credit returns, which
    # must bring the switch port exactly to the slot count.
    report(dut, f"new epoch advertises {advertised} REQ slots in {len(last)} PARAM flits")
    memory.hold_aw = memory.hold_w = False
    await env.quiesce()
    if port.tx_credits[D.VC_REQ] != D.REQ_SLOTS:
        env.errors.append(
            f"REQ credits {port.tx_credits[D.VC_REQ]} after the writes drained, advertised {advertised}, "
            f"expected {D.REQ_SLOTS}"
        )
    await env.finish()


@top_test()
async def same_id_reads_monotonic(dut):
    """Two same-ID reads of one address while a local write changes it: the
    second never returns older data than the first."""
    env = Env(dut)
    await env.start()
    await env.bring_up()
    target = env.sides["b"].mem
    for trial in range(12):
        offset = 0x10000 + 0x100 * trial
        local = INBOUND_BASE + offset
        old = target.memory.read(local, 8)
        new = bytes((b ^ 0xFF) for b in old)
        first = env.read("a", remote_of(0, offset), 0, 3, axi_id=9)
        second = env.read("a", remote_of(0, offset), 0, 3, axi_id=9)
        for txn in (first, second):
            txn.outcome.rdata = [{}]
        target.backdoor.append((env.cycle + 20 + 3 * trial, local, new))
        env.system.nodes["b"].memory.write(local, new)
        await env.wait_done([first, second])
        lane = local % 128
        values = [bytes(txn.r_data[0][lane : lane + 8]) for txn in (first, second)]
        if any(v not in (old, new) for v in values):
            env.errors.append(f"trial {trial}: read returned neither the old nor the new value")
        elif values == [new, old]:
            env.errors.append(f"trial {trial}: second same-ID read returned older data than the first")
        seen = [env.sides["a"].axi.completed.index(t) for t in (first, second)]
        if seen[0] > seen[1]:
            env.errors.append(f"trial {trial}: same-ID reads completed out of order")
    await env.quiesce()
    await env.finish(memories=False)


@top_test()
async def tag_behind_responses(dut):
    """A read queued behind a saturating stream of inbound reads must not
    time out before its message starts to leave."""
    env = Env(dut, peer_latency=20)
    await env.start()
    await env.bring_up(timing={**FAST_TIMING, D.REG_TMO_TICK: 80})
    peer = env.peers[PEER_NODES[0]]
    tags = []
    for k in range(200):
        tags.append(env.peer_request(peer, F.Request(D.OPC_RD, NODE["a"], 0, 0, 0, INBOUND_BASE + 0x100 * (k % 64), 256, size=7)))
    await env.cycles(40)
    mine = env.read("a", remote_of(peer_window(PEER_NODES[1]), 0x100), 1, axi_id=2, label="read behind responses")
    await env.wait_done([mine], limit=60000)
    for tag in set(tags):
        rsp = await env.peer_wait(peer, tag)
        addr = INBOUND_BASE + 0x100 * (tag % 64)
        if rsp.status != OKAY:
            env.errors.append(f"inbound read tag {tag}: status {rsp.status}")
        elif rsp.range_bytes(addr, 256) != env.system.nodes["a"].memory.read(addr, 256):
            env.errors.append(f"inbound read tag {tag}: data differs from a's memory")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
def report(dut, text):
    dut._log.info("measured: %s", text)


@top_test()
async def target_write_stream(dut):
    """Streaming 256-byte writes: payload at least 85% of flit bandwidth, at
    the write round trip of 512 cycles."""
    env = Env(dut, wire_latency=118, axi="cocotbext")
    await env.start()
    await env.bring_up()
    # The stream must outlast the measured window: at the full link rate about
    # 0.44 writes leave per cycle, so 1,200 writes cover cycles 600 to 2,100
    count = 1200
    txns = [env.write("a", remote_of(0, 0x100 * k), k, 1, 7, axi_id=k % 4) for k in range(count)]
    flits = env.sides["a"].monitor
    port = env.ends["a"]
    await env.cycles(600)
    start_cycle, start_flits, start_msgs = env.cycle, len(flits.flit_cycles), port.stats["msgs_rx"]
    await env.cycles(1500)
    cycles = env.cycle - start_cycle
    written = 256 * (port.stats["msgs_rx"] - start_msgs)
    flit_count = len(flits.flit_cycles) - start_flits
    payload_fraction = written / (cycles * 128)
    round_trips = [t.done_cycle - t.accepted for t in txns if t.done_cycle]
    report(dut, f"write stream: {written} B in {cycles} cycles, {flit_count} flits, "
                f"payload {100 * payload_fraction:.1f}% (target 85%), "
                f"AW to B {min(round_trips or [0])} cycles at best")
    if payload_fraction < 0.85:
        env.errors.append(f"write payload fraction {100 * payload_fraction:.1f}% is below 85%")
    await env.wait_done(txns, limit=100000)
    await env.quiesce()
    await env.finish(memories=False)


@top_test()
async def target_read_stream(dut):
    """256-byte reads from a peer at a 1.2 us round trip: at least 80% of
    link payload bandwidth."""
    wire = 40
    env = Env(dut, wire_latency=wire, peer_latency=576 - 2 * wire - 10, axi="cocotbext")
    await env.start()
    # The reset quarantine is shortened, so the stream does not wait for it
    await env.bring_up(names=("a",), timing={D.REG_QUARANTINE: 400})
    window = peer_window(PEER_NODES[0])
    txns = [env.read("a", remote_of(window, 0x100 * (k % 2048)), 1, 7, axi_id=k % 8) for k in range(1200)]
    await env.cycles(1500)
    axi = env.sides["a"].axi
    start_cycle, start_bytes = env.cycle, axi.r_bytes
    await env.cycles(2000)
    fraction = (axi.r_bytes - start_bytes) / ((env.cycle - start_cycle) * 120)
    report(dut, f"read stream: {100 * fraction:.1f}% of the 120-byte body bandwidth (target 80%)")
    if fraction < 0.80:
        env.errors.append(f"read payload {100 * fraction:.1f}% is below 80%")
    await env.wait_done(txns, limit=100000)
    await env.quiesce()
    await env.finish(memories=False)


@top_test()
async def target_idle_latency(dut):
    """Idle latency AR to first flit and inbound last flit to local AR, both
    at most 14 cycles."""
    env = Env(dut, wire_latency=20)
    await env.start()
    # The reset quarantine is shortened, so the read does not wait for it
    await env.bring_up(timing={D.REG_QUARANTINE: 400})
    await env.cycles(300)
    a, b = env.sides["a"], env.sides["b"]
    flits_before = len(a.monitor.data_flit_cycles)
    rx_before = len(b.rx_log)
    ar_before = len(b.m_ar_cycles)
    txn = env.read("a", remote_of(0, 0x40), 0, axi_id=1)
    await env.wait_done([txn])
    ar = txn.accepted
    first_flit = next((c for c in a.monitor.data_flit_cycles[flits_before:] if c >= ar), None)
    outbound = None if first_flit is None else first_flit - ar
    inbound_ar = b.m_ar_cycles[ar_before] if len(b.m_ar_cycles) > ar_before else None
    arrivals = [c for c, data in b.rx_log[rx_before:] if data and (inbound_ar is None or c < inbound_ar)]
    inbound = None if inbound_ar is None or not arrivals else inbound_ar - arrivals[-1]
    report(dut, f"idle latency: AR to first flit {outbound}, last flit to m_axi AR {inbound} (limit 14)")
    if outbound is None or outbound > 14:
        env.errors.append(f"AR to first flit took {outbound} cycles")
    if inbound is None or inbound > 14:
        env.errors.append(f"inbound flit to AR took {inbound} cycles")
    await env.quiesce()
    await env.finish()
