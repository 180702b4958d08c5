# ============================================================================
# rply_review_tests.py : tx_rply output FIFO under backpressure, NAK, reset
# ============================================================================

from collections import defaultdict

from cocotb.triggers import FallingEdge, Timer

from link_bench import (
    CTRL_PARAM,
    LST_PARAM,
    LST_RETRAIN,
    LST_UP,
    LST_WAIT_PCS,
    SEQ_MOD,
    LinkBench,
    crc_ok,
    ctrl_body,
    watchdog,
)

QUIET = 2048
ACK_TO_PCS = 3
SELECT_TO_PCS = 4
CREDITS = 5


# ----------------------------------------------------------------------------
# Bench with scheduled ready, actions and output monitors
# ----------------------------------------------------------------------------
class FifoBench(LinkBench):
    """LinkBench with ready lows and stimulus placed on exact cycles.

    Cycle c is the falling edge at which the bench samples and drives, so a
    value driven at c is taken at the next rising edge. A flit seen valid at
    c was presented from the rising edge before c.
    """

    def __init__(self, dut, salt, with_lnk=False):
        super().__init__(dut, salt, with_lnk=with_lnk)
        self.low = {"a": set(), "b": set()}
        self.base_ready = {"a": 1.0, "b": 1.0}
        self.actions = defaultdict(list)
        self.handshakes = {"a": [], "b": []}
        self.on_handshake = {"a": None, "b": None}
        self.rx_ack = {"a": {}, "b": {}}
        self.starts = {"a": [], "b": []}
        self.prev = {"a": None, "b": None}
        self.in_reset = {"a": False, "b": False}
        self.ctrl_taken = {"a": [], "b": []}
        self.ctrl_plan = {"a": [], "b": []}
        self.ctrl_cur = {"a": None, "b": None}
        self.replay_cycles = {"a": [], "b": []}
        self.model_off_until = {"a": 0, "b": 0}
        self.stalled = {"a": 0, "b": 0}

    def _check_tx_flit(self, end, flit):
        # The link-rule model is paused where a test checks the flits itself
        if self.cycle < self.model_off_until[end.p]:
            return
        super()._check_tx_flit(end, flit)

    def at(self, cycle, action):
        """Run action at the falling edge of cycle, or now if that has come."""
        if cycle <= self.cycle:
            action()
        else:
            self.actions[cycle].append(action)

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            for end in (self.a, self.b):
                self._sample(end)
            for end in (self.a, self.b):
                self._monitor(end)
            for action in self.actions.pop(self.cycle, []):
                action()
            for end in (self.a, self.b):
                self._drive_ctrl(end)
                low = self.cycle in self.low[end.p]
                end.ready_rate = 0.0 if low else self.base_ready[end.p]
            for end in (self.a, self.b):
                before = len(end.sent)
                taken = len(end.wire)
                self._drive(end)
                self.prev[end.p] = (end.get("pcs_tx_valid"), end.get("pcs_tx_flit"),
                                    len(end.wire) > taken)
                if len(end.sent) > before:
                    self.handshakes[end.p].append(self.cycle)
                    hook = self.on_handshake[end.p]
                    if hook is not None:
                        hook(len(end.sent) - 1, self.cycle)

    def _monitor(self, end):
        p = end.p
        valid = end.sig("pcs_tx_valid").value
        if not valid.is_resolvable:
            self.fail(f"{p}: pcs_tx_valid is not a known level")
        self.rx_ack[p][self.cycle] = end.get("chk_rx_ack")
        if end.get("rply_evt_replay"):
            self.replay_cycles[p].append(self.cycle)
        if self.in_reset[p]:
            self.prev[p] = None
            return
        prev = self.prev[p]
        now_valid = int(valid)
        if now_valid and not end.sig("pcs_tx_flit").value.is_resolvable:
            self.fail(f"{p}: pcs_tx_flit is not known while valid")
        if prev is not None:
            was_valid, was_flit, was_taken = prev
            if was_valid and not was_taken:
                self.stalled[p] += 1
                if not now_valid:
                    self.fail(f"{p}: pcs_tx_valid withdrawn without a transfer")
                elif end.get("pcs_tx_flit") != was_flit:
                    self.fail(f"{p}: pcs_tx_flit changed while waiting for ready")
            if now_valid and (not was_valid or was_taken):
                self.starts[p].append(self.cycle)
        elif now_valid:
            self.starts[p].append(self.cycle)

    def _drive_ctrl(self, end):
        """Offer planned CTRL bodies on the lnk_rply_ctrl handshake."""
        p = end.p
        plan = self.ctrl_plan[p]
        if self.ctrl_cur[p] is None:
            if plan and self.cycle >= plan[0][0]:
                self.ctrl_cur[p] = plan.pop(0)[1]
                end.set("tb_ctrl_valid", 1)
                end.set("tb_ctrl_body", self.ctrl_cur[p])
            else:
                end.set("tb_ctrl_valid", 0)
        if self.ctrl_cur[p] is not None and end.get("lnk_ctrl_ready"):
            self.ctrl_taken[p].append((self.cycle, self.ctrl_cur[p]))
            self.ctrl_cur[p] = None

    # ------------------------------------------------------------------
    # Helpers
    # ------------------------------------------------------------------
    def ready_low(self, p, first, count):
        self.low[p].update(range(first, first + count))

    def data_flits(self, end, after=0):
        return [(c, f) for c, f in end.wire if c > after and f.is_data]

    def check_ack_current(self, end, after=0):
        """Every header carries the ack of its insertion cycle. The header is
        written after the flit five places ahead has left (credit loop) and
        at least ACK_TO_PCS cycles before the flit is presented."""
        p = end.p
        starts = self.starts[p]
        taken = [c for c, _ in end.wire]
        if len(starts) < len(taken):
            self.fail(f"{p}: {len(taken)} transfers but {len(starts)} presentations")
        checked = 0
        for index, (cycle, flit) in enumerate(end.wire):
            if cycle <= after:
                continue
            present = starts[index]
            late = present - ACK_TO_PCS
            early = taken[index - CREDITS - 1] - 1 if index > CREDITS else 0
            early = min(early, late)
            window = {self.rx_ack[p][c] for c in range(early, late + 1) if c in self.rx_ack[p]}
            if flit.ack not in window:
                self.fail(f"{p}: flit {index} (kind {flit.kind} seq {flit.seq}) presented at "
                          f"{present} carries ack {flit.ack}, current acks "
                          f"{sorted(window)} in cycles {early} to {late}")
            checked += 1
        return checked

    async def quiet(self, end, cycles=20, limit=4000):
        """Wait until every body offered by end has left and was delivered."""
        for _ in range(limit):
            if (not end.offer and end.cur is None and end.peer.delivered == len(end.sent)):
                break
            await FallingEdge(self.dut.clk)
        else:
            self.fail(f"{end.p}: bodies not delivered")
        await self.cycles(cycles)


