# ============================================================================
# tx_pack_tests.py : cocotb tests of dsl_tx_pack
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tx_pack_bench import CLOCK_NS, BenchError, TxPackBench, watchdog
from tx_pack_model import (
    BODY_QUANTA,
    OPC_RD,
    Message,
    OPC_RD_RSP,
    OPC_WR,
    OPC_WR_RSP,
    VC_MGT,
    VC_NAMES,
    VC_REQ,
    VC_RSP,
    VCS,
    make_request,
    make_response,
    plan_flits,
)

PLENTY = {vc: 1 << 20 for vc in VCS}


def header_positions(flits, messages):
    """(flit index, quantum) of each message's first quantum, found by
    matching the header quantum in the emitted bodies."""
    found = []
    for message in messages:
        spot = None
        for index, body in enumerate(flits):
            for position, quantum in enumerate(body):
                if quantum == message.quanta[0]:
                    spot = (index, position)
                    break
            if spot:
                break
        found.append(spot)
    return found


def rsp_of_length(bench, length, uid):
    """A read response of exactly `length` quanta."""
    nbytes = 8 * (length - 1)
    return make_response(OPC_RD_RSP if nbytes else OPC_WR_RSP, 0, max(nbytes, 1), uid & 0xFF, bench.rng)


def req_builder(opcode, length):
    """A request of exactly `length` quanta (RD is always 2)."""

    def build(rng, tag, line, line_value):
        nbytes = 8 * (length - 2) if opcode != OPC_RD else 8
        return make_request(opcode, rng.randrange(1 << 30) << 8, nbytes, tag, line, line_value, rng)

    return build


async def staged_then_credits(bench, credits, settle=24):
    """Let every queued message be staged, then give the credits, so the
    packer sees all of them at its first decision."""
    await bench.cycles(settle)
    if bench.flits:
        raise BenchError("flits emitted before any credit")
    bench.credits.update(credits)


def expect_exact(bench, plan):
    if bench.flits != plan:
        for index, (got, want) in enumerate(zip(bench.flits, plan)):
            if got != want:
                raise BenchError(
                    f"flit {index} differs from the packing model:\n got  {[hex(q) for q in got]}"
                    f"\n want {[hex(q) for q in want]}"
                )
        raise BenchError(f"{len(bench.flits)} flits emitted, the packing model gives {len(plan)}")


# ----------------------------------------------------------------------------
# Latency
# ----------------------------------------------------------------------------
@watchdog(4000)
async def idle_latency(dut):
    """A read request reaches pack_rply_valid within 3 stages when idle."""
    bench = TxPackBench(dut, "latency")
    await bench.start(PLENTY)
    await bench.cycles(10)
    results = {}
    for kind in ("RD", "WR"):
        bench.first_valid = None
        bench.add_request(kind)
        await bench.wait_idle(200)
        message = bench.accepted_log[VC_REQ][-1]
        results[kind] = bench.first_valid - message.accepted
    dut._log.info("idle latency, handshake to pack_rply_valid: %s cycles", results)
    bench.final_checks()
    if results.get("RD", 99) > 3:
        raise BenchError(f"read request latency {results.get('RD')} cycles, limit 3")
    if "WR" not in results:
        raise BenchError("write request never emitted")


# ----------------------------------------------------------------------------
# Header positions and completion rule
# ----------------------------------------------------------------------------
@watchdog(60000)
async def header_positions_req_rsp(dut):
    """A request or response header at every body position, placed behind a
    continuation of p quanta; a request never starts in quantum 14."""
    bench = TxPackBench(dut, "positions")
    await bench.start()
    bench.return_credits = False
    for follower in (VC_REQ, VC_RSP):
        for position in range(BODY_QUANTA):
            bench.flits.clear()
            first = rsp_of_length(bench, BODY_QUANTA + position, bench.next_uid())
            bench.add_response(first)
            if follower == VC_RSP:
                second = rsp_of_length(bench, 33, bench.next_uid())
                bench.add_response(second)
                queues = {VC_RSP: [first, second]}
            else:
                bench.add_request_built(req_builder(OPC_WR, 20))
                await bench.cycles(2)
                second = None
                queues = None
            await staged_then_credits(bench, {VC_REQ: 4, VC_RSP: 4, VC_MGT: 4})
            if second is None:
                second = bench.expected[VC_REQ][0]
                queues = {VC_RSP: [first], VC_REQ: [second]}
            await bench.wait_idle(400)
            expect_exact(bench, plan_flits(queues, {VC_REQ: 4, VC_RSP: 4, VC_MGT: 4}))
            spot = header_positions(bench.flits, [second])[0]
            fits = position <= (13 if follower == VC_REQ else 14)
            want = (1, position) if fits else (2, 0)
            if spot != want:
                raise BenchError(f"header at {spot}, expected {want} behind {position} quanta")
            bench.credits = {vc: 0 for vc in VCS}
    bench.final_checks()


