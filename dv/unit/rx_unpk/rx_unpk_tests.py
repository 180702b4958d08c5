# ============================================================================
# rx_unpk_tests.py : cocotb tests of dsl_rx_unpk
# ============================================================================

from collections import Counter

import cocotb

from rx_unpk_bench import BenchError, UnpkBench, delivery_edges, watchdog
from rx_unpk_model import (
    BAD_REQ_KINDS,
    BAD_RSP_KINDS,
    BODY_QUANTA,
    HEADER_QUANTA,
    OPC_RD,
    OPC_RD_RSP,
    OPC_WR,
    OPC_WR_RSP,
    OPC_WRP,
    VC_MGT,
    VC_REQ,
    VC_RSP,
    VCS,
    Flit,
    Packer,
    all_start_spots,
    bad_management,
    bad_request,
    bad_response,
    expected_deliveries,
    make_management,
    make_request,
    make_response,
    new_rng,
    random_messages,
)


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def check_rules(flits):
    """Independent walk of the packing rules over a list of flits."""
    for number, flit in enumerate(flits):
        starts = Counter(message.vc for message, _ in flit.starts)
        completes = Counter(message.vc for message in flit.completes)
        for message, pos in flit.starts:
            if pos + HEADER_QUANTA[message.vc] > BODY_QUANTA:
                raise BenchError(f"flit {number}: header of {message.note} at {pos} does not fit")
        if any(count > 1 for count in starts.values()):
            raise BenchError(f"flit {number}: two starts of one VC")
        if any(count > 1 for count in completes.values()):
            raise BenchError(f"flit {number}: two completions of one VC")


