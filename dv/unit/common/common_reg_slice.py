# ============================================================================
# common_reg_slice.py : dsl_reg_slice against a Python queue
# ============================================================================

from collections import deque

from cocotb.triggers import FallingEdge

from common_util import make_rng, pulse_reset_mid_cycle, reset, start_clock, watchdog

SLICE_ENTRIES = 2


class SliceBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.width = len(dut.in_data)
        self.rng = make_rng(salt)
        self.model = deque()
        self.moved = 0

    def idle(self):
        self.dut.in_valid.value = 0
        self.dut.out_ready.value = 0

    async def start(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.out_ready.value = 0
        await start_clock(dut)
        await reset(dut)

    async def cycle(self, in_prob, out_prob):
        dut = self.dut
        await FallingEdge(dut.clk)
        level = len(self.model)
        assert int(dut.in_ready.value) == (level < SLICE_ENTRIES), f"in_ready at level {level}"
        assert int(dut.out_valid.value) == (level > 0), f"out_valid at level {level}"

        in_valid = self.rng.random() < in_prob
        out_ready = self.rng.random() < out_prob
        data = self.rng.getrandbits(self.width)
        dut.in_valid.value = int(in_valid)
        dut.in_data.value = data
        dut.out_ready.value = int(out_ready)

        in_fire = in_valid and int(dut.in_ready.value)
        out_fire = out_ready and int(dut.out_valid.value)
        if out_fire:
            expected = self.model.popleft()
            got = int(dut.out_data.value)
            assert got == expected, f"entry {self.moved}: got {got:#x}, expected {expected:#x}"
            self.moved += 1
        if in_fire:
            self.model.append(data)
        return in_fire, out_fire


@watchdog(30000)
async def random_backpressure(dut):
    bench = SliceBench(dut, "random")
    await bench.start()
    for in_prob, out_prob in [(0.9, 0.3), (0.3, 0.9), (0.7, 0.7), (1.0, 0.5), (0.5, 1.0)]:
        for _ in range(2000):
            await bench.cycle(in_prob, out_prob)
    for _ in range(6):
        await bench.cycle(0.0, 1.0)
    assert not bench.model, "slice did not drain"
    assert bench.moved > 4000, f"only {bench.moved} entries went through"


@watchdog(3000)
async def full_rate(dut):
    """Both sides always ready: one transfer per cycle after the first."""
    bench = SliceBench(dut, "rate")
    await bench.start()
    await bench.cycle(1.0, 1.0)
    moved = 0
    for _ in range(1000):
        in_fire, out_fire = await bench.cycle(1.0, 1.0)
        moved += int(in_fire and out_fire)
    assert moved == 1000, f"{moved} of 1000 cycles moved an entry"


@watchdog(3000)
async def stall_and_release(dut):
    """A stall with both entries full, then release at full rate."""
    bench = SliceBench(dut, "stall")
    await bench.start()
    for _ in range(10):
        await bench.cycle(1.0, 0.0)
    assert len(bench.model) == SLICE_ENTRIES
    for _ in range(50):
        await bench.cycle(1.0, 1.0)
    for _ in range(4):
        await bench.cycle(0.0, 1.0)
    assert not bench.model


@watchdog(6000)
async def reset_under_traffic(dut):
    bench = SliceBench(dut, "reset")
    await bench.start()
    for _ in range(3):
        for _ in range(bench.rng.randrange(5, 200)):
            await bench.cycle(0.7, 0.5)
        await pulse_reset_mid_cycle(dut, bench.idle)
        bench.model.clear()
        for _ in range(200):
            await bench.cycle(0.6, 0.6)
