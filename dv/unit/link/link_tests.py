# ============================================================================
# link_tests.py : tx_rply with rx_chk back to back, link rules and replay
# ============================================================================

from cocotb.triggers import FallingEdge, RisingEdge, Timer

from link_bench import (
    CTRL_RESUME,
    LST_PARAM,
    LST_RETRAIN,
    LST_UP,
    SEQ_MOD,
    WINDOW,
    LinkBench,
    ctrl_body,
    watchdog,
)


def data_seqs(end, after=0):
    return [f.seq for c, f in end.wire if c > after and f.is_data]


def naks(end, after=0):
    return [f for c, f in end.wire if c > after and not f.is_data and f.nak]


# ----------------------------------------------------------------------------
# Streams
# ----------------------------------------------------------------------------
@watchdog(40000)
async def stream_one_way(dut):
    """A one-way stream is delivered once, in order, and fully acknowledged."""
    tb = LinkBench(dut, "stream")
    await tb.start()
    tb.a.ready_rate = 0.8
    tb.a.valid_rate = 0.9
    tb.a.queue_bodies(400)
    await tb.drain()
    assert tb.b.delivered == 400
    assert tb.a.replays == 0 and tb.b.crc_evt == 0


@watchdog(40000)
async def clean_stream_events(dut):
    """Both directions stream over channels that inject no fault. No CRC,
    sequence or duplicate event and no replay is reported, from the first
    cycle after reset on."""
    tb = LinkBench(dut, "clean")
    await tb.start()
    for end in (tb.a, tb.b):
        end.ready_rate = 0.8
        end.valid_rate = 0.9
        end.queue_bodies(300)
    await tb.drain()
    assert tb.b.delivered == 300 and tb.a.delivered == 300
    assert tb.ch["a"].faults == 0 and tb.ch["b"].faults == 0
    for end in (tb.a, tb.b):
        events = {"crc": end.crc_evt, "seq": end.seq_evt, "dup": end.dup, "replay": end.replays}
        assert events == {"crc": 0, "seq": 0, "dup": 0, "replay": 0}, f"{end.p}: {events}"


@watchdog(200000)
async def random_faults_wrap(dut):
    """Both directions past the sequence wrap with corrupted, dropped and
    uncorrectable flits and random backpressure."""
    tb = LinkBench(dut, "faults")
    await tb.start(replay_tmo=120)
    count = 2600
    for end in (tb.a, tb.b):
        end.queue_bodies(count)
        end.ready_rate = 0.85
        end.valid_rate = 0.7
    for ch in tb.ch.values():
        ch.latency = 9

        def hook(flit, index, rng=tb.rng):
            roll = rng.random()
            if roll < 0.006:
                return "corrupt"
            if roll < 0.010:
                return "drop"
            if roll < 0.013:
                return "uncorr"
            return "pass"

        ch.hooks.append(hook)
    await tb.drain(limit=150000)
    assert tb.b.delivered == count and tb.a.delivered == count
    assert tb.ch["a"].faults > 10 and tb.ch["b"].faults > 10
    assert tb.a.replays + tb.b.replays > 0
    assert tb.b.crc_evt > 0 and tb.a.crc_evt > 0


@watchdog(30000)
async def window_stall(dut):
    """With no ack coming back, exactly 256 DATA flits leave, and acks free
    the window again."""
    tb = LinkBench(dut, "window")
    await tb.start(replay_tmo=60000)
    tb.ch["b"].hold = True
    tb.a.queue_bodies(600, credit=False)
    await tb.cycles(1500)
    sent = data_seqs(tb.a)
    assert len(sent) == WINDOW, f"{len(sent)} DATA flits sent without acks"
    assert sent == list(range(WINDOW))
    assert tb.b.delivered == WINDOW
    tb.ch["b"].hold = False
    await tb.drain()
    assert tb.b.delivered == 600
    assert tb.a.replays == 0


# ----------------------------------------------------------------------------
# Errors, NAK and replay
# ----------------------------------------------------------------------------
@watchdog(30000)
async def corrupt_and_drop(dut):
    """A corrupted flit and a dropped flit each cause one NAK and a replay."""
    tb = LinkBench(dut, "nak")
    await tb.start(replay_tmo=5000)
    targets = {40: "corrupt", 90: "drop", 91: "drop", 150: "uncorr"}
    tb.ch["a"].hooks.append(lambda f, i: targets.pop(f.seq, "pass") if f.is_data else "pass")
    tb.a.queue_bodies(300)
    await tb.drain()
    assert not targets, f"faults not injected: {targets}"
    assert tb.b.delivered == 300
    assert len(naks(tb.b)) == 3, f"{len(naks(tb.b))} NAKs for three error episodes"
    assert tb.a.replays == 3
    assert tb.b.crc_evt == 2 and tb.b.seq_evt >= 1