@watchdog(30000)
async def header_positions_mgt(dut):
    """A management message behind a continuation of p quanta: it starts there
    when its four header quanta fit, otherwise at quantum 0 of the next body."""
    bench = TxPackBench(dut, "positions-mgt")
    await bench.start()
    bench.return_credits = False
    for position in range(BODY_QUANTA):
        bench.flits.clear()
        first = rsp_of_length(bench, BODY_QUANTA + position, bench.next_uid())
        bench.add_response(first)
        bench.add_management()
        before = bench.decided_count[VC_RSP]
        await staged_then_credits(bench, {VC_RSP: 1})
        # Management gets its credit in the cycle after the response started
        while bench.decided_count[VC_RSP] == before:
            await RisingEdge(dut.clk)
            bench.check()
        bench.credits[VC_MGT] = 1
        await bench.wait_idle(400)
        message = bench.accepted_log[VC_MGT][-1] if bench.accepted_log[VC_MGT] else None
        spot = header_positions(bench.flits, [message])[0] if message else None
        want = (1, position) if position <= 11 else (2, 0)
        if spot != want:
            raise BenchError(f"management header at {spot}, expected {want} behind {position}")
        bench.credits = {vc: 0 for vc in VCS}
    bench.final_checks()


@watchdog(30000)
async def one_completion_per_vc(dut):
    """A continuation that completes leaves no room for a second message of
    its VC that would also complete in the same body, and short messages of
    one VC go one per flit."""
    bench = TxPackBench(dut, "completion")
    await bench.start()
    bench.return_credits = False
    credits = {VC_REQ: 8, VC_RSP: 8, VC_MGT: 8}
    for position in (2, 5, 9, 12):
        # Request continuation then a short read request
        bench.flits.clear()
        bench.add_request_built(req_builder(OPC_WR, BODY_QUANTA + position))
        bench.add_request_built(req_builder(OPC_RD, 2))
        await staged_then_credits(bench, credits)
        queues = {VC_REQ: list(bench.expected[VC_REQ])}
        await bench.wait_idle(400)
        expect_exact(bench, plan_flits(queues, credits))
        if len(bench.flits) != 3 or bench.flits[2][0] != queues[VC_REQ][1].quanta[0]:
            raise BenchError("second request completed in the flit of the first")
        bench.credits = {vc: 0 for vc in VCS}

        # Response continuation then a write response
        bench.flits.clear()
        first = rsp_of_length(bench, BODY_QUANTA + position, bench.next_uid())
        second = rsp_of_length(bench, 1, bench.next_uid())
        bench.add_response(first)
        bench.add_response(second)
        await staged_then_credits(bench, credits)
        await bench.wait_idle(400)
        expect_exact(bench, plan_flits({VC_RSP: [first, second]}, credits))
        bench.credits = {vc: 0 for vc in VCS}

    # A stream of one-quantum responses, one per flit
    bench.flits.clear()
    bench.credits = dict(PLENTY)
    for _ in range(20):
        bench.add_response(rsp_of_length(bench, 1, bench.next_uid()))
    await bench.wait_idle(400)
    if len(bench.flits) != 20:
        raise BenchError(f"20 one-quantum responses took {len(bench.flits)} flits, expected 20")
    bench.final_checks()


@watchdog(30000)
async def priority_exact(dut):
    """Every VC staged at once: the bodies equal the packing model, with
    management first, then responses, then requests."""
    bench = TxPackBench(dut, "priority")
    await bench.start()
    bench.return_credits = False
    credits = {VC_REQ: 2, VC_RSP: 2, VC_MGT: 2}
    for round_ in range(12):
        bench.flits.clear()
        for _ in range(2):
            bench.add_request(bench.rng.choice(("RD", "WR", "WRP", "ATM")))
            bench.add_response()
            bench.add_management()
        await staged_then_credits(bench, credits)
        queues = {vc: bench.staged(vc) for vc in VCS}
        await bench.wait_idle(400)
        expect_exact(bench, plan_flits(queues, credits))
        bench.credits = {vc: 0 for vc in VCS}
    bench.final_checks()


# ----------------------------------------------------------------------------
# Credits and data
# ----------------------------------------------------------------------------
@watchdog(60000)
async def credits_exhausted(dut):
    """With no request credit, responses and management keep flowing; the
    requests go once credits return."""
    bench = TxPackBench(dut, "credits")
    await bench.start({VC_REQ: 0, VC_RSP: 3, VC_MGT: 1})
    bench.rply_ready = 0.8
    for _ in range(30):
        bench.add_request()
    for _ in range(60):
        bench.add_response()
    for _ in range(20):
        bench.add_management()
    for _ in range(1500):
        await RisingEdge(dut.clk)
        if not bench.expected[VC_RSP] and not bench.rsp.pending and bench.rsp.current is None \
                and not bench.mgt.pending and not bench.expected[VC_MGT]:
            break
    bench.check()
    if bench.delivered[VC_RSP] != 60 or bench.delivered[VC_MGT] != 20:
        raise BenchError(
            f"delivered {bench.delivered[VC_RSP]} responses and {bench.delivered[VC_MGT]} "
            "management messages while requests had no credit"
        )
    if bench.delivered[VC_REQ]:
        raise BenchError("a request went without a credit")
    bench.credits[VC_REQ] = 2
    await bench.wait_idle(3000)
    bench.final_checks()


