# ============================================================================
# ob_trk_tests.py : cocotb tests of dsl_ob_trk
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from ob_trk_bench import NODE_ID, NUM_TAGS, Bench, watchdog
from ob_trk_model import OKAY, OPC_RD, SLVERR, decode_request, reset_first_request

IDS_MANY = list(range(0, 256, 7))
PLAIN_READ_TAGS = 252
SWEEP_ALLOW = 528
DSTS = [0x001, 0x0A2, 0x1F3, 0x3FF]


def feeder(bench, count, **kw):
    """Keep a few pieces queued until `count` transactions were made."""
    made = [0]

    def feed():
        if made[0] >= count or len(bench.pending_pieces) > 4:
            return
        transaction = bench.random_transaction(**kw)
        if transaction is not None:
            bench.add(transaction)
            made[0] += 1

    return feed, made


async def run_until_made(bench, feed, made, count, limit):
    for _ in range(limit):
        feed()
        await bench.step()
        if made[0] >= count:
            return
    assert False, f"only {made[0]} of {count} transactions were issued"


# ----------------------------------------------------------------------------
# Mixed random traffic
# ----------------------------------------------------------------------------
@watchdog(60000)
async def random_mixed(dut):
    """Reads, writes and atomics over many IDs and four destinations, with
    responses in random order, drops, stale and wrong-source responses, local
    errors and random backpressure everywhere."""
    bench = Bench(dut, "mixed")
    bench.drop_prob = 0.03
    bench.start_prob = 0.5
    bench.stale_prob = 0.05
    bench.wrong_src_prob = 0.03
    bench.wrong_gen_prob = 0.03
    await bench.start()
    feed, made = feeder(bench, 600, ids=IDS_MANY, dsts=DSTS, atomic_prob=0.08)
    await run_until_made(bench, feed, made, 600, 45000)
    await bench.drain()
    assert bench.stale_seen > 10, "too few stale responses were exercised"
    assert bench.drops > 5, "too few drops were exercised"


@watchdog(60000)
async def same_id_many_peers(dut):
    """Two IDs spread over eight destinations with long, random response
    delays, so responses of one ID come back far out of order."""
    bench = Bench(dut, "peers")
    bench.rsp_delay = (1, 400)
    bench.rsp_prob = 0.9
    dsts = [0x010 * k + 3 for k in range(8)]
    await bench.start()
    feed, made = feeder(bench, 500, ids=[0x11, 0x22], dsts=dsts, write_prob=0.3,
                        atomic_prob=0.05, err_prob=0.03)
    await run_until_made(bench, feed, made, 500, 45000)
    await bench.drain()


@watchdog(40000)
async def single_id_stream(dut):
    """One ID, short random response delays and no backpressure, so pieces
    of the ID are appended in every cycle relative to the delivery of its
    list head."""
    bench = Bench(dut, "stream")
    bench.piece_prob = 1.0
    bench.req_ready_prob = 0.95
    bench.r_ready_prob = 0.95
    bench.b_ready_prob = 0.95
    bench.rsp_prob = 1.0
    bench.rsp_delay = (1, 12)
    await bench.start()
    feed, made = feeder(bench, 1500, ids=[0x5A], dsts=DSTS, write_prob=0.4, atomic_prob=0.05,
                        err_prob=0.05, narrow_prob=0.2, wrap_prob=0.1)
    await run_until_made(bench, feed, made, 1500, 30000)
    await bench.drain()


@watchdog(40000)
async def narrow_and_wrap(dut):
    """Narrow, unaligned and WRAP reads: beat order and byte lanes."""
    bench = Bench(dut, "narrow")
    await bench.start()
    feed, made = feeder(bench, 300, ids=IDS_MANY[:8], dsts=DSTS, write_prob=0.0,
                        atomic_prob=0.0, err_prob=0.0, narrow_prob=1.0, wrap_prob=0.4)
    await run_until_made(bench, feed, made, 300, 30000)
    await bench.drain()


@watchdog(30000)
async def atomics(dut):
    """Atomics of every class mixed with reads and writes of the same IDs,
    with drops, so data atomics complete both of their tags."""
    bench = Bench(dut, "atomics")
    bench.drop_prob = 0.1
    await bench.start()
    feed, made = feeder(bench, 300, ids=[1, 2, 3], dsts=DSTS, atomic_prob=0.5)
    await run_until_made(bench, feed, made, 300, 25000)
    await bench.drain()


@watchdog(30000)
async def full_rate(dut):
    """No backpressure: 256-byte reads and writes back to back."""
    bench = Bench(dut, "rate")
    bench.piece_prob = 1.0
    bench.req_ready_prob = 1.0
    bench.r_ready_prob = 1.0
    bench.b_ready_prob = 1.0
    bench.rsp_prob = 1.0
    bench.rsp_delay = (1, 30)
    bench.error_status_prob = 0.0
    await bench.start()
    feed, made = feeder(bench, 400, ids=IDS_MANY, dsts=DSTS, atomic_prob=0.0, err_prob=0.0,
                        narrow_prob=0.0, wrap_prob=0.0)
    await run_until_made(bench, feed, made, 400, 20000)
    await bench.drain()


@watchdog(30000)
async def clocks_before_reset(dut):
    """The clock runs from the random power-up state for some cycles before
    reset is first asserted, with every input idle. Mixed traffic after the
    reset then runs as usual."""
    bench = Bench(dut, "power-up")
    await bench.power_up(40)
    await bench.start(clock=False)
    feed, made = feeder(bench, 200, ids=IDS_MANY, dsts=DSTS, atomic_prob=0.08)
    await run_until_made(bench, feed, made, 200, 15000)
    await bench.drain()


# ----------------------------------------------------------------------------
# B flows while R is stalled
# ----------------------------------------------------------------------------
@watchdog(40000)
async def b_flows_while_rready_low(dut):
    """RREADY is held low for 4000 cycles while reads and writes complete.
    Every B due must still go out."""
    bench = Bench(dut, "rstall")
    await bench.start()
    feed, made = feeder(bench, 10**6, ids=IDS_MANY, dsts=DSTS, write_prob=0.5,
                        atomic_prob=0.0)
    bench.r_ready_force = 0
    b_before = bench.model.b_count
    for _ in range(4000):
        feed()
        await bench.step()
    b_during = bench.model.b_count - b_before
    assert b_during > 20, f"only {b_during} B responses while RREADY was low"
    # Writes that were answered must all have their B by now
    made[0] = 10**6
    for _ in range(500):
        await bench.step()
    _, writes = bench.model.pending()
    answered = [
        t for q in bench.model.writes.values() for t in q
        if all(p.outcome is not None for p in t.pieces)
    ]
    assert not answered, f"{len(answered)} answered writes still wait for B (of {writes})"
    bench.r_ready_force = None
    await bench.drain()


# ----------------------------------------------------------------------------
# Tag exhaustion
# ----------------------------------------------------------------------------
@watchdog(30000)
async def tag_exhaustion(dut):
    """300 one-piece reads with every response held: exactly 252 requests go
    out, because plain reads leave four read tags to data atomics, intake
    stalls, and after the release every read completes."""
    bench = Bench(dut, "exhaust")
    bench.hold_responses = True
    bench.req_ready_prob = 1.0
    bench.piece_prob = 1.0
    await bench.start()
    for k in range(300):
        bench.add(bench.maker.burst(False, IDS_MANY[k % 5], DSTS[k % 4], 7, 1))
    for _ in range(1500):
        await bench.step()
    assert bench.requests == PLAIN_READ_TAGS, f"{bench.requests} read requests with every tag taken"
    assert bench.pieces_accepted < 300, "intake did not stall on tag exhaustion"
    stalled = bench.pc_ready_low
    for _ in range(200):
        await bench.step()
    assert bench.pc_ready_low > stalled, "intake ready returned without a free tag"
    assert bench.requests == PLAIN_READ_TAGS
    await bench.drain()
    assert bench.requests == 300


