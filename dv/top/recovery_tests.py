# ============================================================================
# recovery_tests.py : tags after reset, retrain bound, notification entries
# ============================================================================
from __future__ import annotations

import cocotb
from cocotb.triggers import FallingEdge

from top_env import LOCAL, NODE, PEER_NODES, BenchError, Env
from model import defs as D
from model import flit as F
from model.linkend import LinkConfig
from model.refmodel import (
    NTF_UNIT,
    OKAY,
    NotificationModel,
    ResponseMatcher,
    first_tag_after_reset,
    retrain_loss_window,
)
from model.switch import Manager
from abort_tests import (
    COMMIT_MAX,
    COMMIT_MIN,
    REQUEST_PATH,
    TIMEOUT_NEVER,
    Loss,
    Observer,
    make_holding,
    release,
    remote_of,
    settle,
    stale_count,
    wait_requests,
)
from mgmt_tests import FAST_TIMING, IrqProbe, manager_op

TIMEOUT_US = 2000

# An event input high in cycle t sets IRQ_STATUS at the end of t + 1, and
# irq follows one cycle later
IRQ_DELAY = 3

# The start of a request message precedes its flit on pcs_tx by 4 cycles
# at least, and tag allocation comes before the start
START_TO_FLIT = 4

# Copies of a notification reach the manager within this many cycles of
# the cycle they are offered to tx_pack
NTF_LATENCY = 64


def recovery_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def report(dut, text):
    dut._log.info("measured: %s", text)


# ----------------------------------------------------------------------------
# Request messages on pcs_tx
# ----------------------------------------------------------------------------
class TxRequests:
    """Request messages in the in-order DATA stream an instance sends, each
    with the cycle of the flit that carries its header."""

    def __init__(self, env, name):
        self.side = env.sides[name]
        self.requests = []  # (cycle, Request)
        self.clear()
        post = self.side.post

        def wrapped(cycle):
            flit = post(cycle)
            if flit is not None:
                self._on_flit(cycle, flit)
            return flit

        self.side.post = wrapped

    def clear(self):
        """A reset can restart the epoch used before it."""
        self.epoch = None
        self.expected = 0
        self.unpacker = F.Unpacker()
        self.start = None

    def _on_flit(self, cycle, flit):
        if not F.crc_ok(flit):
            return
        header, quanta = F.split_flit(flit)
        if header.kind == D.KIND_CTRL:
            ctrl = F.Ctrl.decode(quanta)
            if ctrl is not None and ctrl.type == D.CTRL_PARAM and ctrl.epoch != self.epoch:
                self.clear()
                self.epoch = ctrl.epoch
            return
        if header.seq != self.expected:
            return
        self.expected = D.seq_add(header.seq, 1)
        continued = self.unpacker.current is not None
        messages = self.unpacker.feed(quanta)
        for index, msg in enumerate(messages):
            start = self.start if index == 0 and continued else cycle
            if isinstance(msg, F.Request):
                self.requests.append((start, msg))
        if self.unpacker.current is not None and (messages or not continued):
            self.start = cycle

    def since(self, cycle):
        return [(c, msg) for c, msg in self.requests if c >= cycle]


# ----------------------------------------------------------------------------
# Reset of one instance with an exact first cycle
# ----------------------------------------------------------------------------
async def reset_exact(env, name, cycles=40):
    """Reset an instance and release rst_n at a falling edge. Returns the
    first cycle after reset: rst_n is first sampled high at the edge that
    starts release + 1, and the first cycle after reset begins at the next
    edge."""
    side = env.sides[name]
    side.rst.value = 0
    side.in_reset = side.axi.in_reset = side.mem.in_reset = True
    abandoned = side.axi.outstanding()
    side.axi.abandon()
    side.mem.abandon()
    env._effects_uncertain(abandoned, None)
    node = env.system.nodes[name]
    node.csr.reset()
    node.link_up = False
    await env.cycles(cycles)
    await FallingEdge(env.dut.clk)
    released = env.cycle
    side.rst.value = 1
    side.in_reset = side.axi.in_reset = side.mem.in_reset = False
    side.monitor.reset()
    return released + 2


