# ============================================================================
# rply_write_tests.py : replay reads next to new DATA writes in tx_rply
# ============================================================================

import hashlib

from cocotb.triggers import FallingEdge, Timer

from link_bench import (
    CTRL_PARAM,
    LST_RETRAIN,
    LST_UP,
    LST_WAIT_PCS,
    SEQ_MOD,
    ctrl_body,
    watchdog,
)
from rply_review_tests import FifoBench, go_back_n_shape, inject, loss_now, schedule_nak

# Falling edges from a NAK driven on the ack port to the first replayed flit
# at pcs_tx: ack register, apply, select, then three edges to pcs_tx. A replay
# that meets a replay memory write may add one bubble.
NAK_TO_PCS = 6
BUBBLE = 1
# Falling edges from the handshake of a body to its flit at pcs_tx
SELECT_TO_PCS = 4
QUIET = 2048


# ----------------------------------------------------------------------------
# Bench and round helpers
# ----------------------------------------------------------------------------
class WriteBench(FifoBench):
    """FifoBench with bodies released on exact cycles."""

    def seq(self, end, index):
        return (index - end.session_base) % SEQ_MOD

    def release(self, p, cycle):
        self.at(cycle, lambda: self.data_enable.__setitem__(p, True))

    def hold(self, p):
        self.data_enable[p] = False


def present_cycles(after):
    return [c for c, _ in after]


async def settle(tb, end, cycles=12):
    """Wait until the replay has ended and every selected flit has left."""
    await tb.wait_for(lambda: end.get("dbg_rply_active") == 0 and end.get("dbg_retrain_req") == 0,
                      2000, "replay end")
    await tb.wait_for(lambda: not end.offer and end.cur is None, 2000, "bodies taken")
    await tb.wait_for(lambda: end.peer.delivered == len(end.sent), 2000, "bodies delivered")
    await tb.cycles(cycles)


async def ack_all(tb, end):
    """Acknowledge every flit sent, so the next round starts with an empty
    window."""
    if len(end.sent) > end.session_base:
        await inject(tb, end, tb.seq(end, len(end.sent) - 1), 0)
    await tb.wait_for(lambda: end.get("dbg_ack_seq") == end.get("dbg_next_seq"), 200,
                      "window empty")
    await tb.cycles(4)


def check_round(tb, end, mark, first_new, restart, nak_cycle, rounds=1, timing=True):
    """Check the DATA flits after mark against the go-back-N rule.

    first_new is the index of the first body offered in the round, restart
    the index of the oldest flit the NAK asks for. Bodies and credits are
    compared with the offered ones by the link-rule model as they leave.
    Returns the cycles from the NAK to the first replayed flit."""
    p = end.p
    after = tb.data_flits(end, mark)
    seqs = [f.seq for _, f in after]
    top = len(end.sent) - 1
    new_seqs = [tb.seq(end, i) for i in range(first_new, top + 1)]
    r_seq = tb.seq(end, restart)
    first = seqs[0] if seqs else None
    if first not in (r_seq, tb.seq(end, first_new)):
        tb.fail(f"{p}: round starts with seq {first}: {seqs}")
    shape = go_back_n_shape(seqs, first, r_seq)
    if shape is not None:
        tb.fail(f"{p}: {shape}: {seqs}")
    if seqs[-1] != tb.seq(end, top):
        tb.fail(f"{p}: round ends with seq {seqs[-1]}, newest is {tb.seq(end, top)}: {seqs}")
    expect = rounds + (1 if restart >= first_new else 0)
    if seqs.count(r_seq) != expect:
        tb.fail(f"{p}: seq {r_seq} sent {seqs.count(r_seq)} times, expected {expect}: {seqs}")
    for index in range(restart, top + 1):
        if tb.seq(end, index) not in seqs:
            tb.fail(f"{p}: seq {tb.seq(end, index)} never sent: {seqs}")
    # The first replayed flit
    places = [i for i, s in enumerate(seqs) if s == r_seq]
    replay_at = places[1] if restart >= first_new else places[0]
    if not timing:
        return None
    cycles = present_cycles(after)
    latency = cycles[replay_at] - nak_cycle
    if latency > NAK_TO_PCS + BUBBLE:
        tb.fail(f"{p}: first replayed flit {latency} cycles after the NAK, at most "
                f"{NAK_TO_PCS + BUBBLE} allowed: {seqs}")
    # No new DATA is selected once the replay is decided
    shakes = tb.handshakes[p]
    for seq in seqs[:replay_at]:
        if seq in new_seqs:
            index = first_new + new_seqs.index(seq)
            if shakes[index] > nak_cycle + 1:
                tb.fail(f"{p}: new seq {seq} taken at {shakes[index]}, after the NAK at "
                        f"{nak_cycle} was applied: {seqs}")
    # A replay run leaves without gaps while pcs_tx_ready is high
    run_end = replay_at + (top - restart)
    run = cycles[replay_at:run_end + 1]
    if run != list(range(run[0], run[0] + len(run))):
        tb.fail(f"{p}: replay run with gaps at cycles {run}: {seqs}")
    return latency


