# ============================================================================
# mgmt_tests.py : interrupts, notifications, firewall access and resume tests
# ============================================================================
from __future__ import annotations

import cocotb

from top_env import (
    INBOUND_BASE,
    LOCAL,
    MANAGER_NODE,
    MANAGER_PORT,
    NODE,
    PEER_NODES,
    PORT,
    UNMAPPED,
    BenchError,
    Env,
    all_okay,
    seeded_random,
)
from model import defs as D
from model import flit as F
from model.linkend import LinkConfig
from model.refmodel import DECERR, OKAY, SLVERR
from model.switch import Manager

TIMEOUT_US = 2000
FAST_TIMING = {
    D.REG_TMO_TICK: 1000,
    D.REG_ABORT_BOUND: 3000,
    D.REG_QUARANTINE: 400,
    D.REG_RETRAIN_TMO: 6000,
}
IRQ_ALL = (1 << D.IRQ_W) - 1
IRQ_NAMES = {
    D.IRQ_ATTACH: "ATTACH",
    D.IRQ_DETACH: "DETACH",
    D.IRQ_RETRAIN: "RETRAIN",
    D.IRQ_FW_DONE: "FW_DONE",
    D.IRQ_TIMEOUT: "TIMEOUT",
    D.IRQ_DENIED: "DENIED",
    D.IRQ_NOWIN: "NOWIN",
    D.IRQ_DSTMIS: "DSTMIS",
    D.IRQ_MALFORMED: "MALFORMED",
    D.IRQ_MGT_BAD: "MGT_BAD",
    D.IRQ_AXI_ERR: "AXI_ERR",
    D.IRQ_CRC: "CRC",
    D.IRQ_ABORT: "ABORT",
    D.PARAMS.get("IRQ_STALE"): "STALE",
}

# An event in cycle t sets its status bit at the end of t + 1 and irq follows
# one cycle later. The bench sees the event's evidence no earlier than t.
IRQ_RISE_LIMIT = 6
SETTLE = 24

# exe_csr_fw_done follows csr_exe_fw_req by at most four cycles, under any
# inbound traffic
FW_ACCESS_LIMIT = 4


def top_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def local_of(window, offset):
    return LOCAL[window][0] + offset


def report(dut, text):
    dut._log.info("measured: %s", text)


# ----------------------------------------------------------------------------
# Interrupt probe
# ----------------------------------------------------------------------------
class IrqProbe:
    """Samples both irq outputs in every cycle."""

    def __init__(self, env):
        self.env = env
        self.signals = {name: getattr(env.dut, f"{name}_irq") for name in ("a", "b")}
        self.high = {name: [] for name in self.signals}
        self.last = {name: 0 for name in self.signals}
        env.hooks.append(self.sample)

    def sample(self, cycle):
        for name, signal in self.signals.items():
            try:
                value = int(signal.value)
            except ValueError:
                self.env.errors.append(f"{name} cycle {cycle}: irq is unknown")
                value = 0
            if value and self.env.sides[name].in_reset:
                self.env.errors.append(f"{name} cycle {cycle}: irq high in reset")
            if value:
                self.high[name].append(cycle)
            self.last[name] = value

    def first_high(self, name, since):
        return next((c for c in self.high[name] if c >= since), None)

    def high_in(self, name, first, last):
        return [c for c in self.high[name] if first <= c <= last]


async def irq_clear(env, probe, name, bit):
    """Write-one-to-clear of one status bit: irq must fall at once."""
    await env.reg_write(name, D.REG_IRQ_STATUS, 1 << bit)
    done = env.cycle
    await env.cycles(6)
    late = probe.high_in(name, done + 2, env.cycle)
    if late:
        env.errors.append(f"{name} {IRQ_NAMES[bit]}: irq still high in cycle {late[0]}, clear written in {done}")
    status = await env.reg_read(name, D.REG_IRQ_STATUS, check=False)
    if status >> bit & 1:
        env.errors.append(f"{name} {IRQ_NAMES[bit]}: IRQ_STATUS {status:#x} after its write-one-to-clear")