@watchdog(60000)
async def credit_return_at_registered_start(dut):
    """The consume of a start leaves one cycle after the decision, so the
    packer takes it off the credits itself. With one credit, a second short
    message of the VC waits, and a credit returned in the cycle the first
    start is registered lets the second start in the next flit."""
    bench = TxPackBench(dut, "registered-start")
    await bench.start()
    bench.return_credits = False
    builders = {
        VC_REQ: lambda: [bench.add_request_built(req_builder(OPC_RD, 2)) for _ in range(2)],
        VC_RSP: lambda: [bench.add_response(rsp_of_length(bench, 1, bench.next_uid()))
                         for _ in range(2)],
        VC_MGT: lambda: [bench.add_management() for _ in range(2)],
    }
    for vc in (VC_REQ, VC_RSP, VC_MGT):
        for returned in (False, True):
            bench.flits.clear()
            builders[vc]()
            before = bench.decided_count[vc]
            await staged_then_credits(bench, {vc: 1})
            while bench.decided_count[vc] == before:
                await RisingEdge(dut.clk)
                bench.check()
            first = bench.decided_cycles[vc][-1]
            if returned:
                # The return reaches the counters in the cycle the consume leaves
                bench.credits[vc] += 1
                await bench.cycles(2)
                if bench.decided_count[vc] != before + 2 or bench.decided_cycles[vc][-1] != first + 1:
                    raise BenchError(
                        f"{VC_NAMES[vc]}: second start decided at "
                        f"{bench.decided_cycles[vc][before + 1:]}, expected cycle {first + 1}"
                    )
            else:
                await bench.cycles(12)
                if bench.decided_count[vc] != before + 1:
                    raise BenchError(f"{VC_NAMES[vc]}: second start without a credit")
                bench.credits[vc] += 1
            await bench.wait_idle(400)
            if bench.credits[vc] != 0:
                raise BenchError(f"{VC_NAMES[vc]}: {bench.credits[vc]} credits left, expected 0")
    bench.final_checks()


@watchdog(60000)
async def request_waits_for_data(dut):
    """Write requests whose lines cannot be read block neither responses nor
    management."""
    bench = TxPackBench(dut, "data")
    await bench.start(PLENTY)
    bench.rd_ready = 0.0
    for _ in range(10):
        bench.add_request("WR")
    for _ in range(40):
        bench.add_response()
    for _ in range(10):
        bench.add_management()
    for _ in range(1000):
        await RisingEdge(dut.clk)
        if bench.delivered[VC_RSP] == 40 and bench.delivered[VC_MGT] == 10:
            break
    bench.check()
    if bench.delivered[VC_RSP] != 40 or bench.delivered[VC_MGT] != 10:
        raise BenchError("responses or management blocked behind a request waiting for data")
    if bench.delivered[VC_REQ]:
        raise BenchError("a write request went without its line")
    bench.rd_ready = 1.0
    await bench.wait_idle(2000)
    bench.final_checks()


# ----------------------------------------------------------------------------
# Throughput
# ----------------------------------------------------------------------------
@watchdog(40000)
async def full_rate_writes(dut):
    """A saturated stream of 256-byte writes: one flit per cycle and the
    payload fraction of the packing model (88.0 percent)."""
    bench = TxPackBench(dut, "rate")
    await bench.start(PLENTY)
    count = 300
    for _ in range(count):
        bench.add_request_built(req_builder(OPC_WR, 34))
    await bench.wait_idle(4000)
    bench.final_checks()
    flits = len(bench.flits)
    span = bench.flit_cycles[-1] - bench.flit_cycles[0] + 1
    # Steady state: skip the first and last 20 flits
    window = bench.flit_cycles[20:-20]
    steady = (len(window) - 1) / (window[-1] - window[0])
    payload = count * 256 / (flits * 128)
    model = plan_flits({VC_REQ: _stream_of(count)}, PLENTY)
    predicted = count * 256 / (len(model) * 128)
    dut._log.info(
        "256-byte writes: %d flits in %d cycles, %.3f flits per cycle in steady state, "
        "payload %.1f %% (packing model %.1f %%)",
        flits,
        span,
        steady,
        100 * payload,
        100 * predicted,
    )
    if steady < 0.99:
        raise BenchError(f"steady-state rate {steady:.3f} flits per cycle, expected 1")
    if flits != len(model):
        raise BenchError(f"{flits} flits, the packing model gives {len(model)}")
    if payload < 0.85:
        raise BenchError(f"payload {payload:.3f} below the 85 percent target")