async def write_nak_round(tb, pre, burst, nak_rel, back, low=None, stats=None, timing=True):
    """pre flits are sent and left unacknowledged. burst new bodies are then
    released back to back from cycle t. A NAK asking for replay from the
    flit `back` places before the last new one is driven at t + burst - 1 +
    nak_rel. low is (offset from the NAK, length) of a pcs_tx_ready low."""
    a = tb.a
    if pre:
        a.queue_bodies(pre)
        await settle(tb, a, cycles=4)
    tb.hold("a")
    first_new = len(a.sent)
    last_new = first_new + burst - 1
    restart = last_new - back + 1
    a.queue_bodies(burst)
    mark = tb.cycle
    t = tb.cycle + 4
    tb.release("a", t)
    nak_cycle = t + burst - 1 + nak_rel
    schedule_nak(tb, a, nak_cycle, tb.seq(a, restart - 1))
    if low is not None:
        tb.ready_low("a", nak_cycle + low[0], low[1])
    replays = a.replays
    await tb.wait_for(lambda: tb.cycle > nak_cycle + 2, 100, "NAK applied")
    await settle(tb, a)
    # The NAK is applied with flits outstanding whenever the flit it asks
    # for was selected before the NAK reached the ack register
    shakes = tb.handshakes["a"]
    must_replay = restart < first_new or shakes[restart] <= nak_cycle
    started = a.replays - replays
    if started > 1 or (must_replay and started != 1):
        tb.fail(f"{started} replays for one NAK, flits outstanding: {must_replay}")
    if started:
        latency = check_round(tb, a, mark, first_new, restart, nak_cycle,
                              timing=timing and low is None)
        if stats is not None:
            stats.append((shakes[last_new] - nak_cycle, back, latency))
    await ack_all(tb, a)
    return started


async def advance_to(tb, end, base):
    """Move the next sequence number to base with acknowledged streams."""
    gap = (base - tb.seq(end, len(end.sent))) % SEQ_MOD
    while gap:
        step = min(gap, 200)
        end.queue_bodies(step)
        await settle(tb, end, cycles=4)
        await ack_all(tb, end)
        gap -= step


def log_stats(dut, stats):
    bubbles = [s for s in stats if s[2] == NAK_TO_PCS + BUBBLE]
    dut._log.info(f"{len(stats)} replays, {len(bubbles)} with one bubble: "
                  f"{sorted(set(bubbles))}")
    dut._log.info(f"(handshake minus NAK, back, latency): {sorted(set(stats))}")


def log_digest(tb):
    """Log the order of the DATA flits each end sent, for comparing two runs."""
    for end in (tb.a, tb.b):
        data = [f.seq for _, f in end.wire if f.is_data]
        digest = hashlib.sha1(repr(data).encode()).hexdigest()[:16]
        tb.dut._log.info(f"{end.p}: {len(data)} DATA flits, digest {digest}")


# ----------------------------------------------------------------------------
# NAK of the newest flit
# ----------------------------------------------------------------------------
@watchdog(200000)
async def nak_newest_write(dut):
    """A NAK asks for replay from a new flit, or from one or two flits
    before it, in every cycle from three cycles before the new body is taken
    to five cycles after. Every replayed flit carries its own body and
    credit, the round follows go-back-N, no new DATA slips in once the NAK
    is applied, and the first replayed flit is at pcs_tx at most one cycle
    later than the pipeline allows."""
    tb = WriteBench(dut, "naknewest")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    stats = []
    for back in (1, 2, 3):
        for nak_rel in range(-3, 6):
            await write_nak_round(tb, pre=3, burst=1, nak_rel=nak_rel, back=back, stats=stats)
    log_digest(tb)
    log_stats(dut, stats)
    # Read of the flit written in the cycle before, two cycles before, and a
    # replay read in the write cycle of a new flit
    cases = {(rel, back) for rel, back, _ in stats}
    for needed in ((0, 1), (-1, 1), (1, 2), (0, 2)):
        assert needed in cases, f"case {needed} (handshake minus NAK, back) not reached: {cases}"
    assert tb.b.delivered == len(a.sent)


@watchdog(200000)
async def nak_back_to_back_first(dut):
    """Two to four new flits are taken back to back and a NAK asks for the
    first of them, or for the flit before them, in every cycle around the
    last write."""
    tb = WriteBench(dut, "nakburst")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    stats = []
    for burst in (2, 3, 4):
        for nak_rel in range(-2, 5):
            await write_nak_round(tb, pre=1, burst=burst, nak_rel=nak_rel, back=burst,
                                  stats=stats)
            await write_nak_round(tb, pre=2, burst=burst, nak_rel=nak_rel, back=burst + 1,
                                  stats=stats)
    log_digest(tb)
    log_stats(dut, stats)
    assert len(stats) >= 40
    assert tb.b.delivered == len(a.sent)