# ----------------------------------------------------------------------------
# Link down and device identifier not set
# ----------------------------------------------------------------------------
@watchdog(40000)
async def link_down_local(dut):
    """Pieces taken while the link is down, or before the device identifier
    is set, fail locally with SLVERR and free their write lines. Traffic after
    the link comes up goes out normally."""
    bench = Bench(dut, "linkdown")
    bench.allow_local = True
    bench.lnk_up = 0
    await bench.start()
    feed, made = feeder(bench, 10**6, ids=IDS_MANY, dsts=DSTS, atomic_prob=0.1)
    await bench.run(3000, feed)
    assert bench.requests == 0, "a request went out with the link down"
    bench.set_link(1, id_set=0)
    await bench.run(1500, feed)
    assert bench.requests == 0, "a request went out before the identifier was set"
    bench.set_link(1, id_set=1)
    await bench.run(5000, feed)
    made[0] = 10**6
    await bench.drain()
    assert bench.requests > 100, "too few requests after the link came up"
    assert len(bench.local_lines) > 20, "too few local write failures freed lines"


# ----------------------------------------------------------------------------
# Timeout
# ----------------------------------------------------------------------------
@watchdog(40000)
async def timeout(dut):
    """Sent requests that are never answered complete with SLVERR after
    between two and three timeout ticks plus the sweep, and their late
    responses are dropped as stale."""
    tick = 200
    bench = Bench(dut, "timeout")
    bench.start_prob = 1.0
    bench.rsp_delay = (2, 100)
    await bench.start(tmo_tick=tick)
    for k in range(24):
        bench.lose_next = k % 2 == 0
        bench.add(bench.maker.burst(k % 4 < 2, 0x40 + k, DSTS[k % 4], 7, 1,
                                    line_source=bench.take_line))
        await bench.run(60)
    await bench.run(3 * tick + 600)
    lost = sorted(bench.lost, key=lambda r: r.start_cycle)
    assert len(lost) == 12
    assert bench.timeout_seen == len(lost), f"{bench.timeout_seen} timeouts for {len(lost)}"
    for request, seen in zip(lost, sorted(bench.timeout_cycles)):
        age = seen - request.start_cycle
        assert 2 * tick <= age <= 3 * tick + 300, f"timeout after {age} cycles, tick {tick}"
    # Late responses of the timed-out tags are stale
    for request in lost:
        bench.answered.append((request, 0, 0))
    bench.stale_prob = 1.0
    await bench.run(400)
    bench.stale_prob = 0.0
    await bench.drain()
    assert bench.stale_seen >= len(lost)


# ----------------------------------------------------------------------------
# Idle latency
# ----------------------------------------------------------------------------
@watchdog(2000)
async def idle_latency(dut):
    """A piece offered to an idle tracker appears at the request output three
    cycles later."""
    bench = Bench(dut, "latency")
    bench.req_ready_prob = 0.0
    await bench.start()
    for _ in range(300):
        await bench.step()
    transaction = bench.maker.burst(False, 5, DSTS[0], 7, 1)
    piece = transaction.pieces[0]
    bench.add(transaction)
    bench.piece_prob = 1.0
    await bench.step()
    offered = bench.cycle
    while not int(dut.trk_pack_req_valid.value):
        await FallingEdge(dut.clk)
        dut.axi_trk_rd_valid.value = 0
        bench.cycle += 1
        assert bench.cycle - offered < 10, "request did not appear"
    latency = bench.cycle - offered
    fields = decode_request(int(dut.trk_pack_req_hdr.value))
    assert fields["addr"] == piece.addr and fields["src"] == NODE_ID
    assert latency == 3, f"idle latency {latency} cycles"
    cocotb.log.info("idle latency %d cycles", latency)
    bench.req_ready_prob = 1.0
    await bench.drain()


# ----------------------------------------------------------------------------
# Completion races
# ----------------------------------------------------------------------------
@watchdog(40000)
async def completion_race(dut):
    """Responses and drops meet timeouts of the same tag in the same or the
    neighbouring cycles. A response in the cycle a timeout is requested
    commits, a response one or two cycles after the timeout is stale, and a
    drop right after the timeout does nothing, so every tag completes once
    (the bound checker asserts it) and only real timeouts are counted."""
    tick = 40
    bench = Bench(dut, "race")
    bench.start_prob = 1.0
    bench.error_status_prob = 0.0
    await bench.start(tmo_tick=tick)
    rng = bench.rng
    rtags = dut.u_rtags
    wtags = dut.u_wtags

    issued = 0
    decided = set()
    due = {}
    commits = 0
    late = 0
    for _ in range(6000):
        bench.lose_next = True
        if issued < 120 and len(bench.pending_pieces) < 2 and bench.lines_needed(1):
            write = rng.random() < 0.5
            axi_id = rng.choice([1, 2, 3])
            if rng.random() < 0.1:
                transaction = bench.maker.atomic(axi_id, DSTS[issued % 4], 0x20, 3,
                                                 line_source=bench.take_line)
            else:
                transaction = bench.maker.burst(write, axi_id, DSTS[issued % 4], 7, 1,
                                                line_source=bench.take_line)
            bench.add(transaction)
            issued += 1
        await bench.step()

        # Timeout requests of this cycle, ahead of the edge
        request = None
        if int(rtags.tmo_valid.value):
            request = (True, int(rtags.tmo_tag.value))
        elif int(wtags.tmo_valid.value):
            request = (False, int(wtags.tmo_tag.value))
        # A queued drop would take the edge first
        granted = not int(dut.u_cmp.drop_head_valid.value)
        lost = None
        if request is not None and granted:
            for candidate in bench.lost:
                if (candidate.read_tag, candidate.tag) == request and id(candidate) not in decided:
                    lost = candidate
                    break

        sending = due.pop(bench.cycle, None)
        if sending is not None:
            bench.send_response(sending)
            bench.stale_sent += 1
            late += 1
        elif lost is not None:
            decided.add(id(lost))
            mode = rng.choice(["commit", "late1", "late2", "drop"])
            if mode == "commit":
                data = rng.getrandbits(2048) if lost.piece.returns_data else 0
                bench.send_response(lost, data=data)
                lost.piece.outcome = 0
                lost.piece.data = data
                commits += 1
            elif mode == "drop":
                dut.pack_trk_drop.value = 1
                dut.pack_trk_drop_write.value = int(not lost.read_tag)
                dut.pack_trk_drop_tag.value = lost.tag
            else:
                offset = 1 if mode == "late1" else 2
                if bench.cycle + offset not in due:
                    due[bench.cycle + offset] = lost

        if issued >= 120 and not bench.pending_pieces and bench.driving is None and \
                len(decided) == len(bench.lost) and not due:
            break

    cocotb.log.info("%d timed-out requests, %d commits, %d late responses",
                    len(bench.lost), commits, late)
    assert len(bench.lost) == 120, f"only {len(bench.lost)} requests were sent"
    assert commits > 10 and late > 10, f"{commits} commits and {late} late responses"
    await bench.drain()
    assert bench.timeout_seen == len(bench.lost) - commits, (
        f"{bench.timeout_seen} timeouts for {len(bench.lost) - commits} timed-out tags"
    )


# ----------------------------------------------------------------------------
# Link-loss abort
# ----------------------------------------------------------------------------
def abort_deadline(loss_cycle, bound):
    """First cycle in which a tag given a deadline at this loss can abort."""
    return loss_cycle + max(bound - SWEEP_ALLOW, 0) + 2


def abort_limit(loss_cycle, bound):
    """Latest abort count of such a tag, with no competing completions."""
    return loss_cycle + max(bound, SWEEP_ALLOW) + 16


async def send_lost(bench, count, salt):
    """Queue `count` requests that the peer never answers, then let them
    start. Reads, writes and data atomics take turns."""
    rng = bench.rng
    for k in range(count):
        bench.lose_next = True
        kind = (k + salt) % 5
        if kind == 4:
            transaction = bench.maker.atomic(0x60 + k % 4, DSTS[k % 4], 0x20, 3,
                                             line_source=bench.take_line)
        else:
            transaction = bench.maker.burst(kind < 2, 0x40 + k % 8, DSTS[k % 4], 7, 1,
                                            line_source=bench.take_line)
        bench.add(transaction)
        for _ in range(200):
            await bench.step()
            if not bench.pending_pieces and bench.driving is None and not bench.lose_next:
                break
        await bench.run(rng.randrange(1, 6))
    await bench.run(20)


