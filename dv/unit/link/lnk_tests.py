# ============================================================================
# lnk_tests.py : two dsl_lnk ends with their transmitters and receivers
# ============================================================================

import cocotb

from link_bench import (
    CTRL_IDLE,
    CTRL_PARAM,
    CTRL_RESUME,
    LST_PARAM,
    LST_RETRAIN,
    LST_UP,
    LST_WAIT_PCS,
    LinkBench,
    ctrl_body,
    make_flit,
    watchdog,
)

QUIET = 2048


async def start(dut, salt, **kw):
    tb = LinkBench(dut, salt, with_lnk=True)
    await tb.start(**kw)
    return tb


def both_up(tb):
    return all(e.get("lnk_up") and e.get("lnk_state") == LST_UP for e in (tb.a, tb.b))


def agreed(tb):
    a, b = tb.a, tb.b
    return (a.get("lnk_peer_epoch") == b.get("lnk_epoch")
            and b.get("lnk_peer_epoch") == a.get("lnk_epoch"))


async def traffic(tb, count=150):
    for end in (tb.a, tb.b):
        end.queue_bodies(count)
        end.ready_rate = 0.9
    await tb.drain(limit=20000)


def first_flit_cycle(end):
    return end.wire[0][0] if end.wire else None


@watchdog(60000)
async def bring_up(dut):
    """Both ends come up after the quiet period with agreed epochs, exchange
    their advertisements and carry traffic."""
    tb = await start(dut, "up")
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    a, b = tb.a, tb.b
    assert agreed(tb)
    assert a.get("lnk_epoch") == 1 and b.get("lnk_epoch") == 1
    assert first_flit_cycle(a) >= QUIET and first_flit_cycle(b) >= QUIET, "flit in the quiet period"
    assert a.get("lnk_peer_req") == 37 and b.get("lnk_peer_req") == 100
    assert a.lnk.get("lnk_attach") == 1 and b.lnk.get("lnk_attach") == 1
    for end in (a, b):
        up_at = min(c for c, f in end.wire if not f.is_data and f.state == LST_UP)
        assert not [f for c, f in end.wire if c < up_at and f.is_data], "DATA before UP"
    await traffic(tb, 300)
    assert not a.lnk.get("lnk_loss") and not b.lnk.get("lnk_loss")


@watchdog(60000)
async def lost_param(dut):
    """The first PARAM flit of A is lost. Both ends still come up."""
    tb = await start(dut, "lostparam")
    lost = []
    tb.ch["a"].hooks.append(
        lambda f, i: (lost.append(i) or "drop") if not lost and f.ctype == CTRL_PARAM and not f.is_data else "pass")
    await tb.wait_for(lambda: both_up(tb), QUIET + 4000, "both ends UP")
    assert lost and agreed(tb)
    await traffic(tb)


@watchdog(60000)
async def lost_up_flit(dut):
    """The first UP-marked CTRL flit of each end is lost. Both ends still
    learn that the peer is UP, and no DATA leaves before that."""
    tb = await start(dut, "lostup")
    lost = {"a": False, "b": False}

    def hook(p):
        def inner(f, i):
            if not f.is_data and f.state == LST_UP and not lost[p]:
                lost[p] = True
                return "drop"
            return "pass"
        return inner

    tb.ch["a"].hooks.append(hook("a"))
    tb.ch["b"].hooks.append(hook("b"))
    for end in (tb.a, tb.b):
        end.queue_bodies(20)
    await tb.wait_for(lambda: both_up(tb), QUIET + 4000, "both ends UP")
    assert all(lost.values())
    await traffic(tb)


@watchdog(120000)
async def one_sided_reset(dut):
    """End A is reset for less than the loss limit while B is UP, and again
    while B is in PARAM. B declares loss both times and both ends come up
    with fresh epochs and advertisements."""
    tb = await start(dut, "reset")
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    await traffic(tb, 100)
    b_epoch = b.get("lnk_epoch")

    async def reset_a(cycles):
        dut.a_rst_n.value = 0
        tb.new_session(a)
        a.lnk.clear()
        await tb.cycles(cycles)
        dut.a_rst_n.value = 1

    await reset_a(500)
    await tb.wait_for(lambda: b.lnk.get("lnk_loss", 0) == 1, 2000, "loss at B")
    assert b.lnk.get("lnk_detach") == 1
    await tb.wait_for(lambda: b.get("lnk_state") == LST_PARAM, 100, "B in PARAM")
    await reset_a(300)
    await tb.wait_for(lambda: both_up(tb), QUIET + 5000, "both ends UP again")
    assert agreed(tb)
    assert a.get("lnk_epoch") == 1, "A did not restart its epochs"
    assert b.get("lnk_epoch") > b_epoch + 1, "B kept an old epoch"
    assert a.get("lnk_peer_req") == 37 and b.get("lnk_peer_req") == 100
    await traffic(tb, 100)


