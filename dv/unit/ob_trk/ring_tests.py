# ============================================================================
# ring_tests.py : cocotb tests of the tag ring against a queue model
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_NS = 2
DEPTH = 256
HEAD_DELAY = 3


def watchdog(cycles):
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class RingBench:
    """Drives push and pop at the falling edge. The model is a plain queue:
    every push is kept, pops take the oldest entry, and an entry reaches the
    head within HEAD_DELAY cycles of its push."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.model = deque()
        self.hidden = 0
        self.pops = 0
        self.next_value = 0

    def idle(self):
        self.dut.push_valid.value = 0
        self.dut.push_data.value = 0
        self.dut.pop_ready.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.clear()
        self.hidden = 0

    async def start(self):
        self.idle()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        await self.reset()

    async def cycle(self, push, pop):
        """One cycle. push and pop are requests, a push is dropped when the
        ring already holds DEPTH entries. Returns whether a pop happened."""
        dut = self.dut
        valid = int(dut.pop_valid.value)
        if valid:
            head = int(dut.pop_data.value)
            assert self.model, f"head {head:#x} shown with nothing pushed"
            assert head == self.model[0], f"head {head:#x}, expected {self.model[0]:#x}"
        self.hidden = self.hidden + 1 if (self.model and not valid) else 0
        assert self.hidden <= HEAD_DELAY, f"oldest entry hidden for {self.hidden} cycles"

        popped = bool(pop and valid)
        dut.pop_ready.value = int(pop)
        do_push = push and len(self.model) - int(popped) < DEPTH
        dut.push_valid.value = int(do_push)
        value = self.next_value & 0xFF
        dut.push_data.value = value
        await FallingEdge(dut.clk)
        if popped:
            self.model.popleft()
            self.pops += 1
        if do_push:
            self.model.append(value)
            self.next_value += 1
        return popped


@watchdog(60000)
async def random_traffic(dut):
    """Random pushes and pops at several mixes, level swinging from empty to
    several dozen entries."""
    bench = RingBench(dut, "random")
    await bench.start()
    for push_prob, pop_prob in [(0.5, 0.5), (0.8, 0.3), (0.3, 0.8), (1.0, 1.0), (0.6, 0.9)]:
        for _ in range(4000):
            await bench.cycle(bench.rng.random() < push_prob, bench.rng.random() < pop_prob)
    assert bench.pops > 8000, f"only {bench.pops} pops"


@watchdog(20000)
async def full_and_empty(dut):
    """Fill to all 256 entries, then pop one per cycle down to empty, so every
    read of the file is a prefetch and the head never misses a cycle."""
    bench = RingBench(dut, "full")
    await bench.start()
    for _ in range(DEPTH):
        await bench.cycle(True, False)
    assert len(bench.model) == DEPTH
    for _ in range(8):
        await bench.cycle(True, False)
    assert len(bench.model) == DEPTH, "the bench pushed past the ring depth"
    # The head is shown, then pops go back to back
    misses = 0
    while bench.model:
        if not await bench.cycle(False, True):
            misses += 1
    assert misses == 0, f"{misses} cycles without a pop while the ring held entries"
    for _ in range(6):
        await bench.cycle(False, True)
    assert int(dut.pop_valid.value) == 0, "pop_valid with an empty ring"


@watchdog(30000)
async def push_and_pop_same_cycle(dut):
    """Push and pop in every cycle at each level from empty to eight entries,
    which crosses the bypass, the landing read and the buffer limits."""
    bench = RingBench(dut, "same")
    await bench.start()
    for level in range(9):
        while len(bench.model) < level:
            await bench.cycle(True, False)
        for _ in range(6):
            await bench.cycle(False, False)
        pops = 0
        for _ in range(200):
            if await bench.cycle(True, True):
                pops += 1
        assert pops >= 196, f"level {level}: {pops} pops in 200 cycles of push and pop"
        while bench.model:
            await bench.cycle(False, True)
        for _ in range(4):
            await bench.cycle(False, True)


@watchdog(30000)
async def reset_mid_traffic(dut):
    """Asynchronous reset a quarter cycle after an edge with traffic driven.
    The ring is empty afterwards, and a push in the first cycle after reset
    is popped normally."""
    bench = RingBench(dut, "reset")
    await bench.start()
    for round_index in range(6):
        for _ in range(300 + 50 * round_index):
            await bench.cycle(bench.rng.random() < 0.7, bench.rng.random() < 0.5)
        assert bench.model, "no entries held at the reset"
        await RisingEdge(dut.clk)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        bench.idle()
        await bench.reset(cycles=2)
        assert int(dut.pop_valid.value) == 0, "entries survived the reset"
        # First cycle after reset
        await bench.cycle(True, True)
        for _ in range(200):
            await bench.cycle(bench.rng.random() < 0.6, bench.rng.random() < 0.6)
    assert bench.pops > 500


@watchdog(20000)
async def clocks_before_reset(dut):
    """The clock runs from the random power-up state for some cycles before
    reset is first asserted, with push and pop idle. After the reset the ring
    is empty and random traffic runs as usual."""
    bench = RingBench(dut, "power-up")
    bench.idle()
    dut.rst_n.value = 1
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for _ in range(40):
        await FallingEdge(dut.clk)
    await bench.reset()
    assert int(dut.pop_valid.value) == 0, "pop_valid after the first reset"
    for _ in range(3000):
        await bench.cycle(bench.rng.random() < 0.6, bench.rng.random() < 0.5)
    assert bench.pops > 1000, f"only {bench.pops} pops"