def go_back_n_shape(seqs, first, restart):
    """seqs run up from first by one, except jumps back to restart."""
    if not seqs:
        return "no DATA flit"
    if seqs[0] != first % SEQ_MOD:
        return f"first DATA flit is {seqs[0]}, not {first % SEQ_MOD}"
    for prev, seq in zip(seqs, seqs[1:]):
        if seq != (prev + 1) % SEQ_MOD and seq != restart % SEQ_MOD:
            return f"{seq} follows {prev}"
    return None


async def inject(tb, end, ack, nak):
    end.set("ovr_ack_valid", 1)
    end.set("ovr_ack_seq", ack % SEQ_MOD)
    end.set("ovr_nak", nak)
    await FallingEdge(tb.dut.clk)
    end.set("ovr_ack_valid", 0)
    end.set("ovr_nak", 0)


def schedule_nak(tb, end, cycle, ack):
    def on():
        end.set("ovr_ack_valid", 1)
        end.set("ovr_ack_seq", ack % SEQ_MOD)
        end.set("ovr_nak", 1)

    def off():
        end.set("ovr_ack_valid", 0)
        end.set("ovr_nak", 0)

    tb.at(cycle, on)
    tb.at(cycle + 1, off)


# ----------------------------------------------------------------------------
# Latency
# ----------------------------------------------------------------------------
@watchdog(20000)
async def select_to_pcs_latency(dut):
    """A DATA flit taken into an empty pipeline with pcs_tx_ready high is at
    pcs_tx in the fourth cycle, counting the select cycle as the first."""
    tb = FifoBench(dut, "latency")
    await tb.start(replay_tmo=5000)
    a = tb.a
    await tb.cycles(300)
    seen = []
    for _ in range(6):
        a.queue_bodies(1)
        await tb.quiet(a, cycles=30)
        select = tb.handshakes["a"][-1]
        cycle, flit = tb.data_flits(a)[-1]
        assert flit.body == a.sent[-1][0]
        position = [i for i, (c, f) in enumerate(a.wire) if c == cycle][0]
        present = tb.starts["a"][position]
        # Edges from the select edge to the edge that presents the flit
        seen.append(present - 1 - select)
    dut._log.info(f"select edge to presentation edge: {seen}")
    assert set(seen) == {SELECT_TO_PCS - 1}, f"latency {seen} edges, expected {SELECT_TO_PCS - 1}"


