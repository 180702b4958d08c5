# ============================================================================
# ntf_tests.py : cocotb tests of attach and detach notifications
# ============================================================================
"""Notification tests on the agent joined to the register block. Entries are
programmed by management packets, link events are driven on lnk_attach and
lnk_detach, and every MGT_NTF is compared with NtfEntry.notification. Cycle
numbers are those of the bench monitor, in which the attach is the cycle
where lnk_attach is high."""

from cocotb.triggers import FallingEdge, ReadOnly

from mgt_bench import BenchError, MgtBench, watchdog
from mgt_model import (
    ATTACH,
    CWRITE,
    DETACH,
    NTF_UNIT,
    OPC_MGT_NTF_ACK,
    READ,
    RESET,
    TMO_TICK,
    WRITE,
    NtfEntry,
    Request,
    describe,
    ntf,
    ntf_manager,
    ntf_tid,
)

REG_IRQ_STATUS = 0x0300
REG_IRQ_ENABLE = 0x0304
REG_CNT_NTF_SENT = 0x0448
REG_CNT_NTF_RESENT = 0x044C
REG_CNT_NTF_TMO = 0x0450
IRQ_NTF_TMO = 12

# Cycles a notification may wait at the output behind the other slots of its
# unit and behind interleaved responses, with tx_pack always ready
FIRST_SLACK = 12
RESEND_SLACK = 12


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
async def program(bench, entries):
    """Register every entry by CWRITE and write its route and timing."""
    rng = bench.rng
    for entry in entries:
        mgr = entry.registrant
        bench.queue(Request(rng, CWRITE, ntf(entry.index, 0), mgr, mgr=mgr))
        for k, word in enumerate(entry.route_words()):
            bench.queue(Request(rng, WRITE, ntf(entry.index, 1 + k), word, mgr=mgr))
        bench.queue(Request(rng, WRITE, ntf(entry.index, 5), entry.timing(), mgr=mgr))
    await bench.wait_idle()


async def link_event(dut, attach):
    """One cycle of lnk_attach, or of lnk_detach with lnk_loss."""
    await FallingEdge(dut.clk)
    if attach:
        dut.lnk_attach.value = 1
    else:
        dut.lnk_detach.value = 1
        dut.lnk_loss.value = 1
    await FallingEdge(dut.clk)
    dut.lnk_attach.value = 0
    dut.lnk_detach.value = 0
    dut.lnk_loss.value = 0


def acknowledge(bench, message):
    ack = Request(bench.rng, READ, 0, mgr=ntf_manager(message), opcode=OPC_MGT_NTF_ACK)
    ack.tid = ntf_tid(message)
    bench.queue(ack)


async def apb_read(dut, addr):
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = addr
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    while True:
        await ReadOnly()
        if int(dut.apb_pready.value):
            data = int(dut.apb_prdata.value)
            error = int(dut.apb_pslverr.value)
            break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    if error:
        raise BenchError(f"APB read of {addr:#06x} failed")
    return data


async def apb_write(dut, addr, data):
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    while True:
        await ReadOnly()
        if int(dut.apb_pready.value):
            break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0


class NtfLog:
    """Notifications grouped by manager, read from the bench as they come."""

    def __init__(self, bench, entries):
        self.bench = bench
        self.by_manager = {entry.registrant: entry for entry in entries}
        self.seen = {entry.registrant: [] for entry in entries}
        self.read = 0

    def poll(self):
        fresh = []
        while self.read < len(self.bench.notifications):
            edge, message = self.bench.notifications[self.read]
            self.read += 1
            manager = ntf_manager(message)
            if manager not in self.seen:
                raise BenchError(f"notification to an unknown manager: {describe(message)}")
            self.seen[manager].append((edge, message))
            fresh.append((self.by_manager[manager], edge, message))
        return fresh

    def messages(self, entry):
        return [message for _, message in self.seen[entry.registrant]]

    def edges(self, entry):
        return [edge for edge, _ in self.seen[entry.registrant]]


def check_content(entry, messages, expected_kinds, attach_count, detach_count, node_id):
    """Every message is the notification of one of the expected kinds, with
    the counts after that event."""
    for message in messages:
        wanted = []
        for kind in expected_kinds:
            attach = attach_count - 1 if kind == DETACH else attach_count
            wanted.append(entry.notification(kind, attach, detach_count, node_id))
        if message not in wanted:
            raise BenchError(
                f"entry {entry.index}: notification\n  got      {describe(message)}\n"
                + "\n".join(f"  expected {describe(want)}" for want in wanted)
            )


