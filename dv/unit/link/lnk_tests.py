# ============================================================================
# lnk_tests.py : two dsl_lnk ends with their transmitters and receivers
# ============================================================================

from link_bench import (
    CTRL_PARAM,
    CTRL_RESUME,
    LST_PARAM,
    LST_UP,
    LinkBench,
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
