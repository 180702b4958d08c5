# ============================================================================
# crd_tests.py : cocotb tests of dsl_crd against the credit model
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from crd_model import CAPACITY, VCS, CrdModel

CLOCK_NS = 2
NAMES = {1: "req", 2: "rsp", 3: "mgt"}
FREE_PORT = {1: "exe_crd_free", 2: "trk_crd_free", 3: "mgt_crd_free"}


def watchdog(cycles):
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class CrdBench:
    """Plays tx_pack, rx_unpk, the consumers, dsl_lnk and the peer. The peer
    holds the credits this side advertised and sends messages only against
    them, so every receive slot is backed by a credit."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.model = CrdModel()
        self.cycle = 0
        # Scenario
        self.lnk_up = 0
        self.loss = False
        self.capture = False
        self.peer_adv = None
        self.consume_rate = 0.5
        self.msg_rate = 0.5
        self.free_rate = 0.4
        self.take_rate = 0.5
        self.return_rate = 0.3
        self.frees_forced = set()
        # Scripted consumes, return and ready of the next cycle, None for random
        self.consume_forced = None
        self.return_forced = None
        self.ready_forced = None
        # Peer state
        self.peer_credits = {vc: 0 for vc in VCS}
        self.peer_returns = deque()
        self.owed = {vc: 0 for vc in VCS}
        self.sent_returns = {vc: 0 for vc in VCS}
        self.received_frees = {vc: 0 for vc in VCS}

    async def start(self):
        dut = self.dut
        # Reset from time 0, ahead of the first clock edge
        dut.rst_n.value = 0
        for name in (
            "lnk_up",
            "lnk_loss",
            "lnk_crd_capture",
            "lnk_crd_peer_valid",
            "lnk_crd_peer_req",
            "lnk_crd_peer_rsp",
            "lnk_crd_peer_mgt",
            "pack_crd_consume",
            "pack_crd_ret_ready",
            "unpk_crd_ret_valid",
            "unpk_crd_ret_vc",
            "unpk_crd_ret_cnt",
            "unpk_crd_msg",
            "exe_crd_free",
            "trk_crd_free",
            "mgt_crd_free",
        ):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def cycles(self, count):
        for _ in range(count):
            await self.cycle_once()

    async def cycle_once(self):
        """Drive one cycle at the falling edge, compare the registered outputs
        with the model, then advance the model with this cycle's inputs."""
        dut, rng, model = self.dut, self.rng, self.model
        await FallingEdge(dut.clk)
        self.cycle += 1
        expected = model.outputs()

        # Inputs of this cycle
        if self.consume_forced is not None:
            consume = set(self.consume_forced)
            for vc in consume:
                if not expected["avail"][vc]:
                    raise AssertionError(
                        f"cycle {self.cycle}: script starts {NAMES[vc]} without a credit"
                    )
        else:
            consume = {
                vc
                for vc in VCS
                if self.lnk_up and expected["avail"][vc] and rng.random() < self.consume_rate
            }
        for vc in consume:
            self.owed[vc] += 1
        # Credits of an earlier session never come back
        if self.loss:
            self.owed = {vc: 0 for vc in VCS}
        ret = None
        if self.return_forced is not None:
            # A scripted return is for a message sent in an earlier cycle
            vc, count = self.return_forced
            if count > self.owed[vc] - (vc in consume):
                raise AssertionError(f"cycle {self.cycle}: script returns credits not owed")
            self.owed[vc] -= count
            ret = self.return_forced
        elif self.lnk_up and not self.loss and rng.random() < self.return_rate:
            owing = [vc for vc in VCS if self.owed[vc] > 0]
            if owing:
                vc = rng.choice(owing)
                count = rng.randint(1, min(self.owed[vc], 255))
                self.owed[vc] -= count
                ret = (vc, count)
        msgs = {
            vc
            for vc in VCS
            if self.lnk_up and self.peer_credits[vc] > 0 and rng.random() < self.msg_rate
        }
        frees = {
            vc
            for vc in VCS
            if model.occupied[vc] + (vc in msgs) > 0
            and (rng.random() < self.free_rate or vc in self.frees_forced)
        }
        self.frees_forced = set()
        # The packer's ready comes from its flops, without looking at the offer
        # or the link, and the return is taken with the link up and no loss
        if self.ready_forced is not None:
            ready = self.ready_forced
        else:
            ready = rng.random() < self.take_rate
        taken = bool(ready and expected["offer"] and self.lnk_up and not self.loss)

        peer = self.peer_adv if self.peer_adv is not None else None
        dut.lnk_up.value = self.lnk_up
        dut.lnk_loss.value = int(self.loss)
        dut.lnk_crd_capture.value = int(self.capture)
        dut.lnk_crd_peer_valid.value = int(peer is not None)
        if peer is not None:
            dut.lnk_crd_peer_req.value = peer[1]
            dut.lnk_crd_peer_rsp.value = peer[2]
            dut.lnk_crd_peer_mgt.value = peer[3]
        dut.pack_crd_consume.value = sum(1 << (vc - 1) for vc in consume)
        dut.unpk_crd_ret_valid.value = int(ret is not None)
        dut.unpk_crd_ret_vc.value = ret[0] if ret else 0
        dut.unpk_crd_ret_cnt.value = ret[1] if ret else 0
        dut.unpk_crd_msg.value = sum(1 << (vc - 1) for vc in msgs)
        for vc in VCS:
            getattr(dut, FREE_PORT[vc]).value = int(vc in frees)
        dut.pack_crd_ret_ready.value = int(ready)

        await ReadOnly()
        self.compare(expected)

        # Peer side: messages use its credits, returns taken here reach it
        for vc in msgs:
            self.peer_credits[vc] -= 1
        for vc in frees:
            self.received_frees[vc] += 1
        if taken:
            vc, count = expected["offer"]
            self.peer_credits[vc] += count
            self.sent_returns[vc] += count
        model.step(self.lnk_up, self.loss, self.capture, peer, consume, ret, msgs, frees, taken)
        self.loss = False
        self.capture = False
        self.peer_adv = None
        self.consume_forced = None
        self.return_forced = None
        self.ready_forced = None

    def compare(self, expected):
        dut = self.dut
        avail = int(dut.crd_pack_avail.value)
        more = int(dut.crd_pack_more.value)
        for vc in VCS:
            if bool(avail >> (vc - 1) & 1) != expected["avail"][vc]:
                raise AssertionError(
                    f"cycle {self.cycle}: {NAMES[vc]} avail {avail >> (vc - 1) & 1}, "
                    f"model counter {self.model.tx[vc]}"
                )
            if bool(more >> (vc - 1) & 1) != expected["more"][vc]:
                raise AssertionError(
                    f"cycle {self.cycle}: {NAMES[vc]} more {more >> (vc - 1) & 1}, "
                    f"model counter {self.model.tx[vc]}"
                )
        adv = {
            1: int(dut.crd_lnk_adv_req.value),
            2: int(dut.crd_lnk_adv_rsp.value),
            3: int(dut.crd_lnk_adv_mgt.value),
        }
        if adv != expected["adv"]:
            raise AssertionError(f"cycle {self.cycle}: advertisement {adv}, model {expected['adv']}")
        offer = None
        if int(dut.crd_pack_ret_valid.value):
            offer = (int(dut.crd_pack_ret_vc.value), int(dut.crd_pack_ret_cnt.value))
        if offer != expected["offer"]:
            raise AssertionError(
                f"cycle {self.cycle}: offer {offer}, model {expected['offer']}, model pending "
                f"{self.model.pending}, block pending {[str(x) for x in dut.pending_q.value]}"
            )

    # Link events
    async def link_up(self, peer_adv=None):
        """Loss, capture in PARAM, then the peer's advertisement at UP. The
        peer's own credits come from this side's capture."""
        self.lnk_up = 0
        self.loss = True
        await self.cycle_once()
        await self.cycles(self.rng.randint(0, 5))
        self.capture = True
        await self.cycle_once()
        for vc in VCS:
            self.peer_credits[vc] = self.model.adv[vc]
        await self.cycles(self.rng.randint(0, 5))
        if peer_adv is None:
            peer_adv = {vc: self.rng.randint(1, CAPACITY[vc]) for vc in VCS}
        self.peer_adv = dict(peer_adv)
        self.owed = {vc: 0 for vc in VCS}
        self.lnk_up = 1
        await self.cycle_once()

    def check_conservation(self):
        """Free slots equal the peer's credits plus the pending returns."""
        for vc in VCS:
            free = CAPACITY[vc] - self.model.occupied[vc]
            if free != self.peer_credits[vc] + self.model.pending[vc]:
                raise AssertionError(
                    f"{NAMES[vc]}: {free} free slots, peer holds {self.peer_credits[vc]} "
                    f"and {self.model.pending[vc]} are pending"
                )