@watchdog(120000)
async def late_peer_answer(dut):
    """End A is reset while B is UP. B's PARAM flits that echo no epoch are
    lost, so A goes UP first and B goes UP on A's UP-marked PARAM. B answers
    at once, and both ends allow DATA long before the next PARAM interval."""
    interval = 512
    tb = await start(dut, "late", param_interval=interval)
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    tb.ch["b"].hooks.append(
        lambda f, i: "drop" if not f.is_data and f.ctype == CTRL_PARAM and f.pepoch == 0 else "pass")
    dut.a_rst_n.value = 0
    tb.new_session(a)
    a.lnk.clear()
    await tb.cycles(500)
    dut.a_rst_n.value = 1
    await tb.wait_for(lambda: b.lnk.get("lnk_loss", 0) == 1, 2000, "loss at B")
    await tb.wait_for(lambda: a.get("lnk_state") == LST_UP, QUIET + 3000, "A in UP again")
    assert b.get("lnk_state") == LST_PARAM, "B went UP first"
    await tb.wait_for(lambda: b.get("lnk_state") == LST_UP, 200, "B in UP again")
    both_states = tb.cycle
    await tb.wait_for(lambda: both_up(tb), 64, "DATA allowed at both ends")
    assert tb.cycle - both_states < interval // 4
    assert agreed(tb)
    await traffic(tb, 50)


@watchdog(80000)
async def one_way_corruption(dut):
    """Every flit from B to A is corrupted for longer than the loss limit. A
    declares loss, its new epoch forces B to follow, and both come up."""
    tb = await start(dut, "oneway")
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    await traffic(tb, 50)
    bad = {"on": True}
    tb.ch["b"].hooks.append(lambda f, i: "corrupt" if bad["on"] else "pass")
    await tb.wait_for(lambda: a.lnk.get("lnk_loss", 0) == 1, 1500, "loss at A")
    await tb.wait_for(lambda: b.lnk.get("lnk_loss", 0) == 1, 1500, "loss at B")
    await tb.cycles(200)
    bad["on"] = False
    await tb.wait_for(lambda: both_up(tb), 6000, "both ends UP again")
    assert agreed(tb) and a.get("lnk_epoch") >= 2 and b.get("lnk_epoch") >= 2
    await traffic(tb, 100)


@watchdog(80000)
async def retrain_lost_resume(dut):
    """The PCS retrains under traffic and the first RESUME flit of A is lost.
    Both ends resume without a loss and every flit arrives exactly once."""
    tb = await start(dut, "resume")
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    for end in (a, b):
        end.queue_bodies(600)
    await tb.wait_for(lambda: b.delivered > 150, 3000, "traffic")
    down = {"on": True}
    for ch in tb.ch.values():
        ch.hooks.append(lambda f, i: "drop" if down["on"] else "pass")
        ch.queue.clear()
    for end in (a, b):
        end.set("pcs_locked", 0)
    await tb.cycles(40)
    lost = []
    tb.ch["a"].hooks.insert(
        0, lambda f, i: (lost.append(i) or "drop") if not lost and f.ctype == CTRL_RESUME and not f.is_data else "pass")
    down["on"] = False
    for end in (a, b):
        end.set("pcs_locked", 1)
    await tb.wait_for(lambda: a.lnk.get("lnk_resume") and b.lnk.get("lnk_resume"), 3000, "resume")
    assert lost, "no RESUME flit was lost"
    await tb.drain(limit=20000)
    assert b.delivered == 600 and a.delivered == 600
    assert not a.lnk.get("lnk_loss") and not b.lnk.get("lnk_loss")