async def irq_case(env, probe, name, bit, trigger, also=()):
    """One interrupt class: disabled, then enabled while pending, then
    enabled before its event. also lists classes the same stimulus raises."""
    label = IRQ_NAMES[bit]
    others = sum(1 << b for b in also)

    # Disabled while every unrelated class is enabled
    await env.reg_write(name, D.REG_IRQ_ENABLE, IRQ_ALL & ~(1 << bit) & ~others)
    await env.reg_write(name, D.REG_IRQ_STATUS, IRQ_ALL)
    await env.cycles(4)
    if probe.last[name]:
        env.errors.append(f"{name} {label}: irq high with every status bit cleared")
    start = env.cycle
    await trigger()
    await env.cycles(SETTLE)
    status = await env.reg_read(name, D.REG_IRQ_STATUS, check=False)
    if not status >> bit & 1:
        env.errors.append(f"{name} {label}: IRQ_STATUS {status:#x} without its bit after the event")
    high = probe.high_in(name, start, env.cycle)
    if high:
        env.errors.append(f"{name} {label}: irq high in cycle {high[0]} while disabled (IRQ_STATUS {status:#x})")

    # Enabling a pending class raises irq
    before = env.cycle
    await env.reg_write(name, D.REG_IRQ_ENABLE, 1 << bit)
    written = env.cycle
    await env.cycles(4)
    rise = probe.first_high(name, before)
    if rise is None or rise > written + 2:
        env.errors.append(f"{name} {label}: irq rose in cycle {rise} after the enable written in {written}")
    await irq_clear(env, probe, name, bit)

    # Enabled before the event
    start = env.cycle
    await trigger()
    evidence = env.cycle
    await env.cycles(SETTLE)
    rise = probe.first_high(name, start)
    if rise is None:
        env.errors.append(f"{name} {label}: irq did not rise for an enabled event")
    elif rise > evidence + IRQ_RISE_LIMIT:
        env.errors.append(f"{name} {label}: irq rose in cycle {rise}, the event was seen in {evidence}")
    await irq_clear(env, probe, name, bit)
    return rise