@watchdog(20000)
async def capture_rule(dut):
    """A slot freed before the capture is advertised; one freed after it is
    returned in a DATA flit credit field and never advertised again."""
    bench = CrdBench(dut, "capture")
    await bench.start()
    bench.free_rate = 0.0
    bench.take_rate = 0.0
    bench.msg_rate = 0.0
    await bench.link_up()
    # Fill some slots of every VC
    bench.msg_rate = 1.0
    await bench.cycles(3)
    bench.msg_rate = 0.0
    occupied = dict(bench.model.occupied)
    assert all(occupied[vc] == 3 for vc in VCS), occupied
    # Free one before the loss and capture, one in the capture cycle, one after
    bench.frees_forced = {1, 2, 3}
    await bench.cycles(1)
    bench.lnk_up = 0
    bench.loss = True
    await bench.cycles(2)
    bench.capture = True
    bench.frees_forced = {1, 2, 3}
    await bench.cycles(1)
    for vc in VCS:
        want = CAPACITY[vc] - 1
        if bench.model.adv[vc] != want:
            raise AssertionError(f"{NAMES[vc]} advertised {bench.model.adv[vc]}, expected {want}")
        if bench.model.pending[vc] != 0:
            raise AssertionError("a free before or at the capture became a pending return")
    bench.frees_forced = {1, 2, 3}
    await bench.cycles(1)
    bench.lnk_up = 1
    bench.peer_adv = {vc: 2 for vc in VCS}
    await bench.cycles(1)
    # Returned one per VC, round robin, while the advertisement holds
    bench.take_rate = 1.0
    await bench.cycles(6)
    for vc in VCS:
        if bench.model.adv[vc] != CAPACITY[vc] - 1:
            raise AssertionError("advertisement changed without a capture")
        if bench.model.pending[vc] != 0:
            raise AssertionError("a free after the capture was not returned")



