# ============================================================================
# rply_flush_tests.py : tx_rply loss flush and registered readies
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from link_bench import CTRL_PARAM, LST_PARAM, LST_UP, ctrl_body, watchdog
from rply_review_tests import FifoBench, loss_now

SELECT_TO_PCS = 4


# ----------------------------------------------------------------------------
# Loss flush
# ----------------------------------------------------------------------------
@watchdog(400000)
async def loss_flush_sweep(dut):
    """A loss falls on every cycle from the select of the first of ten DATA
    flits, with CTRL flits between them and ready high, briefly low or low
    past the loss. After the loss only the flit waiting at pcs_tx in the loss
    cycle and CTRL bodies taken after the loss may leave. Nothing selected
    before the loss edge leaves, and the next session starts at seq 0."""
    tb = FifoBench(dut, "flushsweep")
    await tb.start(replay_tmo=20000)
    a = tb.a
    await tb.cycles(20)
    kept_rounds = 0
    taken_rounds = 0
    dropped = 0
    tag = 0
    for low_len in (0, 2, 6, 40):
        for offset in range(0, 12):
            tag += 1
            first = len(a.sent)
            start = tb.cycle
            old_ctrl = [ctrl_body(CTRL_PARAM, LST_UP, 5, 9, q1=(tag << 8) | k) for k in range(3)]
            new_ctrl = [ctrl_body(CTRL_PARAM, LST_PARAM, 5, 9, q1=(tag << 8) | 0x80 | k)
                        for k in range(2)]
            seen = {}

            def at_loss(seen=seen, new_ctrl=new_ctrl):
                seen["loss"] = tb.cycle
                valid = a.get("pcs_tx_valid")
                seen["presented"] = a.get("pcs_tx_flit") if valid else None
                seen["ready_low"] = tb.cycle in tb.low["a"]
                loss_now(tb)
                tb.ctrl_plan["a"] += [(tb.cycle + 4 + 3 * k, body)
                                      for k, body in enumerate(new_ctrl)]

            def hook(index, cycle, first=first, offset=offset, low_len=low_len,
                     at_loss=at_loss):
                if index == first:
                    if low_len:
                        tb.ready_low("a", cycle + 1, low_len)
                    tb.at(cycle + offset, at_loss)

            tb.on_handshake["a"] = hook
            tb.ctrl_plan["a"] = [(start + 2 + 2 * k, body) for k, body in enumerate(old_ctrl)]
            tb.model_off_until["a"] = tb.cycle + 400
            a.queue_bodies(10)
            await tb.wait_for(lambda: "loss" in seen, 400, "loss")
            tb.on_handshake["a"] = None
            await tb.wait_for(lambda: not tb.ctrl_plan["a"] and tb.ctrl_cur["a"] is None,
                              400, "CTRL taken")
            await tb.cycles(60)
            loss = seen["loss"]
            presented = seen["presented"]

            # Flits taken at the loss edge or later
            after = [f for c, f in a.wire if c >= loss]
            late_ctrl = [body for c, body in tb.ctrl_taken["a"] if c > loss]
            allowed = set(late_ctrl)
            kept = [f for f in after if presented is not None and f.value == presented]
            others = [f for f in after if presented is None or f.value != presented]
            label = f"low {low_len} offset {offset}"
            assert len(kept) <= 1, f"{label}: the waiting flit left {len(kept)} times"
            if presented is not None:
                assert len(kept) == 1, f"{label}: the flit waiting at the loss never left"
            stale = [(f.kind, f.seq, f.body & 0xFFFF) for f in others
                     if f.is_data or f.body not in allowed]
            assert not stale, f"{label}: flits selected before the loss left after it: {stale}"
            assert [f.body for f in others] == late_ctrl, (
                f"{label}: CTRL bodies taken after the loss left out of order or not once")
            assert set(new_ctrl) <= set(late_ctrl), f"{label}: new CTRL bodies not taken"

            # Bodies taken before the loss edge that never left
            taken_before = [s[0] for s in a.sent[first:]]
            taken_before += [body for c, body in tb.ctrl_taken["a"] if start <= c <= loss]
            left = {f.body for c, f in a.wire if c >= start}
            dropped += len([body for body in taken_before if body not in left])
            if presented is not None and seen["ready_low"]:
                kept_rounds += 1
            elif presented is not None:
                taken_rounds += 1

            # Next session
            tb.model_off_until["a"] = 0
            mark = tb.cycle
            tb.set_state(LST_UP, up=1)
            a.queue_bodies(6)
            await tb.quiet(a, cycles=10)
            seqs = [f.seq for _, f in tb.data_flits(a, mark)]
            assert seqs == list(range(6)), f"{label}: new session sent {seqs}"
    dut._log.info(f"kept {kept_rounds}, taken at the loss edge {taken_rounds}, "
                  f"dropped {dropped}")
    assert kept_rounds >= 10, f"only {kept_rounds} losses with a flit waiting"
    assert taken_rounds >= 5, f"only {taken_rounds} losses with the flit taken at the loss edge"
    assert dropped >= 40, f"only {dropped} selected flits dropped by a loss"