@watchdog(60000)
async def abort_epochs(dut):
    """Two losses inside one bound and a third while both epochs run. Tags
    sent before the first loss complete at its deadline, which the later
    losses do not extend. Tags sent between the losses join the second
    epoch, and the third loss adds its tags to the second epoch."""
    bound = 4000
    bench = Bench(dut, "abort")
    bench.start_prob = 1.0
    bench.allow_local = True
    await bench.start(abort_bound=bound)

    epochs = []
    for loss_index in range(3):
        await send_lost(bench, 12, loss_index)
        assert all(r.start_cycle is not None for r in bench.lost), "a lost request never started"
        fresh = [r for r in bench.lost if not any(r in e for _, e in epochs)]
        bench.loss()
        epochs.append((bench.cycle, fresh))
        await bench.run(60)
        bench.set_link(1)
        if loss_index == 0:
            await bench.run(1000)
        else:
            await bench.run(200)

    first_loss, first = epochs[0]
    second_loss, second = epochs[1]
    _, third = epochs[2]
    await bench.run(abort_limit(first_loss, bound) + 100 - bench.cycle)
    early = [c for c in bench.abort_cycles if c < abort_deadline(first_loss, bound)]
    assert not early, f"aborts before the first deadline at cycles {early}"
    in_first = [c for c in bench.abort_cycles if c <= abort_limit(first_loss, bound)]
    assert len(in_first) == len(first), (
        f"{len(in_first)} aborts at the first deadline for {len(first)} tags"
    )
    await bench.run(abort_limit(second_loss, bound) + 100 - bench.cycle)
    late = [c for c in bench.abort_cycles
            if abort_limit(first_loss, bound) < c < abort_deadline(second_loss, bound)]
    assert not late, f"second-epoch tags aborted before their deadline at {late}"
    assert bench.abort_seen == len(first) + len(second) + len(third), (
        f"{bench.abort_seen} aborts for {len(first) + len(second) + len(third)} sent tags"
    )
    assert max(bench.abort_cycles) <= abort_limit(second_loss, bound), (
        "third-loss tags missed the deadline of the epoch they joined"
    )
    await bench.drain()
    assert bench.timeout_seen == 0


@watchdog(60000)
async def abort_commit_race(dut):
    """Responses meet the abort of the same tag in the same cycle: the
    response commits and no abort is counted for it. Other marked tags
    complete with SLVERR at the deadline. The sweep can reach marked tags
    while the link is still down, and those are aborted with no response."""
    bound = 400
    link_down = 40
    bench = Bench(dut, "abort-race")
    bench.start_prob = 1.0
    bench.error_status_prob = 0.0
    bench.allow_local = True
    await bench.start(abort_bound=bound)
    rng = bench.rng
    await send_lost(bench, 60, 0)
    marked = list(bench.lost)
    bench.loss()

    rtags = dut.u_rtags
    wtags = dut.u_wtags
    decided = set()
    commits = 0
    for cycle in range(link_down + 3000):
        if cycle == link_down:
            bench.set_link(1)
        await bench.step()
        request = None
        if int(rtags.tmo_valid.value) and int(rtags.tmo_abort.value):
            request = (True, int(rtags.tmo_tag.value))
        elif int(wtags.tmo_valid.value) and int(wtags.tmo_abort.value):
            request = (False, int(wtags.tmo_tag.value))
        # A response takes the slot first. An input written at this edge reads
        # back its old value until the write is applied, so the response
        # valid comes from the bench's own record.
        granted = not int(dut.u_cmp.drop_head_valid.value) and not bench.rsp_driven
        if request is not None and granted:
            for candidate in marked:
                key = (candidate.read_tag, candidate.tag)
                if key == request and id(candidate) not in decided:
                    decided.add(id(candidate))
                    if bench.lnk_up and rng.random() < 0.5:
                        data = rng.getrandbits(2048) if candidate.piece.returns_data else 0
                        bench.send_response(candidate, data=data)
                        candidate.piece.outcome = 0
                        candidate.piece.data = data
                        commits += 1
                    break
        if len(decided) == len(marked):
            break
    assert len(decided) == len(marked), f"{len(decided)} of {len(marked)} aborts were seen"
    assert commits > 5, f"only {commits} commits raced an abort"
    await bench.drain()
    assert bench.abort_seen == len(marked) - commits, (
        f"{bench.abort_seen} aborts for {len(marked) - commits} aborted tags"
    )


# ----------------------------------------------------------------------------
# Quarantine
# ----------------------------------------------------------------------------
@watchdog(120000)
async def quarantine(dut):
    """Timed-out tags stay off the free lists for QUARANTINE cycles. Their
    late responses are stale, and traffic keeps reusing every other tag."""
    tick = 40
    quarantine_cycles = 1500
    bench = Bench(dut, "quarantine")
    bench.start_prob = 1.0
    bench.rsp_delay = (1, 20)
    bench.rsp_prob = 1.0
    bench.r_ready_prob = 1.0
    bench.b_ready_prob = 1.0
    bench.req_ready_prob = 1.0
    await bench.start(tmo_tick=tick, quarantine=quarantine_cycles)
    rng = bench.rng

    completed = {}
    reuse_checked = [0]
    seen_requests = [0]

    def watch():
        for read_tag, tags in ((True, dut.u_rtags), (False, dut.u_wtags)):
            if int(tags.cmp_valid.value) and int(tags.cmp_quar.value):
                completed[(read_tag, int(tags.cmp_tag.value))] = bench.cycle
        # Requests taken since the last look
        for request in bench.taken[seen_requests[0]:]:
            key = (request.read_tag, request.tag)
            if key in completed:
                gap = request.cycle - completed.pop(key)
                assert gap >= quarantine_cycles, f"tag {key} reused {gap} cycles after its timeout"
                reuse_checked[0] += 1
        seen_requests[0] = len(bench.taken)

    made = 0
    for _ in range(40000):
        if made < 4000 and len(bench.pending_pieces) < 4 and bench.lines_needed(3):
            bench.lose_next = rng.random() < 0.05
            bench.add(bench.maker.burst(rng.random() < 0.5, rng.choice(IDS_MANY), DSTS[made % 4],
                                        7, 1, line_source=bench.take_line))
            made += 1
        await bench.step()
        watch()
        if made >= 4000 and not bench.pending_pieces and bench.driving is None:
            break
    # Every lost request has timed out before its late response is sent
    for _ in range(3 * tick + 600):
        await bench.step()
        watch()
    for request in bench.lost:
        bench.answered.append((request, 0, 0))
    bench.stale_prob = 1.0
    await bench.run(400)
    bench.stale_prob = 0.0
    await bench.drain()
    assert bench.timeout_seen == len(bench.lost), f"{bench.timeout_seen} timeouts"
    assert bench.stale_seen >= len(bench.lost)
    assert reuse_checked[0] > 20, f"only {reuse_checked[0]} quarantined tags were reused"