@watchdog(400000)
async def nak_streaming_write(dut):
    """Bodies are offered in every cycle at the full rate and a NAK asks for
    replay from the flit taken in the NAK cycle or in one of the three
    cycles before, across the wrap of the replay memory index and of the
    sequence numbers."""
    tb = WriteBench(dut, "nakstream")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    stats = []
    for base in (0, 250, 1016):
        await advance_to(tb, a, base)
        # The NAK asks for the flit taken `written` cycles before it
        for nak_rel in (-6, -5, -4):
            for written in (0, 1, 2, 3):
                await write_nak_round(tb, pre=0, burst=12, nak_rel=nak_rel,
                                      back=1 - nak_rel + written, stats=stats)
    log_digest(tb)
    log_stats(dut, stats)
    assert tb.b.delivered == len(a.sent)
    assert len(stats) >= 30


@watchdog(200000)
async def nak_repeat_newest(dut):
    """Four NAKs for the newest flit arrive every second, fourth or sixth
    cycle from its write on. The DATA flits stay in go-back-N order, the
    newest flit is resent, and every resent flit carries its own body."""
    tb = WriteBench(dut, "nakrepeat")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    for spacing in (1, 2, 3):
        for first_rel in (0, 1, 2):
            a.queue_bodies(2)
            await settle(tb, a, cycles=4)
            tb.hold("a")
            newest = len(a.sent)
            a.queue_bodies(1)
            mark = tb.cycle
            t = tb.cycle + 4
            tb.release("a", t)
            for k in range(4):
                schedule_nak(tb, a, t + first_rel + 2 * k * spacing, tb.seq(a, newest - 1))
            await tb.wait_for(lambda: tb.cycle > t + first_rel + 8 * spacing + 2, 200, "NAKs")
            await settle(tb, a)
            seqs = [f.seq for _, f in tb.data_flits(a, mark)]
            shape = go_back_n_shape(seqs, tb.seq(a, newest), tb.seq(a, newest))
            assert shape is None, f"spacing {spacing}: {shape}: {seqs}"
            assert seqs.count(tb.seq(a, newest)) >= 2, f"spacing {spacing}: {seqs}"
            await ack_all(tb, a)
    assert tb.b.delivered == len(a.sent)


@watchdog(200000)
async def ack_passes_at_start(dut):
    """A NAK starts a replay in the cycle after a write, so the replay waits
    for the write, and a plain ack that passes the replay read pointer is
    driven one to three cycles later. No flit up to that ack is selected
    after the ack is applied, and every later flit is resent."""
    tb = WriteBench(dut, "ackpass")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    rounds = 0
    for later in (1, 2, 3):
        for passed in (1, 2, 3, 4):
            a.queue_bodies(4)
            await settle(tb, a, cycles=4)
            tb.hold("a")
            first_new = len(a.sent)
            a.queue_bodies(2)
            restart = first_new - 3
            mark = tb.cycle
            t = tb.cycle + 4
            tb.release("a", t)
            nak_cycle = t
            schedule_nak(tb, a, nak_cycle, tb.seq(a, restart - 1))
            acked = restart - 1 + passed
            ack_cycle = nak_cycle + later

            def ack_on(acked=acked):
                a.set("ovr_ack_valid", 1)
                a.set("ovr_ack_seq", tb.seq(a, acked))
                a.set("ovr_nak", 0)

            tb.at(ack_cycle, ack_on)
            tb.at(ack_cycle + 1, lambda: a.set("ovr_ack_valid", 0))
            await tb.wait_for(lambda: tb.cycle > ack_cycle + 3, 100, "ack applied")
            await settle(tb, a)
            top = len(a.sent) - 1
            after = tb.data_flits(a, mark)
            # The ack is applied in the cycle after it is driven. Flits
            # selected from the edge after that carry a sequence number
            # past the ack, and a flit is at pcs_tx four edges after its
            # select with ready high.
            late = [f.seq for c, f in after
                    if c >= ack_cycle + 2 + SELECT_TO_PCS
                    and (f.seq - tb.seq(a, restart)) % SEQ_MOD <= passed - 1]
            if late:
                tb.fail(f"ack {passed} places in, {later} cycles after the NAK: acknowledged "
                        f"flits {late} selected after the ack: {[f.seq for _, f in after]}")
            # New flits were sent once before the replay
            seqs = [f.seq for _, f in after]
            for index in range(acked + 1, top + 1):
                least = 2 if index >= first_new else 1
                if seqs.count(tb.seq(a, index)) < least:
                    tb.fail(f"flit {tb.seq(a, index)} not resent: {seqs}")
            rounds += 1
            await ack_all(tb, a)
    assert rounds == 12
    assert tb.b.delivered == len(a.sent)