async def lock_cut(tb, ends, cycles):
    """pcs_locked is low at the given ends for a while, and every flit in
    flight or sent towards an unlocked end is lost."""
    down = {"on": True}
    for end in ends:
        tb.ch[end.peer.p].queue.clear()
        tb.ch[end.peer.p].hooks.insert(0, lambda f, i: "drop" if down["on"] else "pass")
        end.set("pcs_locked", 0)
    await tb.cycles(cycles)
    down["on"] = False
    for end in ends:
        end.set("pcs_locked", 1)


def resumes_after(end, cycle):
    return [f for c, f in end.wire if c > cycle and not f.is_data and f.ctype == CTRL_RESUME]


@watchdog(120000)
async def retrain_behind_round(dut):
    """The PCS retrains under traffic. A goes UP on B's echo, but every
    RESUME of A that B could go UP on is lost, so B stays in RETRAIN. The
    lock then drops again at both ends, so A starts the next round while B
    is still in the old one. B takes A's round and both resume without a
    loss, long before RETRAIN_TMO."""
    tb = await start(dut, "behind", retrain_tmo=20000)
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    for end in (a, b):
        end.queue_bodies(600)
    await tb.wait_for(lambda: b.delivered > 150, 3000, "traffic")

    hide = {"on": True}
    tb.ch["a"].hooks.append(
        lambda f, i: "drop" if (hide["on"] and not f.is_data and f.ctype == CTRL_RESUME
                                and (f.r_echo or f.state == LST_UP)) else "pass")
    await lock_cut(tb, (a, b), 40)
    await tb.wait_for(lambda: a.lnk.get("lnk_resume", 0) == 1, 3000, "A resumed")
    await tb.cycles(300)
    assert b.get("lnk_state") == LST_RETRAIN, "B left RETRAIN without A's RESUME"
    old_round = [f.r_round for c, f in b.wire if not f.is_data and f.ctype == CTRL_RESUME][-1]

    cut = tb.cycle
    hide["on"] = False
    await lock_cut(tb, (a, b), 40)
    await tb.wait_for(lambda: a.lnk.get("lnk_resume", 0) == 2 and b.lnk.get("lnk_resume", 0) == 1,
                      4000, "both ends resumed")
    assert not a.lnk.get("lnk_loss") and not b.lnk.get("lnk_loss"), "resume ended in a loss"
    a_rounds = {f.r_round for f in resumes_after(a, cut)}
    b_rounds = {f.r_round for f in resumes_after(b, cut)}
    assert a_rounds == {1 - old_round}, f"A sent rounds {a_rounds}"
    assert (1 - old_round) in b_rounds, "B never answered in A's round"
    await tb.wait_for(lambda: both_up(tb), 2000, "DATA allowed at both ends")
    await tb.drain(limit=30000)
    assert not a.lnk.get("lnk_loss") and not b.lnk.get("lnk_loss")


def hide_echo(tb, end):
    """Drops every PARAM flit of one end that echoes the peer's epoch or is
    marked UP while armed, so the peer stays in PARAM."""
    hide = {"on": True}
    tb.ch[end.p].hooks.append(
        lambda f, i: "drop" if (hide["on"] and not f.is_data and f.ctype == CTRL_PARAM
                                and (f.state == LST_UP or f.pepoch != 0)) else "pass")
    return hide


@watchdog(80000)
async def lock_drop_before_data(dut):
    """A goes UP from PARAM while its UP-marked PARAM flits are lost, so B
    stays in PARAM. The lock then drops at A. A has nothing to resume, so it
    stays in UP and both ends come up without RETRAIN or a loss once the
    lock returns."""
    tb = await start(dut, "beforedata", param_interval=128)
    a, b = tb.a, tb.b
    hide = hide_echo(tb, a)
    await tb.wait_for(lambda: a.get("lnk_state") == LST_UP, QUIET + 3000, "A in UP")
    await tb.cycles(200)
    assert b.get("lnk_state") == LST_PARAM

    seen = set()

    async def watch():
        while True:
            seen.add(a.get("lnk_state"))
            await tb.cycles(1)

    watcher = cocotb.start_soon(watch())
    await lock_cut(tb, (a,), 60)
    hide["on"] = False
    await tb.wait_for(lambda: both_up(tb), 1000, "both ends UP")
    watcher.kill()
    assert LST_RETRAIN not in seen, "A entered RETRAIN with nothing to resume"
    assert not a.lnk.get("lnk_loss") and not b.lnk.get("lnk_loss")
    assert agreed(tb)
    await traffic(tb, 100)