@watchdog(300000)
async def line_copy_decided_ahead(dut):
    """The copy into the line register is decided one cycle ahead from the
    release of the slot that holds it. A copy in the cycle of that release,
    a claim of the slot in its copy cycle and a read issued in the copy
    cycle are all exercised, and every write still carries its own line."""
    bench = TxPackBench(dut, "line-copy")
    await bench.start(PLENTY)
    bench.rply_ready = 0.9
    bench.rd_ready = 0.8
    seen = {"at_release": 0, "claimed": 0, "read": 0}

    async def count_cases():
        req = dut.u_ctl.u_req
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(req.copy_fire.value):
                continue
            if int(req.holds_data.value) & int(req.release_slots.value):
                seen["at_release"] += 1
            if int(req.claim_fire.value) and int(req.head_ptr_q.value) == int(req.copy_slot.value):
                seen["claimed"] += 1
            if int(req.read_fire.value):
                seen["read"] += 1

    counter = cocotb.start_soon(count_cases())
    for _ in range(300):
        bench.add_request(bench.rng.choice(("WR", "WR", "WRP", "ATM", "RD")))
    await bench.wait_idle(20000)
    # Saturated 256-byte writes: each line waits for the release of the one
    # before it
    bench.rd_ready = 1.0
    for _ in range(100):
        bench.add_request_built(req_builder(OPC_WR, 34))
    await bench.wait_idle(20000)
    counter.cancel()
    bench.final_checks()
    dut._log.info("line copies: %s", seen)
    if min(seen.values()) < 10:
        raise BenchError(f"line copy cases too rare: {seen}")


def _stream_of(count):
    """Messages of 34 quanta for the packing model, contents unused."""
    return [Message(VC_REQ, [1] * 34) for _ in range(count)]


# ----------------------------------------------------------------------------
# Random traffic
# ----------------------------------------------------------------------------
async def random_traffic(dut, salt, messages, rply_ready, rd_ready, offer_rate, credits=None):
    bench = TxPackBench(dut, salt)
    await bench.start(credits or {VC_REQ: 6, VC_RSP: 9, VC_MGT: 4})
    bench.rply_ready = rply_ready
    bench.rd_ready = rd_ready
    bench.offer_rate = offer_rate
    bench.req.gap, bench.rsp.gap, bench.mgt.gap = 0.3, 0.4, 0.85
    if credits:
        bench.return_delay = (5, 60)
    for _ in range(messages):
        choice = bench.rng.random()
        if choice < 0.45:
            bench.add_request()
        elif choice < 0.85:
            bench.add_response()
        else:
            bench.add_management()
    await bench.wait_idle(messages * 20)
    bench.offer_rate = 0.0
    await bench.cycles(20)
    bench.final_checks()
    dut._log.info(
        "%s: %d flits, delivered %s, %d credit returns",
        salt,
        len(bench.flits),
        bench.delivered,
        bench.returns_seen,
    )


@watchdog(200000)
async def random_backpressure(dut):
    """Random traffic on all three VCs with backpressure everywhere."""
    await random_traffic(dut, "random-a", 2000, 0.6, 0.7, 0.05)


@watchdog(200000)
async def random_light(dut):
    """Sparse random traffic with frequent credit returns (empty DATA flits)."""
    await random_traffic(dut, "random-b", 800, 0.9, 0.5, 0.3)


@watchdog(400000)
async def random_scarce_credits(dut):
    """One credit per VC returned after long delays, so the VCs take turns
    and the priority decides at almost every boundary."""
    await random_traffic(dut, "random-c", 800, 1.0, 1.0, 0.02, {VC_REQ: 1, VC_RSP: 1, VC_MGT: 1})


