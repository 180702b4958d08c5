# ============================================================================
# ctrl_tag_tests.py : CTRL flit spacing and acks, read-tag reserve
# ============================================================================
from __future__ import annotations

import bisect
import random

import cocotb

from top_env import INBOUND_BASE, LOCAL, NODE, PEER_NODES, BenchError, Env
from model import defs as D
from model import flit as F
from model.refmodel import OKAY, PLAIN_READ_TAGS, SLVERR, quarantine_window
from abort_tests import REQUEST_PATH, Observer, make_holding, release, remote_of
from order_tests import LockLog

TIMEOUT_US = 3000

# Field positions of the Interface Specification, sections Flit header
# and CTRL flits (body bits count from bit 0 of quantum 0)
HEADER_KIND = 0
HEADER_SEQ_LSB = 1
HEADER_ACK_LSB = 11
ACK_BITS = 10
CTRL_TYPE_BITS = 4
CTRL_STATE_LSB = 4
CTRL_STATE_BITS = 3
CTRL_EPOCH_LSB = 8
CTRL_PEER_EPOCH_LSB = 16
CTRL_MAGIC_LSB = 48
CTRL_MAGIC = 0xD51C
RESUME_ACK_LSB = 64
RESUME_ROUND = 74
RESUME_ECHO = 75
TYPE_PARAM = 2
TYPE_RESUME = 3
STATE_PARAM = 2
STATE_UP = 3
STATE_RETRAIN = 4
SEQ_SPACE = 1 << ACK_BITS


def ctrl_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def report(dut, text):
    dut._log.info("measured: %s", text)


# ----------------------------------------------------------------------------
# Flits as the specification lays them out
# ----------------------------------------------------------------------------
class Flit:
    def __init__(self, cycle, raw):
        self.cycle = cycle
        value = int.from_bytes(raw, "little")
        header = value & 0xFFFFFFFF
        body = value >> 32
        self.kind = header >> HEADER_KIND & 1
        self.seq = header >> HEADER_SEQ_LSB & (SEQ_SPACE - 1)
        self.ack = header >> HEADER_ACK_LSB & (SEQ_SPACE - 1)
        self.ctrl = self.kind == 1 and body >> CTRL_MAGIC_LSB & 0xFFFF == CTRL_MAGIC
        self.type = body & ((1 << CTRL_TYPE_BITS) - 1) if self.ctrl else None
        self.state = body >> CTRL_STATE_LSB & ((1 << CTRL_STATE_BITS) - 1)
        self.epoch = body >> CTRL_EPOCH_LSB & 0xFF
        self.peer_epoch = body >> CTRL_PEER_EPOCH_LSB & 0xFF
        self.resume_ack = body >> RESUME_ACK_LSB & (SEQ_SPACE - 1)
        self.round = body >> RESUME_ROUND & 1
        self.echo = body >> RESUME_ECHO & 1

    def describe(self):
        if self.is_data:
            return f"DATA ack {self.ack}"
        name = {TYPE_PARAM: "PARAM", TYPE_RESUME: "RESUME"}.get(self.type, f"CTRL type {self.type}")
        state = D.LST_NAMES.get(self.state, self.state)
        text = f"{name} {state} epoch {self.epoch} peer epoch {self.peer_epoch}"
        if self.type == TYPE_RESUME:
            text += f" round {self.round} echo {self.echo}"
        return text

    @property
    def is_data(self):
        return self.kind == 0

    def is_type(self, ctrl_type):
        return self.ctrl and self.type == ctrl_type


class PcsTxLog:
    """Every flit one instance's PCS takes."""

    def __init__(self, env, name):
        self.flits = []
        monitor = env.sides[name].monitor
        original = monitor.on_flit

        def on_flit(cycle, raw):
            self.flits.append(Flit(cycle, raw))
            original(cycle, raw)

        monitor.on_flit = on_flit

    def of_type(self, ctrl_type, start=0, end=None):
        return [f for f in self.flits
                if f.is_type(ctrl_type) and f.cycle >= start and (end is None or f.cycle <= end)]


class PcsRxLog:
    """Every CRC-good flit presented at one instance's pcs_rx."""

    def __init__(self, env, name):
        self.flits = []
        side = env.sides[name]
        pre = side.pre

        def wrapped_pre(cycle):
            rx = side.rx_next if side.locked else None
            pre(cycle)
            if rx is not None:
                raw, uncorr = rx
                if not uncorr and F.crc_ok(raw):
                    self.flits.append(Flit(cycle, raw))

        side.pre = wrapped_pre


class ReadyLog:
    """Cycles in which one instance's pcs_tx_ready was low."""

    def __init__(self, env, name):
        self.side = env.sides[name]
        self.low = []
        env.hooks.append(self.sample)

    def sample(self, cycle):
        if not self.side.tx_ready:
            self.low.append(cycle)

    def low_between(self, first, last):
        index = bisect.bisect_left(self.low, first)
        return index < len(self.low) and self.low[index] <= last


def behind(ack, reference):
    """ack lies before reference in the sequence space."""
    return 0 < (reference - ack) % SEQ_SPACE < SEQ_SPACE // 2


def drop_all(flit):
    return True


# ----------------------------------------------------------------------------
# 1 PARAM and RESUME spacing
# ----------------------------------------------------------------------------
PARAM_SHORT = 64
PARAM_LONG = 1000
PARAM_LIMIT = 1023
RESUME_SHORT = 200
RESUME_LONG = 1000

# PARAM and RESUME flits leave at least this many cycles apart, so a
# smaller PARAM_INTERVAL acts as this value
REPEAT_FLOOR = 3

# Smallest intervals. Each runs for one epoch of a, a second epoch after
# the loss limit and a third after a lock drop or an EN toggle.
PARAM_TINY = (0, 1, 2, 3, 4, 5)
TINY_CYCLES = 1250
TINY_REENTRY_CYCLES = 200
TINY_GAPS = 900
TINY_EPOCHS = 3
RESUME_TINY = (0, 1, 2, 3, 4)
RESUME_TINY_CYCLES = 450
RESUME_TINY_GAPS = 300