@watchdog(30000)
async def only_ack_corrupted(dut):
    """The CRC of the flit that carries the only ack is corrupted at the end
    of a stream. The replay timer recovers and the duplicates are acked."""
    tb = LinkBench(dut, "onlyack")
    # The timer must fire before the keepalive, which also carries the ack
    await tb.start(replay_tmo=150)
    tb.a.queue_bodies(50)
    final_ack = 49
    hits = []

    def hook(flit, index):
        if flit.ack == final_ack and not hits:
            hits.append(index)
            return "corrupt"
        return "pass"

    tb.ch["b"].hooks.append(hook)
    await tb.drain()
    assert hits, "the flit carrying the final ack was never seen"
    carriers = [f for c, f in tb.b.wire if f.ack == final_ack]
    assert tb.a.replays >= 1, "no replay after the only ack was lost"
    assert tb.b.dup >= 1, "the replay caused no duplicate"
    assert len(carriers) >= 2, "the duplicates were not acked"
    assert tb.b.delivered == 50


@watchdog(30000)
async def lost_nak_timer(dut):
    """A NAK is lost and the replayed flit is corrupted again. The timer
    recovers without a second NAK."""
    tb = LinkBench(dut, "lostnak")
    await tb.start(replay_tmo=250)
    seen = {"first": False, "again": False, "nak": False}

    def fwd(flit, index):
        if flit.is_data and flit.seq == 30:
            if not seen["first"]:
                seen["first"] = True
                return "corrupt"
            if not seen["again"]:
                seen["again"] = True
                return "corrupt"
        return "pass"

    def back(flit, index):
        if not flit.is_data and flit.nak and not seen["nak"]:
            seen["nak"] = True
            return "drop"
        return "pass"

    tb.ch["a"].hooks.append(fwd)
    tb.ch["b"].hooks.append(back)
    tb.a.queue_bodies(40)
    await tb.drain()
    assert all(seen.values()), seen
    assert len(naks(tb.b)) == 1, f"{len(naks(tb.b))} NAKs in one error episode"
    assert tb.a.replays >= 2
    assert tb.b.delivered == 40


# ----------------------------------------------------------------------------
# Directed cases from the protocol models
# ----------------------------------------------------------------------------
async def inject_ack(tb, end, ack, nak=0):
    """Drive the ack register input of one transmitter for one cycle."""
    end.set("ovr_ack_valid", 1)
    end.set("ovr_ack_seq", ack % SEQ_MOD)
    end.set("ovr_nak", nak)
    await FallingEdge(tb.dut.clk)
    end.set("ovr_ack_valid", 0)
    end.set("ovr_nak", 0)


@watchdog(60000)
async def timer_with_last_ack(dut):
    """The ack of the last outstanding flit is applied in the same cycle as
    the replay timer expires: no replay may start (rule 7)."""
    tb = LinkBench(dut, "timerack")
    await tb.start(replay_tmo=40)
    a = tb.a
    a.set("ovr_en", 1)
    coincide = 0
    outcomes = set()
    for delay in range(30, 56):
        before = a.replays
        a.queue_bodies(1)
        await tb.wait_for(lambda: a.get("dbg_next_seq") != a.get("dbg_ack_seq"), 200, "flit sent")
        await tb.cycles(delay)
        a.set("ovr_ack_valid", 1)
        a.set("ovr_ack_seq", (a.get("dbg_next_seq") - 1) % SEQ_MOD)
        await FallingEdge(dut.clk)
        a.set("ovr_ack_valid", 0)
        # This is the apply cycle of the ack
        expire = a.get("dbg_tmr_expire")
        await tb.cycles(3)
        replayed = a.replays - before
        if expire:
            coincide += 1
            assert replayed == 0, "replay started by a timer expiry with the window emptied"
        outcomes.add(replayed > 0)
        await tb.cycles(60)
        assert a.get("dbg_ack_seq") == a.get("dbg_next_seq")
        assert a.get("dbg_rply_active") == 0
    assert coincide >= 1, "the ack never met the timer expiry"
    assert outcomes == {True, False}, "the sweep did not cross the expiry"