async def counter_step(env, name, index, before, limit=3000):
    for _ in range(limit // 8):
        if await env.reg_read(name, D.counter_reg(index), check=False) > before:
            return
        await env.cycles(8)
    raise BenchError(f"{name}: counter {index} did not count")


# ----------------------------------------------------------------------------
# Interrupts
# ----------------------------------------------------------------------------
@top_test()
async def interrupts(dut):
    """Every interrupt class of the register map raises irq when enabled,
    leaves it low when disabled, and irq falls after the write-one-to-clear."""
    env = Env(dut)
    probe = IrqProbe(env)
    await env.start()
    await env.bring_up(timing=FAST_TIMING)
    to_a, from_a = env.channels("a")
    peer = env.peers[PEER_NODES[0]]

    async def flap():
        await env.link_enable("a", False)
        env.system.nodes["a"].link_up = False
        await env.wait_link_state("a", D.LST_DISABLED)
        await env.link_enable("a", True)
        await env.wait_link_state("a", D.LST_UP)
        await env.wait_data_allowed(("a",))

    async def replay_run():
        # Every flit from a is lost, so its replays make no progress
        await env.reg_write("a", D.REG_REPLAY_TMO, 150)
        await env.reg_write("a", D.REG_RETRAIN_LIMIT, 2)
        from_a.drop_rate = 1.0
        txn = env.write("a", local_of(0, 0x5000), 77, 0, 7, axi_id=5)
        for _ in range(3000):
            if env.sides["a"].retrain:
                break
            await env.cycles(1)
        else:
            from_a.drop_rate = 0.0
            raise BenchError("a did not request a retrain after its replay run")
        from_a.drop_rate = 0.0
        await env.wait_link_state("a", D.LST_UP)
        await env.wait_done([txn])
        await env.reg_write("a", D.REG_REPLAY_TMO, D.RST_REPLAY_TMO)
        await env.reg_write("a", D.REG_RETRAIN_LIMIT, D.RST_RETRAIN_LIMIT)

    async def firewall_access():
        await env.firewall_write("a", 0x2C0, 0x3)

    async def missing_node():
        await env.wait_done([env.read("a", local_of(3, 0x40), 0, axi_id=7, label="read of a missing node")])

    async def unmapped():
        await env.wait_done([env.read("a", UNMAPPED, 0, axi_id=8, label="read of no window")])

    async def late_response():
        # The peer answers long after the tag has timed out
        before = await env.reg_read("a", D.counter_reg(D.CNT_TRK_STALE), check=False)
        latency, seen = peer.latency, len(peer.requests_seen)
        peer.latency = 8000
        txn = env.read("a", local_of(1, 0x7000), 0, axi_id=10, label="read answered after its timeout")
        txn.outcome.rresp = [SLVERR]
        while len(peer.requests_seen) == seen:
            await env.cycles(1)
        peer.latency = latency
        await env.wait_done([txn], limit=20000)
        await counter_step(env, "a", D.CNT_TRK_STALE, before, limit=12000)

    async def crc_error():
        before = await env.reg_read("a", D.counter_reg(D.CNT_CRC), check=False)
        to_a.corrupt_when.append(lambda flit: True)
        await env.wait_done([env.read("a", local_of(0, 0x80), 0, axi_id=6)])
        await counter_step(env, "a", D.CNT_CRC, before)

    async def denied():
        await env.wait_done([env.read("a", local_of(4, 0x100), 0, axi_id=1, label="denied read")])

    async def peer_read(addr, nbytes=8, size=3, port=None, dst=None):
        msg = F.Request(D.OPC_RD, dst if dst is not None else NODE["b"], 0, 0, 1, addr, nbytes, size=size)
        tag = env.peer_request(peer, msg, port=port)
        return await env.peer_wait(peer, tag)

    async def no_window():
        rsp = await peer_read(0x0123_4000)
        if rsp.status != DECERR:
            env.errors.append(f"read outside every inbound window: status {rsp.status}")

    async def wrong_destination():
        rsp = await peer_read(INBOUND_BASE + 0x40, port=PORT["b"], dst=0x123)
        if rsp.status != DECERR:
            env.errors.append(f"destination mismatch: status {rsp.status}")

    async def malformed():
        rsp = await peer_read(INBOUND_BASE + 0xF0, nbytes=32, size=5)
        if rsp.status != SLVERR:
            env.errors.append(f"read across a 256-byte block: status {rsp.status}")

    async def stray_response():
        before = await env.reg_read("b", D.counter_reg(D.CNT_MGT_BAD), check=False)
        msg = F.Mgt(D.OPC_MGT_RSP, dst=NODE["b"], src=MANAGER_NODE, tid=0x777, manager=0x51, paddr=D.REG_DEV_ID)
        env.switch.route(MANAGER_PORT, msg)
        await counter_step(env, "b", D.CNT_MGT_BAD, before)

    cases = [
        ("a", D.IRQ_ATTACH, flap, (D.IRQ_DETACH,)),
        ("a", D.IRQ_DETACH, flap, (D.IRQ_ATTACH,)),
        ("a", D.IRQ_RETRAIN, replay_run, (D.IRQ_CRC,)),
        ("a", D.IRQ_FW_DONE, firewall_access, ()),
        ("a", D.IRQ_TIMEOUT, missing_node, (D.IRQ_AXI_ERR,)),
        ("a", D.IRQ_AXI_ERR, unmapped, ()),
        ("a", D.PARAMS.get("IRQ_STALE"), late_response, (D.IRQ_TIMEOUT, D.IRQ_AXI_ERR)),
        ("a", D.IRQ_CRC, crc_error, ()),
        ("b", D.IRQ_DENIED, denied, ()),
        ("b", D.IRQ_NOWIN, no_window, ()),
        ("b", D.IRQ_DSTMIS, wrong_destination, ()),
        ("b", D.IRQ_MALFORMED, malformed, ()),
        ("b", D.IRQ_MGT_BAD, stray_response, ()),
    ]
    covered = set()
    for name, bit, trigger, also in cases:
        if bit is None:
            continue
        rise = await irq_case(env, probe, name, bit, trigger, also)
        covered.add(bit)
        report(dut, f"{name} irq {IRQ_NAMES[bit]} rose in cycle {rise}")
    # Classes added to the register map after this test are named in the log
    missing = [name for name, bit in D.PARAMS.items()
               if name.startswith("IRQ_") and name != "IRQ_W" and bit not in covered]
    if missing:
        dut._log.warning("interrupt classes without a case: %s", ", ".join(missing))
    for name in ("a", "b"):
        await env.reg_write(name, D.REG_IRQ_ENABLE, 0)
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Firewall software access under a read stream
# ----------------------------------------------------------------------------
class ReadStream:
    """A peer keeps `depth` reads of nbytes to node a outstanding and checks
    every response's data. Results are (sent cycle, response cycle, status)."""

    def __init__(self, env, peer, base, depth=100, nbytes=8):
        self.env = env
        self.peer = peer
        self.base = base
        self.depth = depth
        self.nbytes = nbytes
        self.sent = {}  # tag -> (cycle, addr)
        self.results = []
        self.running = True
        self.count = 0
        env.hooks.append(self.tick)

    def tick(self, cycle):
        env, peer = self.env, self.peer
        memory = env.system.nodes["a"].memory
        for tag in [t for t in self.sent if t in peer.responses]:
            rsp_cycle, rsp = peer.responses.pop(tag)
            sent, addr = self.sent.pop(tag)
            if rsp.status == OKAY and rsp.range_bytes(addr, self.nbytes) != memory.read(addr, self.nbytes):
                env.errors.append(f"peer {peer.node_id:#x} read of {addr:#x} returned wrong data")
            self.results.append((sent, rsp_cycle, rsp.status))
        while self.running and len(self.sent) < self.depth:
            addr = self.base + self.nbytes * (self.count % 1024)
            self.count += 1
            msg = F.Request(D.OPC_RD, NODE["a"], 0, 0, 0, addr, self.nbytes, size=min(self.nbytes.bit_length() - 1, 7))
            tag = env.peer_request(peer, msg)
            self.sent[tag] = (cycle, addr)

    async def drain(self, limit=20000):
        self.running = False
        for _ in range(limit):
            if not self.sent:
                return
            await self.env.cycles(1)
        raise BenchError(f"peer {self.peer.node_id:#x}: {len(self.sent)} reads without a response")


async def timed_firewall(env, probe, row, bits=None):
    """One indirect firewall access of node a, a write when bits is given.
    Returns (cycle the command began, cycle FW_DONE was seen, cycles taken)."""
    await env.reg_write("a", D.REG_IRQ_STATUS, 1 << D.IRQ_FW_DONE)
    await env.reg_write("a", D.REG_FW_ROW, row)
    command = 1 << D.FW_CMD_START
    if bits is not None:
        await env.reg_write("a", D.REG_FW_DATA_LO, bits & 0xFFFFFFFF)
        await env.reg_write("a", D.REG_FW_DATA_HI, bits >> 32)
        command |= 1 << D.FW_CMD_WRITE
    begin = env.cycle
    await env.reg_write("a", D.REG_FW_CMD, command)
    issued = env.cycle
    for _ in range(4000):
        if probe.last["a"]:
            break
        await env.cycles(1)
    else:
        raise BenchError(f"firewall access of row {row:#x} did not complete")
    # irq rises two cycles after the cycle in which the access completes
    done = probe.first_high("a", issued) - 2
    await env.firewall_wait("a")
    if bits is None:
        await env.reg_read("a", D.REG_FW_DATA_LO)
        await env.reg_read("a", D.REG_FW_DATA_HI)
    return begin, done, done - issued


@top_test()
async def firewall_under_reads(dut):
    """Software reads and writes firewall rows while two peers stream reads
    into node a, one of 256 bytes that saturates the response path and one of
    8 bytes. Each access is timed against the specification's limit, and the
    row of the second peer is toggled to check which lookups see it."""
    env = Env(dut, peer_latency=20)
    probe = IrqProbe(env)
    await env.start()
    await env.bring_up(names=("a",))
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_FW_DONE)
    rng = seeded_random(5)
    steady, toggled = env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]]

    idle = []
    for k in range(4):
        row = 0x100 + k
        idle.append((await timed_firewall(env, probe, row, rng.getrandbits(64)))[2])
        idle.append((await timed_firewall(env, probe, row))[2])
    idle_worst = max(idle)

    streams = [ReadStream(env, steady, INBOUND_BASE, nbytes=256),
               ReadStream(env, toggled, INBOUND_BASE + 0x40000)]
    await env.cycles(400)
    monitor, port = env.sides["a"].monitor, env.ends["a"]
    flits_before, requests_before, stream_start = len(monitor.data_flit_cycles), port.stats["msgs_tx"], env.cycle
    loaded = []
    changes = [(0, 0, 0b11)]  # (began, done, row bits) of the toggled peer's row
    for k in range(6):
        for _ in range(3):
            row = 0x200 + rng.randrange(0x100)
            loaded.append((await timed_firewall(env, probe, row, rng.getrandbits(64)))[2])
            loaded.append((await timed_firewall(env, probe, row))[2])
        bits = 0b00 if k % 2 == 0 else 0b01
        begin, done, taken = await timed_firewall(env, probe, toggled.node_id, bits)
        loaded.append(taken)
        changes.append((begin, done, bits))
        await env.cycles(300)
    cycles = env.cycle - stream_start
    flit_share = (len(monitor.data_flit_cycles) - flits_before) / cycles
    request_rate = (port.stats["msgs_tx"] - requests_before) / cycles
    for stream in streams:
        await stream.drain()
    report(dut, f"during the accesses a sent DATA flits in {100 * flit_share:.1f}% of cycles and received "
                f"{request_rate:.2f} requests per cycle")
    if flit_share < 0.8:
        env.errors.append(f"the read stream is not saturating: DATA flits from a in {100 * flit_share:.1f}% of cycles")

    report(dut, f"firewall access: idle {min(idle)} to {idle_worst} cycles, under the read stream "
                f"{min(loaded)} to {max(loaded)} cycles over {len(loaded)} accesses")
    if max(idle + loaded) > FW_ACCESS_LIMIT:
        env.errors.append(f"a firewall access took {max(idle + loaded)} cycles from its command, "
                          f"the specification's limit is {FW_ACCESS_LIMIT}")
    received = [len(s.results) for s in streams]
    report(dut, f"reads completed during the accesses: {received[0]} of 256 bytes, {received[1]} of 8 bytes")
    if min(received) < 300:
        env.errors.append(f"the read streams completed only {received} reads")

    # The steady peer's row never changed
    refused = [r for r in streams[0].results if r[2] != OKAY]
    if refused:
        env.errors.append(f"{len(refused)} reads of the steady peer were refused, first sent in cycle {refused[0][0]}")

    # A change applies from 16 cycles after the access completed, and to no
    # request answered before the change began
    wrong = []
    for sent, answered, status in streams[1].results:
        first = max(k for k, (_, done, _) in enumerate(changes) if k == 0 or sent >= done + 16)
        last = max(k for k, (began, _, _) in enumerate(changes) if k == 0 or began <= answered)
        allowed = {OKAY if changes[k][2] & 1 else SLVERR for k in range(first, last + 1)}
        if status not in allowed:
            wrong.append((sent, answered, status))
    if wrong:
        sent, answered, status = wrong[0]
        env.errors.append(f"{len(wrong)} reads of the toggled peer used the wrong row, first sent in cycle "
                          f"{sent}, answered in {answered} with status {status}")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Retrain resume