class LinkAssumedUp:
    """Predict bursts for a link that is UP with DATA allowed when their tags
    are handed out, although the link is still down when they are submitted."""

    def __init__(self, env, name):
        self.node = env.system.nodes[name]

    def __enter__(self):
        self.was = self.node.link_up
        self.node.link_up = True

    def __exit__(self, *exc):
        self.node.link_up = self.was


def remote_address(window, local):
    base, _, remote = LOCAL[window]
    return remote + local - base


def check_first_requests(env, requests, first_tag, what):
    """The first request flit of each tag kind after a reset."""
    for kind in ("R", "W"):
        cycles = [c for c, msg in requests if ResponseMatcher.request_kind(msg) == kind]
        if not cycles:
            env.errors.append(f"{what}: no {kind} request left after the reset")
            continue
        first = min(cycles)
        if first < first_tag + START_TO_FLIT:
            env.errors.append(f"{what}: first {kind} request flit in cycle {first}, its tag was handed "
                              f"out before cycle {first_tag}, when QUARANTINE has passed since reset")
        elif first > first_tag + REQUEST_PATH:
            env.errors.append(f"{what}: first {kind} request flit in cycle {first}, the waiting request "
                              f"should leave once QUARANTINE has passed in cycle {first_tag}")


# ----------------------------------------------------------------------------
# Responses of an earlier life after a reset
# ----------------------------------------------------------------------------
READ_COUNT = 8
WRITE_COUNT = 4