@watchdog(20000)
async def return_handshake(dut):
    """A return is taken only with the ready high, the link up and no loss.
    One offered in a loss cycle or while the link is down stays pending, and
    the capture of the next session clears it into the advertisement."""
    bench = CrdBench(dut, "handshake")
    await bench.start()
    bench.take_rate = 0.0
    bench.msg_rate = 0.0
    bench.free_rate = 0.0
    bench.consume_rate = 0.0
    bench.return_rate = 0.0
    await bench.link_up()
    bench.msg_rate = 1.0
    await bench.cycles(4)
    bench.msg_rate = 0.0
    bench.frees_forced = {1, 2, 3}
    await bench.cycles(2)
    first = bench.model.offer
    if first is None:
        raise AssertionError("no return offered after the frees")
    pending = dict(bench.model.pending)

    # Ready high in a loss cycle, with the link still up and then down
    for up in (1, 0):
        bench.lnk_up = up
        bench.loss = True
        bench.ready_forced = True
        await bench.cycle_once()
        bench.lnk_up = 1
        await bench.cycle_once()
        if bench.model.pending != pending or bench.model.offer != first:
            raise AssertionError(f"return {first} taken in a loss cycle with lnk_up {up}")

    # Ready high while the link is down without a loss
    bench.lnk_up = 0
    bench.ready_forced = True
    await bench.cycle_once()
    bench.lnk_up = 1
    await bench.cycle_once()
    if bench.model.pending != pending:
        raise AssertionError("return taken while the link is down")

    # Taken with the ready, the link up and no loss
    offer = bench.model.offer
    if offer is None:
        raise AssertionError("return not offered again with the link up")
    bench.ready_forced = True
    await bench.cycle_once()
    if bench.model.pending[offer[0]] != pending[offer[0]] - offer[1]:
        raise AssertionError(f"return {offer} not taken with the ready")

    # What is still pending goes into the advertisement at the capture
    occupied = dict(bench.model.occupied)
    await bench.link_up()
    await bench.cycle_once()
    for vc in VCS:
        if bench.model.pending[vc] != 0:
            raise AssertionError(f"{NAMES[vc]} return still pending after the capture")
        if bench.model.adv[vc] != CAPACITY[vc] - occupied[vc]:
            raise AssertionError(f"{NAMES[vc]} advertised {bench.model.adv[vc]}")

@watchdog(300000)
async def random_sessions(dut):
    """Random consumes, returns, messages and frees over several link
    sessions, every output compared with the model every cycle."""
    bench = CrdBench(dut, "random")
    await bench.start()
    for session in range(8):
        await bench.link_up()
        bench.consume_rate = bench.rng.choice((0.2, 0.6, 0.95))
        bench.msg_rate = bench.rng.choice((0.1, 0.5, 0.9))
        bench.free_rate = bench.rng.choice((0.1, 0.4, 0.8))
        bench.take_rate = bench.rng.choice((0.05, 0.5, 1.0))
        for _ in range(bench.rng.randint(200, 1500)):
            await bench.cycle_once()
            bench.check_conservation()
        # Pending returns never exceed what was freed
        for vc in VCS:
            assert bench.model.pending[vc] <= CAPACITY[vc]