@watchdog(300000)
async def timer_streaming_write(dut):
    """Eight bodies are offered one in every second or third cycle and no
    ack comes back, so the replay timer expires while new flits are
    written. Every round restarts at the oldest unacknowledged flit and
    resends each flit with its own body."""
    tb = WriteBench(dut, "timerstream")
    await tb.start(replay_tmo=20000, retrain_limit=0)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    starts = 0
    near = 0
    for tmo in range(12, 21, 2):
        for spacing, phase in [(2, 0), (2, 1), (3, 0), (3, 1), (3, 2)]:
            a.set("cfg_replay_tmo", tmo)
            await ack_all(tb, a)
            await tb.cycles(phase)
            tb.hold("a")
            oldest = len(a.sent)
            mark = tb.cycle
            replays = a.replays
            a.queue_bodies(8)

            # Each body is offered spacing cycles after the one before is taken
            def hook(index, cycle, spacing=spacing):
                tb.hold("a")
                tb.release("a", cycle + spacing)

            tb.on_handshake["a"] = hook
            tb.release("a", tb.cycle + 2)
            await tb.wait_for(lambda: not a.offer and a.cur is None, 2000, "bodies taken")
            tb.on_handshake["a"] = None
            await tb.wait_for(lambda: tb.b.delivered == len(a.sent), 2000, "bodies delivered")
            a.set("cfg_replay_tmo", 20000)
            tb.data_enable["a"] = True
            await tb.cycles(4)
            await settle(tb, a)
            seqs = [f.seq for _, f in tb.data_flits(a, mark)]
            shape = go_back_n_shape(seqs, tb.seq(a, oldest), tb.seq(a, oldest))
            assert shape is None, f"timeout {tmo} spacing {spacing}: {shape}: {seqs}"
            assert seqs[-1] == tb.seq(a, len(a.sent) - 1), f"timeout {tmo}: {seqs}"
            starts += a.replays - replays
            shakes = tb.handshakes["a"][oldest:]
            near += len([c for c in tb.replay_cycles["a"]
                         if c > mark and any(abs(c - h) <= 1 for h in shakes)])
    await ack_all(tb, a)
    tb.dut._log.info(f"{starts} timer replays, {near} next to a write")
    assert starts >= 25, f"only {starts} timer replays"
    assert near >= 3, f"only {near} timer replays next to a write"
    assert tb.b.delivered == len(a.sent)


@watchdog(300000)
async def ctrl_after_write(dut):
    """CTRL bodies from the link state machine take the select slot in the
    cycle after a new DATA write and in the cycle after that, at sequence
    numbers whose replay memory entry is 254 to 1. A replay of every
    outstanding flit then returns the DATA bodies, never a CTRL body, and
    every CTRL body leaves exactly once."""
    tb = WriteBench(dut, "ctrlwrite")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    bodies = []
    tag = 0
    for base in (254, 510, 1022):
        await advance_to(tb, a, base)
        for gap in (1, 2, 3):
            tb.hold("a")
            oldest = len(a.sent)
            a.queue_bodies(4)
            mark = tb.cycle
            t = tb.cycle + 4
            tb.release("a", t)
            for k in range(2):
                tag += 1
                body = ctrl_body(CTRL_PARAM, LST_UP, 5, 9, q1=0x5000 + tag)
                bodies.append(body)
                tb.ctrl_plan["a"].append((t + gap + k, body))
            await tb.wait_for(lambda: not a.offer and a.cur is None and not tb.ctrl_plan["a"]
                              and tb.ctrl_cur["a"] is None, 200, "bodies taken")
            await settle(tb, a, cycles=6)
            nak_cycle = tb.cycle + 1
            schedule_nak(tb, a, nak_cycle, tb.seq(a, oldest - 1))
            await tb.cycles(4)
            await settle(tb, a)
            seqs = [f.seq for _, f in tb.data_flits(a, mark)]
            expect = [tb.seq(a, i) for i in range(oldest, oldest + 4)]
            assert seqs == expect + expect, f"base {base} gap {gap}: {seqs}"
            await ack_all(tb, a)
    sent = [f.body for _, f in a.wire if not f.is_data and f.ctype == CTRL_PARAM]
    assert sent == bodies, "CTRL bodies lost, repeated or reordered"
    assert tb.b.delivered == len(a.sent)