# ----------------------------------------------------------------------------
def resume_in(flit):
    header, quanta = F.split_flit(flit)
    ctrl = F.Ctrl.decode(quanta) if header.kind == D.KIND_CTRL else None
    return ctrl if ctrl is not None and ctrl.type == D.CTRL_RESUME else None


def completes_resume(flit):
    ctrl = resume_in(flit)
    return ctrl is not None and bool(ctrl.echo or ctrl.state == D.LST_UP)


async def link_states(env):
    return {name: (await env.reg_read(name, D.REG_LINK_STATUS, check=False)) & 7 for name in ("a", "b")}


async def detach_counts(env):
    return {name: ((await env.reg_read(name, D.REG_EVT_STATUS, check=False)) >> 8) & 0xFF for name in ("a", "b")}


@top_test()
async def resume_missed_echo(dut):
    """b goes UP from RETRAIN while a misses every RESUME that would complete
    its handshake, and the lock drops again. Both sides must resume without a
    loss, and the writes in flight must complete."""
    env = Env(dut, mode="direct", wire_latency=12)
    await env.start()
    timing = {**FAST_TIMING, D.REG_PARAM_INTERVAL: 64}
    await env.bring_up(timing=timing)
    detached = await detach_counts(env)
    toward_a, _ = env.channels("a")

    txns = []
    for k in range(6):
        txns.append(env.write("a", local_of(0, 0x1000 * k), 300 + k, 1, 7, axi_id=1))
        txns.append(env.write("b", local_of(0, 0x1000 * k + 0x800), 400 + k, 1, 7, axi_id=2))
    await env.cycles(30)

    # First retrain: a receives b's first RESUME but none with echo or UP
    toward_a.drop_filter = completes_resume
    env.pcs_link.cut(env.cycle, 300)
    await env.cycles(320)
    for _ in range(400):
        states = await link_states(env)
        if states["b"] == D.LST_UP:
            break
        await env.cycles(8)
    else:
        raise BenchError(f"b did not resume while a missed its echo, states {states}")
    if states["a"] != D.LST_RETRAIN:
        raise BenchError(f"a left RETRAIN ({D.LST_NAMES[states['a']]}) although every completing RESUME was lost")

    # Second lock drop with the two sides in different states
    env.pcs_link.cut(env.cycle, 300)
    await env.cycles(2)
    toward_a.drop_filter = None
    start = env.cycle
    for _ in range(600):
        states = await link_states(env)
        if states == {"a": D.LST_UP, "b": D.LST_UP}:
            break
        await env.cycles(8)
    report(dut, f"both sides UP {env.cycle - start} cycles after the second lock drop, states {states}")
    await env.wait_done(txns, limit=20000)
    if not all_okay(txns):
        env.errors.append("writes in flight across the two retrains did not all complete OKAY")
    after = await detach_counts(env)
    if after != detached:
        env.errors.append(f"detach counts went from {detached} to {after}: the resume ended in a loss")
    await env.wait_data_allowed()
    await env.wait_done([env.read("a", local_of(0, 0x1000 * k), 1, 7, axi_id=3) for k in range(6)]
                        + [env.read("b", local_of(0, 0x1000 * k + 0x800), 1, 7, axi_id=3) for k in range(6)])
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Notifications
# ----------------------------------------------------------------------------
MANAGER_PORTS = (8, 9, 10, 11)
MANAGER_IDS = (0x101, 0x102, 0x103, 0x104)
# At once, after the third resend, never, never but released after one resend
ACK_POLICY = (0, 3, None, None)
RELEASER = 3
NTF_UNIT = 1024
NTF_INTERVAL = 1
NTF_TIMEOUT = 6
NTF_JITTER = 64
NTF_PADDR = 0x0010