# "At once" leaves room for the receive and transmit pipelines only, far
# below every interval it is told apart from
AT_ONCE = 32
AT_ONCE_MINIMUM = 1

# The port's RESUME repeats are lost in the RESUME phase. Repeated every
# 256 cycles they would pre-empt its keepalive, and no flit would reach a.
PORT_RESUME_INTERVAL = 600


def held_flags(flits, interval, ready):
    """Which flits pcs_tx_ready held. A held flit leaves late, and the
    next one keeps its own time. Flits queued over a lock drop leave back
    to back at the relock. A flit counts as held when it leaves within
    interval + 1 cycles of a cycle with pcs_tx_ready low, or right behind
    a held flit."""
    held = []
    for index, flit in enumerate(flits):
        late = ready is not None and ready.low_between(flit.cycle - interval - 1, flit.cycle - 1)
        queued = index > 0 and held[-1] and flit.cycle - flits[index - 1].cycle == 1
        held.append(late or queued)
    return held


def spacing_errors(name, flits, interval, what, start, ready=None):
    """Gaps between consecutive flits of one epoch (PARAM) or round
    (RESUME), each of which must equal interval. With a ReadyLog, pairs
    with a flit held by pcs_tx_ready are left out. Returns the pairs
    checked, the errors and the number of pairs left out."""
    pairs = []
    errors = []
    left_out = 0
    held = held_flags(flits, interval, ready)
    for index, (earlier, later) in enumerate(zip(flits, flits[1:])):
        if earlier.cycle < start or (earlier.epoch, earlier.round) != (later.epoch, later.round):
            continue
        gap = later.cycle - earlier.cycle
        if held[index] or held[index + 1]:
            left_out += 1
            continue

        # A PARAM flit goes out at once when a new peer epoch is recorded,
        # and the interval then counts from it
        if what == "PARAM" and later.peer_epoch != earlier.peer_epoch:
            if gap > interval:
                errors.append(f"{name}: PARAM flit with new peer epoch {later.peer_epoch} in cycle {later.cycle}, "
                              f"{gap} cycles after the one before, PARAM_INTERVAL is {interval}")
            continue
        pairs.append((earlier, later))
        if gap != interval:
            errors.append(f"{name}: {what} flits in cycles {earlier.cycle} ({earlier.describe()}) and "
                          f"{later.cycle} ({later.describe()}) are {gap} cycles apart, expected {interval}")
    return pairs, errors, left_out


def gaps_of(pairs):
    return [later.cycle - earlier.cycle for earlier, later in pairs]


def at_once_errors(name, rx_flits, flits):
    """Each PARAM flit that carries a new peer epoch must follow the first
    arrival of that epoch's PARAM flit at pcs_rx within AT_ONCE cycles.
    Returns the delays."""
    delays = []
    errors = []
    for earlier, later in zip(flits, flits[1:]):
        if earlier.epoch != later.epoch or later.peer_epoch in (0, earlier.peer_epoch):
            continue
        arrival = next((f.cycle for f in rx_flits
                        if f.is_type(TYPE_PARAM) and f.epoch == later.peer_epoch and f.cycle <= later.cycle), None)
        if arrival is None:
            errors.append(f"{name}: PARAM flit in cycle {later.cycle} names peer epoch {later.peer_epoch}, "
                          "which never arrived")
            continue
        delays.append(later.cycle - arrival)
        if later.cycle - arrival > AT_ONCE:
            errors.append(f"{name}: peer epoch {later.peer_epoch} arrived in cycle {arrival}, the PARAM flit "
                          f"naming it left in cycle {later.cycle}, expected at once")
    return delays, errors


def param_checks(env, log, interval, start, end, minimum, label, ready=None):
    """PARAM flits of a in start..end. Returns the flits and the epochs
    with a gap checked."""
    params = log.of_type(TYPE_PARAM, start, end)
    others = [f for f in log.flits if start <= f.cycle <= end and not f.is_type(TYPE_PARAM)]
    if others:
        env.errors.append(f"a ({label}): {len(others)} flits other than PARAM, first in cycle {others[0].cycle}")
    wrong_state = [f for f in params if f.state != STATE_PARAM]
    if wrong_state:
        env.errors.append(f"a ({label}): PARAM flit with state {wrong_state[0].state} in cycle {wrong_state[0].cycle}")
    pairs, errors, left_out = spacing_errors("a", params, interval, "PARAM", start, ready)
    gaps = gaps_of(pairs)
    env.errors.extend(errors[:4])
    epochs = sorted({f.epoch for f in params})
    text = f", {left_out} pairs with a held flit left out" if ready is not None else ""
    report(env.dut, f"{label}: {len(params)} PARAM flits in epochs {epochs}, gaps {sorted(set(gaps))}{text}")
    if len(gaps) < minimum:
        first = f", first error: {errors[0]}" if errors else ""
        raise BenchError(f"{label}: only {len(gaps)} gaps between PARAM flits of one epoch, {minimum} needed{first}")
    return params, {earlier.epoch for earlier, _ in pairs}


async def param_phase(env, log, interval, cycles, minimum, label, rx_log=None, at_once_minimum=0):
    start = env.cycle
    await env.cycles(cycles)
    params, _ = param_checks(env, log, interval, start, env.cycle, minimum, label)
    if rx_log is not None:
        delays, errors = at_once_errors("a", rx_log.flits, params)
        env.errors.extend(errors[:4])
        report(env.dut, f"{label}: new peer epochs answered after {delays} cycles")
        if len(delays) < at_once_minimum:
            raise BenchError(f"{label}: only {len(delays)} PARAM flits with a new peer epoch, "
                             f"{at_once_minimum} needed")