@recovery_test()
async def reset_quarantine_stale(dut):
    """Peers hold the responses of a's reads and writes across a reset of a
    in mid-traffic. New reads with the same IDs wait for tags, which leave
    reset quarantined. The old responses are released after the new ARs are
    presented and before QUARANTINE has passed: every one is dropped and
    counted as stale, and the new reads, on the same tag indexes and
    generation 0, return their own data."""
    env = Env(dut, peer_latency=40, max_cycles=40000)
    probe = IrqProbe(env)
    await env.start()
    timing = {D.REG_TMO_TICK: TIMEOUT_NEVER}
    await env.bring_up(names=("a",), timing=timing)
    side = env.sides["a"]
    tx = TxRequests(env, "a")
    observer = Observer(env)
    reader, writer = env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]]
    for peer in (reader, writer):
        make_holding(peer)

    # Old and new reads see different bytes
    old_addrs = [remote_of(1, 0x1000 * k) for k in range(READ_COUNT)]
    new_addrs = [remote_of(1, 0x1000 * k + 0x800) for k in range(READ_COUNT)]
    fills = [env.write("a", addr, 500 + k, 0, 7, axi_id=9) for k, addr in enumerate(old_addrs + new_addrs)]
    await env.wait_done(fills)

    # Old life: reads and writes whose responses the peers hold
    reader.holding = writer.holding = True
    old_reads = [env.read("a", addr, 0, 7, axi_id=k % 4, label=f"old read {k}") for k, addr in enumerate(old_addrs)]
    old_writes = [env.write("a", remote_of(2, 0x2000 * k), 80 + k, 0, 7, axi_id=5, label=f"old write {k}")
                  for k in range(WRITE_COUNT)]
    for _ in range(4000):
        if len(reader.held) == READ_COUNT and len(writer.held) == WRITE_COUNT:
            break
        await env.cycles(1)
    else:
        raise BenchError(f"peers hold {len(reader.held)} and {len(writer.held)} responses, "
                         f"expected {READ_COUNT} and {WRITE_COUNT}")
    reader.holding = writer.holding = False
    old_requests = [msg for _, msg in tx.requests if msg.src == NODE["a"]]
    old_remote = {remote_address(1, addr) for addr in old_addrs}
    old_read_tags = sorted((m.tag, m.gen) for m in old_requests
                           if m.read_tag and m.dst == reader.node_id and m.addr in old_remote)
    if len(old_read_tags) != READ_COUNT:
        raise BenchError(f"{len(old_read_tags)} old read requests seen on pcs_tx, expected {READ_COUNT}")
    await env.cycles(100)
    if any(t.done for t in old_reads + old_writes):
        raise BenchError("an old request completed although its response is held")

    # Reset of a in mid-traffic
    tx.clear()
    first_cycle = await reset_exact(env, "a")
    first_tag = first_tag_after_reset(first_cycle)
    await env.reg_write("a", D.REG_DEV_ID, NODE["a"])
    await env.program_windows("a")
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_STALE)
    with LinkAssumedUp(env, "a"):
        new_reads = [env.read("a", addr, 0, 7, axi_id=k % 4, label=f"new read {k}")
                     for k, addr in enumerate(new_addrs)]
        new_write = env.write("a", remote_of(2, 0x9000), 99, 0, 6, axi_id=6, label="new write")
    presented = env.cycle
    await env.wait_link_state("a", D.LST_UP, limit=first_tag - env.cycle)
    await env.wait_data_allowed(("a",))
    if side.axi.ar_queue and len(side.axi.ar_queue) == len(new_reads):
        raise BenchError("no new AR was presented before the release of the old responses")
    status = await env.reg_read("a", D.REG_IRQ_STATUS, check=False)
    if status >> D.IRQ_STALE & 1:
        env.errors.append(f"IRQ_STATUS {status:#x} has STALE before any old response arrived")

    # Release of the old responses
    released_at = env.cycle
    released = release(reader) + release(writer)
    old_count = READ_COUNT + WRITE_COUNT
    for _ in range(2000):
        arrived = [(c, m) for c, m in observer.responses if c >= first_cycle]
        if len(arrived) >= old_count:
            break
        await env.cycles(1)
    else:
        raise BenchError(f"{len(arrived)} of {old_count} old responses reached a")
    last_arrival = max(c for c, _ in arrived)
    report(dut, f"reset released, first cycle {first_cycle}, new ARs presented from {presented}, "
                f"{released} old responses released in {released_at}, last at pcs_rx in {last_arrival}, "
                f"QUARANTINE passes in {first_tag}")
    if last_arrival + COMMIT_MAX >= first_tag:
        raise BenchError(f"the old responses arrived up to cycle {last_arrival}, too close to {first_tag}: "
                         "the link came up too late for this stimulus")

    await env.wait_done(new_reads + [new_write], limit=first_tag - env.cycle + 4000)
    await env.cycles(200)

    # First tag, read and write, no earlier than QUARANTINE after reset
    requests = tx.since(first_cycle)
    check_first_requests(env, requests, first_tag, "QUARANTINE at its reset value")
    early = [t.label for t in new_reads + [new_write] if t.done_cycle is not None and t.done_cycle < first_tag]
    if early:
        env.errors.append(f"responses before any tag could be handed out: {early}")

    # The new reads take the old tag indexes, generation 0
    new_read_tags = sorted((m.tag, m.gen) for _, m in requests if m.read_tag and m.dst == reader.node_id)
    if any(gen != 0 for _, gen in new_read_tags):
        env.errors.append(f"read tags after reset carry generations {sorted(set(g for _, g in new_read_tags))}, "
                          "expected 0")
    if new_read_tags != old_read_tags:
        env.errors.append(f"read tags after reset {new_read_tags}, the held responses carry {old_read_tags}: "
                          "the stimulus does not reuse the old tags")

    # Stale responses from the response matcher, in cycle order
    matcher = ResponseMatcher()
    events = [(c, 0, msg) for c, msg in requests]
    events += [(c + COMMIT_MIN, 1, msg) for c, msg in observer.responses if c >= first_cycle]
    for _, what, msg in sorted(events, key=lambda e: (e[0], e[1])):
        if what == 0:
            env.errors.extend(matcher.request(msg))
        else:
            matcher.response(msg)
    stale_seen = await stale_count(env, "a")
    if stale_seen != len(matcher.stale):
        env.errors.append(f"CNT_TRK_STALE is {stale_seen} after the reset, {len(matcher.stale)} stale "
                          f"responses expected ({old_count} held across the reset)")
    if len(matcher.stale) != old_count:
        env.errors.append(f"the model finds {len(matcher.stale)} stale responses for {old_count} old ones")

    # The STALE class
    first_arrival = min(c for c, _ in arrived)
    rise = probe.first_high("a", first_cycle)
    if rise is None:
        env.errors.append("irq did not rise for the stale responses with STALE enabled")
    elif not first_arrival + COMMIT_MIN + IRQ_DELAY <= rise <= first_arrival + COMMIT_MAX + IRQ_DELAY:
        env.errors.append(f"irq rose in cycle {rise}, the first old response reached pcs_rx in {first_arrival}")
    status = await env.reg_read("a", D.REG_IRQ_STATUS, check=False)
    if not status >> D.IRQ_STALE & 1:
        env.errors.append(f"IRQ_STATUS {status:#x} without STALE after the old responses")
    await env.reg_write("a", D.REG_IRQ_ENABLE, 0)

    report(dut, f"first request flits {min((c for c, _ in requests), default=None)}, stale {stale_seen}, "
                f"irq {rise}, new reads done {[t.done_cycle for t in new_reads]}")
    if not all(t.r_resp == [OKAY] for t in new_reads):
        env.errors.append(f"new reads: RRESP {[t.r_resp for t in new_reads]}")
    await env.quiesce()
    await env.finish()