# ----------------------------------------------------------------------------
# Link loss
# ----------------------------------------------------------------------------
@watchdog(300000)
async def loss_mid_message(dut):
    """Link loss at random points, mostly in mid-message: the message in
    progress and every queued request and management message are dropped
    whole, every request tag is dropped once, every line freed once, and the
    next session starts at a message boundary."""
    bench = TxPackBench(dut, "loss")
    adv = {VC_REQ: 6, VC_RSP: 8, VC_MGT: 4}
    await bench.start(dict(adv))
    bench.rply_ready = 0.8
    bench.rd_ready = 0.8
    bench.offer_rate = 0.05
    bench.req.gap, bench.rsp.gap, bench.mgt.gap = 0.2, 0.5, 0.8
    losses = 0
    cut = {vc: 0 for vc in VCS}
    for round_ in range(30):
        for _ in range(90):
            choice = bench.rng.random()
            if choice < 0.5:
                bench.add_request(bench.rng.choice(("WR", "WR", "WRP", "RD", "ATM")))
            elif choice < 0.85:
                bench.add_response()
            else:
                bench.add_management()
        # Alternate between any message and a request in progress
        for _ in range(bench.rng.randint(5, 60)):
            await RisingEdge(dut.clk)
            bench.check()
        wanted = (None, VC_REQ, VC_RSP)[round_ % 3]
        for _ in range(400):
            progress = bench.parser.progress
            if progress is not None and wanted in (None, progress[0]):
                break
            await RisingEdge(dut.clk)
            bench.check()
        if bench.parser.progress is not None:
            cut[bench.parser.progress[0]] += 1
        bench.check()
        bench.loss_now = True
        bench.lnk_up = 0
        await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        bench.loss_now = False
        losses += 1
        for waited in range(300):
            await RisingEdge(dut.clk)
            bench.check()
            if bench.lnk_ready and not bench.loss_now:
                break
        else:
            state = {
                name: str(getattr(dut.u_ctl, name).value)
                for name in ("drain_q", "req_empty", "mgt_empty", "cont_active")
            }
            for name in ("state_q", "head_ptr_q", "load_ptr_q", "read_pipe0_q", "read_pipe1_q"):
                state[name] = str(getattr(dut.u_ctl.u_req, name).value)
            state["fifo"] = str(dut.u_ctl.u_req.fifo_pop_valid.value)
            state["rd"] = str(dut.pack_axi_rd_valid.value)
            raise BenchError(f"pack_lnk_ready stayed low after the loss: {state}")
        bench.check()
        bench.check_loss_cleanup()
        bench.returns_taken.clear()
        await bench.cycles(bench.rng.randint(1, 20))
        bench.credits = dict(adv)
        bench.lnk_up = 1
    bench.offer_rate = 0.0
    await bench.wait_idle(20000)
    bench.final_checks()
    dut._log.info(
        "%d losses, messages cut %s, %d requests dropped, delivered %s",
        losses,
        cut,
        len(bench.drops),
        bench.delivered,
    )
    if not bench.drops or cut[VC_REQ] < 3:
        raise BenchError(f"too few losses in mid-request: {cut}, {len(bench.drops)} drops")


async def lose_link(bench, settle_credits):
    """Loss for one cycle, wait for the clean-up, then bring the link back."""
    dut = bench.dut
    bench.loss_now = True
    bench.lnk_up = 0
    await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    bench.loss_now = False
    for _ in range(300):
        await RisingEdge(dut.clk)
        bench.check()
        if bench.lnk_ready:
            break
    else:
        raise BenchError("pack_lnk_ready stayed low after the loss")
    bench.check_loss_cleanup()
    bench.returns_taken.clear()
    await bench.cycles(3)
    bench.credits = dict(settle_credits)
    bench.lnk_up = 1


@watchdog(400000)
async def loss_every_cycle_of_burst(dut):
    """A burst of queued requests, with a loss in each cycle from the first
    request offered until the burst has left: no request of the burst is sent
    after the loss or cut by it, and every request not sent whole before it
    reports its tag exactly once."""
    bench = TxPackBench(dut, "burst-loss")
    adv = {VC_REQ: 8, VC_RSP: 8, VC_MGT: 4}
    await bench.start(dict(adv))
    bench.rply_ready = 0.9
    bench.rd_ready = 0.9
    kinds = ("WR", "RD", "WRP", "WR", "ATM", "RD", "WR", "WR")
    offsets = 0
    offset = 0
    while True:
        await bench.wait_idle(2000)
        before = len(bench.flits)
        for kind in kinds:
            bench.add_request(kind)
        bench.add_response()
        for _ in range(offset):
            await RisingEdge(dut.clk)
            bench.check()
        burst_done = bench.idle()
        dropped = len(bench.drops)
        await lose_link(bench, adv)
        offsets += 1
        if burst_done:
            break
        if offset > 0 and len(bench.drops) == dropped and len(bench.flits) == before:
            raise BenchError(f"loss {offset} cycles into the burst dropped and sent nothing")
        offset += 1
    await bench.wait_idle(4000)
    bench.final_checks()
    dut._log.info("%d loss points, %d requests dropped, delivered %s", offsets, len(bench.drops),
                  bench.delivered)
    if offsets < 20:
        raise BenchError(f"the burst left after {offsets} cycles, too few loss points")