# ----------------------------------------------------------------------------
# Ready drops around a flit's insertion and CRC cycles
# ----------------------------------------------------------------------------
READY_LOWS = [1, 2, 3, 5, 8]
# Offset 1 is the insertion edge, 2 the CRC stage edge, 3 the presentation
READY_OFFSETS = range(1, 9)


async def sweep_ready(tb, burst, gap):
    """Drop ready at every offset from the select edge of the first flit of
    a burst, for every length, with the burst streaming behind it."""
    a = tb.a
    for length in READY_LOWS:
        for offset in READY_OFFSETS:
            first = len(a.sent)

            def hook(index, cycle, first=first, offset=offset, length=length):
                if index == first:
                    tb.ready_low("a", cycle + offset, length)

            tb.on_handshake["a"] = hook
            a.queue_bodies(burst)
            await tb.quiet(a, cycles=gap)
    tb.on_handshake["a"] = None


@watchdog(200000)
async def ready_drop_sweep(dut):
    """pcs_tx_ready falls in the select, insertion and CRC cycles of a flit
    and stays low for 1 to 8 cycles, with DATA streaming behind it and a
    stream from the peer that moves the ack. Every flit leaves once, in
    order, CRC-good, stable while waiting, with the ack of its insertion."""
    tb = FifoBench(dut, "readysweep")
    await tb.start(replay_tmo=20000, ack_count=4, ack_timer=8)
    a, b = tb.a, tb.b
    b.valid_rate = 0.3
    b.queue_bodies(3000)
    await tb.cycles(50)
    for burst, gap in ((1, 12), (6, 10), (6, 0), (12, 3)):
        await sweep_ready(tb, burst, gap)
    count = len(a.sent)
    seqs = [f.seq for _, f in tb.data_flits(a)]
    assert seqs == [i % SEQ_MOD for i in range(count)], "DATA flits lost, repeated or reordered"
    assert b.delivered == count
    assert a.replays == 0, "replay without a fault"
    assert all(crc_ok(f.value) for _, f in a.wire)
    b.offer.clear()
    await tb.quiet(b, cycles=20)
    checked = tb.check_ack_current(a)
    dut._log.info(f"{count} DATA flits, {len(a.wire)} flits with a checked ack ({checked})")
    moved = {f.ack for _, f in a.wire}
    assert len(moved) > 100, "the ack hardly moved, so currency was not exercised"
    assert tb.stalled["a"] > 300, f"only {tb.stalled['a']} cycles with a flit waiting"


@watchdog(100000)
async def ready_random_toggle(dut):
    """Both ends stream with ready toggling at random every cycle."""
    tb = FifoBench(dut, "readyrandom")
    await tb.start(replay_tmo=20000)
    a, b = tb.a, tb.b
    for end in (a, b):
        tb.base_ready[end.p] = 0.5
        end.queue_bodies(1500)
        end.valid_rate = 0.8
    await tb.quiet(a, limit=20000)
    await tb.quiet(b, limit=20000)
    for end in (a, b):
        count = len(end.sent)
        seqs = [f.seq for _, f in tb.data_flits(end)]
        assert seqs == [i % SEQ_MOD for i in range(count)], f"{end.p}: DATA order"
        assert end.peer.delivered == count and end.replays == 0
        tb.check_ack_current(end)


# ----------------------------------------------------------------------------
# NAK while a CRC is pending, replay start on a write
# ----------------------------------------------------------------------------
NAK_PLACES = 6
NAK_BURST = 10