def check_resend_times(entry, edges, attach_edge, first_order):
    """The first send leaves within FIRST_SLACK of the attach, given its place
    in slot order, and resend k within RESEND_SLACK of its unit boundary."""
    problems = []
    first_earliest = attach_edge + 2 + first_order
    if not first_earliest <= edges[0] <= first_earliest + FIRST_SLACK:
        problems.append(f"first send at {edges[0]}, attach at {attach_edge}")
    for k, edge in enumerate(edges[1:], start=1):
        due = attach_edge + 1 + NTF_UNIT * k * entry.interval + entry.index
        if not due + 2 <= edge <= due + 2 + RESEND_SLACK:
            problems.append(f"resend {k} at {edge}, due at {due}")
    if problems:
        raise BenchError(f"entry {entry.index}: " + "; ".join(problems))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@watchdog(200000)
async def notify_four(dut):
    """Four registered managers: one acknowledges at once, one after its
    third resend, one never and times out at the stated cycle, one
    deregisters during resends. Counters and the interrupt agree."""
    bench = MgtBench(dut, "notify_four")
    await bench.start()
    entries = [
        NtfEntry(0, 0xA0000001, interval=1, timeout=8, route=[3, 7]),
        NtfEntry(1, 0xB0000002, interval=1, timeout=8, node=0x155),
        NtfEntry(2, 0xC0000003, interval=1, timeout=5, route=[9]),
        NtfEntry(3, 0xD0000004, interval=1, timeout=8, route=list(range(1, 16))),
    ]
    await program(bench, entries)
    await apb_write(dut, REG_IRQ_ENABLE, 1 << IRQ_NTF_TMO)
    node_id = bench.node_id()
    log = NtfLog(bench, entries)

    await link_event(dut, attach=True)
    attach_edge = bench.attach_edges[-1]
    released = False
    release_edge = None
    for _ in range(NTF_UNIT * 10):
        await FallingEdge(dut.clk)
        for entry, edge, message in log.poll():
            count = len(log.seen[entry.registrant])
            if entry.index == 0 and count == 1:
                acknowledge(bench, message)
            elif entry.index == 1 and count == 4:
                acknowledge(bench, message)
            elif entry.index == 3 and count == 3 and not released:
                bench.queue(Request(bench.rng, RESET, ntf(3, 0), mgr=entry.registrant))
                released = True
        if released and release_edge is None and len(bench.responses) == len(bench.expected):
            release_edge = bench.edge
    await bench.wait_idle()

    for entry in entries:
        check_content(entry, log.messages(entry), [ATTACH], 1, 0, node_id)
        check_resend_times(entry, log.edges(entry), attach_edge, entry.index)
    counts = [len(log.messages(entry)) for entry in entries]
    expected_counts = [1, 4, 1 + len(entries[2].first_resend_units()), 3]
    if counts != expected_counts:
        raise BenchError(f"notifications per entry {counts}, expected {expected_counts}")
    if release_edge is None or max(log.edges(entries[3])) > release_edge:
        raise BenchError("entry 3 was notified after its registrant released it")

    # Only entry 2 times out, once, at the stated cycle
    tmo_edge = attach_edge + 2 + NTF_UNIT * entries[2].timeout + entries[2].index
    if bench.tmo_edges != [tmo_edge]:
        raise BenchError(f"timeouts at {bench.tmo_edges}, expected [{tmo_edge}]")
    if bench.ntf_counts != {"sent": 4, "resent": sum(counts) - 4}:
        raise BenchError(f"notification events {bench.ntf_counts}")
    sent = await apb_read(dut, REG_CNT_NTF_SENT)
    resent = await apb_read(dut, REG_CNT_NTF_RESENT)
    timed_out = await apb_read(dut, REG_CNT_NTF_TMO)
    if (sent, resent, timed_out) != (4, sum(counts) - 4, 1):
        raise BenchError(f"counters sent {sent} resent {resent} timed out {timed_out}")
    status = await apb_read(dut, REG_IRQ_STATUS)
    if not status >> IRQ_NTF_TMO & 1 or not int(dut.irq.value):
        raise BenchError(f"no notification timeout interrupt, status {status:#x}")
    bench.check()