def pack_sequence(messages, rng, credit=True):
    """Concatenate messages into bodies in the given order, padding the end."""
    flits = []
    quanta = []
    spots = []
    for message in messages:
        spots.append((message, len(quanta)))
        quanta += message.quanta
    count = (len(quanta) + BODY_QUANTA - 1) // BODY_QUANTA
    for index in range(count):
        body = quanta[index * BODY_QUANTA : (index + 1) * BODY_QUANTA]
        body += [0] * (BODY_QUANTA - len(body))
        cvc, ccnt = (rng.choice(VCS), rng.getrandbits(8)) if credit and rng.random() < 0.5 else (0, 0)
        flits.append(Flit(body, cvc, ccnt))
    for message, start in spots:
        flits[start // BODY_QUANTA].starts.append((message, start % BODY_QUANTA))
        flits[(start + len(message) - 1) // BODY_QUANTA].completes.append(message)
    check_rules(flits)
    return flits


def mark_done(arrival, flit):
    for message in flit.completes:
        message.done_edge = arrival
        message.edges = delivery_edges(flit, message)


def check_latency(bench, expected):
    for vc in VCS:
        for message, delivery in zip(expected[vc], bench.got[vc]):
            want = getattr(message, "done_edge", None)
            if want is not None and delivery.edge - want != message.edges:
                raise BenchError(
                    f"{message.note}: delivered {delivery.edge - want} edges after its last flit"
                )


async def send_flits(bench, flits, rng, burst=0.6, max_gap=2):
    for flit in flits:
        arrival = await bench.send(flit)
        mark_done(arrival, flit)
        if rng.random() > burst:
            await bench.idle(rng.randint(1, max_gap))


def message_of_length(vc, length, rng):
    """A conforming message of exactly `length` quanta."""
    if vc == VC_REQ:
        if length == 2:
            return make_request(rng, opcode=OPC_RD)
        return make_request(rng, opcode=OPC_WR, nbytes=8 * (length - 2), offset=0)
    if vc == VC_RSP:
        if length == 1:
            return make_response(rng, opcode=OPC_WR_RSP)
        return make_response(rng, opcode=OPC_RD_RSP, status=0, nbytes=8 * (length - 1), offset=0)
    assert length == 5
    return make_management(rng)


def spilling_message(vc, length, rng):
    """A conforming message of exactly `length` quanta at a random line offset."""
    if vc == VC_REQ:
        data = length - 2
        offset = 8 * rng.randint(0, 32 - data)
        return make_request(rng, opcode=OPC_WR, nbytes=8 * data, offset=offset)
    if vc == VC_RSP:
        data = length - 1
        offset = 8 * rng.randint(0, 32 - data)
        return make_response(rng, opcode=OPC_RD_RSP, status=0, nbytes=8 * data, offset=offset)
    assert length == 5
    return make_management(rng)


def window_sequence(vc, opcode, extra, span, end, rng):
    """A message of `vc` whose last quantum falls at body position `end` of
    the flit `span` flits after its start, behind a message of another VC
    that sets its start position, and followed by a management message when
    it fits. Empty when no start position gives that end."""
    # Start position and data length that put the last quantum at `end`
    choices = []
    for pos in range(BODY_QUANTA - HEADER_QUANTA[vc] + 1):
        length = (span - 1) * BODY_QUANTA + end + 1 - pos
        if 1 <= length - extra <= 32:
            choices.append((pos, length - extra))
    if not choices:
        return []
    pos, data = rng.choice(choices)
    offset = 8 * rng.randint(0, 32 - data)
    if vc == VC_REQ:
        target = make_request(rng, opcode=opcode, nbytes=8 * data, offset=offset)
    else:
        target = make_response(rng, opcode=opcode, status=0, nbytes=8 * data, offset=offset)
    sequence = []
    if pos:
        lead_vc = VC_RSP if vc == VC_REQ else VC_REQ
        sequence.append(message_of_length(lead_vc, BODY_QUANTA + pos, rng))
    first = len(sequence[0]) if pos else 0
    sequence.append(target)
    if BODY_QUANTA - 1 - end >= HEADER_QUANTA[VC_MGT]:
        sequence.append(make_management(rng))
    last = first + len(target) - 1
    assert last % BODY_QUANTA == end, "setup missed the end position"
    assert last // BODY_QUANTA - first // BODY_QUANTA == span - 1, "setup missed the span"
    return sequence


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@watchdog(40000)
async def header_positions(dut):
    """Every VC at every header position, completing and spilling, after a
    continuation of exactly that many quanta; the delivery latency is fixed."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "positions")
    expected = {vc: [] for vc in VCS}
    all_flits = []
    for vc, pos, completes in sorted(all_start_spots()):
        room = BODY_QUANTA - pos
        if vc == VC_MGT:
            length = 5
        elif completes:
            length = rng.randint(HEADER_QUANTA[vc], room)
        else:
            longest = 34 if vc == VC_REQ else 33
            length = rng.randint(room + 1, min(room + 20, longest))
        target = message_of_length(vc, length, rng)
        sequence = []
        if pos:
            lead_vc = VC_RSP if vc != VC_RSP else VC_REQ
            sequence.append(message_of_length(lead_vc, BODY_QUANTA + pos, rng))
        sequence.append(target)
        # A follower of another VC takes some of the space left
        left = room - length
        used = {message.vc for message in sequence}
        others = [other for other in (VC_RSP, VC_REQ) if other not in used]
        if completes and others and left >= 2 and rng.random() < 0.7:
            other = others[0]
            sequence.append(message_of_length(other, rng.randint(2, left + 10), rng))
        flits = pack_sequence(sequence, rng)
        starts = [(message.vc, spot) for flit in flits for message, spot in flit.starts]
        assert (vc, pos) in starts, f"setup did not place VC {vc} at {pos}"
        for message in sequence:
            expected[message.vc].append(message)
        all_flits += flits
        await send_flits(bench, flits, rng, burst=1.0)
        await bench.idle(4)
    await bench.drain()
    _, _, credits = expected_deliveries(all_flits)
    bench.check(expected, malformed=0, credits=credits)
    check_latency(bench, expected)
    total = sum(len(expected[vc]) for vc in VCS)
    dut._log.info(f"{len(all_start_spots())} start spots, {total} messages, {len(all_flits)} flits")


@watchdog(200000)
async def random_stream(dut):
    """Random streams of all three VCs, random placement and padding, flits
    back to back or with gaps, credit fields on half of the flits."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "stream")
    packer = Packer(rng, stop_chance=0.08)
    for message in random_messages(rng, 1500):
        packer.push(message)
    flits = []
    while packer.pending():
        flits.append(packer.next_flit())
    check_rules(flits)
    await send_flits(bench, flits, rng)
    await bench.drain()
    expected, malformed, credits = expected_deliveries(flits)
    bench.check(expected, malformed=malformed, credits=credits)
    check_latency(bench, expected)
    spots = all_start_spots()
    missing = spots - packer.coverage
    dut._log.info(f"{len(flits)} flits, start spots hit {len(spots) - len(missing)} of {len(spots)}")
    if len(missing) > len(spots) // 10:
        raise BenchError(f"random packing missed {len(missing)} start spots: {sorted(missing)[:10]}")


@watchdog(200000)
async def malformed_messages(dut):
    """Requests with bad fields arrive with err, responses as SLVERR,
    management messages with a zero opcode, unlisted opcodes and short
    lengths end the body; every one is counted."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "malformed")
    packer = Packer(rng, stop_chance=0.08, junk_chance=0.08)
    for index in range(700):
        choice = rng.random()
        if choice < 0.08:
            packer.push(bad_request(rng, rng.choice(BAD_REQ_KINDS)))
        elif choice < 0.16:
            packer.push(bad_response(rng, rng.choice(BAD_RSP_KINDS)))
        elif choice < 0.20:
            packer.push(bad_management(rng, rng.choice([4, 6, 7, 12])))
        else:
            packer.push(random_messages(rng, 1)[0])
    flits = []
    while packer.pending():
        flits.append(packer.next_flit())
    check_rules(flits)
    await send_flits(bench, flits, rng)
    await bench.drain(40)
    expected, malformed, credits = expected_deliveries(flits)
    bench.check(expected, malformed=malformed, credits=credits)
    check_latency(bench, expected)
    dut._log.info(f"{len(flits)} flits, {malformed} malformed")


@watchdog(20000)
async def rule_violations(dut):
    """Flits that break the packing rules: the offending message is dropped
    and counted, and parsing recovers at the next clean flit."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "rules")
    expected = {vc: [] for vc in VCS}
    count = 0

    def body(*messages):
        quanta = [q for message in messages for q in message.quanta]
        return quanta + [0] * (BODY_QUANTA - len(quanta))

    async def clean():
        good = [make_response(rng, opcode=OPC_WR_RSP), make_request(rng, opcode=OPC_RD)]
        flit = Flit(body(*good), 0, 0)
        flit.completes = good
        mark_done(await bench.send(flit), flit)
        expected[VC_RSP].append(good[0])
        expected[VC_REQ].append(good[1])
        await bench.idle(3)

    # Two responses start in one flit
    first = make_response(rng, opcode=OPC_WR_RSP)
    second = make_response(rng, opcode=OPC_WR_RSP)
    flit = Flit(body(first, second), 0, 0)
    flit.completes = [first]
    mark_done(await bench.send(flit), flit)
    expected[VC_RSP].append(first)
    count += 1
    await clean()

    # A response continues and completes, a second one completes behind it
    long_rsp = message_of_length(VC_RSP, 20, rng)
    short_rsp = message_of_length(VC_RSP, 2, rng)
    await bench.send(Flit(long_rsp.quanta[:15], 0, 0))
    quanta = long_rsp.quanta[BODY_QUANTA:] + short_rsp.quanta
    flit = Flit(quanta + [0] * (BODY_QUANTA - len(quanta)), 0, 0)
    flit.completes = [long_rsp]
    mark_done(await bench.send(flit), flit)
    expected[VC_RSP].append(long_rsp)
    count += 1
    await clean()

    # A request header starts in the last quantum
    filler = message_of_length(VC_RSP, 14, rng)
    stray = make_request(rng, opcode=OPC_RD)
    flit = Flit(filler.quanta + stray.quanta[:1], 0, 0)
    flit.completes = [filler]
    mark_done(await bench.send(flit), flit)
    expected[VC_RSP].append(filler)
    count += 1
    await clean()

    # Four starts in one flit
    four = [make_response(rng, opcode=OPC_WR_RSP), make_request(rng, opcode=OPC_RD),
            make_management(rng), make_response(rng, opcode=OPC_WR_RSP)]
    flit = Flit(body(*four), 0, 0)
    flit.completes = four[:3]
    mark_done(await bench.send(flit), flit)
    expected[VC_RSP].append(four[0])
    expected[VC_REQ].append(four[1])
    expected[VC_MGT].append(four[2])
    count += 1
    await clean()

    # A second request starts and runs on; its continuation is discarded
    read = make_request(rng, opcode=OPC_RD)
    write = message_of_length(VC_REQ, 20, rng)
    flit = Flit((read.quanta + write.quanta)[:BODY_QUANTA], 0, 0)
    flit.completes = [read]
    mark_done(await bench.send(flit), flit)
    expected[VC_REQ].append(read)
    tail = write.quanta[13:]
    after = make_response(rng, opcode=OPC_WR_RSP)
    flit = Flit(tail + after.quanta + [0] * (BODY_QUANTA - len(tail) - 1), 0, 0)
    flit.completes = [after]
    mark_done(await bench.send(flit), flit)
    expected[VC_RSP].append(after)
    count += 1
    await clean()

    await bench.drain()
    bench.check(expected, malformed=count)
    check_latency(bench, expected)


@watchdog(200000)
async def link_loss(dut):
    """Losses at random points of random streams, many in mid-message and
    some in the cycle of a flit. A message is delivered exactly when its
    last flit arrived three or more edges before the loss."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "loss")
    sent_all = []
    for session in range(60):
        packer = Packer(rng, stop_chance=0.1)
        for message in random_messages(rng, rng.randint(2, 30)):
            packer.push(message)
        flits = []
        while packer.pending():
            flits.append(packer.next_flit())
        cut = rng.randint(0, len(flits))
        sent = []
        mode = rng.choice(["gap", "with", "near", "none"])
        for index, flit in enumerate(flits[:cut]):
            last = index == cut - 1
            arrival = await bench.send(flit, loss=(last and mode == "with"))
            sent.append((arrival, flit))
            if rng.random() < 0.3 and not last:
                await bench.idle(rng.randint(1, 2))
        if mode == "near":
            await bench.idle(rng.randint(0, 1))
            await bench.loss()
        elif mode == "gap":
            await bench.idle(rng.randint(3, 5))
            await bench.loss()
        elif mode == "none":
            # The stream is completed, no loss
            for flit in flits[cut:]:
                sent.append((await bench.send(flit), flit))
        sent_all += sent
        await bench.idle(rng.randint(0, 4))
    await bench.drain()

    # A loss at edge L stops the flits that arrived at L - 2 to L, which can
    # belong to the session before it
    expected = {vc: [] for vc in VCS}
    credits = []
    losses = set(bench.losses)
    for arrival, flit in sent_all:
        if flit.cvc and arrival not in losses:
            credits.append((flit.cvc, flit.ccnt))
        mark_done(arrival, flit)
        for message in flit.completes:
            if not any(edge in losses for edge in range(arrival, arrival + message.edges + 1)):
                expected[message.vc].append(message)
    bench.check(expected, malformed=0, credits=credits)
    check_latency(bench, expected)
    dut._log.info(f"{len(bench.losses)} losses, {sum(len(v) for v in expected.values())} messages")


@watchdog(100000)
async def reset_mid_traffic(dut):
    """rst_n in the middle of messages, with a new stream from the first
    cycle after reset. Messages whose last flit arrived two or more edges
    before the reset are delivered, later ones are lost, and the new stream
    is parsed from a message boundary."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "reset")
    expected = {vc: [] for vc in VCS}
    credits = []
    for session in range(40):
        packer = Packer(rng, stop_chance=0.1)
        for message in random_messages(rng, rng.randint(2, 25)):
            packer.push(message)
        flits = []
        while packer.pending():
            flits.append(packer.next_flit())
        cut = rng.randint(1, len(flits))
        sent = []
        for flit in flits[:cut]:
            sent.append((await bench.send(flit), flit))
            if rng.random() < 0.3:
                await bench.idle(rng.randint(1, 2))
        await bench.idle(rng.randint(0, 3))
        last = await bench.reset(rng.randint(1, 3))
        for arrival, flit in sent:
            if flit.cvc and arrival <= last:
                credits.append((flit.cvc, flit.ccnt))
            mark_done(arrival, flit)
            for message in flit.completes:
                if arrival + message.edges <= last:
                    expected[message.vc].append(message)
    # The last stream runs to its end
    packer = Packer(rng, stop_chance=0.1)
    for message in random_messages(rng, 30):
        packer.push(message)
    flits = []
    while packer.pending():
        flits.append(packer.next_flit())
    await send_flits(bench, flits, rng)
    await bench.drain()
    tail, _, tail_credits = expected_deliveries(flits)
    for vc in VCS:
        expected[vc] += tail[vc]
    bench.check(expected, malformed=0, credits=credits + tail_credits)
    check_latency(bench, expected)


@watchdog(100000)
async def start_meets_continuation(dut):
    """Chains of messages of one VC that each run into the next flit, from
    every start position and at random line offsets. Sent back to back, the
    start of each message is written at the edge at which its own
    continuation arrives; sent with gaps, the two are written apart."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "meet")
    expected = {vc: [] for vc in VCS}
    all_flits = []
    meetings = 0
    longest = {VC_REQ: 34, VC_RSP: 33, VC_MGT: 5}
    for vc in (VC_REQ, VC_RSP, VC_MGT):
        spill_spots = sorted(pos for spot_vc, pos, completes in all_start_spots()
                             if spot_vc == vc and not completes)
        for pos in spill_spots:
            for gaps in (False, True):
                sequence = []
                if pos:
                    lead_vc = VC_RSP if vc != VC_RSP else VC_REQ
                    sequence.append(message_of_length(lead_vc, BODY_QUANTA + pos, rng))
                spot = pos
                for _ in range(3):
                    room = BODY_QUANTA - spot
                    if room < HEADER_QUANTA[vc] or room + 1 > longest[vc]:
                        break
                    length = 5 if vc == VC_MGT else rng.randint(room + 1, longest[vc])
                    sequence.append(spilling_message(vc, length, rng))
                    spot = (spot + length) % BODY_QUANTA
                    if vc == VC_MGT:
                        break
                flits = pack_sequence(sequence, rng)
                arrivals = []
                for flit in flits:
                    arrival = await bench.send(flit)
                    mark_done(arrival, flit)
                    arrivals.append(arrival)
                    if gaps:
                        await bench.idle(rng.randint(1, 2))
                for index, flit in enumerate(flits[:-1]):
                    runs_on = [message for message, _ in flit.starts if message not in flit.completes]
                    if runs_on and runs_on[0].vc == vc and arrivals[index + 1] == arrivals[index] + 1:
                        meetings += 1
                for message in sequence:
                    expected[message.vc].append(message)
                all_flits += flits
                await bench.idle(4)
    await bench.drain()
    _, _, credits = expected_deliveries(all_flits)
    bench.check(expected, malformed=0, credits=credits)
    check_latency(bench, expected)
    if meetings < 30:
        raise BenchError(f"only {meetings} starts met their continuation")
    dut._log.info(f"{len(all_flits)} flits, {meetings} starts met their continuation")


@watchdog(200000)
async def continuation_window(dut):
    """Requests (with and without mask quanta) and read responses spanning two
    and three flits, whose last quantum falls at every body position, with a
    message of another VC behind them in the same flit. The window mask of a
    continuation is decoded from the next parse state a cycle ahead, so it
    must keep the quanta past the data end out of the line, with the flits
    sent back to back and with gaps."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "window")
    expected = {vc: [] for vc in VCS}
    all_flits = []
    cases = 0
    kinds = [(VC_REQ, OPC_WR, 2), (VC_REQ, OPC_WRP, 6), (VC_RSP, OPC_RD_RSP, 1)]
    for vc, opcode, extra in kinds:
        for span in (2, 3):
            for end in range(BODY_QUANTA):
                for gaps in (False, True):
                    sequence = window_sequence(vc, opcode, extra, span, end, rng)
                    if not sequence:
                        continue
                    flits = pack_sequence(sequence, rng)
                    for message in sequence:
                        expected[message.vc].append(message)
                    all_flits += flits
                    await send_flits(bench, flits, rng, burst=0.0 if gaps else 1.0)
                    await bench.idle(rng.randint(0, 3))
                    cases += 1
    await bench.drain()
    _, _, credits = expected_deliveries(all_flits)
    bench.check(expected, malformed=0, credits=credits)
    check_latency(bench, expected)
    if cases < 150:
        raise BenchError(f"only {cases} continuation cases were set up")
    dut._log.info(f"{cases} continuation cases, {len(all_flits)} flits")


@watchdog(200000)
async def loss_meets_continuation(dut):
    """A loss in the cycle of a flit that starts a message running on, in the
    cycle of its continuation, or one cycle after its start, followed after
    zero to two idle cycles by a message that runs into the next flit and
    ends at every body position. The line range is formed from the parse
    state without the loss gate, so the range of the loss cycle must never
    be written and the first continuation after the loss must take its own
    range."""
    bench = UnpkBench(dut)
    await bench.start()
    rng = new_rng(cocotb.RANDOM_SEED, "loss_range")
    sent_all = []
    cases = 0
    longest = {VC_REQ: 34, VC_RSP: 33}
    kinds = {VC_REQ: (OPC_WR, 2), VC_RSP: (OPC_RD_RSP, 1)}
    for vc in (VC_REQ, VC_RSP):
        opcode, extra = kinds[vc]
        for end in range(BODY_QUANTA):
            for mode in ("start", "continuation", "after"):
                # Cut stream: a lead message filling the first flit and the
                # start of the second, then a message running over three flits
                lead_vc = VC_RSP if vc == VC_REQ else VC_REQ
                pos = rng.randint(0, BODY_QUANTA - HEADER_QUANTA[vc])
                length = rng.randint(2 * BODY_QUANTA + 1 - pos, longest[vc])
                cut = pack_sequence([message_of_length(lead_vc, BODY_QUANTA + pos, rng),
                                     spilling_message(vc, length, rng)], rng)
                count = 3 if mode == "continuation" else 2
                for index, flit in enumerate(cut[:count]):
                    loss = mode != "after" and index == count - 1
                    sent_all.append((await bench.send(flit, loss=loss), flit))
                if mode == "after":
                    await bench.loss()
                await bench.idle(rng.randint(0, 2))

                # New stream straight after the loss
                sequence = window_sequence(vc, opcode, extra, 2, end, rng)
                for flit in pack_sequence(sequence, rng):
                    sent_all.append((await bench.send(flit), flit))
                await bench.idle(rng.randint(0, 3))
                cases += 1
    await bench.drain()

    # A message is delivered when no loss falls between its last flit and
    # its delivery
    expected = {vc: [] for vc in VCS}
    credits = []
    losses = set(bench.losses)
    for arrival, flit in sent_all:
        if flit.cvc and arrival not in losses:
            credits.append((flit.cvc, flit.ccnt))
        mark_done(arrival, flit)
        for message in flit.completes:
            if not any(edge in losses for edge in range(arrival, arrival + message.edges + 1)):
                expected[message.vc].append(message)
    delivered = sum(len(messages) for messages in expected.values())
    if delivered < 2 * cases:
        raise BenchError(f"only {delivered} messages expected after {cases} losses")
    bench.check(expected, malformed=0, credits=credits)
    check_latency(bench, expected)
    dut._log.info(f"{cases} losses, {delivered} messages delivered")