@watchdog(600000)
async def nak_random_stream(dut):
    """Bodies stream at 90% with pcs_tx_ready high 85% of the cycles, while
    NAKs, mostly for one of the last few flits, and plain acks arrive at
    random cycles. Every DATA flit at pcs_tx carries the body of its
    sequence number, and every body is delivered once and in order."""
    tb = WriteBench(dut, "nakrandom")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    tb.base_ready["a"] = 0.85
    a.valid_rate = 0.9
    await tb.cycles(20)
    rng = tb.rng
    acked = len(a.sent) - 1
    naks = 0
    a.queue_bodies(3000)
    while a.offer or a.cur is not None:
        await tb.cycles(rng.randrange(1, 12))
        newest = len(a.sent) - 1
        if newest <= acked:
            continue
        if rng.random() < 0.5:
            ack = max(acked, newest - rng.choice((0, 1, 1, 2, 2, 3, 4, 8)))
            await inject(tb, a, tb.seq(a, ack), 1)
            naks += 1
        else:
            ack = rng.randrange(acked, newest + 1)
            await inject(tb, a, tb.seq(a, ack), 0)
        acked = ack
    tb.base_ready["a"] = 1.0
    await settle(tb, a)
    await ack_all(tb, a)
    tb.dut._log.info(f"{naks} NAKs, {a.replays} replays, {len(a.sent)} bodies")
    assert a.replays >= 100, f"only {a.replays} replays"
    assert tb.b.delivered == len(a.sent)
    log_digest(tb)


# ----------------------------------------------------------------------------
# PCS ready low as a replay begins
# ----------------------------------------------------------------------------
@watchdog(300000)
async def ready_low_replay_start(dut):
    """pcs_tx_ready falls for 1 to 6 cycles in every cycle around the start
    of a replay that follows a write. Flits wait stable at pcs_tx, and every
    replayed flit carries its own body."""
    tb = WriteBench(dut, "readyrply")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    rounds = 0
    for length in (1, 2, 3, 6):
        for offset in range(0, 8):
            for back, nak_rel in ((1, 0), (2, -1)):
                rounds += await write_nak_round(tb, pre=3, burst=2, nak_rel=nak_rel,
                                                back=back, low=(offset, length))
    assert rounds >= 60
    assert tb.stalled["a"] > 100, f"only {tb.stalled['a']} cycles with a flit waiting"
    assert tb.b.delivered == len(a.sent)


# ----------------------------------------------------------------------------
# Full window, lock drop
# ----------------------------------------------------------------------------
@watchdog(400000)
async def window_full_write(dut):
    """With 256 flits unacknowledged, an ack frees the oldest entry and the
    next flit is written over it. A NAK asks for that flit, or the one
    before it, in the cycles after the write. The replay must read the new
    body and not the acknowledged one of 256 flits before."""
    tb = WriteBench(dut, "windowfull")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    rounds = 0
    for back in (1, 2, 3):
        for delay in (0, 1, 2):
            oldest = len(a.sent)
            a.queue_bodies(256)
            await settle(tb, a, cycles=4)
            assert len(a.sent) == oldest + 256
            tb.hold("a")
            newest = len(a.sent)
            a.queue_bodies(1)
            mark = tb.cycle
            seen = {}

            def hook(index, cycle, newest=newest, back=back, delay=delay, seen=seen):
                if index == newest:
                    seen["nak"] = cycle + delay
                    schedule_nak(tb, a, cycle + delay, tb.seq(a, newest - back))

            tb.on_handshake["a"] = hook
            tb.release("a", tb.cycle + 2)
            tb.at(tb.cycle + 6, lambda oldest=oldest: a.set("ovr_ack_seq", tb.seq(a, oldest)))
            tb.at(tb.cycle + 6, lambda: a.set("ovr_ack_valid", 1))
            tb.at(tb.cycle + 7, lambda: a.set("ovr_ack_valid", 0))
            await tb.wait_for(lambda: "nak" in seen and tb.cycle > seen["nak"] + 3, 200,
                              "NAK after the write")
            tb.on_handshake["a"] = None
            await settle(tb, a)
            restart = newest - back + 1
            check_round(tb, a, mark, newest, restart, seen["nak"])
            rounds += 1
            await ack_all(tb, a)
    assert rounds == 9
    assert tb.b.delivered == len(a.sent)
    log_digest(tb)