async def nak_round(tb, offset, low_from=None, low_len=0):
    """Flits base to base+9 are offered. The NAK for base+3 (replay from
    base+4) is driven `offset` cycles after the select edge of base+6."""
    a = tb.a
    base = len(a.sent)
    target = base + NAK_PLACES
    restart = base + NAK_PLACES - 2

    def hook(index, cycle):
        if index == target:
            schedule_nak(tb, a, cycle + offset, restart - 1)
            if low_from is not None:
                tb.ready_low("a", cycle + low_from, low_len)

    tb.on_handshake["a"] = hook
    mark = tb.cycle
    a.queue_bodies(NAK_BURST)
    await tb.quiet(a, cycles=25)
    tb.on_handshake["a"] = None
    seqs = [f.seq for _, f in tb.data_flits(a, mark)]
    shape = go_back_n_shape(seqs, base, restart)
    assert shape is None, f"offset {offset}: {shape}: {seqs}"
    last = (base + NAK_BURST - 1) % SEQ_MOD
    assert seqs[-1] == last, f"offset {offset}: replay ended at {seqs[-1]}: {seqs}"
    assert seqs.count(restart % SEQ_MOD) == 2, f"offset {offset}: no single replay round: {seqs}"
    assert all(crc_ok(f.value) for c, f in a.wire if c > mark)
    await inject(tb, a, base + NAK_BURST - 1, 0)
    await tb.cycles(10)
    return seqs


@watchdog(200000)
async def nak_while_crc_pending(dut):
    """A NAK arrives in every cycle around the insertion and CRC cycles of
    a flit, with ready high, low over those cycles, and low for longer. The
    replay starts at the NAK's ack plus one, flits already selected leave
    with their own CRC, and no stale CRC goes out with a replayed flit."""
    tb = FifoBench(dut, "nakcrc")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    for low_from, low_len in ((None, 0), (1, 2), (1, 3), (2, 6), (3, 9)):
        for offset in range(0, 8):
            await nak_round(tb, offset, low_from, low_len)
    tb.check_ack_current(a)
    assert tb.b.delivered == len(a.sent)
    assert a.replays == 5 * 8, f"{a.replays} replays for 40 NAKs"
    assert tb.stalled["a"] > 100
    # The replay pulse is within a cycle of the replay start
    writes = set(tb.handshakes["a"])
    on_write = [c for c in tb.replay_cycles["a"] if {c - 1, c} & writes]
    assert len(on_write) >= 5, "too few replays started next to a new DATA write"


@watchdog(200000)
async def timer_replay_on_write(dut):
    """A new DATA flit is selected in every cycle around a timer-started
    replay. The new flit is sent once in its first pass, every replay round
    starts at the oldest unacknowledged flit, and every flit is CRC-good."""
    tmo = 40
    tb = FifoBench(dut, "timerwrite")
    await tb.start(replay_tmo=tmo)
    a = tb.a
    a.set("ovr_en", 1)
    hits = 0
    await tb.cycles(20)
    for delay in range(tmo - 8, tmo + 8):
        base = len(a.sent)
        tb.data_enable["a"] = False
        a.queue_bodies(3)
        mark = tb.cycle
        starts_before = a.replays

        def hook(index, cycle, base=base, delay=delay):
            if index == base:
                tb.data_enable["a"] = False
                tb.at(cycle + delay, lambda: tb.data_enable.__setitem__("a", True))

        tb.on_handshake["a"] = hook
        tb.data_enable["a"] = True
        await tb.wait_for(lambda: not a.offer and a.cur is None, 400, "bodies taken")
        tb.on_handshake["a"] = None
        await tb.wait_for(lambda: tb.b.delivered == len(a.sent), 800, "bodies delivered")
        await tb.cycles(6)
        events = [c for c in tb.replay_cycles["a"] if c > mark]
        second = tb.handshakes["a"][-2]
        if any(abs(c - second) <= 1 for c in events):
            hits += 1
        seqs = [f.seq for _, f in tb.data_flits(a, mark)]
        shape = go_back_n_shape(seqs, base, base)
        assert shape is None, f"delay {delay}: {shape}: {seqs}"
        assert a.replays > starts_before, f"delay {delay}: no timer replay"
        for seq in range(base, base + 3):
            assert seq % SEQ_MOD in seqs, f"delay {delay}: flit {seq} never sent: {seqs}"
        await inject(tb, a, base + 2, 0)
        await tb.cycles(tmo + 20)
    assert hits >= 1, "no write fell next to a replay start"
    assert all(crc_ok(f.value) for _, f in a.wire)