# ----------------------------------------------------------------------------
# Registered line write and tag release
# ----------------------------------------------------------------------------
@watchdog(40000)
async def line_write_neighbours(dut):
    """Responses for one tag in neighbouring cycles, around the registered
    reorder line write: a wrong generation or source right before the
    matching response, and repeats of a committed response one to four
    cycles after it, each with other data. Only the matching response's line
    reaches R, and every other response is stale."""
    bench = Bench(dut, "neighbours")
    bench.rsp_prob = 0.0
    bench.req_ready_prob = 1.0
    bench.r_ready_prob = 0.9
    bench.error_status_prob = 0.0
    await bench.start()
    rng = bench.rng
    plan = {}
    free_cycle = [0]
    patterns = ["gen", "src", "repeat1", "repeat2", "repeat3", "repeat4"]
    counts = dict.fromkeys(patterns, 0)

    def schedule(request):
        pattern = rng.choice(patterns)
        counts[pattern] += 1
        start = max(free_cycle[0], bench.cycle + rng.randrange(1, 4))
        data = rng.getrandbits(2048) if request.piece.returns_data else 0
        other = rng.getrandbits(2048) if request.piece.returns_data else 0
        if pattern in ("gen", "src"):
            plan[start] = ("wrong", request, other, pattern)
            plan[start + 1] = ("match", request, data, None)
            free_cycle[0] = start + 2
        else:
            gap = int(pattern[-1])
            plan[start] = ("match", request, data, None)
            plan[start + gap] = ("repeat", request, other, None)
            free_cycle[0] = start + gap + 1

    def hook():
        action = plan.pop(bench.cycle, None)
        if action is None:
            return False
        kind, request, data, how = action
        if kind == "wrong":
            if how == "gen":
                bench.send_response(request, data=data, gen_delta=rng.randrange(1, 16))
            else:
                bench.send_response(request, data=data, src_delta=rng.randrange(1, 1024))
        elif kind == "match":
            bench.send_response(request, data=data)
            bench.complete(request, OKAY, data)
        else:
            bench.send_response(request, data=data)
            bench.stale_sent += 1
        return True

    bench.peer_hook = hook
    feed, made = feeder(bench, 400, ids=IDS_MANY[:6], dsts=DSTS, write_prob=0.2,
                        atomic_prob=0.1, err_prob=0.0, narrow_prob=0.3, wrap_prob=0.1)
    seen = 0
    for _ in range(30000):
        feed()
        await bench.step()
        for request in bench.taken[seen:]:
            bench.responses.remove(request)
            schedule(request)
        seen = len(bench.taken)
        if made[0] >= 400 and not bench.pending_pieces and bench.driving is None and \
                not plan:
            break
    assert not plan, f"{len(plan)} planned responses were not sent"
    assert min(counts.values()) > 20, f"patterns not all exercised: {counts}"
    await bench.drain()


@watchdog(60000)
async def stale_at_release(dut):
    """Plain reads hold every read tag open to them, so only the four read
    tags kept for data atomics circulate, and a tag released by the R beat
    of an atomic is handed out again to the next waiting atomic within a few
    cycles. A repeat of its old response arrives in the release cycle or one
    to five cycles later, so it meets the tag in release, free or
    outstanding under the next generation. The free leaves the R generator
    from a register, and the next request leaves the request register one
    cycle after its tag is taken, so the last offset is the first at which
    this bench sees the tag reused. Every repeat is stale, and each
    atomic returns the data of its own response."""
    count = 500
    bench = Bench(dut, "release")
    bench.req_ready_prob = 1.0
    bench.piece_prob = 1.0
    bench.r_ready_force = 1
    bench.b_ready_force = 1
    bench.rsp_prob = 1.0
    bench.rsp_delay = (1, 4)
    bench.error_status_prob = 0.0
    await bench.start()
    rng = bench.rng

    # Read tags held to the end
    for k in range(PLAIN_READ_TAGS):
        bench.add(bench.maker.burst(False, 0x30, DSTS[k % 4], 7, 1))
    held = []
    while len(held) < PLAIN_READ_TAGS:
        await bench.step()
        for request in bench.taken[len(held):]:
            bench.responses.remove(request)
            held.append(request)
        assert bench.cycle < 3000, f"only {len(held)} held reads were issued"

    # Atomics whose R beat is accepted in this cycle release their read tags
    # at the next edge
    released = []
    model_beat = bench.model.r_beat

    def r_beat(rid, data, resp, last, allow_local):
        released.append(bench.model.reads[rid][0])
        model_beat(rid, data, resp, last, allow_local)

    bench.model.r_beat = r_beat
    requests = {}
    plan = {}
    offsets = [0, 0, 0, 0, 0, 0]
    reused = [0]
    seen = [len(held)]

    def hook():
        for request in bench.taken[seen[0]:]:
            if request.read_tag:
                requests[id(request.piece)] = request
        seen[0] = len(bench.taken)
        for piece in released:
            request = requests.pop(id(piece), None)
            offset = rng.randrange(len(offsets))
            if request is not None and bench.cycle + offset not in plan:
                plan[bench.cycle + offset] = request
                offsets[offset] += 1
        released.clear()
        request = plan.pop(bench.cycle, None)
        if request is None:
            return False
        current = bench.outstanding[True].get(request.tag)
        if current is not None and current is not request:
            reused[0] += 1
        bench.send_response(request, data=rng.getrandbits(2048))
        bench.stale_sent += 1
        return True

    bench.peer_hook = hook
    made = 0
    for _ in range(40000):
        if made < count and len(bench.pending_pieces) < 4 and bench.lines_needed(1):
            atop = rng.choice([0x20 | rng.randrange(8), 0x30, 0x31])
            bench.add(bench.maker.atomic(made, DSTS[made % 4], atop, rng.randrange(0, 6),
                                         line_source=bench.take_line))
            made += 1
        await bench.step()
        if made >= count and not bench.pending_pieces and bench.driving is None and \
                not plan and not requests:
            break
    cocotb.log.info("repeats at release offsets %s, %d met the next use", offsets, reused[0])
    assert not requests, f"{len(requests)} atomics never returned their R beat"
    assert min(offsets) > 20, f"release offsets not all exercised: {offsets}"
    assert reused[0] > 50, f"only {reused[0]} repeats met a reused tag"
    bench.peer_hook = None
    bench.responses.extend(held)
    await bench.drain()


# ----------------------------------------------------------------------------
# Reset quarantine
# ----------------------------------------------------------------------------
# Bench cycle c is the falling edge after E(c + 1), the edge naming of the
# specification. A piece offered in the first cycle after reset reaches the
# request output three cycles later when no quarantine holds it.
FIRST_PIECE_CYCLE = 4


def offer_pieces(bench, count):
    """Reads and writes of several IDs and destinations, one piece each."""
    for k in range(count):
        bench.add(bench.maker.burst(k % 3 != 0, IDS_MANY[k], DSTS[k % 4], 7, 1,
                                    line_source=bench.take_line))


def quarantine_schedule(changes):
    """QUARANTINE held in the cycle before each edge Em, from (bench cycle,
    value) pairs in the order they are driven. A value driven in bench cycle
    c is held before E(c + 2) and later edges."""
    def before(m):
        value = changes[0][1]
        for cycle, new_value in changes:
            if cycle <= m - 2:
                value = new_value
        return value
    return before


async def run_quarantine(bench, changes, count, clock):
    """Reset, offer pieces from the first cycle, apply the QUARANTINE changes
    and return the cycle of the first request."""
    bench.req_ready_prob = 1.0
    bench.piece_prob = 1.0
    await bench.start(quarantine=changes[0][1], clock=clock)
    offer_pieces(bench, count)
    pending = list(changes[1:])
    while not bench.taken:
        await bench.step()
        while pending and pending[0][0] == bench.cycle:
            bench.dut.cfg_quarantine.value = pending.pop(0)[1]
        assert bench.cycle < 5000, "no request after the quarantine"
    return bench.taken[0].cycle


@watchdog(20000)
async def reset_quarantine(dut):
    """Reads and writes of one session are left unanswered across a reset.
    Their responses arrive during the reset quarantine of the next session
    and are dropped as stale, although the first tags handed out afterwards
    carry the same index, generation and destination. No piece takes a tag
    before the quarantine ends."""
    quarantine_cycles = 400
    old = Bench(dut, "rq-old")
    old.hold_responses = True
    old.req_ready_prob = 1.0
    old.piece_prob = 1.0
    await old.start(quarantine=quarantine_cycles)
    offer_pieces(old, 12)
    await old.run(quarantine_cycles + 100)
    assert old.requests == 12, f"{old.requests} requests of the first session"
    held = list(old.taken)

    bench = Bench(dut, "rq-new")
    bench.req_ready_prob = 1.0
    bench.piece_prob = 1.0
    bench.r_ready_prob = 1.0
    bench.b_ready_prob = 1.0
    bench.rsp_prob = 0.0
    await bench.start(quarantine=quarantine_cycles, clock=False)
    offer_pieces(bench, 12)
    end = reset_first_request(lambda m: quarantine_cycles)
    rng = bench.rng
    late = list(held)
    while bench.cycle < end - 1:
        await bench.step()
        assert not bench.taken, f"request in cycle {bench.cycle}, quarantine ends at E{end}"
        # Old responses spread over the quarantine
        if late and bench.cycle % 25 == 10 and bench.cycle < end - 10:
            request = late.pop(0)
            data = rng.getrandbits(2048) if request.piece.returns_data else 0
            bench.send_response(request, data=data)
            bench.stale_sent += 1
    assert not late, f"{len(late)} old responses were not sent"
    await bench.step()
    assert bench.taken and bench.taken[0].cycle == end, (
        f"first request in cycle {bench.taken[0].cycle if bench.taken else None}, "
        f"expected {end}"
    )
    first = bench.taken[0]
    assert (first.tag, first.gen) == (0, 0), f"first tag {first.tag} generation {first.gen}"
    old_keys = {(r.read_tag, r.tag, r.gen, r.piece.dst) for r in held}
    await bench.run(40)
    new_keys = {(r.read_tag, r.tag, r.gen, r.piece.dst) for r in bench.taken}
    assert old_keys & new_keys, "no new tag would have matched an old response"
    assert bench.stale_seen == len(held), f"{bench.stale_seen} stale of {len(held)} old responses"
    bench.rsp_prob = 1.0
    await bench.drain()