@watchdog(80000)
async def stray_resume_in_up(dut):
    """A is UP from PARAM and does not yet know B UP. A peer sends it a
    RESUME of the current round and epochs marked RETRAIN. A has no resume in
    progress, so it only keeps its PARAM flits at the interval and answers
    nothing at once."""
    interval = 256
    tb = await start(dut, "stray", param_interval=interval)
    a, b = tb.a, tb.b
    hide = hide_echo(tb, a)
    await tb.wait_for(lambda: a.get("lnk_state") == LST_UP, QUIET + 3000, "A in UP")

    # Silence B towards A, then wait for a fresh PARAM of A
    mute = {"on": True}
    tb.ch["b"].hooks.insert(0, lambda f, i: "drop" if mute["on"] else "pass")
    tb.ch["b"].queue.clear()
    await tb.cycles(20)
    count = len(a.wire)
    await tb.wait_for(lambda: len(a.wire) > count, interval + 100, "PARAM of A")
    last = a.wire[-1]
    assert last[1].ctype == CTRL_PARAM and last[1].state == LST_UP
    await tb.cycles(10)

    assert b.get("lnk_state") == LST_PARAM and not a.get("lnk_up"), "A knows B UP"

    # RESUME of round 0 with the current epochs, ack 1023 acknowledges nothing
    epoch, peer_epoch = a.get("lnk_peer_epoch"), a.get("lnk_epoch")
    body = ctrl_body(CTRL_RESUME, LST_RETRAIN, epoch, peer_epoch, q1=1023)
    sent_at = tb.cycle
    tb.ch["b"].queue.append((tb.cycle + 1, make_flit(1, 0, 1023, 0, 0, 0, body), 0))
    await tb.wait_for(lambda: a.get("chk_ctrl_valid") == 1, 20, "RESUME at A")
    await tb.cycles(200)
    early = [(c, f) for c, f in a.wire if c > sent_at and not f.is_data]
    assert not early, f"A answered the stray RESUME at cycle {early[0][0]} (type {early[0][1].ctype})"
    assert a.get("lnk_state") == LST_UP and not a.lnk.get("lnk_loss")

    # The next PARAM keeps the interval, and the handshake still completes
    await tb.wait_for(lambda: len(a.wire) > count + 1, interval, "next PARAM of A")
    assert a.wire[-1][0] - last[0] >= interval
    mute["on"] = False
    hide["on"] = False
    await tb.wait_for(lambda: both_up(tb), 2 * interval + 200, "both ends UP")
    assert agreed(tb)
    await traffic(tb, 50)