async def manager_op(env, manager, name, op, paddr, value=0, limit=20000):
    expected = env.system.management(name, op, paddr, value, manager.manager_id)
    tid = manager.request(op, paddr, value, [PORT[name]])
    for _ in range(limit):
        if tid in manager.mgt_responses:
            cycle, rsp = manager.mgt_responses.pop(tid)
            env.mgt_seen.append((cycle, rsp))
            env._check_mgt(name, rsp, tid, expected, True)
            return rsp
        await env.cycles(1)
    raise BenchError(f"manager {manager.manager_id:#x}: no response for tid {tid}")


class Background:
    """Writes and read-backs between the two instances, one pair at a time."""

    def __init__(self, env):
        self.env = env
        self.running = True
        self.paused = False
        self.idle = False
        self.pairs = 0

    async def run(self):
        env = self.env
        while self.running:
            if self.paused:
                self.idle = True
                await env.cycles(8)
                continue
            self.idle = False
            name = "ab"[self.pairs % 2]
            addr = local_of(0, 0x40000 + 0x100 * (self.pairs % 512))
            await env.wait_done([env.write(name, addr, 900 + self.pairs, 1, 7, axi_id=9)])
            await env.wait_done([env.read(name, addr, 1, 7, axi_id=9)])
            self.pairs += 1
        self.idle = True

    async def pause(self):
        self.paused = True
        while not self.idle:
            await self.env.cycles(1)