@watchdog(60000)
async def nak_during_replay(dut):
    """A NAK arrives during a timer-started replay, once before and once after
    the NAKed flit has been resent. Only the second restarts (rule 5)."""
    tb = LinkBench(dut, "nakrply")
    await tb.start(replay_tmo=100)
    a = tb.a
    a.set("ovr_en", 1)
    a.queue_bodies(20)
    await tb.wait_for(lambda: len(data_seqs(a)) == 20, 500, "twenty flits sent")
    await inject_ack(tb, a, 4)
    # With the PCS stalled, the round fills the five FIFO credits (5 to 9)
    # and waits with flit 10 not yet resent
    a.ready_rate = 0.0
    await tb.wait_for(lambda: a.get("dbg_rply_active") == 1 and a.get("dbg_read_seq") == 10,
                      500, "stalled replay round")
    starts = a.replays
    mark = tb.cycle
    await inject_ack(tb, a, 9, nak=1)
    await tb.cycles(3)
    assert a.replays == starts, "a NAK for a flit not yet resent restarted the replay"
    a.ready_rate = 1.0
    await tb.wait_for(lambda: 12 in data_seqs(a, mark), 200, "replayed flit 12")
    mark2 = tb.cycle
    await inject_ack(tb, a, 9, nak=1)
    await tb.cycles(3)
    assert a.replays == starts + 1, "a NAK for a resent flit did not restart the replay"
    await tb.wait_for(lambda: 10 in data_seqs(a, mark2), 200, "flit 10 resent again")
    await tb.cycles(30)
    first_round = data_seqs(a, mark)
    assert first_round[:8] == [5, 6, 7, 8, 9, 10, 11, 12], first_round
    assert data_seqs(a, mark).count(10) == 2, first_round
    await inject_ack(tb, a, 19)
    await tb.cycles(20)
    assert a.get("dbg_ack_seq") == 20 and a.get("dbg_rply_active") == 0


@watchdog(60000)
async def ack_passes_read_pointer(dut):
    """An ack passes the replay read pointer during a replay. No
    acknowledged flit is resent (rule 6)."""
    tb = LinkBench(dut, "ackpass")
    await tb.start(replay_tmo=100)
    a = tb.a
    a.set("ovr_en", 1)
    a.queue_bodies(20)
    await tb.wait_for(lambda: len(data_seqs(a)) == 20, 500, "twenty flits sent")
    a.ready_rate = 0.0
    await tb.wait_for(lambda: a.get("dbg_rply_active") == 1 and a.get("dbg_read_seq") == 5,
                      500, "stalled replay round")
    mark = tb.cycle
    await inject_ack(tb, a, 12)
    await tb.cycles(2)
    assert a.get("dbg_read_seq") == 13, "read pointer did not catch up with the ack"
    a.ready_rate = 1.0
    await tb.cycles(40)
    # Flits 0 to 4 were selected before the ack and leave from the FIFO
    assert data_seqs(a, mark) == [0, 1, 2, 3, 4] + list(range(13, 20)), data_seqs(a, mark)
    assert a.get("dbg_rply_active") == 0


async def retrain_cycle(tb, hold_cycles=60):
    """Emulate both dsl_lnk ends through a retrain and the resume handshake."""
    tb.set_state(LST_RETRAIN)
    await tb.cycles(hold_cycles)
    for end in (tb.a, tb.b):
        tb.pending_resume[end.p] = "arm"
    for end, epoch, peer in ((tb.b, 9, 5), (tb.a, 5, 9)):
        await tb.ctrl_handshake(
            end, ctrl_body(CTRL_RESUME, LST_RETRAIN, epoch, peer, end.get("chk_rx_ack") | (1 << 11))
        )
    await tb.wait_for(lambda: tb.pending_resume["a"] is None and tb.pending_resume["b"] is None,
                      500, "both ends resumed")


@watchdog(80000)
async def retrain_run(dut):
    """Consecutive replays without ack progress reach the programmed run and a
    retrain follows. After the resume the first DATA flit is the oldest
    unacknowledged one, and sequence numbers and credits survive (rule 9)."""
    tb = LinkBench(dut, "retrain")
    await tb.start(replay_tmo=80, retrain_limit=3)
    a, b = tb.a, tb.b
    a.queue_bodies(120)
    b.queue_bodies(60)
    cut = {"on": False}
    tb.ch["a"].hooks.append(lambda f, i: "drop" if cut["on"] else "pass")
    await tb.wait_for(lambda: b.delivered >= 30, 2000, "traffic")
    cut["on"] = True
    await tb.wait_for(lambda: a.retrains == 1, 3000, "retrain request")
    assert a.replays == 2, f"{a.replays} replays before the retrain request"
    cut["on"] = False
    # Flits selected before the request still leave from the pipeline
    mark = tb.cycle + 8
    await retrain_cycle(tb)
    resume_cycle = tb.resumes["a"][-1]
    held = [f for c, f in a.wire if mark < c <= resume_cycle and f.is_data]
    assert not held, "DATA sent while the retrain was pending"
    await tb.cycles(10)
    first = data_seqs(a, resume_cycle)[0]
    assert first == b.delivered % SEQ_MOD, (
        f"first DATA after the resume is {first}, oldest unacknowledged is {b.delivered}"
    )
    await tb.drain()
    assert b.delivered == 120 and a.delivered == 60