@watchdog(120000)
async def retrain_peer_restarts(dut):
    """The PCS retrains under traffic and every RESUME of A that B could go UP
    on is lost. A goes UP on B's echo, and each time the lock drops again at
    both ends, so A starts a new round just before B's would complete and B
    takes it. B's RETRAIN_TMO counts from its first RETRAIN cycle through
    every round, so B declares the loss in cycle t_R + RETRAIN_TMO + 1 and is
    in WAIT_PCS one cycle later. Both ends then come up again with new
    epochs."""
    retrain_tmo = 1500
    tb = await start(dut, "restarts", retrain_tmo=retrain_tmo)
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    for end in (a, b):
        end.queue_bodies(600)
    await tb.wait_for(lambda: b.delivered > 150, 3000, "traffic")

    # B's state in every cycle, on one clock count
    trace = []

    async def watch():
        cycle = 0
        while True:
            trace.append((cycle, b.get("lnk_state"), b.get("lnk_loss"), tb.cycle))
            cycle += 1
            await tb.cycles(1)

    watcher = cocotb.start_soon(watch())
    hide = {"on": True}
    tb.ch["a"].hooks.append(
        lambda f, i: "drop" if (hide["on"] and not f.is_data and f.ctype == CTRL_RESUME
                                and (f.r_echo or f.state == LST_UP)) else "pass")
    cut = tb.cycle
    await lock_cut(tb, (a, b), 40)
    rounds = 0
    while not b.lnk.get("lnk_loss"):
        resumed = a.lnk.get("lnk_resume", 0)
        for _ in range(retrain_tmo):
            if a.lnk.get("lnk_resume", 0) > resumed or b.lnk.get("lnk_loss"):
                break
            await tb.cycles(1)
        if b.lnk.get("lnk_loss"):
            break
        assert a.lnk.get("lnk_resume", 0) > resumed, "A did not go UP on B's echo"
        assert b.get("lnk_state") == LST_RETRAIN, "B left RETRAIN without A's RESUME"
        rounds += 1
        await lock_cut(tb, (a, b), 40)
    watcher.cancel()
    hide["on"] = False

    # A CTRL flit that B presented at pcs_tx at its loss edge still leaves
    # after it, with the old epochs. It is lost here, so A's loss comes from
    # B's new epoch.
    old_epoch = a.get("lnk_peer_epoch")
    tb.ch["b"].hooks.insert(
        0, lambda f, i: "drop" if not f.is_data and f.ctype != CTRL_PARAM and f.epoch == old_epoch else "pass")
    await lock_cut(tb, (a, b), 40)

    # B answers every round it takes at once, so its RESUME flits show them
    states = [state for _, state, _, _ in trace]
    t_retrain = states.index(LST_RETRAIN)
    t_out = next(c for c, state, _, _ in trace[t_retrain:] if state != LST_RETRAIN)
    loss_at = [c for c, _, loss, _ in trace if loss]
    b_resumes = [(c, f.r_round) for c, f in b.wire
                 if c > cut and not f.is_data and f.ctype == CTRL_RESUME and f.state == LST_RETRAIN]
    takes = [b_resumes[k][0] for k in range(1, len(b_resumes))
             if b_resumes[k][1] != b_resumes[k - 1][1]]
    assert rounds >= 3 and len(takes) >= 3, (
        f"B took {len(takes)} new rounds, A resumed {rounds} times")
    # A timer restarted by the last round taken would still be far from expiry
    assert trace[t_out][3] - takes[-1] < retrain_tmo // 4, (
        f"last round taken at {takes[-1]}, loss at {trace[t_out][3]}")
    assert t_out == t_retrain + retrain_tmo + 2, (
        f"B left RETRAIN at cycle {t_out}, expected {t_retrain + retrain_tmo + 2} "
        f"(first RETRAIN cycle {t_retrain})")
    assert states[t_out] == LST_WAIT_PCS, f"B went to state {states[t_out]}"
    assert loss_at == [t_out], f"lnk_loss at {loss_at}, expected [{t_out}]"
    assert b.lnk.get("lnk_detach") == 1

    await tb.wait_for(lambda: both_up(tb), QUIET + 5000, "both ends UP again")
    assert agreed(tb)
    await traffic(tb, 50)


@watchdog(60000)
async def stale_ctrl_after_loss(dut):
    """B's output FIFO is full because pcs_tx_ready is low, and B loads the
    IDLE answer to a PARAM flit with the current epochs. A PARAM flit with a
    new sender epoch then makes B declare a loss while that answer still
    waits for dsl_tx_rply. Apart from the flit presented at the loss edge,
    no CTRL flit of the old epochs leaves B after the loss."""
    tb = await start(dut, "stale")
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    for end in (a, b):
        end.queue_bodies(400)
    await tb.wait_for(lambda: b.delivered > 50, 3000, "traffic")

    # Handshake of B's CTRL port in every cycle
    trace = {}

    async def watch():
        while True:
            trace[tb.cycle] = (b.get("lnk_ctrl_valid"), b.get("lnk_ctrl_ready"), b.get("lnk_loss"))
            await tb.cycles(1)

    watcher = cocotb.start_soon(watch())

    # B's FIFO fills with ack-only flits, so no DATA flit of B waits at the
    # loss edge
    tb.data_enable["b"] = False
    await tb.wait_for(lambda: a.delivered == len(b.sent), 500, "B's DATA delivered")
    b.ready_rate = 0.0
    await tb.wait_for(lambda: b.get("dbg_occ") == 5, 200, "B's output FIFO full")
    old_epoch, old_peer_epoch = b.get("lnk_epoch"), b.get("lnk_peer_epoch")
    ack = a.wire[-1][1].ack

    # PARAM with the current epochs, answered by an IDLE flit
    body = ctrl_body(CTRL_PARAM, LST_UP, old_peer_epoch, old_epoch)
    tb.ch["a"].queue.append((tb.cycle + 1, make_flit(1, 0, ack, 0, 0, 0, body), 0))
    await tb.wait_for(lambda: b.get("lnk_ctrl_valid") == 1, 200, "IDLE answer loaded at B")
    await tb.cycles(4)
    assert b.get("lnk_ctrl_valid") == 1 and b.get("lnk_ctrl_ready") == 0, "answer taken"

    # PARAM with a new sender epoch, a restart of the peer
    new_peer_epoch = old_peer_epoch % 255 + 1
    body = ctrl_body(CTRL_PARAM, LST_PARAM, new_peer_epoch, 0)
    tb.ch["a"].queue.append((tb.cycle + 1, make_flit(1, 0, ack, 0, 0, 0, body), 0))
    await tb.wait_for(lambda: b.lnk.get("lnk_loss", 0) == 1, 200, "loss at B")
    loss_cycle = b.loss_cycle
    await tb.cycles(20)
    b.ready_rate = 0.9
    tb.data_enable["b"] = True
    await tb.wait_for(lambda: both_up(tb), QUIET + 5000, "both ends UP again")
    watcher.cancel()

    before = [trace[c] for c in range(loss_cycle - 3, loss_cycle) if c in trace]
    assert before and all(v == 1 and r == 0 and not loss for v, r, loss in before), (
        f"no CTRL body waited at B before its loss: {before}")
    after = [(c, f) for c, f in b.wire if c > loss_cycle]
    stale = [(c, f.ctype) for c, f in after[1:] if not f.is_data and f.epoch == old_epoch]
    assert not stale, f"B sent CTRL flits of the old epoch {old_epoch} after its loss: {stale}"
    assert b.get("lnk_epoch") != old_epoch
    await traffic(tb, 50)


