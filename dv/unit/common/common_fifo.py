# ============================================================================
# common_fifo.py : dsl_fifo against a Python queue
# ============================================================================

from collections import deque

from cocotb.triggers import FallingEdge

from common_util import make_rng, plusarg_int, pulse_reset_mid_cycle, reset, start_clock, watchdog


class FifoBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.depth = plusarg_int("DEPTH")
        self.width = len(dut.push_data)
        self.rng = make_rng(salt)
        self.model = deque()
        self.pushed = 0
        self.popped = 0

    def idle(self):
        self.dut.push_valid.value = 0
        self.dut.pop_ready.value = 0

    async def start(self):
        dut = self.dut
        dut.push_valid.value = 0
        dut.push_data.value = 0
        dut.pop_ready.value = 0
        await start_clock(dut)
        await reset(dut)

    def check_state(self):
        dut = self.dut
        level = len(self.model)
        assert int(dut.count.value) == level, f"count {int(dut.count.value)}, model {level}"
        assert int(dut.push_ready.value) == (level < self.depth), f"push_ready at level {level}"
        assert int(dut.pop_valid.value) == (level > 0), f"pop_valid at level {level}"

    async def cycle(self, push_prob, pop_prob):
        """Drive one cycle at the falling edge. Outputs are registered, so the
        handshakes of the next rising edge are known here."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check_state()

        push_valid = self.rng.random() < push_prob
        pop_ready = self.rng.random() < pop_prob
        data = self.rng.getrandbits(self.width)
        dut.push_valid.value = int(push_valid)
        dut.push_data.value = data
        dut.pop_ready.value = int(pop_ready)

        push_fire = push_valid and int(dut.push_ready.value)
        pop_fire = pop_ready and int(dut.pop_valid.value)
        if pop_fire:
            expected = self.model.popleft()
            got = int(dut.pop_data.value)
            assert got == expected, f"pop {self.popped}: got {got:#x}, expected {expected:#x}"
            self.popped += 1
        if push_fire:
            self.model.append(data)
            self.pushed += 1
        return push_fire, pop_fire


@watchdog(30000)
async def random_backpressure(dut):
    """Random push and pop rates, covering empty, full and both in between."""
    bench = FifoBench(dut, "random")
    await bench.start()
    for push_prob, pop_prob in [(0.9, 0.3), (0.3, 0.9), (0.6, 0.6), (1.0, 1.0), (0.5, 0.1)]:
        for _ in range(2000):
            await bench.cycle(push_prob, pop_prob)
    for _ in range(bench.depth + 4):
        await bench.cycle(0.0, 1.0)
    assert not bench.model, "FIFO did not drain"
    assert bench.popped > 4000, f"only {bench.popped} entries went through"


@watchdog(3000)
async def full_rate(dut):
    """Push and pop every cycle once primed: one entry per cycle."""
    bench = FifoBench(dut, "rate")
    await bench.start()
    await bench.cycle(1.0, 0.0)
    fires = 0
    for _ in range(1000):
        push_fire, pop_fire = await bench.cycle(1.0, 1.0)
        fires += int(push_fire and pop_fire)
    assert fires == 1000, f"{fires} of 1000 cycles moved an entry"


@watchdog(3000)
async def fill_refuse_drain(dut):
    """Pushes against a full FIFO have no effect, and the order survives."""
    bench = FifoBench(dut, "fill")
    await bench.start()
    for _ in range(bench.depth + 20):
        await bench.cycle(1.0, 0.0)
    assert len(bench.model) == bench.depth
    for _ in range(bench.depth + 20):
        await bench.cycle(0.0, 1.0)
    assert not bench.model and bench.popped == bench.depth


@watchdog(8000)
async def reset_under_traffic(dut):
    """An asynchronous reset empties the FIFO in the middle of traffic."""
    bench = FifoBench(dut, "reset")
    await bench.start()
    for _ in range(3):
        for _ in range(bench.rng.randrange(5, 300)):
            await bench.cycle(0.7, 0.4)
        await pulse_reset_mid_cycle(dut, bench.idle)
        bench.model.clear()
        for _ in range(200):
            await bench.cycle(0.6, 0.6)