@watchdog(300000)
async def lock_drop_after_write(dut):
    """pcs_locked falls for one to four cycles in the select cycle of a new
    flit or in one of the two cycles after it. Once the lock is back, NAKs
    replay the flit and the one before it with their own bodies."""
    tb = WriteBench(dut, "lockwrite")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    for length in (1, 2, 4):
        for offset in range(0, 3):
            a.queue_bodies(2)
            await settle(tb, a, cycles=4)
            tb.hold("a")
            newest = len(a.sent)
            a.queue_bodies(1)

            def hook(index, cycle, newest=newest, offset=offset, length=length):
                if index == newest:
                    tb.at(cycle + offset, lambda: a.set("pcs_locked", 0))
                    tb.at(cycle + offset + length, lambda: a.set("pcs_locked", 1))

            tb.on_handshake["a"] = hook
            tb.release("a", tb.cycle + 2)
            await tb.wait_for(lambda: len(a.sent) > newest, 100, "new flit taken")
            tb.on_handshake["a"] = None
            await tb.cycles(offset + length + 4)
            await settle(tb, a, cycles=4)
            # The older NAK first, so the second one is not stale
            for back in (2, 1):
                mark = tb.cycle
                schedule_nak(tb, a, tb.cycle + 1, tb.seq(a, newest - back))
                await tb.cycles(4)
                await settle(tb, a)
                seqs = [f.seq for _, f in tb.data_flits(a, mark)]
                expect = [tb.seq(a, i) for i in range(newest - back + 1, newest + 1)]
                assert seqs == expect, f"lock low {length} at {offset}: {seqs}, expected {expect}"
            await ack_all(tb, a)
    assert tb.b.delivered == len(a.sent)


# ----------------------------------------------------------------------------
# Loss, retrain and reset after a write
# ----------------------------------------------------------------------------
async def new_session_replay(tb, count):
    """With the link UP again, send count flits, then replay all of them
    with a NAK for seq 1023 and again from seq 1."""
    a = tb.a
    first = len(a.sent)
    mark = tb.cycle
    a.queue_bodies(count)
    await settle(tb, a, cycles=4)
    seqs = [f.seq for _, f in tb.data_flits(a, mark)]
    assert seqs == list(range(count)), f"new session sent {seqs}"
    for restart in (0, 1):
        mark = tb.cycle
        nak_cycle = tb.cycle + 1
        schedule_nak(tb, a, nak_cycle, (restart - 1) % SEQ_MOD)
        await tb.cycles(4)
        await settle(tb, a)
        seqs = [f.seq for _, f in tb.data_flits(a, mark)]
        assert seqs == list(range(restart, count)), f"replay from {restart} sent {seqs}"
        assert first + count == len(a.sent)
    await ack_all(tb, a)


@watchdog(300000)
async def loss_after_write(dut):
    """A loss falls in the select cycle of a new DATA flit, in the cycle
    after it and in the two cycles after that, with one to four flits of the
    old session. After the link comes back, the new session's flits are
    replayed from the replay memory with their own bodies, also at the
    entries the old session's last write used."""
    tb = WriteBench(dut, "losswrite")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    for stream in (False, True):
        for old in (1, 2, 4):
            for offset in range(0, 4):
                tb.hold("a")
                a.queue_bodies(old + (6 if stream else 0))
                last = len(a.sent) + old - 1

                def hook(index, cycle, last=last, offset=offset):
                    if index == last:
                        tb.at(cycle + offset, lambda: loss_now(tb))

                tb.on_handshake["a"] = hook
                tb.release("a", tb.cycle + 2)
                await tb.wait_for(lambda: a.get("lnk_up") == 0, 200, "loss")
                tb.on_handshake["a"] = None
                await tb.cycles(30)
                tb.set_state(LST_UP, up=1)
                tb.data_enable["a"] = True
                await tb.cycles(4)
                await new_session_replay(tb, old + 3)