# ----------------------------------------------------------------------------
# CTRL flit repeats
# ----------------------------------------------------------------------------
async def feed_idle(tb, end, period=500):
    """Every period cycles end receives a CRC-good IDLE flit marked PARAM with
    no epochs. It only restarts the loss count, so the end stays in its state
    while every flit of its peer is lost."""
    body = ctrl_body(CTRL_IDLE, LST_PARAM, 0, 0)
    while True:
        tb.ch[end.peer.p].queue.append((tb.cycle + 1, make_flit(1, 0, 1023, 0, 0, 0, body), 0))
        await tb.cycles(period)


def ctrl_after(end, ctype, cycle):
    return [(c, f) for c, f in end.wire if c > cycle and not f.is_data and f.ctype == ctype]


async def check_spacing(tb, end, ctype, interval, count):
    """The next count + 1 flits of type ctype at end's pcs_tx, with
    pcs_tx_ready high throughout, are exactly interval cycles apart and all
    of one epoch. Returns the cycle of the last one."""
    start = tb.cycle
    await tb.wait_for(lambda: len(ctrl_after(end, ctype, start)) > count,
                      (count + 1) * interval + 200, f"{count + 1} flits of type {ctype}")
    flits = ctrl_after(end, ctype, start)[:count + 1]
    gaps = [flits[k + 1][0] - flits[k][0] for k in range(count)]
    assert gaps == [interval] * count, f"{end.p}: spacing {gaps} with PARAM_INTERVAL {interval}"
    assert len({f.epoch for _, f in flits}) == 1, f"{end.p}: epoch changed between the flits"
    return flits[-1][0]


async def set_interval(tb, end, ctype, value):
    """Writes PARAM_INTERVAL in the cycle after a flit of type ctype has left
    end, far ahead of the next one."""
    start = tb.cycle
    await tb.wait_for(lambda: ctrl_after(end, ctype, start), 1100, f"flit of type {ctype}")
    end.set("cfg_param_interval", value)


@watchdog(120000)
async def param_repeat_spacing(dut):
    """Every flit of B is lost, so A stays in PARAM, kept from its loss limit
    by the IDLE flits of feed_idle, and B stays in PARAM on A's flits alone.
    With pcs_tx_ready high, A's PARAM flits leave exactly PARAM_INTERVAL
    cycles apart, for 64 (written before the quiet period ends), 1,000 and
    1,023, and B never reaches the loss limit."""
    tb = await start(dut, "paramgap", param_interval=64)
    a, b = tb.a, tb.b
    tb.ch["b"].hooks.insert(0, lambda f, i: "drop")
    cocotb.start_soon(feed_idle(tb, a))
    await tb.wait_for(lambda: b.get("lnk_state") == LST_PARAM and b.get("lnk_peer_epoch") != 0,
                      QUIET + 1000, "B holding A's parameters")
    b_epoch = b.get("lnk_epoch")
    a_epoch = a.get("lnk_epoch")

    await check_spacing(tb, a, CTRL_PARAM, 64, 12)
    for interval in (1000, 1023):
        await set_interval(tb, a, CTRL_PARAM, interval)
        await check_spacing(tb, a, CTRL_PARAM, interval, 3)

    for end in (a, b):
        assert end.get("lnk_state") == LST_PARAM, f"{end.p} left PARAM"
        assert not end.lnk.get("lnk_loss"), f"loss at {end.p}"
    assert a.get("lnk_epoch") == a_epoch and b.get("lnk_epoch") == b_epoch, "PARAM entered again"