@watchdog(200000)
async def link_flap(dut):
    """A detach is held until the next attach, which sends the detach and
    then the attach notification to each entry, with the counts after each
    event. A loss in the middle of resends stops them."""
    bench = MgtBench(dut, "link_flap")
    await bench.start()
    entries = [
        NtfEntry(0, 0x5150, interval=1, timeout=20, route=[4]),
        NtfEntry(2, 0x6262, interval=2, timeout=20, node=0x2A7),
    ]
    await program(bench, entries)
    node_id = bench.node_id()
    log = NtfLog(bench, entries)

    async def run(cycles, ack=True):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            for _, _, message in log.poll():
                if ack:
                    acknowledge(bench, message)

    # First attach: one attach notification each, acknowledged
    await link_event(dut, attach=True)
    await run(600)
    for entry in entries:
        check_content(entry, log.messages(entry), [ATTACH], 1, 0, node_id)
        if len(log.messages(entry)) != 1:
            raise BenchError(f"entry {entry.index}: {len(log.messages(entry))} notifications")

    # Detach, nothing goes out while the link is down
    await link_event(dut, attach=False)
    before = len(bench.notifications)
    await run(3 * NTF_UNIT)
    if len(bench.notifications) != before:
        raise BenchError("notification sent while the link was down")

    # Second attach: detach then attach notification to each entry, in
    # entry order, then resends while unacknowledged
    await link_event(dut, attach=True)
    attach_edge = bench.attach_edges[-1]
    start = len(bench.notifications)
    await run(NTF_UNIT + 600, ack=False)
    first = [message for _, message in bench.notifications[start:start + 4]]
    expected = []
    for entry in entries:
        for kind in (DETACH, ATTACH):
            expected.append(entry.notification(kind, 2 - (kind == DETACH), 1, node_id))
    if first != expected:
        raise BenchError("after a flap:\n" + "\n".join(
            f"  got {describe(got)}\n  exp {describe(want)}" for got, want in zip(first, expected)))
    # Entry 0 resends both at unit 1, entry 2 (interval 2) not yet
    resent = [message for _, message in bench.notifications[start + 4:]]
    if resent != expected[:2]:
        raise BenchError(f"{len(resent)} resends in the first unit, expected entry 0's two")
    for edge, _ in bench.notifications[start + 4:]:
        due = attach_edge + 1 + NTF_UNIT
        if not due + 2 <= edge <= due + 2 + RESEND_SLACK:
            raise BenchError(f"resend at {edge}, due at {due}")

    # A loss in the middle of resends: they stop and nothing times out
    await link_event(dut, attach=False)
    before = len(bench.notifications)
    await run(25 * NTF_UNIT, ack=False)
    if len(bench.notifications) != before or bench.tmo_edges:
        raise BenchError("resends or a timeout after a loss")

    # Third attach: the held detach and the attach, counts 3 and 2
    await link_event(dut, attach=True)
    start = len(bench.notifications)
    await run(3 * NTF_UNIT)
    got = [message for _, message in bench.notifications[start:]]
    expected = []
    for entry in entries:
        for kind in (DETACH, ATTACH):
            expected.append(entry.notification(kind, 3 - (kind == DETACH), 2, node_id))
    if got != expected:
        raise BenchError("after the second flap:\n" + "\n".join(describe(m) for m in got))
    await bench.wait_idle()
    bench.check()


@watchdog(400000)
async def notify_with_requests(dut):
    """A round of notifications with resends while management requests flow
    and tx_pack applies random backpressure. Every request is answered, and
    every notification is correct and stops at its acknowledgement."""
    bench = MgtBench(dut, "interleave")
    await bench.start()
    rng = bench.rng
    entries = [
        NtfEntry(n, 0x7000 + n, interval=1, timeout=12, route=[n + 1, 5]) for n in range(4)
    ]
    await program(bench, entries)
    node_id = bench.node_id()
    log = NtfLog(bench, entries)
    acks_after = {entry.registrant: rng.randint(1, 5) for entry in entries}
    acked_edge = {}

    bench.ready_chance = 0.6
    bench.gap_chance = 0.2
    await link_event(dut, attach=True)
    for cycle in range(8 * NTF_UNIT):
        await FallingEdge(dut.clk)
        if len(bench.to_send) < 2 and rng.random() < 0.05:
            op = rng.choice([READ, WRITE, CWRITE])
            bench.queue(Request(rng, op, TMO_TICK, rng.getrandbits(24), mgr=0x99))
        for entry, edge, message in log.poll():
            count = len(log.seen[entry.registrant])
            if count == acks_after[entry.registrant]:
                acknowledge(bench, message)
                acked_edge[entry.registrant] = edge
    bench.ready_chance = 1.0
    await bench.wait_idle()

    for entry in entries:
        messages = log.messages(entry)
        check_content(entry, messages, [ATTACH], 1, 0, node_id)
        wanted = acks_after[entry.registrant]
        if len(messages) != wanted:
            raise BenchError(f"entry {entry.index}: {len(messages)} notifications, "
                             f"acknowledged after {wanted}")
    if bench.tmo_edges:
        raise BenchError(f"timeouts at {bench.tmo_edges} although every entry acknowledged")
    if not bench.responses:
        raise BenchError("no management response was interleaved")
    bench.check()