LONG_QUARANTINE = 6000


@recovery_test()
async def reset_quarantine_write(dut):
    """QUARANTINE lengthened by an APB write in the first cycle after a reset
    of a in mid-traffic delays the first tag, read and write, to the new
    value."""
    env = Env(dut, peer_latency=40, max_cycles=40000)
    await env.start()
    await env.bring_up(names=("a",), timing={D.REG_TMO_TICK: TIMEOUT_NEVER})
    tx = TxRequests(env, "a")
    traffic = [env.write("a", remote_of(1, 0x1000 * k), 40 + k, 1, 7, axi_id=k % 3) for k in range(8)]
    traffic += [env.read("a", remote_of(2, 0x1000 * k), 1, 7, axi_id=4) for k in range(8)]
    await env.wait_done(traffic[:2])
    await env.cycles(20)

    tx.clear()
    first_cycle = await reset_exact(env, "a")
    await env.reg_write("a", D.REG_QUARANTINE, LONG_QUARANTINE)
    written = env.cycle
    await env.reg_read("a", D.REG_QUARANTINE)
    first_tag = first_tag_after_reset(first_cycle, [(written, LONG_QUARANTINE)])
    await env.reg_write("a", D.REG_DEV_ID, NODE["a"])
    await env.program_windows("a")
    with LinkAssumedUp(env, "a"):
        reads = [env.read("a", remote_of(1, 0x1000 * k), 1, 7, axi_id=k % 2, label=f"new read {k}")
                 for k in range(4)]
        write = env.write("a", remote_of(2, 0x8000), 77, 0, 6, axi_id=6, label="new write")
    await env.wait_link_state("a", D.LST_UP, limit=first_cycle + D.RST_QUARANTINE - env.cycle)
    await env.wait_data_allowed(("a",))
    await env.wait_done(reads + [write], limit=first_tag - env.cycle + 4000)
    await env.cycles(100)

    requests = tx.since(first_cycle)
    report(dut, f"first cycle after reset {first_cycle}, QUARANTINE written by {written}, tags free from "
                f"{first_tag}, first request flits {sorted(c for c, _ in requests)[:2]}")
    check_first_requests(env, requests, first_tag, f"QUARANTINE {LONG_QUARANTINE} written after reset")
    if not all(t.r_resp == [OKAY, OKAY] for t in reads) or write.b_resp != OKAY:
        env.errors.append("requests after the reset did not complete OKAY")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Retrain bounded in total while the peer renews its rounds