@watchdog(60000)
async def loss_restarts_sequence(dut):
    """A loss discards the replay contents and both ends restart at seq 0."""
    tb = LinkBench(dut, "loss")
    await tb.start()
    a, b = tb.a, tb.b
    a.queue_bodies(80)
    await tb.wait_for(lambda: b.delivered >= 40, 2000, "traffic")
    tb.data_enable["a"] = False
    await tb.cycles(4)
    # Loss at both ends, PARAM for a while, then a new session
    tb.set_state(LST_PARAM, up=0)
    for end in (a, b):
        end.set("tb_lnk_loss", 1)
    await FallingEdge(dut.clk)
    for end in (a, b):
        end.set("tb_lnk_loss", 0)
    await tb.cycles(100)
    # Bodies not yet taken are dropped with the session
    if a.cur is not None:
        a.cur = None
        a.set("pack_rply_valid", 0)
    a.offer.clear()
    a.session_base = len(a.sent)
    b.delivered = len(a.sent)
    b.acks_seen.clear()
    a.acks_seen.clear()
    b.session_base = len(b.sent)
    a.delivered = len(b.sent)
    assert a.get("dbg_next_seq") == 0 and a.get("dbg_ack_seq") == 0
    tb.set_state(LST_UP, up=1)
    tb.data_enable["a"] = True
    a.queue_bodies(50)
    await tb.drain()
    assert b.delivered - a.session_base == 50


@watchdog(60000)
async def body_refused_at_loss(dut):
    """The packer offers from a flop, so a body can be offered in the loss
    cycle while the registered ready is still high. tx_rply refuses it with
    lnk_up, and the next session starts at seq 0 with its own bodies only."""
    tb = LinkBench(dut, "refuse")
    await tb.start()
    a, b = tb.a, tb.b
    a.queue_bodies(40)
    await tb.wait_for(lambda: b.delivered >= 20, 2000, "traffic")
    tb.data_enable["a"] = False
    await tb.wait_for(lambda: a.cur is None, 200, "last body taken")
    a.offer.clear()
    await tb.drain()

    # Offer one body for the loss cycle, just after the edge that opens it
    refused = 0
    for _ in range(200):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        if a.get("pack_rply_ready"):
            break
    else:
        tb.fail("pack_rply_ready never high before the loss")
    body = a.rng.getrandbits(960)
    a.cur = (body, 0, 0)
    a.set("pack_rply_valid", 1)
    a.set("pack_rply_body", body)
    a.set("pack_rply_cvc", 0)
    a.set("pack_rply_ccnt", 0)
    tb.set_state(LST_PARAM, up=0)
    for end in (a, b):
        end.set("tb_lnk_loss", 1)
    await FallingEdge(dut.clk)
    if not (a.get("pack_rply_valid") and a.get("pack_rply_ready")):
        tb.fail("no body offered against a high ready in the loss cycle")
    if int(dut.u_a.u_tx.sel_new.value):
        tb.fail("body selected in the loss cycle")
    refused += 1
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    for end in (a, b):
        end.set("tb_lnk_loss", 0)
    a.cur = None
    a.set("pack_rply_valid", 0)
    await tb.cycles(50)
    if a.get("dbg_next_seq") != 0:
        tb.fail(f"next seq {a.get('dbg_next_seq')} after the loss, the refused body was counted")

    # New session: only its own bodies arrive
    a.offer.clear()
    a.session_base = len(a.sent)
    b.delivered = len(a.sent)
    b.acks_seen.clear()
    a.acks_seen.clear()
    b.session_base = len(b.sent)
    a.delivered = len(b.sent)
    resume_cycle = tb.cycle
    tb.set_state(LST_UP, up=1)
    tb.data_enable["a"] = True
    a.queue_bodies(30)
    await tb.drain()
    first = data_seqs(a, resume_cycle)
    assert first and first[0] == 0, f"first DATA after the loss has seq {first[:1]}"
    assert b.delivered - a.session_base == 30 and refused == 1