@watchdog(400000)
async def loss_with_body_offered(dut):
    """The body leaves a flop, so it is still offered in the loss cycle, here
    against a ready that is always high. It is not taken: every request not
    sent whole is dropped with its tag, every response not sent whole is
    counted as flushed, and nothing is offered after the loss."""
    bench = TxPackBench(dut, "offered-loss")
    adv = {VC_REQ: 8, VC_RSP: 8, VC_MGT: 4}
    await bench.start(dict(adv))
    bench.rply_ready = 1.0
    bench.rd_ready = 0.9
    bench.req.gap, bench.rsp.gap, bench.mgt.gap = 0.1, 0.3, 0.9
    losses = 0
    while losses < 40:
        for _ in range(12):
            bench.add_request(bench.rng.choice(("WR", "RD", "WRP", "ATM")))
            bench.add_response()
        for _ in range(bench.rng.randint(4, 30)):
            await RisingEdge(dut.clk)
            bench.check()
        # A plan held now is in the body register in the loss cycle, because
        # the ready is always high
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.u_ctl.plan_valid.value):
                break
            if bench.idle():
                bench.add_request("WR")
                bench.add_response()
        await RisingEdge(dut.clk)
        refused = bench.refused_at_loss
        await lose_link(bench, adv)
        losses += 1
        if bench.refused_at_loss != refused + 1:
            raise BenchError(f"loss {losses}: no body offered against ready in the loss cycle")
        kept = [m for m in bench.loss_requests if m not in bench.drops]
        if kept:
            raise BenchError(f"loss {losses}: requests not sent whole and not dropped: {kept}")
        if bench.rsp_flush_reported != bench.rsp_lost:
            raise BenchError(
                f"loss {losses}: {bench.rsp_flush_reported} flushed responses reported, "
                f"{bench.rsp_lost} taken and not sent whole"
            )
        await bench.wait_idle(4000)
    bench.final_checks()
    dut._log.info("%d losses with a body offered, %d requests dropped, %d responses flushed",
                  losses, len(bench.drops), bench.rsp_lost)
    if not bench.drops or bench.rsp_lost == 0:
        raise BenchError("no request dropped or no response flushed")


@watchdog(400000)
async def credit_return_at_loss(dut):
    """A credit return offered in every cycle, with losses at random points:
    the ready stays high in loss cycles, where neither side takes the return,
    and every return taken with the link up leaves in exactly one body."""
    bench = TxPackBench(dut, "return-loss")
    adv = {VC_REQ: 6, VC_RSP: 9, VC_MGT: 4}
    await bench.start(dict(adv))
    bench.rply_ready = 0.7
    bench.offer_rate = 1.0
    bench.req.gap, bench.rsp.gap, bench.mgt.gap = 0.3, 0.4, 0.85
    for _ in range(40):
        for _ in range(bench.rng.randint(2, 8)):
            choice = bench.rng.random()
            if choice < 0.45:
                bench.add_request()
            elif choice < 0.85:
                bench.add_response()
            else:
                bench.add_management()
        await bench.cycles(bench.rng.randint(1, 25))
        await lose_link(bench, adv)
    bench.offer_rate = 0.0
    await bench.wait_idle(8000)
    bench.final_checks()
    dut._log.info(
        "%d returns sent, %d refused in a loss cycle, delivered %s",
        bench.returns_seen,
        bench.returns_refused_at_loss,
        bench.delivered,
    )
    if bench.returns_refused_at_loss < 10:
        raise BenchError(f"only {bench.returns_refused_at_loss} returns met a loss with the ready high")


@watchdog(200000)
async def release_under_backpressure(dut):
    """dsl_tx_rply stalls for long runs while every VC has messages staged,
    so the skid register fills and the release of a request slot waits for
    it to drain. Every message still arrives once and in order."""
    bench = TxPackBench(dut, "release-stall")
    await bench.start(PLENTY)
    bench.rd_ready = 0.8
    bench.req.gap, bench.rsp.gap, bench.mgt.gap = 0.0, 0.1, 0.5
    for _ in range(150):
        bench.add_request()
        bench.add_response()
        if bench.rng.random() < 0.3:
            bench.add_management()

    deferred = 0

    async def count_deferred():
        nonlocal deferred
        while True:
            await RisingEdge(dut.clk)
            fill = dut.u_ctl.u_fill
            held = int(fill.req_pend_q.value) or int(fill.rsp_pend_q.value)
            if held and not int(dut.u_ctl.skid_free_q.value):
                deferred += 1

    counter = cocotb.start_soon(count_deferred())
    stalls = 0
    while not bench.idle() and stalls < 200:
        bench.rply_ready = 0.0
        await bench.cycles(bench.rng.randint(3, 20))
        bench.rply_ready = 1.0
        await bench.cycles(bench.rng.randint(1, 4))
        stalls += 1
    bench.rply_ready = 0.8
    await bench.wait_idle(10000)
    counter.cancel()
    bench.final_checks()
    if deferred < 50:
        raise BenchError(f"a slot release waited on the skid register in only {deferred} cycles")
    dut._log.info("%d stalls, delivered %s", stalls, bench.delivered)