async def drop_lock_once(env, lock):
    """pcs_locked of a low for exactly one cycle."""
    # The PCS model relocks after its training time, so that is cut to one
    # cycle for the drop
    pcs = env.wires["a"].pcs
    train_time = pcs.train_time
    pcs.train_time = 1
    cut = env.cycle
    pcs.cut(cut, 2)
    await env.cycles(8)
    pcs.train_time = train_time
    low = [c for c in range(cut, env.cycle) if not lock.locked.get(c, True)]
    if len(low) != 1:
        raise BenchError(f"pcs_locked of a low in {len(low)} cycles after cycle {cut}, one intended")


async def cut_lock(env, lock, length=100):
    """Cuts the lock of a and returns the cycle in which it rose again."""
    cut = env.cycle
    env.wires["a"].pcs.cut(cut, length)
    for _ in range(400):
        await env.cycles(1)
        relock = lock.rise_after(cut)
        if relock is not None:
            return relock
    raise BenchError("pcs_locked of a did not return after the cut")


async def bring_up_idle(env):
    """a UP with the port and idle, the port's RESUME repeats slowed."""
    await env.bring_up(names=("a",), timing={D.REG_PARAM_INTERVAL: 256})
    await env.wait_done([env.read("a", LOCAL[1][0], 0, 7)])
    await env.quiesce()
    port = env.ends["a"]
    port.cfg.param_interval = PORT_RESUME_INTERVAL
    return port


async def expect_retrain(env):
    state = (await env.reg_read("a", D.REG_LINK_STATUS, check=False)) & 7
    if state != D.LST_RETRAIN:
        raise BenchError(f"a in {D.LST_NAMES.get(state, state)} while the port's RESUME flits were lost, "
                         "expected RETRAIN")


async def resume_and_finish(env, to_a):
    to_a.drop_filter = None
    await env.wait_link_state("a", D.LST_UP)
    await env.wait_data_allowed(("a",))
    await env.wait_done([env.read("a", LOCAL[1][0] + 0x1000, 0, 7, label="read after the resume")])
    await env.quiesce()
    await env.finish()


def drop_resume(raw):
    return Flit(0, raw).is_type(TYPE_RESUME)


@ctrl_test()
async def param_interval_spacing(dut):
    """a is enabled alone with PARAM_INTERVAL written to 64 before the
    quiet period ends, pcs_tx_ready high throughout and every flit toward
    it lost, so it stays in PARAM (re-entered with a new epoch at each loss
    limit). Consecutive PARAM flits of one epoch must be exactly
    PARAM_INTERVAL apart at pcs_tx, at 64 and at 1,000. With PARAM_INTERVAL at 1,023 the port's PARAM flits reach a
    without its epoch (a's flits are lost toward the port), so a stays in
    one epoch, and its PARAM flits must be 1,023 cycles apart. Each new
    epoch of the port must be named by a PARAM flit within 32 cycles of its
    arrival at pcs_rx, and the interval then counts from that flit. After
    a bring-up and a lock drop, a is held in RETRAIN because the port's
    RESUME flits are lost. Its first RESUME flit must follow the relock
    within 32 cycles and the others must be PARAM_INTERVAL apart, at 200,
    1,000 and 1,023."""
    env = Env(dut, max_cycles=80000)
    log = PcsTxLog(env, "a")
    rx_log = PcsRxLog(env, "a")
    lock = LockLog(env, "a")
    to_a, from_a = env.channels("a")
    await env.start()

    # Nothing reaches a
    to_a.drop_filter = drop_all
    await env.reg_write("a", D.REG_PARAM_INTERVAL, PARAM_SHORT)
    written = env.cycle
    await env.link_enable("a")
    for _ in range(D.RESET_QUIET + 400):
        if log.flits:
            break
        await env.cycles(1)
    else:
        raise BenchError("a sent no PARAM flit after the quiet period")
    if log.flits[0].cycle <= written:
        raise BenchError(f"first PARAM flit in cycle {log.flits[0].cycle}, before PARAM_INTERVAL was written")
    await param_phase(env, log, PARAM_SHORT, 3000, 20, "PARAM_INTERVAL 64")

    await env.link_enable("a", False)
    await env.reg_write("a", D.REG_PARAM_INTERVAL, PARAM_LONG)
    await env.link_enable("a")
    await param_phase(env, log, PARAM_LONG, 4200, 3, "PARAM_INTERVAL 1000")

    # Port's PARAM flits reach a, a's are lost
    await env.link_enable("a", False)
    to_a.drop_filter = None
    from_a.drop_filter = drop_all
    await env.reg_write("a", D.REG_PARAM_INTERVAL, PARAM_LIMIT)
    await env.link_enable("a")
    await param_phase(env, log, PARAM_LIMIT, 5400, 4, "PARAM_INTERVAL 1023", rx_log, AT_ONCE_MINIMUM)
    state = (await env.reg_read("a", D.REG_LINK_STATUS, check=False)) & 7
    if state != D.LST_PARAM:
        env.errors.append(f"a in {D.LST_NAMES.get(state, state)} with the port's epoch unechoed, expected PARAM")

    # RESUME flits in a retrain the port never answers
    await env.link_enable("a", False)
    from_a.drop_filter = None
    port = await bring_up_idle(env)
    await env.reg_write("a", D.REG_PARAM_INTERVAL, RESUME_SHORT)
    to_a.drop_filter = drop_resume
    relock = await cut_lock(env, lock)
    await env.cycles(12 * RESUME_SHORT)
    changes = []
    for interval in (RESUME_LONG, PARAM_LIMIT):
        await env.reg_write("a", D.REG_PARAM_INTERVAL, interval)
        changes.append(env.cycle)
        await env.cycles(6 * interval + 200)
    end = env.cycle
    await expect_retrain(env)

    resumes = log.of_type(TYPE_RESUME, relock, end)
    if not resumes or resumes[0].cycle - relock > AT_ONCE:
        env.errors.append(f"pcs_locked of a rose in cycle {relock}, its first RESUME flit followed in cycle "
                          f"{resumes[0].cycle if resumes else None}, expected at once")
    # The gap across a register write mixes both values, so it is left out
    bounds = [relock - 1] + changes + [end]
    for (interval, minimum), low, high in zip(((RESUME_SHORT, 8), (RESUME_LONG, 4), (PARAM_LIMIT, 4)),
                                              bounds, bounds[1:]):
        flits = [f for f in resumes if low < f.cycle <= high]
        pairs, errors, _ = spacing_errors("a", flits, interval, "RESUME", relock)
        gaps = gaps_of(pairs)
        env.errors.extend(errors[:4])
        report(dut, f"RESUME at PARAM_INTERVAL {interval}: {len(flits)} flits, gaps {sorted(set(gaps))}")
        if len(gaps) < minimum:
            raise BenchError(f"only {len(gaps)} gaps between RESUME flits at PARAM_INTERVAL {interval}, "
                             f"{minimum} needed")
    if port.detach_count:
        env.errors.append("the switch port declared a loss during the retrain")
    await resume_and_finish(env, to_a)