# ----------------------------------------------------------------------------
# Urgent CTRL between DATA flits
# ----------------------------------------------------------------------------
@watchdog(100000)
async def urgent_ctrl_ready_toggle(dut):
    """CTRL flits from dsl_lnk and NAKs from the receiver go out between DATA
    flits while ready toggles. Each CTRL body leaves exactly once, DATA order
    is kept, and every flit is CRC-good."""
    tb = FifoBench(dut, "urgent")
    await tb.start(replay_tmo=300)
    a, b = tb.a, tb.b
    tb.base_ready["a"] = 0.6
    a.queue_bodies(600)
    b.queue_bodies(300)
    b.valid_rate = 0.5
    bodies = [ctrl_body(CTRL_PARAM, LST_UP, 5, 9, q1=0x100 + i) for i in range(40)]
    tb.ctrl_plan["a"] = [(100 + 37 * i, body) for i, body in enumerate(bodies)]
    hits = {"n": 0}

    def hook(flit, index):
        if flit.is_data and hits["n"] < 6 and tb.rng.random() < 0.02:
            hits["n"] += 1
            return "corrupt"
        return "pass"

    tb.ch["b"].hooks.append(hook)
    await tb.quiet(a, limit=30000)
    await tb.quiet(b, limit=30000)
    await tb.wait_for(lambda: not tb.ctrl_plan["a"] and tb.ctrl_cur["a"] is None, 3000,
                      "CTRL taken")
    await tb.cycles(40)
    taken = [body for _, body in tb.ctrl_taken["a"]]
    assert taken == bodies
    sent = [f.body for _, f in a.wire if not f.is_data and f.ctype == CTRL_PARAM]
    assert sent == bodies, "CTRL bodies lost, repeated or reordered"
    assert hits["n"] >= 1 and len([f for _, f in a.wire if not f.is_data and f.nak]) >= 1
    seqs = [f.seq for _, f in tb.data_flits(a)]
    assert seqs == [i % SEQ_MOD for i in range(len(a.sent))]
    tb.check_ack_current(a)


# ----------------------------------------------------------------------------
# Loss while a CRC is pending
# ----------------------------------------------------------------------------
def loss_now(tb):
    for end in (tb.a, tb.b):
        end.set("tb_lnk_loss", 1)
        end.set("tb_lnk_state", LST_PARAM)
        end.set("tb_lnk_up", 0)
        tb.new_session(end)
    tb.at(tb.cycle + 1, lambda: [e.set("tb_lnk_loss", 0) for e in (tb.a, tb.b)])


@watchdog(200000)
async def loss_while_crc_pending(dut):
    """A loss falls on every cycle around a flit's insertion and CRC cycles,
    with ready high or briefly low. Every flit is CRC-good, and the next
    session starts at seq 0 with its own bodies."""
    tb = FifoBench(dut, "losscrc")
    await tb.start(replay_tmo=20000)
    a = tb.a
    await tb.cycles(20)
    for low_from, low_len in ((None, 0), (1, 3), (2, 6)):
        for offset in range(0, 7):
            first = len(a.sent)

            def hook(index, cycle, first=first, offset=offset, low_from=low_from,
                     low_len=low_len):
                if index == first + 4:
                    tb.at(cycle + offset, lambda: loss_now(tb))
                    if low_from is not None:
                        tb.ready_low("a", cycle + low_from, low_len)

            tb.on_handshake["a"] = hook
            a.queue_bodies(8)
            await tb.wait_for(lambda: a.get("lnk_state") == LST_PARAM, 400, "loss")
            tb.on_handshake["a"] = None
            await tb.cycles(30)
            mark = tb.cycle
            tb.set_state(LST_UP, up=1)
            a.queue_bodies(6)
            await tb.quiet(a, cycles=10)
            seqs = [f.seq for _, f in tb.data_flits(a, mark)]
            assert seqs == list(range(6)), f"offset {offset}: new session sent {seqs}"
    assert all(crc_ok(f.value) for _, f in a.wire)