@watchdog(30000)
async def reset_quarantine_change(dut):
    """Software lengthens the reset quarantine before it ends, shortens it
    below the cycles already passed, and clears it. Each time the first
    request leaves in the cycle the specification gives."""
    cases = [
        ("lengthen", [(0, 600), (100, 900)]),
        ("shorten", [(0, 1000), (300, 200)]),
        ("zero", [(0, 0)]),
    ]
    for index, (name, changes) in enumerate(cases):
        bench = Bench(dut, f"rq-{name}")
        bench.rsp_prob = 1.0
        bench.rsp_delay = (2, 20)
        first = await run_quarantine(bench, changes, 9, clock=index == 0)
        end = reset_first_request(quarantine_schedule(changes))
        expect = max(end, FIRST_PIECE_CYCLE)
        cocotb.log.info("%s: first request in cycle %d, expected %d", name, first, expect)
        assert first == expect, f"{name}: first request in cycle {first}, expected {expect}"
        await bench.drain()


# ----------------------------------------------------------------------------
# Independent read and write progress
# ----------------------------------------------------------------------------
@watchdog(60000)
async def writes_while_rready_low(dut):
    """RREADY is held low while 400 reads and 300 writes are offered. The
    reads take every plain read tag and stall, and every write still gets
    its B. Data atomics use the read tags kept for them."""
    bench = Bench(dut, "rlow")
    bench.r_ready_force = 0
    bench.b_ready_prob = 1.0
    bench.rsp_delay = (1, 30)
    bench.rsp_prob = 1.0
    await bench.start()
    rng = bench.rng
    for k in range(400):
        bench.add(bench.maker.burst(False, IDS_MANY[k % 9], DSTS[k % 4], 7, 1))
    writes = 0
    for _ in range(12000):
        if writes < 300 and len(bench.pending_pieces) < 420 and bench.lines_needed(3):
            if writes % 50 == 7:
                transaction = bench.maker.atomic(0x70 + writes % 3, DSTS[writes % 4], 0x30, 3,
                                                 line_source=bench.take_line)
            else:
                transaction = bench.maker.burst(True, rng.choice(IDS_MANY), DSTS[writes % 4], 7,
                                                rng.randrange(1, 3), line_source=bench.take_line)
            bench.add(transaction)
            writes += 1
        await bench.step()
        if writes >= 300 and not any(p.write for p, _ in bench.pending_pieces) and \
                bench.channel[True] is None:
            break
    for _ in range(600):
        await bench.step()
    reads, pending_writes = bench.model.pending()
    assert pending_writes == 0, f"{pending_writes} writes without B while RREADY was low"
    assert reads > 100, f"only {reads} reads wait, RREADY low did not stall them"
    bench.r_ready_force = None
    await bench.drain()


@watchdog(60000)
async def reads_while_bready_low(dut):
    """BREADY is held low while 300 writes and 400 reads are offered. The
    writes take every write tag and stall, and every read is delivered."""
    bench = Bench(dut, "blow")
    bench.b_ready_force = 0
    bench.r_ready_prob = 1.0
    bench.rsp_delay = (1, 30)
    bench.rsp_prob = 1.0
    bench.req_ready_prob = 1.0
    await bench.start()
    rng = bench.rng
    writes = 0
    reads = 0
    for _ in range(12000):
        if len(bench.pending_pieces) < 8:
            if writes < 300 and bench.lines_needed(3):
                bench.add(bench.maker.burst(True, rng.choice(IDS_MANY), DSTS[writes % 4], 7, 1,
                                            line_source=bench.take_line))
                writes += 1
            if reads < 400:
                bench.add(bench.maker.burst(False, rng.choice(IDS_MANY), DSTS[reads % 4], 7,
                                            rng.randrange(1, 3)))
                reads += 1
        await bench.step()
        if reads >= 400 and not any(not p.write for p, _ in bench.pending_pieces) and \
                bench.channel[False] is None:
            break
    for _ in range(600):
        await bench.step()
    pending_reads, pending_writes = bench.model.pending()
    assert pending_reads == 0, f"{pending_reads} reads not delivered while BREADY was low"
    assert pending_writes > 50, f"only {pending_writes} writes wait, BREADY low did not stall them"
    bench.b_ready_force = None
    await bench.drain()


@watchdog(120000)
async def abort_flapping(dut):
    """A link that is lost again and again at random intervals, with requests
    sent between the losses. Losses find epochs idle, counting and flushing,
    and every sent tag still completes exactly once, with one abort count
    each."""
    bound = 700
    bench = Bench(dut, "flap")
    bench.start_prob = 1.0
    bench.allow_local = True
    await bench.start(abort_bound=bound)
    rng = bench.rng
    for round_index in range(16):
        await send_lost(bench, rng.randrange(2, 7), round_index)
        bench.loss()
        await bench.run(rng.randrange(10, 40))
        bench.set_link(1)
        await bench.run(rng.randrange(20, 500))
    await bench.run(bound + 800)
    marked = [r for r in bench.lost if r not in bench.lost_dropped]
    assert len(bench.lost_dropped) < len(bench.lost)
    await bench.drain()
    assert bench.abort_seen == len(marked), f"{bench.abort_seen} aborts for {len(marked)} tags"


# ----------------------------------------------------------------------------
# Loss with a request between tag allocation and the packer
# ----------------------------------------------------------------------------
HELD_OFFSETS = 8


def lose_link(bench):
    """Loss as the unit sees it: the packer drops the requests it has not
    started, and no response comes for the started ones."""
    bench.loss()
    for table in bench.outstanding.values():
        for request in list(table.values()):
            if request in bench.drop_queue:
                continue
            bench.complete(request, SLVERR)
            bench.lost.append(request)
            if request in bench.responses:
                bench.responses.remove(request)


def held_group(bench, kind, axi_id):
    """Six 256-byte bursts of one ID: reads, writes, or writes with two
    data-returning atomics among them."""
    transactions = []
    for k in range(6):
        dst = DSTS[k % 4]
        if kind == "A" and k in (2, 5):
            transactions.append(bench.maker.atomic(k, dst, 0x20, 3, line_source=bench.take_line))
        else:
            transactions.append(bench.maker.burst(kind != "R", axi_id, dst, 7, 2,
                                                  line_source=bench.take_line))
    return transactions