@watchdog(400000)
async def loss_counts_flushed_responses(dut):
    """Responses taken from the source and not handed on whole at a loss are
    reported on pack_evt_rsp_flush, once each and only at a loss."""
    bench = TxPackBench(dut, "rsp-flush")
    adv = {VC_REQ: 4, VC_RSP: 12, VC_MGT: 4}
    await bench.start(dict(adv))
    bench.rply_ready = 0.5
    bench.rsp.gap = 0.1
    losses = 0
    for round_ in range(60):
        for _ in range(12):
            if bench.rng.random() < 0.2:
                bench.add_request()
            bench.add_response(rsp_of_length(bench, bench.rng.choice((1, 2, 9, 17, 33)),
                                             bench.next_uid()))
        for _ in range(bench.rng.randint(3, 40)):
            await RisingEdge(dut.clk)
            bench.check()
        await lose_link(bench, adv)
        losses += 1
        await bench.cycles(4)
        if bench.rsp_flush_reported != bench.rsp_lost:
            raise BenchError(
                f"loss {losses}: {bench.rsp_flush_reported} flushed responses reported, "
                f"{bench.rsp_lost} taken and not sent whole"
            )
    bench.rsp.pending.clear()
    await bench.wait_idle(20000)
    bench.final_checks()
    if bench.rsp_flush_reported != bench.rsp_lost:
        raise BenchError("flushed responses reported outside a loss")
    dut._log.info("%d losses, %d responses flushed, at most %d at once", losses, bench.rsp_lost,
                  bench.rsp_lost_most)
    if bench.rsp_lost < 30 or bench.rsp_lost_most < 2:
        raise BenchError(f"too few flushed responses: {bench.rsp_lost}, most {bench.rsp_lost_most}")


@watchdog(60000)
async def loss_takes_presented_response(dut):
    """exe_pack_rsp_ready leaves a flop, so it can be high in the loss cycle.
    A response presented then to a free slot is taken and counted as flushed;
    one presented while the slot is full stays with the source and is sent in
    the next session."""
    bench = TxPackBench(dut, "loss-take")
    await bench.start()
    bench.return_credits = False
    none = {vc: 0 for vc in VCS}
    for slot_full in (False, True):
        if slot_full:
            accepted = bench.rsp.accepted
            bench.add_response(rsp_of_length(bench, 9, bench.next_uid()))
            await bench.cycles(8)
            if bench.rsp.accepted != accepted + 1:
                raise BenchError("response not staged ahead of the loss")
        accepted = bench.rsp.accepted
        lost = bench.rsp_lost
        flushed = bench.rsp_flush_reported
        # Offered in the loss cycle itself
        bench.add_response(rsp_of_length(bench, 9, bench.next_uid()))
        bench.loss_now = True
        bench.lnk_up = 0
        await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        bench.loss_now = False
        taken = bench.rsp.accepted - accepted
        if taken != (0 if slot_full else 1):
            raise BenchError(f"slot full {slot_full}: {taken} responses taken in the loss cycle")
        await bench.cycles(6)
        if bench.rsp_lost - lost != 1 or bench.rsp_flush_reported - flushed != 1:
            raise BenchError(
                f"slot full {slot_full}: {bench.rsp_flush_reported - flushed} flushed reported, "
                f"{bench.rsp_lost - lost} lost"
            )
        for _ in range(300):
            await RisingEdge(dut.clk)
            bench.check()
            if bench.lnk_ready:
                break
        else:
            raise BenchError("pack_lnk_ready stayed low after the loss")
        bench.check_loss_cleanup()
        await bench.cycles(3)
        bench.credits = {VC_REQ: 0, VC_RSP: 4, VC_MGT: 0}
        bench.lnk_up = 1
        await bench.wait_idle(400)
        bench.credits = dict(none)
    if bench.delivered[VC_RSP] != 1:
        raise BenchError(f"{bench.delivered[VC_RSP]} responses delivered, expected the one held")
    bench.final_checks()


@watchdog(100000)
async def loss_after_exact_fill(dut):
    """A request or response whose last quantum is the last of a body has
    been handed on whole once that body is taken: a later loss neither drops
    its tag nor counts it as flushed. The message starts at quantum 0 or
    behind a continuation of the other VC."""
    bench = TxPackBench(dut, "exact-fill")
    await bench.start()
    bench.return_credits = False
    none = {vc: 0 for vc in VCS}
    checked = 0
    for position in (0, 1, 6, 13):
        for second_vc in (VC_REQ, VC_RSP):
            first_vc = VC_RSP if second_vc == VC_REQ else VC_REQ
            length = BODY_QUANTA - position
            bench.flits.clear()

            # Continuation of the other VC, then the message that fills the body
            if position:
                if first_vc == VC_RSP:
                    bench.add_response(rsp_of_length(bench, BODY_QUANTA + position, bench.next_uid()))
                else:
                    bench.add_request_built(req_builder(OPC_WR, BODY_QUANTA + position))
            if second_vc == VC_REQ:
                bench.add_request_built(req_builder(OPC_RD if length == 2 else OPC_WR, length))
            else:
                bench.add_response(rsp_of_length(bench, length, bench.next_uid()))
            if position:
                before = bench.decided_count[first_vc]
                await staged_then_credits(bench, {first_vc: 1})
                while bench.decided_count[first_vc] == before:
                    await RisingEdge(dut.clk)
                    bench.check()
            else:
                await bench.cycles(24)
            bench.credits[second_vc] = 1
            await bench.wait_idle(400)
            message = bench.accepted_log[second_vc][-1]
            want = (1 if position else 0, position)
            spot = header_positions(bench.flits, [message])[0]
            if spot != want or len(bench.flits) != want[0] + 1:
                raise BenchError(
                    f"{length}-quantum {VC_NAMES[second_vc]} at {spot} in {len(bench.flits)} "
                    f"flits, expected {want} filling the last body"
                )

            dropped = len(bench.drops)
            flushed = bench.rsp_flush_reported
            await lose_link(bench, none)
            await bench.cycles(4)
            if len(bench.drops) != dropped:
                raise BenchError(f"a loss after the body dropped {len(bench.drops) - dropped} tags")
            if bench.rsp_flush_reported != flushed or bench.rsp_lost != 0:
                raise BenchError(
                    f"a loss after the body reported {bench.rsp_flush_reported - flushed} "
                    "flushed responses, none was left"
                )
            checked += 1
    bench.final_checks()
    dut._log.info("%d bodies filled exactly, each followed by a loss", checked)