@watchdog(120000)
async def resume_repeat_spacing(dut):
    """Both ends retrain, and every flit of B to A is lost afterwards, so A
    stays in RETRAIN, kept from its loss limit by the IDLE flits of
    feed_idle, and B stays in RETRAIN on A's RESUME flits alone. With
    pcs_tx_ready high, A's RESUME flits leave exactly PARAM_INTERVAL cycles
    apart, for 64 and 1,023, and neither end declares a loss."""
    tb = await start(dut, "resumegap", param_interval=64)
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    await traffic(tb, 50)
    a.ready_rate = 1.0
    b.ready_rate = 1.0

    mute = {"on": False}
    tb.ch["b"].hooks.insert(0, lambda f, i: "drop" if mute["on"] else "pass")
    cocotb.start_soon(feed_idle(tb, a))
    mute["on"] = True
    await lock_cut(tb, (a, b), 40)
    await tb.wait_for(lambda: len(ctrl_after(a, CTRL_RESUME, tb.cycle - 45)) > 0, 200,
                      "first RESUME of A")

    await check_spacing(tb, a, CTRL_RESUME, 64, 8)
    await set_interval(tb, a, CTRL_RESUME, 1023)
    await check_spacing(tb, a, CTRL_RESUME, 1023, 3)

    for end in (a, b):
        assert end.get("lnk_state") == LST_RETRAIN, f"{end.p} left RETRAIN"
        assert not end.lnk.get("lnk_loss"), f"loss at {end.p}"
    assert all(f.state == LST_RETRAIN for _, f in ctrl_after(a, CTRL_RESUME, 0))


# ----------------------------------------------------------------------------
# Ack in quantum 1 of RESUME flits
# ----------------------------------------------------------------------------
@watchdog(120000)
async def resume_ack_current(dut):
    """Both ends resume after a retrain, but the UP-marked CTRL flits of B are
    corrupted, so A keeps sending RESUME flits marked UP at the interval while
    it sends DATA, with pcs_tx_ready high in about half the cycles. B's first
    DATA flits reach A while a RESUME body of A waits behind a full output
    FIFO, so A's ack moves before that flit leaves. The RESUME flit carries
    the ack current at its header in quantum 1, and every ack A sends keeps
    its order (checked by the bench on every flit)."""
    interval = 64
    tb = await start(dut, "resumeack", param_interval=interval)
    a, b = tb.a, tb.b
    await tb.wait_for(lambda: both_up(tb), QUIET + 3000, "both ends UP")
    await traffic(tb, 100)

    # Only A has DATA to send from now on
    tb.data_enable["b"] = False
    a.queue_bodies(3000)
    corrupt = {"on": True}
    tb.ch["b"].hooks.append(
        lambda f, i: "corrupt" if corrupt["on"] and not f.is_data and f.state == LST_UP else "pass")
    a.ready_rate = 0.5

    # A's CTRL loads, seen as rising edges of its CTRL valid
    loads = []

    async def watch():
        last = 0
        while True:
            valid = a.get("lnk_ctrl_valid")
            if valid and not last:
                loads.append(tb.cycle)
            last = valid
            await tb.cycles(1)

    watcher = cocotb.start_soon(watch())
    await lock_cut(tb, (a, b), 40)
    await tb.wait_for(lambda: a.lnk.get("lnk_resume") and b.lnk.get("lnk_resume"), 3000, "resume")
    resumed = tb.cycle
    await tb.wait_for(lambda: len(loads) >= 2 and loads[-1] > resumed, 3 * interval,
                      "RESUME flit of A in UP")
    assert a.get("lnk_state") == LST_UP, "A not UP"

    # B's DATA waits on the channel until A loads its next RESUME body
    tb.ch["b"].hold = True
    b.queue_bodies(40)
    tb.data_enable["b"] = True
    held = tb.cycle
    await tb.wait_for(lambda: len(tb.new_data_after(b, held)) >= 8, 200, "DATA of B on the channel")

    # The FIFO of A is full when the body is loaded, so the body waits
    due = loads[-1] + interval
    await tb.wait_for(lambda: tb.cycle >= due - 20, 2 * interval, "cycle before the next load")
    a.ready_rate = 0.0
    count = len(loads)
    await tb.wait_for(lambda: len(loads) > count, 60, "next RESUME load of A")
    load_cycle = loads[-1]
    assert a.get("dbg_occ") == 5, "output FIFO of A not full at the load"
    ack_at_load = a.get("chk_rx_ack")
    tb.ch["b"].hold = False
    await tb.cycles(20)
    assert a.get("chk_rx_ack") != ack_at_load, "ack of A did not move while the body waited"
    a.ready_rate = 0.5

    await tb.wait_for(lambda: ctrl_after(a, CTRL_RESUME, load_cycle), 200, "the waiting RESUME")
    _, flit = ctrl_after(a, CTRL_RESUME, load_cycle)[0]
    assert flit.ack != ack_at_load, "RESUME header ack did not move"
    assert flit.r_ack == flit.ack, f"RESUME with ack {flit.r_ack} in quantum 1, {flit.ack} in header"

    corrupt["on"] = False
    watcher.kill()
    await tb.drain(limit=40000)
    assert not a.lnk.get("lnk_loss") and not b.lnk.get("lnk_loss")