@watchdog(150000)
async def loss_held_request(dut):
    """A loss at each cycle offset into a group of same-ID bursts, with the
    packer taking requests or stalled before the loss and taking none while
    the link is down. Requests between tag allocation and the packer at the
    loss are never sent, started requests are aborted, and every burst
    completes within the abort completion bound."""
    bound = 600
    settle = 16
    bench = Bench(dut, "lossheld")
    bench.start_prob = 1.0
    bench.allow_local = True
    bench.ready_follows_link = True
    bench.r_ready_force = True
    bench.b_ready_force = True
    bench.piece_prob = 1.0
    bench.rsp_delay = (30, 60)
    await bench.start(abort_bound=bound)
    await bench.run(20)

    held_at_loss = 0
    rounds = 0
    for stall in (False, True):
        for offset in range(HELD_OFFSETS):
            for kind in "RWA":
                transactions = held_group(bench, kind, 0x10 + rounds)
                group = [p for t in transactions for p in t.pieces]
                rounds += 1
                bench.req_ready_prob = 0.0 if stall else 1.0
                for transaction in transactions:
                    bench.add(transaction)
                for _ in range(100):
                    await bench.step()
                    if group[0] in bench.accepted:
                        break
                await bench.run(offset)

                # Loss, then the link stays down past the bound
                loss = bench.cycle
                aborts = bench.abort_seen
                lose_link(bench)
                marked = [r for r in bench.lost if r.piece in group]
                owed_r = sum(p.beats_m1 + 1 for p in group if p.returns_data)
                owed_b = sum(len(t.pieces) + 1 for t in transactions if t.write)
                limit_r = loss + max(bound, SWEEP_ALLOW) + settle + 2 * owed_r
                limit_b = loss + max(bound, SWEEP_ALLOW) + settle + owed_b
                await bench.step()
                held_at_loss += int(dut.trk_pack_req_valid.value)
                while bench.cycle < max(limit_r, limit_b):
                    await bench.step()
                    reads, writes = bench.model.pending()
                    label = f"{kind} loss {offset} cycles into the group, stall {stall}"
                    assert bench.cycle < limit_r or not reads, (
                        f"{label}: {reads} read pieces without R by cycle {limit_r}")
                    assert bench.cycle < limit_b or not writes, (
                        f"{label}: {writes} writes without B by cycle {limit_b}")
                assert bench.abort_seen - aborts == len(marked), (
                    f"{bench.abort_seen - aborts} aborts for {len(marked)} started requests")

                # Nothing of the lost session goes out after the link is back
                bench.set_link(1)
                bench.req_ready_prob = 1.0
                await bench.run(60)
                late = [r.piece.seq for r in bench.taken if r.cycle > loss and r.piece in group]
                assert not late, f"pieces {late} of the lost session sent after the loss"

    cocotb.log.info("%d losses, request register occupied after %d of them", rounds, held_at_loss)
    assert held_at_loss >= rounds // 2, "too few losses met a request in the request register"
    await bench.drain()


@watchdog(60000)
async def quarantine_exhaustion(dut):
    """Every read times out against a silent peer. The reads behind the
    first 252 wait for tags to leave quarantine, which takes at least
    QUARANTINE cycles, and then time out in turn, so each returning tag is
    taken by exactly one waiting read."""
    tick = 40
    quarantine_cycles = 800
    extra = 8
    bench = Bench(dut, "qexhaust")
    bench.start_prob = 1.0
    bench.req_ready_prob = 1.0
    bench.r_ready_prob = 1.0
    await bench.start(tmo_tick=tick, quarantine=quarantine_cycles)
    for k in range(PLAIN_READ_TAGS + extra):
        bench.add(bench.maker.burst(False, IDS_MANY[k % 6], DSTS[k % 4], 7, 1))
    for _ in range(30000):
        bench.lose_next = True
        await bench.step()
        if bench.timeout_seen == PLAIN_READ_TAGS + extra:
            break
    assert bench.requests == PLAIN_READ_TAGS + extra, f"only {bench.requests} requests went out"
    assert bench.timeout_seen == PLAIN_READ_TAGS + extra, f"{bench.timeout_seen} timeouts"
    first_timeout = min(bench.timeout_cycles)
    later = bench.taken[PLAIN_READ_TAGS:]
    early = [r.cycle for r in later if r.cycle < first_timeout + quarantine_cycles]
    assert not early, f"reads sent in {early}, inside the quarantine after {first_timeout}"
    bench.lose_next = False
    await bench.drain()


# ----------------------------------------------------------------------------
# Read tags kept for data atomics while quarantined tags return
# ----------------------------------------------------------------------------
def plain_reads_held(bench):
    return sum(1 for request in bench.outstanding[True].values() if request.opcode == OPC_RD)


async def quarantine_reserve_run(dut, salt, every_tag):
    """Reads to a silent peer time out into quarantine, and the peer holds
    every read that follows. While the quarantined tags return, plain reads
    never hold more than 252 read tags, they hold exactly 252 once every tag
    is back, and four data atomics then still find a read tag. With
    every_tag, lost data atomics quarantine the four other read tags too."""
    bench = Bench(dut, salt)
    quarantine_cycles = bench.rng.randrange(300, 701)
    kept = NUM_TAGS - PLAIN_READ_TAGS
    later_reads = 300
    bench.piece_prob = 1.0
    bench.start_prob = 1.0
    bench.req_ready_prob = 1.0
    bench.r_ready_prob = 1.0
    bench.b_ready_prob = 1.0
    await bench.start(quarantine=quarantine_cycles)

    # Unanswered single-beat 64-byte reads, and data atomics after them
    lost = PLAIN_READ_TAGS + (kept if every_tag else 0)
    for k in range(PLAIN_READ_TAGS):
        bench.add(bench.maker.burst(False, IDS_MANY[k % 6], DSTS[k % 4], 6, 1))
    while bench.requests < lost or bench.start_queue:
        if every_tag and bench.requests == PLAIN_READ_TAGS and not bench.pending_pieces:
            for k in range(kept):
                bench.add(bench.maker.atomic(k, DSTS[k % 4], 0x20, 3,
                                             line_source=bench.take_line))
        bench.lose_next = bench.requests < lost
        await bench.step()
        assert bench.cycle < quarantine_cycles + 2000, f"{bench.requests} of {lost} requests"
    bench.lose_next = False

    # Every lost request times out into quarantine
    dut.cfg_tmo_tick.value = 100
    while bench.timeout_seen < lost:
        await bench.step()
        assert bench.cycle < quarantine_cycles + 4000, f"{bench.timeout_seen} of {lost} timeouts"
    dut.cfg_tmo_tick.value = 0
    assert bench.timeout_seen == lost, f"{bench.timeout_seen} timeouts for {lost} requests"

    # Held reads while the quarantined tags return
    bench.hold_responses = True
    for k in range(later_reads):
        bench.add(bench.maker.burst(False, IDS_MANY[k % 6], DSTS[k % 4], 6, 1))
    for _ in range(2 * quarantine_cycles + 2000):
        await bench.step()
        held = plain_reads_held(bench)
        assert held <= PLAIN_READ_TAGS, f"cycle {bench.cycle}: plain reads hold {held} read tags"
    assert held == PLAIN_READ_TAGS, f"plain reads hold {held} read tags after the quarantine"

    # The kept tags go to data atomics
    for k in range(kept):
        bench.add(bench.maker.atomic(k, DSTS[k % 4], 0x20, 3, line_source=bench.take_line))
    for _ in range(200):
        await bench.step()
    atomics = len(bench.outstanding[True]) - plain_reads_held(bench)
    assert atomics == kept, f"{atomics} of {kept} data atomics found a read tag"
    await bench.drain()
    assert bench.requests == lost + later_reads + kept, f"{bench.requests} requests"


@watchdog(40000)
async def quarantine_reserve(dut):
    """252 plain read tags quarantined, then held reads."""
    await quarantine_reserve_run(dut, "qreserve", every_tag=False)


@watchdog(40000)
async def quarantine_reserve_every_tag(dut):
    """Every read tag quarantined, then held reads."""
    await quarantine_reserve_run(dut, "qreserveall", every_tag=True)


# ----------------------------------------------------------------------------
# Stalled requests while quarantined tags return
# ----------------------------------------------------------------------------
class HoldMonitor:
    """Checks at each falling edge that a request refused at the edge before
    is still offered with the same header and line."""

    def __init__(self, bench):
        self.bench = bench
        self.held = None
        self.stalls = 0

    def check(self):
        dut = self.bench.dut
        valid = int(dut.trk_pack_req_valid.value)
        hdr = int(dut.trk_pack_req_hdr.value)
        line = int(dut.trk_pack_req_line.value)
        if self.held is not None:
            assert valid, f"cycle {self.bench.cycle}: stalled request withdrawn"
            assert (hdr, line) == self.held, (
                f"cycle {self.bench.cycle}: stalled request changed from header "
                f"{self.held[0]:#x} to {hdr:#x}"
            )
        self.held = (hdr, line) if valid and not self.bench.req_ready else None
        self.stalls += self.held is not None