def check_copies(env, who, copies, expected, period):
    """copies: arrival cycles of one notification. expected: the number of
    copies, or None when only the spacing is checked."""
    gaps = [later - earlier for earlier, later in zip(copies, copies[1:])]
    if any(abs(gap - period) > NTF_JITTER for gap in gaps):
        env.errors.append(f"{who}: copies {gaps} cycles apart, the interval is {period}")
    if expected is not None and len(copies) != expected:
        env.errors.append(f"{who}: {len(copies)} copies, expected {expected}")


@top_test()
async def notifications(dut):
    """Four managers register for a's link events through the switch, three by
    path and one by node ID. A link flap ends the round, and the next attach
    sends a detach and an attach notification to each, which one manager
    acknowledges at once, one after the third resend, one never (its entry
    times out at the stated cycle) and one releases its entry after the first
    resend. Data traffic runs throughout."""
    env = Env(dut)
    probe = IrqProbe(env)
    managers = []
    for port, manager_id, policy in zip(MANAGER_PORTS, MANAGER_IDS, ACK_POLICY):
        managers.append(env.switch.add_peer(port, Manager(0x3E0 + port, manager_id, ack_after=policy)))
    await env.start()
    await env.bring_up(timing=FAST_TIMING)
    background = Background(env)
    traffic = cocotb.start_soon(background.run())

    # Registration: entry 0 by node ID, the others by the path to the manager
    for n, manager in enumerate(managers):
        rsp = await manager_op(env, manager, "a", D.MGT_OP_CWRITE, D.ntf_reg(D.REG_NTF_REG, n), manager.manager_id)
        if rsp.status != D.MGT_ST_OK:
            raise BenchError(f"manager {manager.manager_id:#x} could not register in entry {n}")
        route = manager.node_id << 8 if n == 0 else 1 | manager.port << 8
        await manager_op(env, manager, "a", D.MGT_OP_WRITE, D.ntf_reg(D.REG_NTF_ROUTE0, n), route)
        await manager_op(env, manager, "a", D.MGT_OP_WRITE, D.ntf_reg(D.REG_NTF_TIMING, n),
                         NTF_INTERVAL | NTF_TIMEOUT << 16)
    counters = ("CNT_NTF_SENT", "CNT_NTF_RESENT", "CNT_NTF_TMO")
    missing = [name for name in counters + ("IRQ_NTF_TMO",) if name not in D.PARAMS]
    if missing:
        raise BenchError(f"the register map lacks {', '.join(missing)}")
    baseline = {name: await env.reg_read("a", D.counter_reg(D.PARAMS[name]), check=False) for name in counters}
    status = await env.reg_read("a", D.REG_EVT_STATUS, check=False)
    attach0, detach0 = status & 0xFF, (status >> 8) & 0xFF
    await env.cycles(2 * NTF_UNIT)
    early = [(m.manager_id, len(m.notifications)) for m in managers if m.notifications]
    if early:
        env.errors.append(f"notifications to managers registered after the attach of their round: {early}")

    # Link flap of a. irq marks the attach, then the entry timeout.
    await background.pause()
    await env.reg_write("a", D.REG_IRQ_STATUS, IRQ_ALL)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_ATTACH)
    flap_start = env.cycle
    await env.link_enable("a", False)
    env.system.nodes["a"].link_up = False
    await env.wait_link_state("a", D.LST_DISABLED)
    await env.link_enable("a", True)
    await env.wait_link_state("a", D.LST_UP)
    attach_rise = probe.first_high("a", flap_start)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_NTF_TMO)
    await env.reg_write("a", D.REG_IRQ_STATUS, 1 << D.IRQ_ATTACH)
    tmo_since = env.cycle + 2
    await env.wait_data_allowed()
    background.paused = False

    # The releasing manager drops its entry once both notifications were resent
    releaser = managers[RELEASER]
    released = None
    for _ in range(3 * NTF_UNIT * NTF_INTERVAL):
        if len(releaser.notifications) >= 4:
            break
        await env.cycles(1)
    if len(releaser.notifications) >= 4:
        rsp = await manager_op(env, releaser, "a", D.MGT_OP_RESET, D.ntf_reg(D.REG_NTF_REG, RELEASER))
        released = env.cycle
        if rsp.status != D.MGT_ST_OK:
            env.errors.append(f"release of entry {RELEASER} by its registrant: status {rsp.status}")
    else:
        env.errors.append(f"manager {releaser.manager_id:#x} received {len(releaser.notifications)} copies, "
                          "the test releases after four")

    await env.cycles((NTF_TIMEOUT + 3) * NTF_UNIT)
    background.running = False
    await traffic

    # The entry of the manager that never acknowledges times out at
    # t_a + 2 + 1024 x TIMEOUT + n, and irq follows two cycles later
    tmo_rise = probe.first_high("a", tmo_since)
    expected_gap = 2 + NTF_UNIT * NTF_TIMEOUT + 2
    if attach_rise is None or tmo_rise is None:
        env.errors.append(f"irq did not mark the attach ({attach_rise}) or the entry timeout ({tmo_rise})")
    elif tmo_rise - attach_rise != expected_gap:
        env.errors.append(f"entry 2 timed out {tmo_rise - attach_rise} cycles after the attach, "
                          f"expected {expected_gap}")

    # Each manager's view of the round
    period = NTF_INTERVAL * NTF_UNIT
    attach, detach = (attach0 + 1) & 0xFF, (detach0 + 1) & 0xFF
    want = [(detach << 8 | attach0, "detach"), (1 << D.NTF_VALUE_EVENT | detach << 8 | attach, "attach")]
    full_copies = {0: 1, 1: 4, 2: 1 + (NTF_TIMEOUT - 1) // NTF_INTERVAL, 3: 2}
    sent = resent = 0
    for n, manager in enumerate(managers):
        who = f"manager {manager.manager_id:#x}"
        notes = [(cycle, msg) for cycle, msg in manager.notifications if cycle >= flap_start]
        values = list(dict.fromkeys(msg.value for _, msg in notes))
        if values != [value for value, _ in want]:
            env.errors.append(f"{who}: notification values {[hex(v) for v in values]}, expected "
                              f"{[hex(v) for v, _ in want]} (detach then attach)")
            continue
        for cycle, msg in notes:
            problems = []
            if msg.manager != manager.manager_id or msg.paddr != NTF_PADDR or msg.src != NODE["a"]:
                problems.append(f"manager {msg.manager:#x}, paddr {msg.paddr:#x}, src {msg.src:#x}")
            if msg.tid != msg.value & 0xFFFF:
                problems.append(f"tid {msg.tid:#x}")
            if msg.path != int(n != 0) or (n == 0 and msg.dst != manager.node_id):
                problems.append(f"path {msg.path}, dst {msg.dst:#x}")
            if problems:
                env.errors.append(f"{who}: notification in cycle {cycle}: {', '.join(problems)}")
                break
        for value, kind in want:
            copies = [cycle for cycle, msg in notes if msg.value == value]
            sent += 1
            resent += len(copies) - 1
            check_copies(env, f"{who} {kind}", copies, full_copies[n], period)
            if n == 2 and copies and copies[-1] - copies[0] >= NTF_TIMEOUT * NTF_UNIT:
                env.errors.append(f"{who} {kind}: resent after the entry timed out")
            if n == RELEASER and released is not None and copies and copies[-1] > released + NTF_JITTER:
                env.errors.append(f"{who} {kind}: a copy in cycle {copies[-1]}, released in {released}")
        if n == 1 and sorted(set(tid for _, tid in manager.acks)) != sorted(v & 0xFFFF for v, _ in want):
            env.errors.append(f"{who}: acknowledged {manager.acks}")

    # Counters against the managers' view
    for name, expected in zip(counters, (sent, resent, 1)):
        value = await env.reg_read("a", D.counter_reg(D.PARAMS[name]), check=False) - baseline[name]
        if value != expected:
            env.errors.append(f"{name} counted {value}, expected {expected} from the managers' view")
    report(dut, f"notifications: {sent} sent, {resent} resent, entry timeout {tmo_rise and tmo_rise - attach_rise} "
                f"cycles after the attach, {background.pairs} data write and read pairs alongside")
    await env.reg_write("a", D.REG_IRQ_ENABLE, 0)
    await env.quiesce()
    await env.finish()


@top_test()
async def resume_missed_echo_port(dut):
    """a goes UP on the echo of its switch port, which loses every RESUME of a
    that would complete its own handshake, and the lock drops again. The
    switch port takes a's new round, and the link resumes without a loss."""
    env = Env(dut, link_config=LinkConfig(param_interval=64, retrain_tmo=6000))
    await env.start()
    await env.bring_up(names=("a",), timing={**FAST_TIMING, D.REG_PARAM_INTERVAL: 64})
    port = env.ends["a"]
    _, from_a = env.channels("a")
    txns = [env.write("a", local_of(1, 0x1000 * k), 500 + k, 1, 7, axi_id=1) for k in range(6)]
    await env.cycles(30)

    from_a.drop_filter = completes_resume
    env.wires["a"].pcs.cut(env.cycle, 300)
    await env.cycles(320)
    for _ in range(400):
        state = (await env.reg_read("a", D.REG_LINK_STATUS, check=False)) & 7
        if state == D.LST_UP:
            break
        await env.cycles(8)
    else:
        raise BenchError("a did not resume on the echo of its switch port")
    if port.state != D.LST_RETRAIN or not port.resume_held:
        raise BenchError(f"switch port in {D.LST_NAMES[port.state]} although a's completing RESUME flits were lost")

    env.wires["a"].pcs.cut(env.cycle, 300)
    await env.cycles(2)
    from_a.drop_filter = None
    start = env.cycle
    for _ in range(600):
        state = (await env.reg_read("a", D.REG_LINK_STATUS, check=False)) & 7
        if state == D.LST_UP and port.data_allowed():
            break
        await env.cycles(8)
    report(dut, f"a and its switch port UP {env.cycle - start} cycles after the second lock drop")
    if not any(text == "round taken from the peer" for _, text in port.events):
        env.errors.append("the switch port never took a's new round")
    await env.wait_done(txns, limit=20000)
    if not all_okay(txns) or port.detach_count:
        env.errors.append(f"the resume ended in a loss ({port.detach_count} detach events at the switch port)")
    await env.wait_done([env.read("a", local_of(1, 0x1000 * k), 1, 7, axi_id=3) for k in range(6)])
    await env.quiesce()
    await env.finish()