@watchdog(100000)
async def link_ready_low_while_queued(dut):
    """pack_lnk_ready stays low while one or two messages of any VC wait in
    the packer for a credit, and rises after a loss once they are gone."""
    bench = TxPackBench(dut, "lnk-ready")
    await bench.start()
    bench.return_credits = False
    none = {vc: 0 for vc in VCS}
    adders = {VC_REQ: bench.add_request, VC_RSP: bench.add_response, VC_MGT: bench.add_management}
    for vc in (VC_MGT, VC_RSP, VC_REQ):
        for count in (1, 2):
            for _ in range(count):
                adders[vc]()
            await bench.cycles(24)
            for _ in range(40):
                await RisingEdge(dut.clk)
                bench.check()
                if bench.lnk_ready:
                    raise BenchError(
                        f"pack_lnk_ready high with {count} {VC_NAMES[vc]} messages queued"
                    )
            bench.credits[vc] = count
            await bench.wait_idle(400)
            await lose_link(bench, none)
    bench.final_checks()


# ----------------------------------------------------------------------------
# Retrain and reset
# ----------------------------------------------------------------------------
@watchdog(200000)
async def retrain_pause(dut):
    """lnk_up falls without a loss, often in mid-message: nothing is offered
    while it is low, and every message still arrives once and in order."""
    bench = TxPackBench(dut, "retrain")
    await bench.start({VC_REQ: 6, VC_RSP: 8, VC_MGT: 4})
    bench.rply_ready = 0.8
    bench.offer_rate = 0.05
    bench.req.gap, bench.rsp.gap, bench.mgt.gap = 0.2, 0.4, 0.8
    for _ in range(400):
        choice = bench.rng.random()
        if choice < 0.5:
            bench.add_request()
        elif choice < 0.85:
            bench.add_response()
        else:
            bench.add_management()
    pauses = 0
    while not bench.idle() and pauses < 40:
        await bench.cycles(bench.rng.randint(3, 40))
        bench.lnk_up = 0
        await bench.cycles(bench.rng.randint(1, 30))
        bench.lnk_up = 1
        pauses += 1
    bench.offer_rate = 0.0
    await bench.wait_idle(10000)
    bench.final_checks()
    dut._log.info("%d pauses, delivered %s", pauses, bench.delivered)


@watchdog(200000)
async def reset_mid_traffic(dut):
    """Reset asserted between clock edges in mid-traffic; after it every
    output is idle, and requests offered in the first cycle after reset are
    sent whole."""
    bench = TxPackBench(dut, "reset-a")
    await bench.start(PLENTY)
    bench.rply_ready = 0.7
    for _ in range(80):
        bench.add_request()
        bench.add_response()
    await bench.cycles(bench.rng.randint(30, 60))
    # The sources stop with the reset, as the whole block is reset together
    bench.stopped = True
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(CLOCK_NS / 4, unit="ns")
    for name in ("pack_rply_valid", "pack_axi_rd_valid", "trk_pack_req_ready", "exe_pack_rsp_ready",
                 "mgt_pack_ready", "pack_trk_start", "pack_trk_drop", "pack_axi_line_free"):
        if int(getattr(dut, name).value):
            raise BenchError(f"{name} high during reset")
    if int(dut.pack_crd_consume.value):
        raise BenchError("credit consumed during reset")

    after = TxPackBench(dut, "reset-b")
    after.add_request("RD")
    after.add_request("WR")
    after.add_response()
    after.add_management()
    await after.start(PLENTY, clock=False)
    for _ in range(60):
        after.add_request()
        after.add_response()
        after.add_management()
    await after.wait_idle(5000)
    after.final_checks()
    first = after.accepted_log[VC_REQ][0].accepted
    dut._log.info("first request after reset accepted in cycle %d after release", first)
