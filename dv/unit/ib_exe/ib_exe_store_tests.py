# ============================================================================
# ib_exe_store_tests.py : queue, free list and per-ID list tests
# ============================================================================
"""Tests of the register-file storage of dsl_ib_exe.

Inputs are driven just after the falling edge, and outputs that depend on
them combinationally are read a picosecond later. Expected values come from
Python models of a FIFO, a free pool and per-ID FIFOs of contexts.
"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 2
IDS = 128
CONTEXTS = 128


def new_rng(salt):
    return random.Random(f"{cocotb.RANDOM_SEED}-{salt}")


def plusarg(name):
    if name not in cocotb.plusargs:
        raise AssertionError(f"plusarg +{name} is missing")
    return int(cocotb.plusargs[name])


async def start(dut, inputs):
    # A falling reset edge ahead of the first clock edge, so the
    # asynchronous reset acts whatever the random initial state
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    for name in inputs:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def settle():
    await Timer(1, unit="ps")


# ----------------------------------------------------------------------------
# Register-file queue
# ----------------------------------------------------------------------------
QUEUE_INPUTS = ["push_valid", "push_data", "pop_ready"]


class QueueDriver:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.width = plusarg("WIDTH")
        self.depth = plusarg("DEPTH")
        self.model = deque()
        self.pops = 0

    async def cycle(self, push_p, pop_p):
        """One clock: drive, check the outputs against the model, advance."""
        dut = self.dut
        await FallingEdge(dut.clk)
        push = self.rng.random() < push_p
        data = self.rng.getrandbits(self.width)
        pop_ready = self.rng.random() < pop_p
        dut.push_valid.value = int(push)
        dut.push_data.value = data
        dut.pop_ready.value = int(pop_ready)
        await settle()
        count = int(dut.count.value)
        assert count == len(self.model), f"count {count}, expected {len(self.model)}"
        assert int(dut.push_ready.value) == (len(self.model) < self.depth), "push_ready wrong"
        popped = int(dut.pop_valid.value) and pop_ready
        if int(dut.pop_valid.value):
            assert self.model, "pop_valid with an empty model"
            assert int(dut.pop_data.value) == self.model[0], "pop_data out of order"
        if popped:
            self.model.popleft()
            self.pops += 1
        if push and len(self.model) + int(popped) <= self.depth and int(dut.push_ready.value):
            self.model.append(data)
        return popped

    async def run(self, cycles, push_p, pop_p):
        for _ in range(cycles):
            await self.cycle(push_p, pop_p)

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await self.cycle(0.0, 0.0)


@cocotb.test()
async def queue_random(dut):
    """Random push and pop rates against a reference FIFO."""
    rng = new_rng(11)
    await start(dut, QUEUE_INPUTS)
    drv = QueueDriver(dut, rng)
    for push_p, pop_p in [(0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0), (0.7, 0.7)]:
        await drv.run(600, push_p, pop_p)
    await drv.run(drv.depth + 40, 0.0, 1.0)
    assert not drv.model and drv.pops > 1000


@cocotb.test()
async def queue_full_empty(dut):
    """Fill to the depth, refuse more, drain one per cycle, then empty."""
    rng = new_rng(12)
    await start(dut, QUEUE_INPUTS)
    drv = QueueDriver(dut, rng)
    await drv.run(drv.depth + 8, 1.0, 0.0)
    assert len(drv.model) == drv.depth
    assert int(dut.push_ready.value) == 0, "push_ready high while full"

    # A full queue pops every cycle once the buffer is primed
    gaps = 0
    for index in range(drv.depth):
        if not await drv.cycle(0.0, 1.0):
            gaps += 1
    await drv.run(4, 0.0, 1.0)
    assert not drv.model, "entries left after the drain"
    assert gaps == 0, f"{gaps} cycles without a pop while draining a full queue"
    await drv.idle(3)
    assert int(dut.pop_valid.value) == 0


@cocotb.test()
async def queue_same_cycle(dut):
    """Push and pop in one cycle: empty, with one entry, and with a backlog."""
    rng = new_rng(13)
    await start(dut, QUEUE_INPUTS)
    drv = QueueDriver(dut, rng)

    # A lone entry pops in the cycle after its push
    for _ in range(20):
        await drv.cycle(1.0, 0.0)
        assert await drv.cycle(0.0, 1.0), "lone entry not ready one cycle after its push"
        await drv.idle(1)

    # Push and pop every cycle with one entry held
    await drv.cycle(1.0, 0.0)
    for _ in range(200):
        assert await drv.cycle(1.0, 1.0), "steady stream missed a pop"

    # With a backlog in the file, push and pop every cycle still flow
    await drv.run(30, 1.0, 0.0)
    for _ in range(300):
        assert await drv.cycle(1.0, 1.0), "backlogged stream missed a pop"
    await drv.run(drv.depth + 4, 0.0, 1.0)
    assert not drv.model


@cocotb.test()
async def queue_reset_mid_traffic(dut):
    """Reset under traffic empties the queue, and a push in the first cycle
    after reset pops normally."""
    rng = new_rng(14)
    await start(dut, QUEUE_INPUTS)
    drv = QueueDriver(dut, rng)
    for _ in range(4):
        await drv.run(rng.randrange(50, 300), 0.8, 0.5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.push_valid.value = 0
        dut.pop_ready.value = 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        drv.model.clear()
        await drv.cycle(1.0, 0.0)
        assert len(drv.model) == 1
        assert await drv.cycle(0.0, 1.0), "push in the first cycle after reset lost"
    await drv.run(drv.depth + 4, 0.0, 1.0)
    assert not drv.model


# ----------------------------------------------------------------------------
# Free list
# ----------------------------------------------------------------------------
FREE_INPUTS = ["alloc_ready", "free_valid", "free_index"]


class FreeDriver:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.held = set()
        self.order = deque(range(CONTEXTS))

    async def cycle(self, alloc, free):
        dut = self.dut
        await FallingEdge(dut.clk)
        index = None
        if free and self.held:
            index = self.rng.choice(sorted(self.held))
        dut.free_valid.value = int(index is not None)
        dut.free_index.value = 0 if index is None else index
        dut.alloc_ready.value = int(alloc)
        await settle()
        taken = None
        if alloc and int(dut.alloc_valid.value):
            taken = int(dut.alloc_index.value)
            assert taken not in self.held, f"index {taken} handed out twice"
            assert self.order and taken == self.order[0], f"index {taken} out of order"
            self.order.popleft()
            self.held.add(taken)
        if index is not None:
            self.held.discard(index)
            self.order.append(index)
        return taken


@cocotb.test()
async def free_alloc_all(dut):
    """Every index once after reset, then none, then freed ones oldest first."""
    rng = new_rng(21)
    await start(dut, FREE_INPUTS)
    drv = FreeDriver(dut, rng)
    for index in range(CONTEXTS):
        assert await drv.cycle(True, False) == index
    assert await drv.cycle(True, False) is None
    assert int(dut.alloc_valid.value) == 0, "alloc_valid with every index held"
    for _ in range(2000):
        await drv.cycle(rng.random() < 0.5, rng.random() < 0.5)


@cocotb.test()
async def free_same_cycle(dut):
    """An index freed in one cycle is allocated in the next, also when every
    other index is held."""
    rng = new_rng(22)
    await start(dut, FREE_INPUTS)
    drv = FreeDriver(dut, rng)
    for _ in range(CONTEXTS):
        await drv.cycle(True, False)
    for _ in range(300):
        await drv.cycle(False, True)
        assert await drv.cycle(True, False) is not None, "freed index not allocated next cycle"
    for _ in range(500):
        await drv.cycle(True, True)


@cocotb.test()
async def free_reset_mid_traffic(dut):
    """Reset under traffic hands out 0 to 127 again from the first cycle."""
    rng = new_rng(23)
    await start(dut, FREE_INPUTS)
    for _ in range(3):
        drv = FreeDriver(dut, rng)
        for _ in range(rng.randrange(150, 400)):
            await drv.cycle(rng.random() < 0.6, rng.random() < 0.4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.alloc_ready.value = 0
        dut.free_valid.value = 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
    drv = FreeDriver(dut, rng)
    for index in range(CONTEXTS):
        assert await drv.cycle(True, False) == index


# ----------------------------------------------------------------------------
# Per-ID lists
# ----------------------------------------------------------------------------
# Lookup in stage 1 and pop in stage 2 after the last beat, release after that
RELEASE_DELAY = 3

LIST_INPUTS = [
    "app_valid",
    "app_id",
    "app_entry",
    "app_tail",
    "beat_valid",
    "beat_id",
    "beat_first",
    "beat_last",
]


class ListDriver:
    """Appends as the issue stages make them and bursts as the manager port
    returns them, against per-ID FIFOs of entries.

    An entry is appended append_delay cycles after it is picked, with the
    tail of its ID as the caller finds it, and its burst can start burst_gap
    cycles after the append, as at the manager port. A stray burst targets an
    ID with nothing outstanding. A context returns to the pool in the cycle
    after the stage-2 pop of its last beat, because the executor frees a
    context only once its response is taken, so no context is appended again
    while its earlier entry is still listed.
    """

    def __init__(self, dut, rng, ids, append_delay=1, burst_gap=2):
        self.dut = dut
        self.rng = rng
        self.ids = ids
        self.append_delay = append_delay
        self.burst_gap = burst_gap
        self.reset()

    def reset(self):
        self.fifos = {i: deque() for i in range(IDS)}
        self.tails = {}
        self.free = deque(range(CONTEXTS))
        self.releasing = deque()
        self.staged = deque()
        self.burst = None
        self.lookup = None
        self.cycle_no = 0
        self.lookups = 0
        self.known = 0
        self.strays = 0
        self.pend_seen = 0
        self.pend_full = 0
        self.pop_meets_append = 0

    def pick_burst(self, stray_p, max_beats):
        ready = [i for i in self.ids if self.fifos[i] and self.fifos[i][0][1] <= self.cycle_no]
        busy = {staged[1] for staged in self.staged}
        empty = [i for i in self.ids if not self.fifos[i] and i not in busy]
        if empty and self.rng.random() < stray_p:
            return self.rng.choice(empty), None, self.rng.randint(1, max_beats)
        if not ready:
            return None
        ident = self.rng.choice(ready)
        entry, _ = self.fifos[ident].popleft()
        return ident, entry, self.rng.randint(1, max_beats)

    async def cycle(self, app_p, beat_p, stray_p=0.05, max_beats=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle_no += 1
        while self.releasing and self.releasing[0][0] <= self.cycle_no:
            self.free.append(self.releasing.popleft()[1])

        # Append of the oldest staged entry once it is due
        dut.app_valid.value = 0
        if self.staged and self.staged[0][0] <= self.cycle_no:
            _, ident, entry = self.staged.popleft()
            dut.app_valid.value = 1
            dut.app_id.value = ident
            dut.app_entry.value = entry
            dut.app_tail.value = self.tails.get(ident, self.rng.getrandbits(7))
            self.tails[ident] = entry & 0x7F
            self.fifos[ident].append((entry, self.cycle_no + self.burst_gap))

        # Pick a new entry, held while a head write waits
        if int(dut.pend_busy.value):
            self.pend_seen += 1
            if int(dut.pend_valid_q.value) == (1 << len(dut.pend_valid_q)) - 1:
                self.pend_full += 1
        elif self.free and self.rng.random() < app_p:
            ident = self.rng.choice(self.ids)
            ctx = self.free.popleft()
            entry = (self.rng.getrandbits(11) << 7) | ctx
            self.staged.append((self.cycle_no + self.append_delay, ident, entry))

        # Beats
        dut.beat_valid.value = 0
        started = None
        if self.burst is None and self.rng.random() < beat_p:
            picked = self.pick_burst(stray_p, max_beats)
            if picked is not None:
                ident, entry, beats = picked
                self.burst = [ident, entry, beats, True]
        if self.burst is not None:
            ident, entry, beats, first = self.burst
            dut.beat_valid.value = 1
            dut.beat_id.value = ident
            dut.beat_first.value = int(first)
            dut.beat_last.value = int(beats == 1)
            if first:
                started = (ident, entry)
            if beats == 1:
                self.burst = None
                if entry is not None:
                    self.releasing.append((self.cycle_no + RELEASE_DELAY, entry & 0x7F))
            else:
                self.burst = [ident, entry, beats - 1, False]
        await settle()
        if int(dut.s2_valid_q.value) and int(dut.app_after_pop.value):
            self.pop_meets_append += 1

        # Stage 1 of the first beat driven last cycle
        if self.lookup is not None:
            ident, entry = self.lookup
            assert int(dut.s1_first.value) == 1, "no stage-1 lookup after a first beat"
            known = int(dut.s1_known.value)
            self.lookups += 1
            if entry is None:
                assert not known, f"stray burst on ID {ident} found a head"
                self.strays += 1
            else:
                assert known, f"burst on ID {ident} found no head"
                got = int(dut.s1_entry.value)
                assert got == entry, f"ID {ident}: head {got:#x}, expected {entry:#x}"
                self.known += 1
        else:
            assert int(dut.s1_first.value) == 0, "stage-1 lookup without a first beat"
        self.lookup = started

    async def run(self, cycles, app_p, beat_p, **kwargs):
        for _ in range(cycles):
            await self.cycle(app_p, beat_p, **kwargs)

    async def drain(self, limit=4000):
        for _ in range(limit):
            await self.cycle(0.0, 1.0, stray_p=0.0)
            if not self.staged and self.burst is None and self.lookup is None and not any(
                self.fifos[i] for i in self.ids
            ):
                break
        else:
            raise AssertionError("lists did not drain")
        # The valid bit clears when the pop of the last burst is applied
        for _ in range(3):
            await self.cycle(0.0, 0.0)
        for ident in self.ids:
            assert not int(dut_bit(self.dut.list_valid, ident)), f"ID {ident} still valid"


def dut_bit(signal, index):
    return (int(signal.value) >> index) & 1


@cocotb.test()
async def list_random(dut):
    """Random appends and bursts over a few IDs, strays included."""
    rng = new_rng(31)
    await start(dut, LIST_INPUTS)
    drv = ListDriver(dut, rng, [3, 77, 120])
    for app_p, beat_p in [(0.6, 0.6), (0.9, 0.4), (0.4, 0.9), (1.0, 1.0)]:
        await drv.run(1500, app_p, beat_p)
    await drv.run(1500, 0.3, 0.9, stray_p=0.5)
    await drv.drain()
    dut._log.info(
        "%d lookups, %d known, %d strays, %d cycles with a head write waiting",
        drv.lookups,
        drv.known,
        drv.strays,
        drv.pend_seen,
    )
    assert drv.known > 1000 and drv.strays > 50


@cocotb.test()
async def list_back_to_back(dut):
    """Single-beat bursts every cycle on one ID while appends to it continue,
    so the pop, the lookup and the append meet in every cycle."""
    rng = new_rng(32)
    await start(dut, LIST_INPUTS)
    drv = ListDriver(dut, rng, [9])
    await drv.run(3000, 1.0, 1.0, stray_p=0.0, max_beats=1)
    await drv.run(2000, 0.7, 1.0, stray_p=0.02, max_beats=2)
    drv.ids = [9, 10]
    await drv.run(3000, 1.0, 1.0, stray_p=0.02, max_beats=1)

    # Short list, so the pop of the tail often meets the next append
    drv.ids = [9]
    await drv.run(3000, 0.4, 1.0, stray_p=0.0, max_beats=1)
    await drv.drain()
    dut._log.info("%d pops met an append to their ID", drv.pop_meets_append)
    assert drv.known > 3000
    assert drv.pop_meets_append > 20, "too few pops met an append after their tail"


async def backlog_with_spread_appends(drv):
    """A backlog on four IDs pops every cycle while appends spread over every
    ID, so most appends go to empty lists and park behind the pops."""
    drv.ids = [9, 10, 11, 12]
    await drv.run(200, 1.0, 0.0)
    drv.ids = list(range(IDS))
    await drv.run(4000, 1.0, 1.0, stray_p=0.0, max_beats=1)


@cocotb.test()
async def list_two_stage_appends(dut):
    """Appends two cycles after the pend_busy check and bursts from the cycle
    after the append, as the context fill of issue stage 2 makes them. Pops
    hold the head port, so appends to empty lists park while two more are
    already on their way."""
    rng = new_rng(35)
    await start(dut, LIST_INPUTS)
    drv = ListDriver(dut, rng, [9, 10, 11, 12], append_delay=2, burst_gap=1)
    await drv.run(3000, 1.0, 1.0, stray_p=0.0, max_beats=1)
    await drv.run(3000, 0.8, 1.0, stray_p=0.05, max_beats=2)
    drv.ids = list(range(0, 128, 9))
    await drv.run(3000, 1.0, 1.0, stray_p=0.02, max_beats=1)
    await backlog_with_spread_appends(drv)
    await drv.drain()
    dut._log.info(
        "%d lookups, %d cycles with a head write waiting, %d with every slot taken",
        drv.lookups,
        drv.pend_seen,
        drv.pend_full,
    )
    assert drv.known > 3000
    assert drv.pend_full > 0, "no cycle had every pending slot taken"


@cocotb.test()
async def list_three_stage_appends(dut):
    """Appends three cycles after the pend_busy check, as the append register
    of the contexts makes them, and bursts from the cycle of the append
    itself, the earliest R of a read. Pops hold the head port, so appends to
    empty lists park while three more are already on their way."""
    rng = new_rng(36)
    await start(dut, LIST_INPUTS)
    drv = ListDriver(dut, rng, [9, 10, 11, 12], append_delay=3, burst_gap=0)
    await drv.run(3000, 1.0, 1.0, stray_p=0.0, max_beats=1)
    await drv.run(3000, 0.8, 1.0, stray_p=0.05, max_beats=2)
    drv.ids = list(range(0, 128, 9))
    await drv.run(3000, 1.0, 1.0, stray_p=0.02, max_beats=1)
    await backlog_with_spread_appends(drv)
    await drv.drain()
    dut._log.info(
        "%d lookups, %d pops met an append, %d cycles with a head write waiting, %d with every slot taken",
        drv.lookups,
        drv.pop_meets_append,
        drv.pend_seen,
        drv.pend_full,
    )
    assert drv.known > 3000
    assert drv.pop_meets_append > 20, "too few pops met an append after their tail"
    assert drv.pend_full > 0, "no cycle had every pending slot taken"


@cocotb.test()
async def list_full_empty(dut):
    """Every context in a list, then all popped, then only strays."""
    rng = new_rng(33)
    await start(dut, LIST_INPUTS)
    drv = ListDriver(dut, rng, list(range(0, 128, 5)))
    while drv.free or drv.staged:
        await drv.cycle(1.0, 0.0)
    await drv.run(4, 0.0, 0.0)
    assert sum(len(f) for f in drv.fifos.values()) == CONTEXTS
    await drv.drain()
    await drv.run(400, 0.0, 1.0, stray_p=1.0)
    assert drv.strays > 50


@cocotb.test()
async def list_reset_mid_traffic(dut):
    """Reset under traffic empties every list, and an append in the first
    cycle after reset is found by its burst."""
    rng = new_rng(34)
    await start(dut, LIST_INPUTS)
    drv = ListDriver(dut, rng, [5, 6, 7])
    for _ in range(4):
        await drv.run(rng.randrange(200, 700), 0.8, 0.8)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for name in ["app_valid", "beat_valid"]:
            getattr(dut, name).value = 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        drv.reset()
        await drv.run(400, 0.8, 0.8)
    await drv.drain()