# ----------------------------------------------------------------------------
RETRAIN_TMO = 3000
ABORT_BOUND = 2000
ROUND_RENEWALS_MIN = 10


class LockWatch:
    """Cycles in which pcs_locked of one instance falls."""

    def __init__(self, env, name):
        self.side = env.sides[name]
        self.falls = []
        self.last = False
        env.hooks.append(self.sample)

    def sample(self, cycle):
        # side.locked is driven on pcs_locked from the next cycle on
        locked = self.side.locked
        if self.last and not locked:
            self.falls.append(cycle + 1)
        self.last = locked


@recovery_test()
async def retrain_rounds_bounded(dut):
    """The switch port starts a new resume round whenever a's handshake would
    complete, so a keeps taking new rounds in RETRAIN. a must still declare
    the loss RETRAIN_TMO cycles after it left UP, with its detach event, and
    every outstanding tag must complete with SLVERR within the abort bound."""
    await retrain_loss(dut, renew=True)


@recovery_test()
async def retrain_cut_bounded(dut):
    """The same loss with the lock held down past RETRAIN_TMO, so that no
    round is ever played."""
    await retrain_loss(dut, renew=False)


async def retrain_loss(dut, renew):
    env = Env(dut, peer_latency=40, max_cycles=40000,
              link_config=LinkConfig(param_interval=64, retrain_tmo=100 * RETRAIN_TMO))
    probe = IrqProbe(env)
    await env.start()
    timing = {D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_ABORT_BOUND: ABORT_BOUND,
              D.REG_RETRAIN_TMO: RETRAIN_TMO, D.REG_PARAM_INTERVAL: 64}
    await env.bring_up(names=("a",), timing=timing)
    observer = Observer(env)
    port = env.ends["a"]
    monitor = env.sides["a"].monitor
    watch = LockWatch(env, "a")
    holders = (env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]])
    for peer in holders:
        make_holding(peer)
        peer.holding = True

    # Tags outstanding at the retrain
    for k in range(6):
        observer.read(remote_of(1, 0x1000 * k), k % 3, axi_id=1 + k % 2, label=f"read {k}")
    for k in range(4):
        observer.write(remote_of(2, 0x1000 * k), 70 + k, 0, axi_id=4, label=f"write {k}")
    await wait_requests(env, observer, observer.pieces)
    await env.cycles(200)
    stale_base = await stale_count(env, "a")
    detach_base = await env.reg_read("a", D.counter_reg(D.CNT_DETACH), check=False)
    events_base = await env.reg_read("a", D.REG_EVT_STATUS, check=False)
    await env.reg_write("a", D.REG_IRQ_STATUS, (1 << D.IRQ_W) - 1)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_DETACH)
    epoch = monitor.epoch

    # Lock drop, then a new round from the port before each completion
    port.renew_rounds = renew
    env.wires["a"].pcs.cut(env.cycle, 200 if renew else 2 * RETRAIN_TMO)
    for _ in range(8):
        if watch.falls:
            break
        await env.cycles(1)
    else:
        raise BenchError("pcs_locked of a did not fall at the cut")
    lock_fall = watch.falls[0]
    first, last = retrain_loss_window(lock_fall, RETRAIN_TMO)
    await env.cycles(RETRAIN_TMO // 2)
    state = (await env.reg_read("a", D.REG_LINK_STATUS, check=False)) & 7
    if state != D.LST_RETRAIN:
        raise BenchError(f"a in {D.LST_NAMES.get(state, state)} halfway through the retrain, expected RETRAIN")
    for _ in range(2 * RETRAIN_TMO):
        if probe.first_high("a", lock_fall) is not None:
            break
        await env.cycles(1)
    port.renew_rounds = False
    rise = probe.first_high("a", lock_fall)
    renewals = [c for c in port.renewals if c >= lock_fall]
    rounds = [(c, ctrl.round) for c, ctrl in monitor.resumes if c >= lock_fall]
    taken = sum(1 for (_, r0), (_, r1) in zip(rounds, rounds[1:]) if r0 != r1)
    report(dut, f"lock fell in {lock_fall}, loss expected in {first}..{last}, irq DETACH rose in {rise}, "
                f"{len(renewals)} rounds renewed by the port, {taken} round changes in a's RESUME flits")
    if rise is None:
        raise BenchError(f"no loss within {2 * RETRAIN_TMO} cycles of the lock drop, the port renewed "
                         f"its round {len(renewals)} times (RETRAIN_TMO {RETRAIN_TMO})")
    loss = rise - IRQ_DELAY
    if not first <= loss <= last:
        env.errors.append(f"loss in cycle {loss} (irq {rise}), expected {first}..{last}: RETRAIN_TMO counts "
                          "from the entry into RETRAIN")
    if not renew:
        state = (await env.reg_read("a", D.REG_LINK_STATUS, check=False)) & 7
        if state != D.LST_WAIT_PCS:
            env.errors.append(f"a in {D.LST_NAMES.get(state, state)} after the loss with pcs_locked low")
    elif len(renewals) < ROUND_RENEWALS_MIN or not any(loss - 300 <= c <= loss for c in renewals):
        env.errors.append(f"stimulus: the port renewed its round {len(renewals)} times, not until the loss")
    elif taken < ROUND_RENEWALS_MIN:
        env.errors.append(f"a changed its RESUME round {taken} times for {len(renewals)} rounds renewed by the port")

    observer.losses.append(Loss(min(first, loss), loss, "retrain bound"))
    env.system.nodes["a"].link_up = False
    await env.wait_link_state("a", D.LST_UP, limit=20000)
    await env.wait_data_allowed(("a",))

    # The loss: a new epoch in PARAM, the detach counted
    params = [(c, ctrl) for c, ctrl in monitor.params if c >= lock_fall]
    if not params or params[0][1].epoch == epoch or params[0][1].state != D.LST_PARAM:
        env.errors.append(f"a's first PARAM flit after the retrain: {params[:1]}, a new epoch in PARAM expected")
    elif params[0][0] < loss or (renew and params[0][0] > rise + 64):
        env.errors.append(f"a's first PARAM flit of the new epoch in cycle {params[0][0]}, loss in {loss}")

    # Every tag by its abort deadline, within the bound
    await settle(env, observer.txns, 3 * ABORT_BOUND)
    await env.cycles(100)
    decided, _ = observer.check(ABORT_BOUND)
    ends = sorted({end for _, end, _ in decided.values()}, key=str)
    if ends != ["aborted"]:
        env.errors.append(f"piece ends {ends}, every piece was sent and held, so each must be aborted")
    status = await env.reg_read("a", D.REG_IRQ_STATUS, check=False)
    for bit, label in ((D.IRQ_DETACH, "DETACH"), (D.IRQ_ABORT, "ABORT")):
        if not status >> bit & 1:
            env.errors.append(f"IRQ_STATUS {status:#x} without {label} after the loss")
    detach = await env.reg_read("a", D.counter_reg(D.CNT_DETACH), check=False)
    events = await env.reg_read("a", D.REG_EVT_STATUS, check=False)
    if detach - detach_base != 1 or ((events >> 8) - (events_base >> 8)) & 0xFF != 1:
        env.errors.append(f"CNT_DETACH {detach_base} to {detach}, EVT_STATUS {events_base:#x} to {events:#x}: "
                          "one detach expected")
    await env.reg_write("a", D.REG_IRQ_ENABLE, 0)

    # Responses of the old session are stale
    released = sum(release(peer) for peer in holders)
    for peer in holders:
        peer.holding = False
    await env.cycles(400)
    stale_seen = await stale_count(env, "a") - stale_base
    if stale_seen != released:
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen} for {released} responses of the lost session")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Notification entry written during resends
# ----------------------------------------------------------------------------
FIRST_PORT, SECOND_PORT = 8, 9
FIRST_ID, SECOND_ID = 0x101, 0x102
NTF_ENTRY = 0
NTF_INTERVAL = 1
NTF_TIMEOUT = 4  # after the entry changes and before the round ends