# ----------------------------------------------------------------------------
# Reset with a full FIFO
# ----------------------------------------------------------------------------
async def fill_and_reset(tb, ends, hold=20):
    """Stall ready at the given ends until their FIFOs are full, then assert
    rst_n in the middle of a cycle."""
    for end in ends:
        tb.base_ready[end.p] = 0.0
        end.queue_bodies(30)
    await tb.cycles(60)
    for end in ends:
        assert end.get("pcs_tx_valid") == 1, f"{end.p}: nothing waiting at pcs_tx"
    # Mid-cycle assertion, the reset is asynchronous
    await Timer(0.5, unit="ns")
    for end in ends:
        getattr(tb.dut, f"{end.p}_rst_n").value = 0
        tb.in_reset[end.p] = True
    await FallingEdge(tb.dut.clk)
    for end in ends:
        tb.new_session(end)
    for _ in range(hold):
        for end in ends:
            if end.get("pcs_tx_valid") != 0:
                tb.fail(f"{end.p}: pcs_tx_valid high in reset")
        await FallingEdge(tb.dut.clk)


@watchdog(40000)
async def reset_full_fifo(dut):
    """Both ends are reset with full FIFOs and ready low, then see ready high
    and a DATA body from the first cycle after reset while their link is
    down. No flit is presented until the link is up again, and the first
    DATA flit is seq 0 of the new session."""
    tb = FifoBench(dut, "resetfull")
    await tb.start(replay_tmo=20000)
    a, b = tb.a, tb.b
    await tb.cycles(20)
    await fill_and_reset(tb, (a, b))
    tb.set_state(LST_WAIT_PCS, up=0)
    for end in (a, b):
        tb.base_ready[end.p] = 1.0
        end.queue_bodies(5)
    release = tb.cycle
    for end in (a, b):
        getattr(dut, f"{end.p}_rst_n").value = 1
        tb.in_reset[end.p] = False
    for _ in range(300):
        await FallingEdge(dut.clk)
        for end in (a, b):
            if end.get("pcs_tx_valid"):
                tb.fail(f"{end.p}: flit presented {tb.cycle - release} cycles after reset "
                        f"with the link down")
    mark = tb.cycle
    tb.set_state(LST_UP, up=1)
    await tb.quiet(a)
    await tb.quiet(b)
    for end in (a, b):
        seqs = [f.seq for _, f in tb.data_flits(end, mark)]
        assert seqs == list(range(5)), f"{end.p}: first session after reset sent {seqs}"
        assert [f.body for _, f in tb.data_flits(end, mark)] == [s[0] for s in end.sent[-5:]]


@watchdog(120000)
async def reset_full_fifo_quiet(dut):
    """With dsl_lnk, end A is reset with a full FIFO and ready low and sees
    ready high from the first cycle after reset. A presents nothing until
    pcs_locked has been high for the quiet period, its first flit is a
    PARAM flit of epoch 1, and no flit of the old session leaves."""
    tb = FifoBench(dut, "resetquiet", with_lnk=True)
    await tb.start()
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: all(e.get("lnk_up") and e.get("lnk_state") == LST_UP
                                  for e in (a, b)), QUIET + 3000, "both ends UP")
    a.queue_bodies(40)
    await tb.cycles(100)
    old = {f.value for _, f in a.wire if f.is_data}
    await fill_and_reset(tb, (a,), hold=50)
    a.lnk.clear()
    tb.base_ready["a"] = 1.0
    tb.dut.a_rst_n.value = 1
    tb.in_reset["a"] = False
    release = tb.cycle
    await tb.wait_for(lambda: tb.starts["a"] and tb.starts["a"][-1] > release,
                      QUIET + 500, "first flit after reset")
    first = tb.starts["a"][-1]
    # Released at a falling edge: E0 is the next rising edge, E1 the one after
    assert first - release >= QUIET, f"first flit {first - release} cycles after reset"
    await tb.cycles(2)
    after = [f for c, f in a.wire if c >= first]
    assert after and not after[0].is_data and after[0].ctype == CTRL_PARAM
    assert after[0].epoch == 1
    await tb.wait_for(lambda: all(e.get("lnk_up") and e.get("lnk_state") == LST_UP
                                  for e in (a, b)), 6000, "both ends UP again")
    a.queue_bodies(30)
    await tb.quiet(a)
    later = [f for c, f in a.wire if c > release]
    assert not [f for f in later if f.value in old], "a flit of the old session left"