async def quarantine_stall(dut, salt, reads):
    """Every tag of one class times out into the quarantine ring. New pieces
    then take tags as they leave quarantine while answered ones return to the
    free ring, and the packer refuses half of the requests. A refused request
    must keep its tag when a quarantined tag becomes ready behind it, and
    plain reads must get going again although only one quarantined tag is
    credited at a time."""
    tick = 40
    # Long enough that no tag leaves quarantine before every tag has timed out
    quarantine_cycles = 3000
    bench = Bench(dut, salt)
    bench.start_prob = 1.0
    bench.req_ready_prob = 0.5
    bench.r_ready_prob = 1.0
    bench.b_ready_prob = 1.0
    # Every answer leaves the peer well inside 2 x TMO_TICK - 16 cycles of its
    # start, so no answered tag can time out
    bench.rsp_prob = 1.0
    bench.rsp_delay = (2, 40)
    monitor = HoldMonitor(bench)
    await bench.start(tmo_tick=tick, quarantine=quarantine_cycles)

    # Fill every tag of the class with requests that are never answered. The
    # last four read tags, kept for data atomics, go to atomics behind all
    # plain reads, so no read tag is left outside the quarantine.
    def piece(k):
        kept = NUM_TAGS - PLAIN_READ_TAGS
        if reads and (NUM_TAGS - kept <= k < NUM_TAGS or (k > NUM_TAGS and k % 64 == 63)):
            return bench.maker.atomic(k, DSTS[k % 4], 0x20, 3, line_source=bench.take_line)
        return bench.maker.burst(not reads, IDS_MANY[k % 6], DSTS[k % 4], 7, 1,
                                 line_source=bench.take_line)

    added = 0
    for _ in range(30000):
        if added < NUM_TAGS and len(bench.pending_pieces) < 4 and bench.lines_needed(2):
            bench.add(piece(added))
            added += 1
        bench.lose_next = bench.requests < NUM_TAGS
        await bench.step()
        monitor.check()
        if bench.timeout_seen == NUM_TAGS:
            break
    assert bench.timeout_seen == NUM_TAGS, f"{bench.timeout_seen} of {NUM_TAGS} tags timed out"
    bench.lose_next = False

    # Answered traffic through the quarantine's release
    for k in range(600):
        while len(bench.pending_pieces) >= 4 or not bench.lines_needed(2):
            await bench.step()
            monitor.check()
        bench.add(piece(NUM_TAGS + k))
        await bench.step()
        monitor.check()
    for _ in range(3 * tick + 600):
        await bench.step()
        monitor.check()
    await bench.drain()
    assert bench.requests == NUM_TAGS + 600, f"{bench.requests} requests"
    assert monitor.stalls > 100, f"only {monitor.stalls} refused requests"


@watchdog(120000)
async def quarantine_stall_write(dut):
    """All write tags quarantined, then writes with a stalling packer."""
    await quarantine_stall(dut, "qstallw", reads=False)


@watchdog(120000)
async def quarantine_stall_read(dut):
    """All read tags, including the four kept for data atomics, quarantined,
    then reads and data atomics with a stalling packer."""
    await quarantine_stall(dut, "qstallr", reads=True)


# ----------------------------------------------------------------------------
# Registered sweep request
# ----------------------------------------------------------------------------
@watchdog(40000)
async def sweep_inspection_race(dut):
    """The sweep request leaves the tag tables one cycle after its tag was
    inspected. A response for a timed-out tag in the inspection cycle, or in
    the cycle before it, commits, and the request that follows must not
    complete the tag again or count a timeout."""
    tick = 40
    requests = 240
    bench = Bench(dut, "sweep-race")
    bench.start_prob = 1.0
    bench.error_status_prob = 0.0
    await bench.start(tmo_tick=tick)
    rng = bench.rng
    tables = {True: dut.u_rtags, False: dut.u_wtags}

    issued = 0
    decided = set()
    commits = {"inspect": 0, "before": 0}
    for _ in range(8000):
        bench.lose_next = True
        if issued < requests and len(bench.pending_pieces) < 2 and bench.lines_needed(1):
            write = rng.random() < 0.5
            axi_id = rng.choice([1, 2, 3])
            if rng.random() < 0.1:
                transaction = bench.maker.atomic(axi_id, DSTS[issued % 4], 0x20, 3,
                                                 line_source=bench.take_line)
            else:
                transaction = bench.maker.burst(write, axi_id, DSTS[issued % 4], 7, 1,
                                                line_source=bench.take_line)
            bench.add(transaction)
            issued += 1
        await bench.step()

        # Timed-out tags inspected in this cycle, or in the next one
        targets = []
        for read_tag, tags in tables.items():
            sweep = int(tags.sweep_q.value)
            if int(tags.sweep_free.value):
                targets.append((read_tag, sweep, "inspect"))
                if not int(tags.sweep_timeout.value):
                    targets.append((read_tag, (sweep + 1) % 256, "before"))
        actionable = []
        for read_tag, tag, mode in targets:
            # Only the latest request of the tag can still be outstanding
            latest = [c for c in bench.lost if (c.read_tag, c.tag) == (read_tag, tag)]
            candidate = latest[-1] if latest else None
            if candidate is None or id(candidate) in decided or candidate.start_cycle is None:
                continue
            # Still sent, with its timeout age saturated
            state = int(tables[read_tag].state_q[tag].value)
            age = int(tables[read_tag].age_q[tag].value)
            if state == 2 and age == 3:
                actionable.append((candidate, mode))
        if actionable:
            candidate, mode = rng.choice(actionable)
            decided.add(id(candidate))
            data = rng.getrandbits(2048) if candidate.piece.returns_data else 0
            bench.send_response(candidate, data=data)
            candidate.piece.outcome = 0
            candidate.piece.data = data
            commits[mode] += 1
        if issued >= requests and not bench.pending_pieces and bench.driving is None and \
                bench.timeout_seen + sum(commits.values()) >= len(bench.lost):
            break

    cocotb.log.info("%d timed-out requests, commits %s", len(bench.lost), commits)
    assert len(bench.lost) == requests, f"only {len(bench.lost)} requests were sent"
    assert commits["inspect"] > 5 and commits["before"] > 5, f"commits {commits}"
    await bench.drain()
    committed = sum(commits.values())
    assert bench.timeout_seen == len(bench.lost) - committed, (
        f"{bench.timeout_seen} timeouts for {len(bench.lost) - committed} timed-out tags"
    )


# ----------------------------------------------------------------------------
# Registered offer and delivery ports
# ----------------------------------------------------------------------------
def check_generations(bench):
    """Each use of a tag carries one generation more than its last use,
    starting at 0 after reset. Only valid while every tag that is taken also
    shows up as a request (no local failures, no data atomics)."""
    uses = {}
    for request in bench.taken:
        key = (request.read_tag, request.tag)
        count = uses.get(key, 0)
        assert request.gen == count % 16, (
            f"{'read' if request.read_tag else 'write'} tag {request.tag} use {count} "
            f"with generation {request.gen}, expected {count % 16}"
        )
        uses[key] = count + 1


def back_to_back(requests):
    return sum(1 for a, b in zip(requests, requests[1:]) if b.cycle == a.cycle + 1)


def fast_bench(dut, salt):
    bench = Bench(dut, salt)
    bench.piece_prob = 1.0
    bench.req_ready_prob = 1.0
    bench.r_ready_prob = 1.0
    bench.b_ready_prob = 1.0
    bench.rsp_prob = 1.0
    bench.rsp_delay = (1, 6)
    bench.error_status_prob = 0.0
    return bench


def plain_feeder(bench, depth=4):
    """One-piece reads and writes of many IDs, no errors, with `depth` pieces
    of each kind kept waiting."""
    made = [0]

    def feed():
        for write in (False, True):
            waiting = sum(1 for piece, _ in bench.pending_pieces if bool(piece.write) == write)
            while waiting < depth and bench.lines_needed(2):
                k = made[0]
                bench.add(bench.maker.burst(write, IDS_MANY[k % len(IDS_MANY)], DSTS[k % 4], 7,
                                            1, line_source=bench.take_line))
                made[0] += 1
                waiting += 1

    return feed


