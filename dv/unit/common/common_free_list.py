# ============================================================================
# common_free_list.py : dsl_free_list against a Python allocator model
# ============================================================================

from collections import deque

from cocotb.triggers import FallingEdge

from common_util import make_rng, plusarg_int, pulse_reset_mid_cycle, reset, start_clock, watchdog


class FreeListBench:
    """Model: indices 0..COUNT-1 in order after reset, then freed indices
    oldest first. A freed index can be handed out from the next cycle."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.count = plusarg_int("COUNT")
        self.rng = make_rng(salt)
        self.clear()
        self.allocs = 0

    def clear(self):
        self.next_fresh = 0
        self.freed = deque()
        self.held = []

    def idle(self):
        self.dut.alloc_ready.value = 0
        self.dut.free_valid.value = 0

    async def start(self):
        dut = self.dut
        self.idle()
        dut.free_index.value = 0
        await start_clock(dut)
        await reset(dut)

    async def cycle(self, alloc_prob, free_prob):
        dut = self.dut
        await FallingEdge(dut.clk)

        if self.next_fresh < self.count:
            expected = self.next_fresh
        elif self.freed:
            expected = self.freed[0]
        else:
            expected = None
        assert int(dut.alloc_valid.value) == (expected is not None), (
            f"alloc_valid with {len(self.held)} of {self.count} held"
        )

        alloc_ready = self.rng.random() < alloc_prob
        dut.alloc_ready.value = int(alloc_ready)
        do_free = bool(self.held) and self.rng.random() < free_prob
        dut.free_valid.value = int(do_free)
        if do_free:
            index = self.held.pop(self.rng.randrange(len(self.held)))
            dut.free_index.value = index
        else:
            dut.free_index.value = self.rng.randrange(self.count)

        if alloc_ready and expected is not None:
            got = int(dut.alloc_index.value)
            assert got == expected, f"alloc_index {got}, expected {expected}"
            if self.next_fresh < self.count:
                self.next_fresh += 1
            else:
                self.freed.popleft()
            self.held.append(got)
            self.allocs += 1
        if do_free:
            self.freed.append(index)


@watchdog(30000)
async def random_alloc_free(dut):
    bench = FreeListBench(dut, "random")
    await bench.start()
    for alloc_prob, free_prob in [(0.9, 0.3), (0.5, 0.5), (0.3, 0.9), (1.0, 1.0), (0.6, 0.2)]:
        for _ in range(2500):
            await bench.cycle(alloc_prob, free_prob)
    assert bench.allocs > 4 * bench.count, f"only {bench.allocs} allocations"


@watchdog(6000)
async def exhaust_and_refill(dut):
    """Take every index, free them all, then take them again."""
    bench = FreeListBench(dut, "exhaust")
    await bench.start()
    for _ in range(bench.count + 10):
        await bench.cycle(1.0, 0.0)
    assert len(bench.held) == bench.count
    for _ in range(bench.count + 10):
        await bench.cycle(0.0, 1.0)
    assert not bench.held
    for _ in range(bench.count + 10):
        await bench.cycle(1.0, 0.0)
    assert len(bench.held) == bench.count


@watchdog(10000)
async def reset_under_traffic(dut):
    bench = FreeListBench(dut, "reset")
    await bench.start()
    for _ in range(3):
        for _ in range(bench.rng.randrange(10, 600)):
            await bench.cycle(0.7, 0.5)
        await pulse_reset_mid_cycle(dut, bench.idle)
        bench.clear()
        for _ in range(300):
            await bench.cycle(0.6, 0.5)