@watchdog(300000)
async def retrain_after_write(dut):
    """The NAK that reaches the retrain run is applied in the cycles around
    the write of a new flit. After the resume, the replay from the oldest
    unacknowledged flit resends the new flit with its own body. The link
    also enters RETRAIN from UP in the cycles after a write."""
    tb = WriteBench(dut, "retrainwrite")
    await tb.start(replay_tmo=20000, retrain_limit=2)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)

    async def resume():
        tb.set_state(LST_RETRAIN)
        await tb.cycles(12)
        a.set("tb_lnk_resume", 1)
        tb.set_state(LST_UP)
        await FallingEdge(dut.clk)
        a.set("tb_lnk_resume", 0)

    requested = 0
    for nak_rel in range(-2, 4):
        a.queue_bodies(3)
        await settle(tb, a, cycles=4)
        oldest = len(a.sent) - 3
        # First NAK: a replay, the run is now one
        await inject(tb, a, tb.seq(a, oldest - 1), 1)
        await settle(tb, a)
        tb.hold("a")
        newest = len(a.sent)
        a.queue_bodies(1)
        t = tb.cycle + 4
        tb.release("a", t)
        retrains = a.retrains
        schedule_nak(tb, a, t + nak_rel, tb.seq(a, oldest - 1))
        await tb.wait_for(lambda: a.retrains > retrains, 100, "retrain request")
        requested += 1
        await tb.cycles(10)
        mark = tb.cycle
        await resume()
        await settle(tb, a)
        seqs = [f.seq for _, f in tb.data_flits(a, mark)]
        expect = [tb.seq(a, i) for i in range(oldest, newest + 1)]
        if seqs != expect:
            tb.fail(f"NAK at {nak_rel}: after the resume {seqs}, expected to end with {expect}")
        await ack_all(tb, a)
    # RETRAIN entered from UP in the cycles after a write, resumed after
    # one, two or eight cycles
    for hold, offset in [(h, o) for h in (1, 2, 8) for o in range(0, 4)]:
        a.queue_bodies(2)
        await settle(tb, a, cycles=4)
        tb.hold("a")
        oldest = len(a.sent) - 2
        newest = len(a.sent)
        a.queue_bodies(1)
        t = tb.cycle + 4
        tb.release("a", t)
        tb.at(t + offset, lambda: tb.set_state(LST_RETRAIN))
        await tb.wait_for(lambda: tb.cycle >= t + offset + hold, 100, "RETRAIN")
        mark = tb.cycle - hold - 8
        a.set("tb_lnk_resume", 1)
        tb.set_state(LST_UP)
        await FallingEdge(dut.clk)
        a.set("tb_lnk_resume", 0)
        await settle(tb, a)
        # The new flit leaves once, before or after the resume, and the
        # resume replays from the oldest unacknowledged flit
        seqs = [f.seq for _, f in tb.data_flits(a, mark)]
        expect = [tb.seq(a, i) for i in range(oldest, newest + 1)]
        if seqs != expect and seqs != [tb.seq(a, newest)] + expect:
            tb.fail(f"RETRAIN at {offset} for {hold}: {seqs}, expected {expect} after the "
                    f"new flit")
        await ack_all(tb, a)
    assert requested == 6
    assert tb.b.delivered == len(a.sent)


@watchdog(300000)
async def reset_write_in_flight(dut):
    """Both ends are reset in the middle of the select cycle of a new flit
    and of each of the three cycles after it, with a stream behind it. After
    reset the new session's flits are replayed from the replay memory with
    their own bodies, also at the entries of the writes cut by the reset."""
    tb = WriteBench(dut, "resetwrite")
    await tb.start(replay_tmo=20000)
    a, b = tb.a, tb.b
    a.set("ovr_en", 1)
    await tb.cycles(20)
    for stream in (False, True):
        for offset in range(0, 4):
            first = len(a.sent)
            seen = {}

            def hook(index, cycle, first=first):
                if index == first + 2:
                    seen["select"] = cycle

            tb.on_handshake["a"] = hook
            a.queue_bodies(3 + (5 if stream else 0))
            await tb.wait_for(lambda: "select" in seen, 200, "select")
            await tb.cycles(seen["select"] + offset - tb.cycle)
            await Timer(0.5, unit="ns")
            for end in (a, b):
                getattr(dut, f"{end.p}_rst_n").value = 0
                tb.in_reset[end.p] = True
            tb.on_handshake["a"] = None
            await FallingEdge(dut.clk)
            for end in (a, b):
                tb.new_session(end)
            tb.set_state(LST_WAIT_PCS, up=0)
            await tb.cycles(3)
            for end in (a, b):
                getattr(dut, f"{end.p}_rst_n").value = 1
                tb.in_reset[end.p] = False
            await tb.cycles(30)
            for end in (a, b):
                assert end.get("pcs_tx_valid") == 0, f"{end.p}: flit presented with the link down"
            tb.set_state(LST_UP, up=1)
            await tb.cycles(4)
            await new_session_replay(tb, 6)


@watchdog(600000)
async def lnk_resume_after_write(dut):
    """With dsl_lnk at both ends, pcs_locked falls at both ends in the
    select cycle of a new DATA flit or in one of the three cycles after it,
    and every flit on the channel is lost. After the resume handshake the
    replay from the oldest unacknowledged flit resends that flit with its
    own body, every body is delivered once and in order, and no loss is
    declared."""
    tb = WriteBench(dut, "lnklock", with_lnk=True)
    await tb.start()
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: all(e.get("lnk_up") and e.get("lnk_state") == LST_UP
                                  for e in (a, b)), QUIET + 3000, "both ends UP")
    down = {"on": False}
    for ch in tb.ch.values():
        ch.hooks.insert(0, lambda f, i: "drop" if down["on"] else "pass")

    def cut():
        down["on"] = True
        for ch in tb.ch.values():
            ch.queue.clear()
        for end in (a, b):
            end.set("pcs_locked", 0)
        tb.at(tb.cycle + 30, restore)

    def restore():
        down["on"] = False
        for end in (a, b):
            end.set("pcs_locked", 1)

    b.valid_rate = 0.3
    b.queue_bodies(300)
    for offset in range(0, 4):
        first = len(a.sent)
        resumes = a.lnk.get("lnk_resume", 0)
        seen = {}

        def hook(index, cycle, first=first, offset=offset, seen=seen):
            if index == first + 5:
                seen["write"] = index
                tb.at(cycle + offset, cut)

        tb.on_handshake["a"] = hook
        a.queue_bodies(12)
        await tb.wait_for(lambda: a.lnk.get("lnk_resume", 0) > resumes, 3000, "resume")
        tb.on_handshake["a"] = None
        mark = tb.cycle
        await tb.quiet(a, cycles=20)
        index = seen["write"]
        again = [f for _, f in tb.data_flits(a, mark) if f.seq == tb.seq(a, index)]
        assert again, f"offset {offset}: flit {tb.seq(a, index)} not resent after the resume"
    await tb.drain(limit=20000)
    assert b.delivered == len(a.sent) and a.delivered == len(b.sent)
    assert not a.lnk.get("lnk_loss") and not b.lnk.get("lnk_loss")