@watchdog(40000)
async def large_returns(dut):
    """More than 255 slots freed at once come back as several returns of at
    most 255, and the transmit counter takes returns of up to 255."""
    bench = CrdBench(dut, "large")
    await bench.start()
    await bench.link_up()
    bench.take_rate = 0.0
    bench.free_rate = 0.0
    bench.msg_rate = 1.0
    await bench.cycles(300)
    bench.msg_rate = 0.0
    bench.free_rate = 1.0
    await bench.cycles(300)
    if bench.model.pending[2] != 256:
        raise AssertionError(f"RSP pending {bench.model.pending[2]}, expected 256")
    bench.take_rate = 1.0
    await bench.cycles(20)
    bench.check_conservation()
    if any(bench.model.pending[vc] for vc in VCS):
        raise AssertionError("pending returns left after returning them all")


# Credits of one VC around the registered consume: per cycle, whether a
# message starts, the credits returned, and the credits held afterwards
LAST_CREDIT_SCRIPT = (
    (True, 0, 1),
    (True, 1, 1),  # last credit taken as one returns
    (True, 1, 1),  # again in the next cycle
    (True, 0, 0),
    (False, 0, 0),
    (False, 2, 2),
    (True, 0, 1),  # back-to-back at two left
    (True, 0, 0),
    (False, 1, 1),  # return while the last start is in flight
    (True, 0, 0),
    (False, 1, 1),
    (True, 0, 0),
    (False, 0, 0),
)


@watchdog(20000)
async def last_credit(dut):
    """A start at one credit left in the cycle a credit returns, back-to-back
    starts at one and two credits left, and a return while a start is in
    flight, for each VC alone and then for all three at once."""
    bench = CrdBench(dut, "last")
    await bench.start()
    bench.consume_rate = 0.0
    bench.return_rate = 0.0
    bench.msg_rate = 0.0
    bench.free_rate = 0.0
    bench.take_rate = 0.0
    await bench.link_up({vc: 2 for vc in VCS})

    async def run(vcs, return_vc):
        held = {vc: bench.model.tx[vc] for vc in VCS}
        for step, (start, returned, after) in enumerate(LAST_CREDIT_SCRIPT):
            bench.consume_forced = set(vcs) if start else set()
            bench.return_forced = (return_vc, returned) if returned else None
            await bench.cycle_once()
            for vc in VCS:
                if vc in vcs and start:
                    held[vc] -= 1
                if returned and vc == return_vc:
                    held[vc] += returned
                want = after if vc == return_vc else held[vc]
                if bench.model.tx[vc] != want:
                    raise AssertionError(
                        f"step {step}: {NAMES[vc]} model holds {bench.model.tx[vc]}, "
                        f"script expects {want}"
                    )
        # The flag of the next cycle is checked in this last idle cycle
        await bench.cycle_once()

    for vc in VCS:
        await run({vc}, vc)
        # Refill to two for the next VC
        bench.return_forced = (vc, 2)
        await bench.cycle_once()

    # All three start together, REQ gets the returns and the others start
    # with eight credits, so every VC takes its last credit in the same cycle
    await bench.link_up({1: 2, 2: 8, 3: 8})
    await run(set(VCS), 1)
    for vc in VCS:
        if bench.model.tx[vc] != 0:
            raise AssertionError(f"{NAMES[vc]} model holds {bench.model.tx[vc]} at the end")


@watchdog(10000)
async def take_with_free(dut):
    """The only VC with pending returns has its offer taken in the cycle in
    which it frees one more slot, many cycles in a row. Each next offer is
    formed from the pending count less the taken return plus the free, and
    the other VCs, with nothing pending, are never offered."""
    bench = CrdBench(dut, "takefree")
    await bench.start()
    bench.consume_rate = 0.0
    bench.return_rate = 0.0
    bench.free_rate = 0.0
    bench.take_rate = 0.0
    bench.msg_rate = 1.0
    await bench.link_up()
    await bench.cycles(40)
    bench.msg_rate = 0.0
    bench.take_rate = 1.0
    rsp = 2
    repeats = 0
    for _ in range(30):
        freed = bench.model.occupied[rsp] > 0
        if freed:
            bench.frees_forced = {rsp}
        offer = bench.model.outputs()["offer"]
        await bench.cycle_once()
        if offer == (rsp, 1) and freed:
            repeats += 1
        if offer is not None and offer[0] != rsp:
            raise AssertionError(f"{NAMES[offer[0]]} offered with nothing pending")
    if repeats < 10:
        raise AssertionError(f"a take met a free of the same VC in only {repeats} cycles")
    bench.check_conservation()