# ----------------------------------------------------------------------------
# Registered readies
# ----------------------------------------------------------------------------
@watchdog(100000)
async def ready_from_flops(dut):
    """pack_rply_ready and lnk_rply_ctrl_ready change only at a rising edge.
    The bench changes valid, pcs_tx_ready, the NAK request, lnk_up and
    lnk_loss at falling edges, so a ready formed from those inputs would
    change there."""
    tb = FifoBench(dut, "readyflop")
    await tb.start(replay_tmo=300)
    a, b = tb.a, tb.b
    tb.base_ready["a"] = 0.6
    a.valid_rate = 0.7
    b.valid_rate = 0.5
    bodies = [ctrl_body(CTRL_PARAM, LST_UP, 5, 9, q1=0x200 + i) for i in range(30)]
    tb.ctrl_plan["a"] = [(60 + 41 * i, body) for i, body in enumerate(bodies)]
    hits = {"n": 0}

    def corrupt(flit, index):
        if flit.is_data and hits["n"] < 12 and tb.rng.random() < 0.02:
            hits["n"] += 1
            return "corrupt"
        return "pass"

    for channel in tb.ch.values():
        channel.hooks.append(corrupt)
    names = ("pack_rply_ready", "lnk_ctrl_ready")
    changes = {name: 0 for name in names}
    mid = {"n": 0}

    async def monitor():
        while True:
            await RisingEdge(dut.clk)
            await Timer(0.2, unit="ns")
            early = {name: a.get(name) for name in names}
            await FallingEdge(dut.clk)
            await Timer(0.5, unit="ns")
            for name in names:
                late = a.get(name)
                if late != early[name]:
                    tb.fail(f"a: {name} changed between edges ({early[name]} to {late})")
            mid["n"] += 1

    async def track():
        prev = {name: 0 for name in names}
        while True:
            await RisingEdge(dut.clk)
            await Timer(0.2, unit="ns")
            for name in names:
                value = a.get(name)
                changes[name] += value != prev[name]
                prev[name] = value

    cocotb.start_soon(monitor())
    cocotb.start_soon(track())
    a.queue_bodies(400)
    b.queue_bodies(200)
    await tb.cycles(900)
    # A loss and a new session in the middle of the stream. The flit kept
    # at pcs_tx carries the old ack, so the link-rule model pauses.
    for p in ("a", "b"):
        tb.model_off_until[p] = tb.cycle + 60
    tb.at(tb.cycle + 2, lambda: loss_now(tb))
    await tb.cycles(40)
    tb.set_state(LST_UP, up=1)
    a.queue_bodies(300)
    await tb.quiet(a, limit=20000)
    await tb.wait_for(lambda: not tb.ctrl_plan["a"] and tb.ctrl_cur["a"] is None, 3000,
                      "CTRL taken")
    dut._log.info(f"ready changes {changes} over {mid['n']} cycles, {hits['n']} corrupted")
    assert not tb.errors, tb.errors[0]
    assert changes["pack_rply_ready"] > 100 and changes["lnk_ctrl_ready"] >= 40
    assert hits["n"] >= 1 and a.replays >= 1


@watchdog(40000)
async def offer_to_pcs_latency(dut):
    """On an idle UP link pack_rply_ready is already high when a body is
    offered, so the body is selected at the first edge it is valid and
    presented 3 rising edges after that select edge."""
    tb = FifoBench(dut, "offer")
    await tb.start(replay_tmo=5000)
    a = tb.a
    port = {}

    async def sample():
        while True:
            await FallingEdge(dut.clk)
            await Timer(0.5, unit="ns")
            port[tb.cycle] = (a.get("pack_rply_valid"), a.get("pack_rply_ready"))

    cocotb.start_soon(sample())
    await tb.cycles(300)
    latencies = []
    for gap in (3, 7, 20, 45, 90):
        mark = tb.cycle
        await tb.cycles(gap)
        idle = [port[c][1] for c in range(mark + 1, tb.cycle) if c in port]
        assert idle and all(idle), f"gap {gap}: pack_rply_ready low on an idle link"
        before = len(tb.handshakes["a"])
        a.queue_bodies(1)
        await tb.quiet(a, cycles=20)
        select = tb.handshakes["a"][before]
        # The body was not offered in the cycle before its handshake
        assert port[select] == (1, 1) and port[select - 1][0] == 0, (
            f"gap {gap}: body waited for pack_rply_ready")
        cycle, flit = tb.data_flits(a)[-1]
        assert flit.body == a.sent[-1][0]
        position = [i for i, (c, f) in enumerate(a.wire) if c == cycle][0]
        latencies.append(tb.starts["a"][position] - 1 - select)
    dut._log.info(f"select edge to presentation edge: {latencies}")
    assert set(latencies) == {SELECT_TO_PCS - 1}, f"latency {latencies}"