@watchdog(200000)
async def notify_limits(dut):
    """INTERVAL 0 sends once with no resend, TIMEOUT 0 acts as 1, and a
    reset in the middle of a round stops it and restarts the counts."""
    bench = MgtBench(dut, "limits")
    await bench.start()
    entries = [
        NtfEntry(1, 0x1111, interval=0, timeout=3, route=[2]),
        NtfEntry(3, 0x3333, interval=1, timeout=0, node=0x0AB),
    ]
    await program(bench, entries)
    node_id = bench.node_id()
    log = NtfLog(bench, entries)

    await link_event(dut, attach=True)
    attach_edge = bench.attach_edges[-1]
    for _ in range(4 * NTF_UNIT):
        await FallingEdge(dut.clk)
        log.poll()
    for entry in entries:
        check_content(entry, log.messages(entry), [ATTACH], 1, 0, node_id)
        if len(log.messages(entry)) != 1:
            raise BenchError(f"entry {entry.index}: {len(log.messages(entry))} notifications")
    expected = sorted(attach_edge + 2 + NTF_UNIT * max(entry.timeout, 1) + entry.index
                      for entry in entries)
    if bench.tmo_edges != expected:
        raise BenchError(f"timeouts at {bench.tmo_edges}, expected {expected}")

    # A new round, then reset in the middle of its resends
    entries[1].timeout = 20
    await program(bench, entries[1:])
    await link_event(dut, attach=False)
    await link_event(dut, attach=True)
    for _ in range(NTF_UNIT + 100):
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.new_session()
    log = NtfLog(bench, entries)
    for _ in range(3 * NTF_UNIT):
        await FallingEdge(dut.clk)
    if bench.notifications:
        raise BenchError("notification after reset before any attach")

    # The register table is back at reset, so a registration is needed again
    await program(bench, entries[:1])
    await link_event(dut, attach=True)
    for _ in range(200):
        await FallingEdge(dut.clk)
        log.poll()
    messages = log.messages(entries[0])
    if messages != [entries[0].notification(ATTACH, 1, 0, bench.node_id())]:
        raise BenchError("after reset:\n" + "\n".join(describe(m) for m in messages))
    await bench.wait_idle()
    bench.check()


async def apb_write_at(bench, addr, data, access_edge):
    """APB write whose access phase is the cycle of bench edge access_edge,
    so the register reads the new value from access_edge + 1."""
    dut = bench.dut
    await ReadOnly()
    if bench.edge > access_edge - 2:
        raise BenchError(f"APB write for cycle {access_edge} scheduled at {bench.edge}")
    while bench.edge < access_edge - 2:
        await FallingEdge(dut.clk)
        await ReadOnly()
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    await ReadOnly()
    if bench.edge != access_edge or not int(dut.apb_pready.value):
        raise BenchError(f"APB access at cycle {bench.edge}, ready {int(dut.apb_pready.value)}, "
                         f"expected a zero-wait access at {access_edge}")
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0