async def flap(env, probe):
    """LINK_CTRL.EN cleared and set again. Returns the cycle of the detach
    (no later than the write's completion) and of the attach (from irq)."""
    await env.reg_write("a", D.REG_IRQ_STATUS, 1 << D.IRQ_ATTACH)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_ATTACH)
    await env.link_enable("a", False)
    detach = env.cycle
    env.system.nodes["a"].link_up = False
    await env.wait_link_state("a", D.LST_DISABLED)
    await env.link_enable("a", True)
    await env.wait_link_state("a", D.LST_UP)
    rise = probe.first_high("a", detach)
    if rise is None:
        raise BenchError("irq did not mark the attach")
    await env.reg_write("a", D.REG_IRQ_ENABLE, 0)
    await env.wait_data_allowed(("a",))
    return detach, rise - IRQ_DELAY


async def wait_until(env, cycle):
    if cycle < env.cycle:
        raise BenchError(f"the bench is in cycle {env.cycle}, past {cycle}")
    await env.cycles(cycle - env.cycle)


def mid_unit(attach, unit):
    """Halfway between the examinations of units `unit` and `unit` + 1."""
    return attach + 1 + NTF_UNIT * unit + NTF_UNIT // 2


@recovery_test()
async def ntf_entry_change_resend(dut):
    """Manager M1 registers in entry 0 with a resend interval and never
    acknowledges. After a link flap its notifications are resent, and in the
    middle of the resends an APB write gives the entry to M2. M1 gets no
    further resend, M2 nothing of the pending event, and the next flap's
    notifications go to M2, resent until it acknowledges. The entry's
    timeout would fall after the change, and must not come."""
    env = Env(dut, max_cycles=40000)
    probe = IrqProbe(env)
    first = env.switch.add_peer(FIRST_PORT, Manager(0x3E0 + FIRST_PORT, FIRST_ID, ack_after=None))
    second = env.switch.add_peer(SECOND_PORT, Manager(0x3E0 + SECOND_PORT, SECOND_ID, ack_after=1))
    await env.start()
    await env.bring_up(names=("a",), timing=FAST_TIMING)
    status = await env.reg_read("a", D.REG_EVT_STATUS, check=False)
    model = NotificationModel(attach_count=status & 0xFF, detach_count=(status >> 8) & 0xFF)
    model.policy(FIRST_ID, first.ack_after)
    model.policy(SECOND_ID, second.ack_after)
    counters = {index: await env.reg_read("a", D.counter_reg(index), check=False)
                for index in (D.CNT_NTF_SENT, D.CNT_NTF_RESENT, D.CNT_NTF_TMO)}
    await env.reg_write("a", D.REG_IRQ_STATUS, (1 << D.IRQ_W) - 1)

    # Registration of M1 by path, with resends every unit
    rsp = await manager_op(env, first, "a", D.MGT_OP_CWRITE, D.ntf_reg(D.REG_NTF_REG, NTF_ENTRY), FIRST_ID)
    if rsp.status != D.MGT_ST_OK:
        raise BenchError(f"M1 could not register in entry {NTF_ENTRY}")
    model.write_manager(env.cycle, NTF_ENTRY, FIRST_ID)
    await manager_op(env, first, "a", D.MGT_OP_WRITE, D.ntf_reg(D.REG_NTF_ROUTE0, NTF_ENTRY), 1 | FIRST_PORT << 8)
    await manager_op(env, first, "a", D.MGT_OP_WRITE, D.ntf_reg(D.REG_NTF_TIMING, NTF_ENTRY),
                     NTF_INTERVAL | NTF_TIMEOUT << 16)
    model.write_timing(env.cycle, NTF_ENTRY, NTF_INTERVAL, NTF_TIMEOUT)
    await env.cycles(200)

    # First round: M1 gets the first copies and two resends
    detach, attach = await flap(env, probe)
    model.detach(detach)
    model.attach(attach)
    await wait_until(env, mid_unit(attach, 2))
    await env.reg_write("a", D.ntf_reg(D.REG_NTF_REG, NTF_ENTRY), SECOND_ID)
    changed = env.cycle
    model.write_manager(changed, NTF_ENTRY, SECOND_ID)
    await env.reg_write("a", D.ntf_reg(D.REG_NTF_ROUTE0, NTF_ENTRY), 1 | SECOND_PORT << 8)
    await wait_until(env, mid_unit(attach, 5))

    # Second round: the entry belongs to M2
    detach2, attach2 = await flap(env, probe)
    model.detach(detach2)
    model.attach(attach2)
    await wait_until(env, mid_unit(attach2, NTF_TIMEOUT))
    notices = model.run(env.cycle)

    # Each manager's copies against the model
    sent = resent = 0
    for manager in (first, second):
        who = f"manager {manager.manager_id:#x}"
        got = [(cycle, msg) for cycle, msg in manager.notifications if cycle >= detach]
        mine = [n for n in notices if n.manager == manager.manager_id]
        values = list(dict.fromkeys(msg.value for _, msg in got))
        want = [n.value for n in mine]
        if values != want:
            env.errors.append(f"{who}: notification values {[hex(v) for v in values]}, expected "
                              f"{[hex(v) for v in want]}")
        for cycle, msg in got:
            if msg.manager != manager.manager_id or msg.tid != msg.value & 0xFFFF:
                env.errors.append(f"{who}: notification in cycle {cycle} with manager {msg.manager:#x}, "
                                  f"tid {msg.tid:#x}")
        for notice in mine:
            sent += 1
            resent += len(notice.units) - 1
            copies = [cycle for cycle, msg in got if msg.value == notice.value]
            if len(copies) != len(notice.units):
                env.errors.append(f"{who} {notice.kind} {notice.value:#x}: {len(copies)} copies in cycles "
                                  f"{copies}, expected {len(notice.units)} (units {notice.units})")
                continue
            for cycle, unit in zip(copies, notice.units):
                earliest = notice.copy_cycle(unit)
                if cycle < earliest or (unit and cycle > earliest + NTF_LATENCY):
                    env.errors.append(f"{who} {notice.kind} copy of unit {unit} in cycle {cycle}, "
                                      f"offered from {earliest}")
    late = [cycle for cycle, _ in first.notifications if cycle > changed + NTF_LATENCY]
    if late:
        env.errors.append(f"M1 got copies in cycles {late} after the entry was given to M2 in {changed}")
    pending = [cycle for cycle, _ in second.notifications if cycle < attach2]
    if pending:
        env.errors.append(f"M2 got copies of the event pending at its registration, in cycles {pending}")

    # The changed entry dropped its acknowledgement wait, so nothing times out
    for index, expected in ((D.CNT_NTF_SENT, sent), (D.CNT_NTF_RESENT, resent),
                            (D.CNT_NTF_TMO, len(model.timeouts))):
        value = await env.reg_read("a", D.counter_reg(index), check=False) - counters[index]
        if value != expected:
            env.errors.append(f"notification counter {index} counted {value}, expected {expected}")
    status = await env.reg_read("a", D.REG_IRQ_STATUS, check=False)
    if bool(status >> D.IRQ_NTF_TMO & 1) != bool(model.timeouts):
        env.errors.append(f"IRQ_STATUS {status:#x}, {len(model.timeouts)} entry timeouts expected")
    report(dut, f"attach {attach}, entry changed in {changed}, attach {attach2}; copies M1 "
                f"{[c for c, _ in first.notifications]}, M2 {[c for c, _ in second.notifications]}")
    await env.quiesce()
    await env.finish()