@ctrl_test()
async def param_interval_smallest(dut):
    """a is enabled alone with every flit toward it lost, so it stays in
    PARAM. PARAM_INTERVAL 0 to 5 each run for about one epoch, a second
    epoch after the loss limit and a third after a one-cycle lock drop
    (0, 2, 4) or an EN toggle (1, 3, 5). Consecutive PARAM flits of one
    epoch must be max(PARAM_INTERVAL, 3) cycles apart at pcs_tx. Pairs
    with a flit held by pcs_tx_ready are left out and counted. After a
    bring-up, a is held in RETRAIN because the port's RESUME flits are
    lost, and its lock is cut once at each of PARAM_INTERVAL 0 to 4. The
    first RESUME flit not queued before the cut must follow the relock
    within 32 cycles, and consecutive RESUME flits must be
    max(PARAM_INTERVAL, 3) cycles apart, all in one round."""
    env = Env(dut, max_cycles=30000)
    log = PcsTxLog(env, "a")
    lock = LockLog(env, "a")
    ready = ReadyLog(env, "a")
    to_a, _ = env.channels("a")
    await env.start()

    # Nothing reaches a
    to_a.drop_filter = drop_all
    for index, interval in enumerate(PARAM_TINY):
        expected = max(interval, REPEAT_FLOOR)
        label = f"PARAM_INTERVAL {interval}"
        await env.reg_write("a", D.REG_PARAM_INTERVAL, interval)
        await env.link_enable("a")
        if not log.flits:
            await env.cycles(D.RESET_QUIET)
        start = env.cycle
        await env.cycles(TINY_CYCLES)
        if index % 2:
            await env.link_enable("a", False)
            await env.link_enable("a")
        else:
            await drop_lock_once(env, lock)
        await env.cycles(TINY_REENTRY_CYCLES)
        _, epochs = param_checks(env, log, expected, start, env.cycle, TINY_GAPS // expected, label, ready)
        if len(epochs) < TINY_EPOCHS:
            raise BenchError(f"{label}: gaps checked in epochs {sorted(epochs)} only, {TINY_EPOCHS} needed")
        await env.link_enable("a", False)

    # RESUME flits in a retrain the port never answers
    to_a.drop_filter = None
    port = await bring_up_idle(env)
    to_a.drop_filter = drop_resume
    cuts = []
    for interval in RESUME_TINY:
        await env.reg_write("a", D.REG_PARAM_INTERVAL, interval)
        relock = await cut_lock(env, lock)
        await env.cycles(RESUME_TINY_CYCLES)
        cuts.append((interval, relock, env.cycle))
    await expect_retrain(env)

    rounds = set()
    for interval, relock, end in cuts:
        expected = max(interval, REPEAT_FLOOR)
        label = f"RESUME at PARAM_INTERVAL {interval}"
        resumes = log.of_type(TYPE_RESUME, relock, end)
        rounds.update(f.round for f in resumes)

        # RESUME flits queued before the cut leave first, so the one sent
        # at once is the first that was not held
        fresh = [f for f, held in zip(resumes, held_flags(resumes, expected, ready)) if not held]
        if not fresh or fresh[0].cycle - relock > AT_ONCE:
            env.errors.append(f"{label}: pcs_locked of a rose in cycle {relock}, its first RESUME flit sent after "
                              f"it followed in cycle {fresh[0].cycle if fresh else None}, expected at once")
        pairs, errors, left_out = spacing_errors("a", resumes, expected, "RESUME", relock, ready)
        gaps = gaps_of(pairs)
        env.errors.extend(errors[:4])
        delays = [f.cycle - relock for f in resumes[:1] + fresh[:1]]
        report(dut, f"{label}: {len(resumes)} flits, the first and the first not held {delays} cycles after the "
                    f"relock, gaps {sorted(set(gaps))}, {left_out} pairs with a held flit left out")
        minimum = RESUME_TINY_GAPS // expected
        if len(gaps) < minimum:
            first = f", first error: {errors[0]}" if errors else ""
            raise BenchError(f"{label}: only {len(gaps)} gaps between RESUME flits of one round, "
                             f"{minimum} needed{first}")
    if len(rounds) != 1:
        env.errors.append(f"a's RESUME flits carry rounds {sorted(rounds)} over lock drops in RETRAIN, one expected")
    if port.detach_count:
        env.errors.append("the switch port declared a loss during the retrain")
    await resume_and_finish(env, to_a)


# ----------------------------------------------------------------------------
# 2 Ack in quantum 1 of RESUME flits
# ----------------------------------------------------------------------------
RESUME_INTERVAL = 40
ROUNDS = ("up", "retrain") * 4
TRAFFIC_DEPTH = 10
WRITE_SHARE = 0.7
SLOTS_PER_SIDE = 0x400
SIDE_REGION = {"a": 0x00000, "b": 0x40000}
FRESH_REGION = 0x80000
MOVING_MINIMUM = 10
INBOUND_WRITES = 24
INBOUND_REGION = 0xF0000
ARRIVAL_WINDOW = 16
MOVED_MINIMUM = 3

# A DATA flit is accepted 4 cycles after it reaches pcs_rx (Budgets, Replay
# loop), taken here with 2 cycles of margin. A header is written when its
# flit enters the five-flit output queue, so not before the flit five
# places ahead of it was taken.
ACCEPT_LATENCY = 6
OUTPUT_QUEUE = 5


class ResumeFaults:
    """Faults on the flits a switch port sends toward its instance. Mode
    "up" corrupts one bit of every CTRL flit marked UP, so only a DATA
    flit ends a resume in progress at the instance. Mode "retrain" drops every RESUME
    flit marked UP or with echo 1, so the instance stays in RETRAIN while
    the port, UP, replays and sends new DATA."""

    def __init__(self, channel, rng):
        self.mode = None
        self.count = 0
        original = channel.push

        def push(cycle, raw):
            flit = Flit(cycle, raw)
            if self.mode == "up" and flit.ctrl and flit.state == STATE_UP:
                raw = F.corrupt(raw, rng.randrange(8 * D.FLIT_BYTES))
                self.count += 1
            elif self.mode == "retrain" and flit.is_type(TYPE_RESUME) and (flit.state == STATE_UP or flit.echo):
                self.count += 1
                return
            original(cycle, raw)

        channel.push = push


class Traffic:
    """Reads and writes of both instances to each other and to the peers,
    TRAFFIC_DEPTH outstanding per instance, so DATA moves both ways on
    both links."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.running = True
        self.txns = {"a": [], "b": []}
        self.written = {"a": [], "b": []}
        self.slots = {(name, window): 0 for name in "ab" for window in (0, 1, 2)}
        self.fresh = 0

    def submit(self, name):
        rng = self.rng
        window = rng.choice((0, 1, 2))
        axi_id = rng.randrange(4)
        done = [entry for entry in self.written[name] if entry[1].done]
        if rng.random() < WRITE_SHARE and self.slots[(name, window)] < SLOTS_PER_SIDE:
            slot = self.slots[(name, window)]
            self.slots[(name, window)] += 1
            addr = remote_of(window, SIDE_REGION[name] + 0x100 * slot)
            txn = self.env.write(name, addr, rng.randrange(1 << 16), 1, 7, axi_id=axi_id)
            self.written[name].append((addr, txn))
        elif done and rng.random() < 0.6:
            addr, _ = rng.choice(done)
            txn = self.env.read(name, addr, 1, 7, axi_id=axi_id)
        else:
            self.fresh += 1
            addr = remote_of(window, FRESH_REGION + 0x100 * (self.fresh % 0x700))
            txn = self.env.read(name, addr, 1, 7, axi_id=axi_id)
        self.txns[name].append(txn)

    async def run(self):
        while self.running:
            for name in ("a", "b"):
                busy = sum(1 for txn in self.txns[name][-4 * TRAFFIC_DEPTH:] if not txn.done)
                for _ in range(TRAFFIC_DEPTH - busy):
                    self.submit(name)
            await self.env.cycles(8)

    def all(self):
        return self.txns["a"] + self.txns["b"]


class InboundWrites:
    """256-byte writes of the Python peers into both instances, queued at
    the switch ports while the instances are in RETRAIN."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.sent = []  # (peer, tag, name)
        self.count = {"a": 0, "b": 0}

    def queue(self, name, writes):
        memory = self.env.system.nodes[name].memory
        for _ in range(writes):
            peer = self.env.peers[self.rng.choice(PEER_NODES)]
            addr = INBOUND_BASE + INBOUND_REGION + 0x100 * self.count[name]
            self.count[name] += 1
            data = bytes(self.rng.randrange(256) for _ in range(256))
            msg = F.Request(D.OPC_WR, NODE[name], 0, 0, 0, addr, 256, size=7, data=data)
            self.sent.append((peer, self.env.peer_request(peer, msg), name))
            memory.write(addr, data)

    async def check(self):
        for peer, tag, name in self.sent:
            response = await self.env.peer_wait(peer, tag)
            if response.status != OKAY or response.opcode != D.OPC_WR_RSP:
                self.env.errors.append(f"write of peer {peer.node_id:#x} into {name}, tag {tag}: opcode "
                                       f"{response.opcode:#x} status {response.status}")


class ReceiveAck:
    """The ack of one instance as its pcs_rx shows it: the seq of the last
    CRC-good DATA flit that arrived in order, restarting at 1023 with each
    new epoch of the instance's PARAM flits."""

    def __init__(self, tx_flits, rx_flits):
        self.cycles = []
        self.acks = []
        self.sessions = []  # (cycle, epoch)
        events = sorted([(f.cycle, 0, f) for f in tx_flits if f.is_type(TYPE_PARAM)]
                        + [(f.cycle, 1, f) for f in rx_flits if f.is_data], key=lambda item: item[:2])
        epoch = None
        expected = None
        for cycle, _, flit in events:
            if not flit.is_data:
                if flit.epoch != epoch:
                    epoch = flit.epoch
                    expected = 0
                    self.sessions.append((cycle, epoch))
                    self.cycles.append(cycle)
                    self.acks.append(SEQ_SPACE - 1)
            elif expected is not None and flit.seq == expected:
                expected = (expected + 1) % SEQ_SPACE
                self.cycles.append(cycle)
                self.acks.append(flit.seq)

    def at(self, cycle):
        """Ack of the DATA flits that reached pcs_rx by cycle."""
        index = bisect.bisect_right(self.cycles, cycle) - 1
        return self.acks[index] if index >= 0 else SEQ_SPACE - 1


def resume_ack_errors(name, flits, rx_flits, arrivals):
    """Every RESUME flit's quantum-1 ack equals its header ack and lies
    behind no ack sent earlier in the session. No ack lies ahead of the
    DATA flits that reached pcs_rx in order, and no RESUME flit's ack lies
    behind the DATA flits accepted before it could enter the output queue.
    Also counts the RESUME flits that left within ARRIVAL_WINDOW cycles of
    a DATA flit at the instance's pcs_rx, whose ack was likely to move
    while they waited, and those, by state, whose ack differs from the
    previous RESUME flit of their round."""
    errors = []
    latest = None  # (ack, cycle) of the newest ack sent in the session
    epoch = None
    session_start = 0
    previous = None  # previous RESUME flit of the session
    moving = 0
    moved = {STATE_RETRAIN: 0, STATE_UP: 0}
    receive = ReceiveAck(flits, rx_flits)
    data_cycles = sorted(cycle for cycle, is_data in arrivals if is_data)
    for index, flit in enumerate(flits):
        if flit.is_type(TYPE_PARAM) and flit.epoch != epoch:
            epoch = flit.epoch
            latest = None
            previous = None
            session_start = index
        received = receive.at(flit.cycle)
        if behind(received, flit.ack):
            errors.append(f"{name} cycle {flit.cycle}: {flit.describe()} with header ack {flit.ack}, ahead of "
                          f"the DATA flits received in order ({received})")
        if flit.is_type(TYPE_RESUME):
            text = f"{name} cycle {flit.cycle}: {flit.describe()}"
            if flit.resume_ack != flit.ack:
                errors.append(f"{text} with header ack {flit.ack} and quantum-1 ack {flit.resume_ack}, "
                              "expected the current ack in both")
            if latest is not None and behind(flit.resume_ack, latest[0]):
                errors.append(f"{text} with quantum-1 ack {flit.resume_ack}, behind ack {latest[0]} "
                              f"already sent in cycle {latest[1]}")
            if index - OUTPUT_QUEUE >= session_start:
                queued = flits[index - OUTPUT_QUEUE].cycle
                floor = receive.at(queued - ACCEPT_LATENCY)
                if behind(flit.resume_ack, floor):
                    errors.append(f"{text} with quantum-1 ack {flit.resume_ack}, behind ack {floor} of the DATA "
                                  f"flits that reached pcs_rx by cycle {queued - ACCEPT_LATENCY}")
            index_data = bisect.bisect_left(data_cycles, flit.cycle - ARRIVAL_WINDOW)
            if index_data < len(data_cycles) and data_cycles[index_data] < flit.cycle:
                moving += 1
            if (previous is not None and previous.round == flit.round and flit.state in moved
                    and previous.resume_ack != flit.resume_ack):
                moved[flit.state] += 1
            previous = flit
        if latest is not None and behind(flit.ack, latest[0]):
            errors.append(f"{name} cycle {flit.cycle}: {flit.describe()} with header ack {flit.ack}, behind ack "
                          f"{latest[0]} already sent in cycle {latest[1]}")
        elif latest is None or flit.ack != latest[0]:
            latest = (flit.ack, flit.cycle)
    return errors, moving, moved


async def wait_state(env, names, state, limit):
    pending = set(names)
    for _ in range(limit // 16):
        for name in sorted(pending):
            value = await env.reg_read(name, D.REG_LINK_STATUS, check=False)
            if value & 7 == state:
                pending.discard(name)
        if not pending:
            return
        await env.cycles(16)
    raise BenchError(f"LINK_STATUS of {sorted(pending)} did not reach {D.LST_NAMES[state]}")


@ctrl_test()
async def resume_ack_current(dut):
    """Both instances carry reads and mostly writes to each other and to
    the peers, with pcs_tx_ready high in about half the cycles and
    PARAM_INTERVAL at 40. Eight times, both links are cut and relock. In the
    rounds of mode "up", the resume completes and for 300 to 500 cycles
    after both instances are UP again every CTRL flit marked UP from the
    switch ports toward them is corrupted, so only a DATA flit ends a
    resume in progress. In the rounds of mode
    "retrain", every RESUME flit of the ports marked UP or with echo 1 is
    lost for 300 to 500 cycles, so the instances stay in RETRAIN and send
    RESUME flits while the ports replay and send new DATA, which they
    accept, among them 24 writes of 256 bytes from the peers to each. The
    quantum-1 ack of every RESUME flit at pcs_tx must equal the header ack
    of that flit, and no ack may lie behind an ack already sent in the
    session. No ack may lie ahead of the DATA flits that reached pcs_rx in
    order, and no RESUME flit may carry an ack behind the DATA flits
    accepted before it could enter the output queue. The ack must move
    between RESUME flits marked RETRAIN at least three times on each
    instance. Every request completes as the reference model
    predicts."""
    env = Env(dut, peer_latency=40, max_cycles=120000)
    rng = random.Random(env.rng.random())
    logs = {name: PcsTxLog(env, name) for name in ("a", "b")}
    rx_logs = {name: PcsRxLog(env, name) for name in ("a", "b")}
    faults = {name: ResumeFaults(env.channels(name)[0], random.Random(rng.random())) for name in ("a", "b")}
    await env.start()
    await env.bring_up(timing={D.REG_QUARANTINE: 400, D.REG_RETRAIN_TMO: 20000})
    for name in ("a", "b"):
        await env.reg_write(name, D.REG_PARAM_INTERVAL, RESUME_INTERVAL)
        env.sides[name].tx_ready_chance = 0.5
    traffic = Traffic(env, rng)
    inbound = InboundWrites(env, rng)
    runner = cocotb.start_soon(traffic.run())

    for mode in ROUNDS:
        await env.cycles(rng.randint(300, 700))
        length = rng.randint(60, 200)
        hold = rng.randint(300, 500)
        for fault in faults.values():
            fault.mode = mode
        for name in ("a", "b"):
            env.wires[name].pcs.cut(env.cycle, length)
            if mode == "retrain":
                inbound.queue(name, INBOUND_WRITES)
        await env.cycles(length)
        if mode == "up":
            await wait_state(env, ("a", "b"), D.LST_UP, 8000)
            await env.cycles(hold)
        else:
            await env.cycles(hold)
            for name in ("a", "b"):
                state = (await env.reg_read(name, D.REG_LINK_STATUS, check=False)) & 7
                if state != D.LST_RETRAIN:
                    raise BenchError(f"{name} in {D.LST_NAMES.get(state, state)} with the port's RESUME flits "
                                     "marked UP or with echo 1 lost, expected RETRAIN")
        for fault in faults.values():
            fault.mode = None
        await wait_state(env, ("a", "b"), D.LST_UP, 8000)
        report(dut, f"round {mode}: cut {length} cycles, faults for {hold} cycles, "
                    f"{sum(fault.count for fault in faults.values())} port flits hit so far")

    traffic.running = False
    await runner
    for name in ("a", "b"):
        env.sides[name].tx_ready_chance = 1.0
    await env.wait_done(traffic.all(), limit=40000)
    await inbound.check()
    for name, end in env.ends.items():
        if end.detach_count:
            env.errors.append(f"switch port {name} declared a loss")

    for name in ("a", "b"):
        errors, moving, moved = resume_ack_errors(name, logs[name].flits, rx_logs[name].flits,
                                                  env.sides[name].rx_log)
        resumes = logs[name].of_type(TYPE_RESUME)
        up = sum(1 for f in resumes if f.state == STATE_UP)
        report(dut, f"{name}: {len(resumes)} RESUME flits ({up} marked UP), {moving} within {ARRIVAL_WINDOW} "
                    f"cycles of a DATA flit at pcs_rx, ack moved since the previous RESUME in "
                    f"{moved[STATE_RETRAIN]} marked RETRAIN and {moved[STATE_UP]} marked UP, {len(errors)} ack "
                    f"errors, {len(traffic.txns[name])} requests")
        env.errors.extend(errors[:6])
        if moving < MOVING_MINIMUM:
            env.errors.append(f"{name}: stimulus too weak, only {moving} RESUME flits within {ARRIVAL_WINDOW} "
                              f"cycles of a DATA flit at pcs_rx, {MOVING_MINIMUM} needed")
        # A CRC-good DATA flit ends a resume in progress, so only RESUME
        # flits marked RETRAIN can see the ack move
        if moved[STATE_RETRAIN] < MOVED_MINIMUM:
            env.errors.append(f"{name}: stimulus too weak, the ack moved between RESUME flits marked RETRAIN "
                              f"only {moved[STATE_RETRAIN]} times, {MOVED_MINIMUM} needed")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 3 Read tags kept for data-returning atomics
# ----------------------------------------------------------------------------
SECOND_WAVE = 300
QUARANTINE_RANGE = (2000, 2200)
RESERVE_ATOMICS = 4
TIMEOUT_TICK = 100
QUARANTINE_SETTLE = 2000
QUARANTINE_WINDOW = 300
ATOMIC_WAIT = 2000
ATOP_LOAD_ADD = 0x20


def load_adds(env, window, offset, first_id, label):
    return [env.atomic("a", remote_of(window, offset + 0x40 * k), 3, ATOP_LOAD_ADD, bytes([k + 1] * 8),
                       axi_id=first_id + k, label=f"{label} {k}") for k in range(RESERVE_ATOMICS)]


async def tag_reserve(dut, every_tag):
    env = Env(dut, peer_latency=30, max_cycles=80000)
    rng = random.Random(env.rng.random())
    quarantine = rng.randint(*QUARANTINE_RANGE)
    await env.start()
    await env.bring_up(names=("a",), timing={D.REG_TMO_TICK: 0, D.REG_QUARANTINE: quarantine})
    observer = Observer(env)
    holder = env.peers[PEER_NODES[0]]
    make_holding(holder)
    holder.holding = True

    def plain_reads(since):
        return [(cycle, msg) for cycle, msg in observer.requests
                if cycle >= since and msg.opcode == D.OPC_RD and msg.dst == holder.node_id]

    def atomics_at(node, since):
        return [(cycle, msg) for cycle, msg in observer.requests
                if cycle >= since and msg.opcode == D.OPC_ATM and msg.dst == node]

    # First wave, quarantined by timeout
    first_start = env.cycle
    first = [observer.read(remote_of(1, 0x100 * k), 0, 6, axi_id=k % 8, label=f"first {k}")
             for k in range(PLAIN_READ_TAGS)]
    held_atomics = []
    for _ in range(8000):
        # Atomics take the last four read tags only once plain reads hold
        # 252, because plain reads leave four free whatever atomics hold
        if every_tag and not held_atomics and len(plain_reads(first_start)) >= PLAIN_READ_TAGS:
            held_atomics = load_adds(env, 1, 0x30000, 0x40, "held atomic")
            for txn in held_atomics:
                txn.uncertain = True
        if (len(plain_reads(first_start)) >= PLAIN_READ_TAGS
                and len(atomics_at(holder.node_id, first_start)) >= RESERVE_ATOMICS * every_tag):
            break
        await env.cycles(1)
    else:
        raise BenchError(f"only {len(plain_reads(first_start))} of {PLAIN_READ_TAGS} first-wave reads and "
                         f"{len(atomics_at(holder.node_id, first_start))} of {RESERVE_ATOMICS * every_tag} atomics "
                         "reached the peer")
    # No tag times out before TMO_TICK leaves 0, so none leaves quarantine
    # before enabled + QUARANTINE
    enabled = env.cycle
    await env.reg_write("a", D.REG_TMO_TICK, TIMEOUT_TICK)
    await env.wait_done(first + held_atomics, limit=10000)
    await env.reg_write("a", D.REG_TMO_TICK, 0)
    for txn in first:
        if txn.r_resp != [SLVERR]:
            env.errors.append(f"{txn.label}: RRESP {txn.r_resp} after its timeout, expected SLVERR")
    for txn in held_atomics:
        if txn.r_resp != [SLVERR] or txn.b_resp != SLVERR:
            env.errors.append(f"{txn.label}: RRESP {txn.r_resp} BRESP {txn.b_resp} after its timeout, "
                              "expected SLVERR on both")
    first_timeout = min(txn.r_cycles[-1] for txn in first)
    last_timeout = max(txn.r_cycles[-1] for txn in first)
    for txn in held_atomics:
        last_timeout = max(last_timeout, txn.done_cycle)
    _, all_free = quarantine_window(last_timeout, quarantine, last_timeout)
    first_return = enabled + quarantine

    # Second wave against returning tags
    # Every plain read waits at the reserve until a quarantined tag returns
    second_start = env.cycle
    if first_return - second_start < QUARANTINE_WINDOW:
        raise BenchError(f"second wave issued in cycle {second_start}, less than {QUARANTINE_WINDOW} cycles "
                         f"before a timed-out tag can leave quarantine ({first_return})")
    second = [observer.read(remote_of(1, 0x40000 + 0x100 * k), 0, 6, axi_id=k % 8, label=f"second {k}")
              for k in range(SECOND_WAVE)]
    early = []
    if not every_tag:
        early = load_adds(env, 2, 0xC00, 0x48, "quarantine atomic")
    await env.cycles(max(0, first_return - env.cycle))
    overtaken = [cycle for cycle, _ in plain_reads(second_start) if cycle < first_return]
    if overtaken:
        env.errors.append(f"{len(overtaken)} second-wave reads reached the peer from cycle {overtaken[0]} on, "
                          f"with {PLAIN_READ_TAGS} read tags quarantined until {first_return} at the earliest")
    if early:
        sent = atomics_at(PEER_NODES[1], second_start)
        if len(sent) != RESERVE_ATOMICS:
            env.errors.append(f"{len(sent)} of {RESERVE_ATOMICS} AtomicLoads reached their peer before cycle "
                              f"{first_return}, with {PLAIN_READ_TAGS} read tags quarantined and plain reads "
                              "waiting")
    report(dut, f"QUARANTINE {quarantine}, timeouts in cycles {first_timeout} to {last_timeout} (TMO_TICK set "
                f"in {enabled}), second wave in {second_start}, {len(overtaken)} second-wave reads and "
                f"{len(atomics_at(PEER_NODES[1], second_start))} AtomicLoads at the peers before {first_return}")

    await env.cycles(max(0, last_timeout + 2 * quarantine + QUARANTINE_SETTLE - env.cycle))
    held = plain_reads(second_start)
    tags = [msg.tag for _, msg in held]
    report(dut, f"every tag free by {all_free}, {len(held)} second-wave reads held at the peer on "
                f"{len(set(tags))} tags by cycle {env.cycle}")
    if len(held) > PLAIN_READ_TAGS:
        env.errors.append(f"{len(held)} plain read requests hold read tags at the peer at once (request "
                          f"{PLAIN_READ_TAGS + 1} sent in cycle {held[PLAIN_READ_TAGS][0]}), at most "
                          f"{PLAIN_READ_TAGS} may")
    elif len(held) < PLAIN_READ_TAGS:
        env.errors.append(f"{len(held)} plain read requests hold read tags at the peer in cycle {env.cycle}, "
                          f"expected {PLAIN_READ_TAGS} with every quarantined tag free by {all_free + REQUEST_PATH}")
    if len(set(tags)) != len(tags):
        env.errors.append(f"{len(tags) - len(set(tags))} held plain reads share a read tag")

    # Reserve for data-returning atomics
    axi = env.sides["a"].axi
    axi.rready_chance = 0.0
    await env.cycles(4)
    atomics = load_adds(env, 2, 0x800, 0x40, "atomic")
    for _ in range(ATOMIC_WAIT):
        if all(txn.b_seen for txn in atomics):
            break
        await env.cycles(1)
    answered = sum(1 for txn in atomics if txn.b_seen)
    report(dut, f"{answered} of {RESERVE_ATOMICS} AtomicLoads returned B with RREADY low")
    if answered != RESERVE_ATOMICS:
        env.errors.append(f"{answered} of {RESERVE_ATOMICS} AtomicLoads returned B within {ATOMIC_WAIT} cycles "
                          f"of RREADY low, with {len(plain_reads(second_start))} plain reads held")
    axi.rready_chance = 1.0
    await env.wait_done(early + atomics, limit=4000)

    # Release, the first wave's responses arrive stale
    if len(plain_reads(second_start)) != len(held):
        env.errors.append(f"{len(plain_reads(second_start)) - len(held)} more second-wave reads reached the "
                          f"peer while the AtomicLoads ran, {len(held)} held before")
    holder.holding = False
    release(holder)
    await env.wait_done(second, limit=20000)
    for txn in second:
        if txn.r_resp != [OKAY]:
            env.errors.append(f"{txn.label}: RRESP {txn.r_resp}, expected OKAY")
    await env.quiesce()
    await env.finish()


@ctrl_test()
async def read_tag_reserve(dut):
    """With QUARANTINE drawn from 2,000 to 2,200 and TMO_TICK 0, a sends
    252 single-beat 64-byte plain reads to a peer that withholds every
    response. TMO_TICK is set to 100 until all 252 complete with SLVERR,
    then back to 0, and 300 more plain reads go to the same peer at least
    300 cycles before the first timed-out tag can leave quarantine. None of
    them may reach the peer before then, because the four free read tags
    are kept for data-returning atomics, and four AtomicLoads to the other
    peer issued with them must reach it before then. Once the quarantined
    tags have returned (2 x QUARANTINE + 2,000 cycles after the last
    timeout), exactly 252 second-wave reads must hold read tags at the
    peer, on distinct tags. With RREADY then held low, four AtomicLoads to
    the other peer must each return their B, and no further plain read
    may leave. After the release every read completes, OKAY for the
    second wave."""
    await tag_reserve(dut, every_tag=False)


@ctrl_test()
async def read_tag_reserve_all(dut):
    """As read_tag_reserve, but four AtomicLoads to the withholding peer
    follow the first wave once its 252 reads have reached the peer, and
    time out with it, so every read tag is quarantined. No second-wave read may reach the peer before the first
    tag can leave quarantine, exactly 252 must hold read tags once every
    tag has returned, and the four AtomicLoads with RREADY low must still
    return their B."""
    await tag_reserve(dut, every_tag=True)