# ----------------------------------------------------------------------------
# Lock drop and resume while a CRC is pending
# ----------------------------------------------------------------------------
@watchdog(200000)
async def lock_drop_crc_pending(dut):
    """pcs_locked falls in every cycle around a flit's insertion and CRC
    cycles for 1 to 6 cycles. No flit is started while pcs_locked has been
    low for two edges, and every flit leaves once, in order, CRC-good."""
    tb = FifoBench(dut, "lockcrc")
    await tb.start(replay_tmo=20000)
    a = tb.a
    lock = {}
    await tb.cycles(20)
    for length in (1, 2, 6):
        for offset in range(0, 7):
            first = len(a.sent)

            def hook(index, cycle, first=first, offset=offset, length=length):
                if index == first + 2:
                    tb.at(cycle + offset, lambda: a.set("pcs_locked", 0))
                    tb.at(cycle + offset + length, lambda: a.set("pcs_locked", 1))
                    for c in range(cycle + offset, cycle + offset + length):
                        lock[c] = 0

            tb.on_handshake["a"] = hook
            a.queue_bodies(6)
            await tb.quiet(a, cycles=12)
    tb.on_handshake["a"] = None
    # A start seen at falling edge c was made at the rising edge after c - 1
    early = [c for c in tb.starts["a"] if lock.get(c - 1, 1) == 0 and lock.get(c - 2, 1) == 0]
    assert not early, f"flits started with pcs_locked low at cycles {early}"
    seqs = [f.seq for _, f in tb.data_flits(a)]
    assert seqs == [i % SEQ_MOD for i in range(len(a.sent))]
    assert all(crc_ok(f.value) for _, f in a.wire)


@watchdog(200000)
async def resume_crc_pending(dut):
    """The link enters RETRAIN and resumes while a flit's CRC is pending.
    The resume replays from the oldest unacknowledged flit, and flits
    already selected leave with their own CRC."""
    tb = FifoBench(dut, "resumecrc")
    await tb.start(replay_tmo=20000)
    a = tb.a
    a.set("ovr_en", 1)
    await tb.cycles(20)
    for hold in (1, 3):
        for offset in range(0, 6):
            base = len(a.sent)

            def retrain():
                tb.set_state(LST_RETRAIN)

            def resume():
                a.set("tb_lnk_resume", 1)
                tb.set_state(LST_UP)
                tb.at(tb.cycle + 1, lambda: a.set("tb_lnk_resume", 0))

            def hook(index, cycle, base=base, offset=offset, hold=hold):
                if index == base + 3:
                    tb.at(cycle + offset, retrain)
                    tb.at(cycle + offset + hold, resume)

            tb.on_handshake["a"] = hook
            mark = tb.cycle
            a.queue_bodies(8)
            await tb.quiet(a, cycles=25)
            tb.on_handshake["a"] = None
            seqs = [f.seq for _, f in tb.data_flits(a, mark)]
            shape = go_back_n_shape(seqs, base, base)
            assert shape is None, f"hold {hold} offset {offset}: {shape}: {seqs}"
            assert seqs.count(base % SEQ_MOD) == 2, f"hold {hold} offset {offset}: {seqs}"
            assert seqs[-1] == (base + 7) % SEQ_MOD, f"hold {hold} offset {offset}: {seqs}"
            await inject(tb, a, base + 7, 0)
            await tb.cycles(10)
    assert all(crc_ok(f.value) for _, f in a.wire)