@watchdog(60000)
async def free_ring_refill(dut):
    """Every tag of both classes is taken while pieces keep waiting. When the
    responses return, each freed tag passes through the free ring and is
    handed out again at once, so allocation runs in back-to-back cycles while
    the ring runs empty and refills. Three rounds, each from an idle tracker,
    the later ones with every tag on the free ring."""
    bench = fast_bench(dut, "refill")
    await bench.start()
    feed = plain_feeder(bench)
    for round_index in range(3):
        if round_index:
            await bench.drain()
        bench.hold_responses = True
        last, still = -1, 0
        while still < 60:
            feed()
            await bench.step()
            still = still + 1 if bench.requests == last else 0
            last = bench.requests
        held_reads = len(bench.outstanding[True])
        held_writes = len(bench.outstanding[False])
        assert (held_reads, held_writes) == (PLAIN_READ_TAGS, NUM_TAGS), (
            f"round {round_index}: {held_reads} read and {held_writes} write tags held"
        )
        bench.hold_responses = False
        first = len(bench.taken)
        for _ in range(700):
            feed()
            await bench.step()
        released = bench.taken[first:]
        pairs = back_to_back(released)
        cocotb.log.info("round %d: %d requests after the release, %d back to back",
                        round_index, len(released), pairs)
        assert len(released) > 250, f"round {round_index}: only {len(released)} requests"
        assert pairs > 150, f"round {round_index}: only {pairs} requests back to back"
    check_generations(bench)
    await bench.drain()
    check_generations(bench)


@watchdog(60000)
async def quarantine_at_offer_load(dut):
    """Timed-out tags leave quarantine while allocation takes a tag in almost
    every cycle, so a quarantined tag becomes ready in the cycle the offer
    register is loaded with another tag. The ready tag is handed out next,
    never before QUARANTINE cycles, and with the next generation."""
    tick = 10
    quarantine_cycles = 60
    bench = fast_bench(dut, "qload")
    bench.start_prob = 1.0
    await bench.start(tmo_tick=tick, quarantine=quarantine_cycles)
    rng = bench.rng
    feed = plain_feeder(bench)
    completed = {}
    seen = [0]
    reused = [0]
    races = {True: 0, False: 0}
    quar_takes = {True: 0, False: 0}

    def watch():
        for read_tag, tags in ((True, dut.u_rtags), (False, dut.u_wtags)):
            if int(tags.cmp_valid.value) and int(tags.cmp_quar.value):
                completed[(read_tag, int(tags.cmp_tag.value))] = bench.cycle
            fire = int(tags.alloc_fire.value)
            if fire and int(tags.quar_arm.value):
                races[read_tag] += 1
            if fire and int(tags.quar_ready_q.value):
                quar_takes[read_tag] += 1
        for request in bench.taken[seen[0]:]:
            key = (request.read_tag, request.tag)
            if key in completed:
                gap = request.cycle - completed.pop(key)
                assert gap >= quarantine_cycles, f"tag {key} reused {gap} cycles after its timeout"
                reused[0] += 1
        seen[0] = len(bench.taken)

    # Most timed-out read tags are freed only after their quarantine has
    # passed and skip the quarantine ring, so the run is long enough for
    # over 20 quarantined read tags at any seed
    for _ in range(10000):
        feed()
        bench.lose_next = rng.random() < 0.08
        await bench.step()
        watch()
    bench.lose_next = False
    cocotb.log.info("quarantine ready at an allocation %s, quarantined tags taken %s, reused %d",
                    races, quar_takes, reused[0])
    assert races[True] > 5 and races[False] > 5, f"quarantine ready at an allocation: {races}"
    assert quar_takes[True] > 20 and quar_takes[False] > 20, f"quarantined takes {quar_takes}"
    assert reused[0] > 40, f"only {reused[0]} timed-out tags were reused"
    check_generations(bench)
    await bench.drain()
    check_generations(bench)


@watchdog(20000)
async def reset_quarantine_burst(dut):
    """Reads and writes wait at the end of the reset quarantine. The first
    request leaves in the cycle the specification gives, each class hands
    out tags 0, 1, 2 and so on with generation 0, and the first requests
    leave in consecutive cycles."""
    quarantine_cycles = 100
    count = 48
    bench = fast_bench(dut, "rq-burst")
    await bench.start(quarantine=quarantine_cycles)
    for k in range(count):
        bench.add(bench.maker.burst(k % 2 == 1, IDS_MANY[k % len(IDS_MANY)], DSTS[k % 4], 7, 1,
                                    line_source=bench.take_line))
    end = reset_first_request(lambda m: quarantine_cycles)
    while len(bench.taken) < count:
        await bench.step()
        assert bench.cycle < end + 400, f"only {len(bench.taken)} of {count} requests"
    first = bench.taken[0].cycle
    assert first == end, f"first request in cycle {first}, expected {end}"
    for read_tag in (True, False):
        handed = [(r.tag, r.gen) for r in bench.taken if r.read_tag == read_tag]
        expect = [(k, 0) for k in range(len(handed))]
        assert handed == expect, f"{'read' if read_tag else 'write'} tags {handed}"
    cycles = [r.cycle for r in bench.taken[:8]]
    assert cycles == list(range(end, end + 8)), f"first requests in cycles {cycles}"
    await bench.drain()


@watchdog(30000)
async def tail_pick_reserve(dut):
    """Plain reads hold every read tag but the four kept for data atomics, so
    the read slice waits while data atomics and writes pass it from the write
    slice. The tag tables must read the list tail of the write slice's ID for
    them, and every response keeps its ID's order."""
    bench = fast_bench(dut, "pick")
    bench.hold_responses = True
    await bench.start()
    for k in range(NUM_TAGS):
        bench.add(bench.maker.burst(False, 1 + k % 3, DSTS[k % 4], 7, 1))
    for _ in range(600):
        await bench.step()
    assert bench.requests == PLAIN_READ_TAGS, f"{bench.requests} plain reads went out"
    for k in range(24):
        if k % 6 == 5:
            bench.add(bench.maker.atomic(k, DSTS[k % 4], 0x20, 3, line_source=bench.take_line))
        else:
            bench.add(bench.maker.burst(True, 1 + k % 3, DSTS[k % 4], 7, 1,
                                        line_source=bench.take_line))
    for _ in range(300):
        await bench.step()
    reads = len(bench.outstanding[True])
    writes = len(bench.outstanding[False])
    assert (reads, writes) == (NUM_TAGS, 20), f"{reads} read and {writes} write requests held"
    await bench.drain()
    assert bench.requests == NUM_TAGS + 24


@watchdog(40000)
async def delivery_bypass(dut):
    """Few IDs, responses in random order and R and B ready at random, so
    completed tags are pushed into empty done and promoted rings in the cycle
    the delivery port register takes the head of the other ring or of the
    same one. Every response keeps its ID's order."""
    bench = Bench(dut, "dlv")
    bench.piece_prob = 1.0
    bench.req_ready_prob = 1.0
    bench.rsp_prob = 1.0
    bench.rsp_delay = (1, 12)
    bench.r_ready_prob = 0.7
    bench.b_ready_prob = 0.7
    await bench.start()
    bypass_fire = {"done": 0, "promoted": 0}

    def watch():
        for tags in (dut.u_rtags, dut.u_wtags):
            if not int(tags.dlv_fire.value):
                continue
            bypass_fire["done"] += int(tags.u_done_ring.bypass.value)
            bypass_fire["promoted"] += int(tags.u_prom_ring.bypass.value)

    feed, made = feeder(bench, 1500, ids=[1, 2, 3], dsts=DSTS, atomic_prob=0.0)
    while made[0] < 1500:
        feed()
        await bench.step()
        watch()
        assert bench.cycle < 30000, f"only {made[0]} transactions"
    cocotb.log.info("pushes into an empty ring during a delivery %s", bypass_fire)
    assert bypass_fire["done"] > 50 and bypass_fire["promoted"] > 50, bypass_fire
    await bench.drain()