# ----------------------------------------------------------------------------
# RETRAIN entered from UP on the peer's round
# ----------------------------------------------------------------------------
@watchdog(80000)
async def retrain_on_peer_round(dut):
    """A goes UP from PARAM first. B then goes UP on A's UP-marked PARAM and
    knows A UP, but B's UP-marked flits are corrupted, so A never learns that
    B is UP. The lock drops at both ends: B enters RETRAIN in round 1 and A
    stays in UP in round 0. After relock A takes B's first RESUME of round 1,
    enters RETRAIN, answers, and both ends resume and carry traffic without a
    loss."""
    tb = await start(dut, "peerround", param_interval=128)
    a, b = tb.a, tb.b
    hide = hide_echo(tb, a)
    await tb.wait_for(lambda: a.get("lnk_state") == LST_UP, QUIET + 3000, "A in UP")

    corrupt = {"on": True}
    tb.ch["b"].hooks.append(
        lambda f, i: "corrupt" if corrupt["on"] and not f.is_data and f.state == LST_UP else "pass")
    hide["on"] = False
    await tb.wait_for(lambda: b.get("lnk_up") == 1, 400, "B knowing A UP")
    assert a.get("lnk_state") == LST_UP and not a.get("lnk_up"), "A knows B UP"

    # A's state in every cycle
    trace = []

    async def watch():
        while True:
            trace.append((tb.cycle, a.get("lnk_state"), a.get("lnk_up")))
            await tb.cycles(1)

    watcher = cocotb.start_soon(watch())
    await lock_cut(tb, (a, b), 40)
    await tb.wait_for(lambda: a.get("lnk_state") == LST_RETRAIN, 400, "A in RETRAIN")
    assert b.get("lnk_state") == LST_RETRAIN
    corrupt["on"] = False
    await tb.wait_for(lambda: a.lnk.get("lnk_resume") and b.lnk.get("lnk_resume"), 2000, "resume")
    watcher.kill()

    enter = next(k for k in range(1, len(trace))
                 if trace[k][1] == LST_RETRAIN and trace[k - 1][1] == LST_UP)
    assert not trace[enter - 1][2], "A knew B UP before RETRAIN"
    first = ctrl_after(b, CTRL_RESUME, 0)[0][1]
    assert first.state == LST_RETRAIN and first.r_round == 1
    answers = [f for c, f in ctrl_after(a, CTRL_RESUME, trace[enter][0] - 1)]
    assert answers and answers[0].r_round == 1 and answers[0].r_echo == 1, "A did not answer in round 1"
    await tb.wait_for(lambda: both_up(tb), 2000, "DATA allowed at both ends")
    assert agreed(tb)
    await traffic(tb, 100)
    assert not a.lnk.get("lnk_loss") and not b.lnk.get("lnk_loss")