@watchdog(300000)
async def ntf_new_registrant(dut):
    """NTF_REG is rewritten by APB with another manager while its entry's
    notification is being resent: in the middle of a unit, in exactly the
    cycle in which a resend would be loaded, and in the cycle after one was
    loaded. The old manager gets only what was loaded before the change, the
    new one nothing in this round, and the changed entries never time out.
    A rewrite with the same manager changes nothing. At the next attach the
    new managers get the held detach and the attach."""
    bench = MgtBench(dut, "new_registrant")
    await bench.start()
    entries = [
        NtfEntry(0, 0xA1, interval=1, timeout=6, route=[3]),
        NtfEntry(1, 0xB1, interval=1, timeout=6, node=0x101),
        NtfEntry(2, 0xC1, interval=1, timeout=6, route=[5, 6]),
        NtfEntry(3, 0xD1, interval=1, timeout=3, node=0x2F0),
    ]
    successors = {0: 0xA2, 1: 0xB2, 2: 0xC2, 3: 0xD1}
    await program(bench, entries)
    node_id = bench.node_id()

    await link_event(dut, attach=True)
    t_a = bench.attach_edges[-1]
    # First cycle in which each NTF_REG reads its new value
    change = {
        3: t_a + 1 + NTF_UNIT + 500,
        1: entries[1].examination(t_a, 2) + 1,
        0: t_a + 1 + 2 * NTF_UNIT + 500,
        2: entries[2].examination(t_a, 3) + 2,
    }
    for index, edge in sorted(change.items(), key=lambda item: item[1]):
        await apb_write_at(bench, ntf(index, 0), successors[index], edge - 1)
        if index == 0:
            # Acks of the attach from the old and the new manager match nothing
            for manager in (0xA1, 0xA2):
                ack = Request(bench.rng, READ, 0, mgr=manager, opcode=OPC_MGT_NTF_ACK)
                ack.tid = 1
                bench.queue(ack)
    while bench.edge < t_a + 7 * NTF_UNIT:
        await FallingEdge(dut.clk)
    await bench.wait_idle()

    # Expected loads from the model, seen at tx_pack one cycle later
    expected = {}
    expected_tmo = []
    for entry in entries:
        moved = successors[entry.index] != entry.registrant
        loads, timeout = entry.round_loads(t_a, [ATTACH], entry.index,
                                           change[entry.index] if moved else None)
        message = entry.notification(ATTACH, 1, 0, node_id)
        expected[entry.registrant] = [(cycle + 1, message) for cycle, _, _ in loads]
        if timeout is not None:
            expected_tmo.append(timeout)
    got = {}
    for edge, message in bench.notifications:
        got.setdefault(ntf_manager(message), []).append((edge, message))
    problems = []
    for manager in sorted(set(expected) | set(got)):
        want = expected.get(manager, [])
        have = got.get(manager, [])
        if have != want:
            problems.append(f"manager {manager:#x}: got at {[e for e, _ in have]}, "
                            f"expected at {[e for e, _ in want]}")
            for (_, message), (_, wanted) in zip(have, want):
                if message != wanted:
                    problems.append(f"  got      {describe(message)}\n  expected {describe(wanted)}")
                    break
    if sorted(expected_tmo) != bench.tmo_edges:
        problems.append(f"timeouts at {bench.tmo_edges}, expected {sorted(expected_tmo)}")
    total = sum(len(want) for want in expected.values())
    if bench.ntf_counts != {"sent": 4, "resent": total - 4}:
        problems.append(f"notification events {bench.ntf_counts}, {total} expected")
    if problems:
        raise BenchError("\n".join(problems))
    timed_out = await apb_read(dut, REG_CNT_NTF_TMO)
    if timed_out != len(expected_tmo):
        raise BenchError(f"CNT_NTF_TMO {timed_out}, expected {len(expected_tmo)}")

    # Next round: the new registrants get the held detach and the attach
    for entry in entries:
        entry.registrant = successors[entry.index]
    start = len(bench.notifications)
    await link_event(dut, attach=False)
    await link_event(dut, attach=True)
    acked = set()
    for _ in range(NTF_UNIT // 2):
        await FallingEdge(dut.clk)
        for _, message in bench.notifications[start:]:
            key = (ntf_manager(message), ntf_tid(message))
            if key not in acked:
                acked.add(key)
                acknowledge(bench, message)
    await bench.wait_idle()
    got = [message for _, message in bench.notifications[start:]]
    want = [entry.notification(kind, 2 - (kind == DETACH), 1, node_id)
            for entry in entries for kind in (DETACH, ATTACH)]
    if got != want:
        raise BenchError("second round:\n" + "\n".join(
            f"  got {describe(g)}\n  exp {describe(w)}" for g, w in zip(got, want))
            + f"\n  {len(got)} notifications, {len(want)} expected")
    bench.check()