# ----------------------------------------------------------------------------
# Corrupted flits: NAKs of the newest flit through the receiver
# ----------------------------------------------------------------------------
@watchdog(400000)
async def corrupt_newest_natural(dut):
    """End A sends one flit, which the channel corrupts, and its next flit
    in every cycle around the arrival of the peer's NAK, so the replay
    starts next to a write. In a second pass the replayed flit is corrupted
    again and the NAK is lost, so the timer recovers. Every flit is
    delivered once and in order."""
    tb = WriteBench(dut, "corruptnew")
    await tb.start(replay_tmo=120)
    a, b = tb.a, tb.b
    await tb.cycles(40)
    plan = {}

    def fwd(flit, index):
        if flit.is_data and flit.seq in plan and plan[flit.seq]:
            plan[flit.seq] -= 1
            return "corrupt"
        return "pass"

    lose_nak = {"on": False}

    def back(flit, index):
        if lose_nak["on"] and not flit.is_data and flit.nak:
            lose_nak["on"] = False
            return "drop"
        return "pass"

    tb.ch["a"].hooks.append(fwd)
    tb.ch["b"].hooks.append(back)
    near = 0
    for twice in (False, True):
        for delay in range(14, 40):
            tb.hold("a")
            target = len(a.sent)
            plan[tb.seq(a, target)] = 2 if twice else 1
            lose_nak["on"] = twice
            a.queue_bodies(2)
            replays = a.replays
            t = tb.cycle + 2
            tb.release("a", t)
            tb.at(t + 1, lambda: tb.hold("a"))
            tb.release("a", t + delay)
            await tb.wait_for(lambda: b.delivered == len(a.sent) == target + 2, 3000,
                              "both flits delivered")
            await settle(tb, a, cycles=10)
            assert a.replays > replays, f"delay {delay}: no replay"
            events = [c for c in tb.replay_cycles["a"] if c > t]
            second = tb.handshakes["a"][target + 1]
            if events and abs(events[0] - second) <= 2:
                near += 1
            plan.pop(tb.seq(a, target), None)
    assert near >= 4, f"only {near} replays started next to a write"
    assert b.delivered == len(a.sent)


@watchdog(400000)
async def corrupt_both_streams(dut):
    """Both ends stream at random rates while the newest DATA flit of a
    burst is corrupted in each direction, so NAKs of the newest flit and
    urgent NAK flits meet new DATA writes at both ends."""
    tb = WriteBench(dut, "corruptboth")
    await tb.start(replay_tmo=150, ack_count=4, ack_timer=8)
    a, b = tb.a, tb.b
    for end in (a, b):
        end.valid_rate = 0.6
    tb.base_ready["a"] = 0.9
    tb.base_ready["b"] = 0.9
    hits = {"a": 0, "b": 0}
    seen = {"a": set(), "b": set()}

    def make_hook(p):
        end = tb.a if p == "a" else tb.b

        def hook(flit, index):
            # First pass of a flit only, and mostly the newest one
            if not flit.is_data or flit.seq in seen[p]:
                return "pass"
            seen[p].add(flit.seq)
            newest = flit.seq == tb.seq(end, len(end.sent) - 1)
            if tb.rng.random() < (0.3 if newest else 0.01):
                hits[p] += 1
                return "corrupt"
            return "pass"

        return hook

    tb.ch["a"].hooks.append(make_hook("a"))
    tb.ch["b"].hooks.append(make_hook("b"))
    for _ in range(20):
        a.queue_bodies(40)
        b.queue_bodies(40)
        await tb.quiet(a, cycles=0, limit=20000)
        await tb.quiet(b, cycles=0, limit=20000)
    await tb.drain()
    assert hits["a"] >= 10 and hits["b"] >= 10, f"too few corruptions {hits}"
    assert b.delivered == len(a.sent) and a.delivered == len(b.sent)
    assert a.replays >= 10 and b.replays >= 10
    tb.check_ack_current(a)
    tb.check_ack_current(b)
    log_digest(tb)