@watchdog(200000)
async def loss_full_fifo(dut):
    """A loss falls while ready has been low long enough to fill the FIFO.
    The flit presented at the loss must stay presented until it is taken,
    but no other DATA flit of the old session may leave after the loss.
    Every flit is CRC-good, and the next session starts at seq 0."""
    tb = FifoBench(dut, "lossfull")
    await tb.start(replay_tmo=20000)
    a = tb.a
    await tb.cycles(20)
    failures = []
    for offset in range(0, 7):
        first = len(a.sent)

        def hook(index, cycle, first=first, offset=offset):
            if index == first:
                tb.ready_low("a", cycle + 1, 40)
                tb.at(cycle + 12 + offset, lambda: loss_now(tb))

        tb.on_handshake["a"] = hook
        tb.model_off_until["a"] = tb.cycle + 200
        a.queue_bodies(12)
        await tb.wait_for(lambda: a.get("lnk_state") == LST_PARAM, 400, "loss")
        tb.on_handshake["a"] = None
        loss = tb.cycle
        presented = a.get("pcs_tx_flit") if a.get("pcs_tx_valid") else None
        old = {s[0] for s in a.sent[first:]}
        await tb.cycles(60)
        stale = [f.seq for c, f in a.wire
                 if c >= loss and f.is_data and f.body in old and f.value != presented]
        if stale:
            failures.append(f"offset {offset}: old-session DATA {stale} left after the loss")
        tb.model_off_until["a"] = 0
        mark = tb.cycle
        tb.set_state(LST_UP, up=1)
        a.queue_bodies(6)
        await tb.quiet(a, cycles=10)
        seqs = [f.seq for _, f in tb.data_flits(a, mark)]
        assert seqs == list(range(6)), f"offset {offset}: new session sent {seqs}"
    assert all(crc_ok(f.value) for _, f in a.wire)
    assert not failures, "; ".join(failures)


# ----------------------------------------------------------------------------
# Rate
# ----------------------------------------------------------------------------
@watchdog(40000)
async def full_rate_after_stall(dut):
    """With bodies always offered and ready high, DATA flits leave in every
    cycle, also straight after a stall that filled the FIFO."""
    tb = FifoBench(dut, "rate")
    await tb.start(replay_tmo=20000)
    a = tb.a
    await tb.cycles(20)
    stalls = []

    def hook(index, cycle):
        if index in (40, 120, 200):
            tb.ready_low("a", cycle + 1, 10 + index // 40)
            stalls.append(cycle + 12 + index // 40)

    tb.on_handshake["a"] = hook
    a.queue_bodies(300)
    await tb.quiet(a)
    cycles = [c for c, f in tb.data_flits(a)]
    assert len(cycles) == 300
    low = tb.low["a"]
    # Skip the start of the stream and the cycles with ready low
    gaps = [(c0, c1) for c0, c1 in zip(cycles[10:], cycles[11:])
            if c1 - c0 != 1 and not any(c in low for c in range(c0 + 1, c1))]
    assert not gaps, f"bubbles with ready high between transfers at {gaps[:8]}"
    for resume in stalls:
        after = [c for c in cycles if c >= resume][:8]
        assert after == list(range(after[0], after[0] + 8)), f"slow restart after a stall: {after}"


@watchdog(100000)
async def reset_crc_pending(dut):
    """Both ends are reset in the middle of every cycle around a flit's
    insertion and CRC cycles. No flit is presented in reset or while the
    link is down after it, and the next session starts at seq 0."""
    tb = FifoBench(dut, "resetcrc")
    await tb.start(replay_tmo=20000)
    a, b = tb.a, tb.b
    await tb.cycles(20)
    for offset in range(0, 6):
        first = len(a.sent)
        seen = {}

        def hook(index, cycle, first=first):
            if index == first + 3:
                seen["select"] = cycle

        tb.on_handshake["a"] = hook
        a.queue_bodies(8)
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
        for _ in range(3):
            for end in (a, b):
                assert end.get("pcs_tx_valid") == 0, f"{end.p}: pcs_tx_valid high in reset"
            await FallingEdge(dut.clk)
        for end in (a, b):
            getattr(dut, f"{end.p}_rst_n").value = 1
            tb.in_reset[end.p] = False
        release = tb.cycle
        a.queue_bodies(4)
        for _ in range(100):
            await FallingEdge(dut.clk)
            for end in (a, b):
                if end.get("pcs_tx_valid"):
                    tb.fail(f"offset {offset}: {end.p} presented a flit "
                            f"{tb.cycle - release} cycles after reset with the link down")
        mark = tb.cycle
        tb.set_state(LST_UP, up=1)
        await tb.quiet(a)
        seqs = [f.seq for _, f in tb.data_flits(a, mark)]
        assert seqs == list(range(4)), f"offset {offset}: first session after reset sent {seqs}"
    assert all(crc_ok(f.value) for _, f in a.wire)
