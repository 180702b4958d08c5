# ============================================================================
# tx_pack_queue_tests.py : request queue on a register file
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_NS = 2


def watchdog(cycles):
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class QueueBench:
    """Drives at the falling edge and checks the registered flags against a
    queue model. A word is presented at the head in the cycle after the one
    in which it was already stored and left unpopped, so a push to an empty
    queue reaches the head two cycles later."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.depth = int(cocotb.plusargs["DEPTH"])
        self.width = len(dut.push_data)
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.model = deque()
        self.previous_left = 0
        self.pushed = 0
        self.popped = 0
        self.both = 0
        self.refused = 0

    def quiet(self):
        self.dut.push_valid.value = 0
        self.dut.pop_ready.value = 0

    async def start(self):
        dut = self.dut
        self.quiet()
        dut.push_data.value = 0
        # A falling reset edge ahead of the first clock edge, so the
        # asynchronous reset acts whatever the random initial state
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(2):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.clear()
        self.previous_left = 0

    def check_flags(self):
        dut = self.dut
        level = len(self.model)
        count = int(dut.count.value)
        if count != level:
            raise AssertionError(f"count {count}, model {level}")
        if int(dut.push_ready.value) != (level < self.depth):
            raise AssertionError(f"push_ready {int(dut.push_ready.value)} at level {level}")
        if int(dut.empty.value) != (level == 0):
            raise AssertionError(f"empty {int(dut.empty.value)} at level {level}")
        want_head = self.previous_left > 0
        if int(dut.pop_valid.value) != want_head:
            raise AssertionError(
                f"pop_valid {int(dut.pop_valid.value)}, expected {int(want_head)} at level {level}"
            )

    async def cycle(self, push_prob, pop_prob):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check_flags()
        push_valid = self.rng.random() < push_prob
        pop_ready = self.rng.random() < pop_prob
        data = self.rng.getrandbits(self.width)
        dut.push_valid.value = int(push_valid)
        dut.push_data.value = data
        dut.pop_ready.value = int(pop_ready)

        push_fire = push_valid and int(dut.push_ready.value)
        pop_fire = pop_ready and int(dut.pop_valid.value)
        if push_valid and not push_fire:
            self.refused += 1
        if pop_fire:
            expected = self.model.popleft()
            got = int(dut.pop_data.value)
            if got != expected:
                raise AssertionError(f"pop {self.popped}: got {got:#x}, expected {expected:#x}")
            self.popped += 1
        self.previous_left = len(self.model)
        if push_fire:
            self.model.append(data)
            self.pushed += 1
        self.both += int(push_fire and pop_fire)
        return push_fire, pop_fire


@watchdog(60000)
async def queue_random(dut):
    """Random push and pop rates through empty, full and everything between."""
    bench = QueueBench(dut, "random")
    await bench.start()
    for push_prob, pop_prob in [(0.9, 0.3), (0.3, 0.9), (0.6, 0.6), (1.0, 1.0), (0.5, 0.1)]:
        for _ in range(2000):
            await bench.cycle(push_prob, pop_prob)
    for _ in range(bench.depth + 4):
        await bench.cycle(0.0, 1.0)
    if bench.model:
        raise AssertionError("queue did not drain")
    if bench.popped < 4000 or bench.both < 500 or bench.refused < 100:
        raise AssertionError(
            f"too little coverage: {bench.popped} pops, {bench.both} with a push, "
            f"{bench.refused} refused pushes"
        )


@watchdog(4000)
async def queue_push_pop_same_cycle(dut):
    """Once primed with two words or more, a push and a pop in every cycle
    move one word per cycle, up to full. With one word stored, the word
    pushed in the pop cycle reaches the head two cycles after its push, so
    one cycle moves nothing and the level rises to two. From full, the push
    of the first pop cycle is refused and the level falls to one below."""
    bench = QueueBench(dut, "same")
    await bench.start()
    for level in range(1, bench.depth + 1):
        while len(bench.model) < level:
            await bench.cycle(1.0, 0.0)
        await bench.cycle(0.0, 0.0)
        moved = 0
        for _ in range(50):
            push_fire, pop_fire = await bench.cycle(1.0, 1.0)
            moved += int(push_fire and pop_fire)
        want = 49 if level in (1, bench.depth) else 50
        if moved != want:
            raise AssertionError(f"level {level}: {moved} of 50 cycles moved a word, expected {want}")
        while bench.model:
            await bench.cycle(0.0, 1.0)
        await bench.cycle(0.0, 0.0)


@watchdog(4000)
async def queue_full_and_empty(dut):
    """Pushes against a full queue have no effect, a pop from a full queue
    frees a word for the next cycle, and the order survives a drain."""
    bench = QueueBench(dut, "full")
    await bench.start()
    for _ in range(bench.depth + 10):
        await bench.cycle(1.0, 0.0)
    if len(bench.model) != bench.depth or bench.refused < 10:
        raise AssertionError("queue did not fill or took a push while full")
    # Pop and push together while full: the push is refused in that cycle
    push_fire, pop_fire = await bench.cycle(1.0, 1.0)
    if push_fire or not pop_fire:
        raise AssertionError("a full queue took a push in its pop cycle")
    push_fire, _ = await bench.cycle(1.0, 0.0)
    if not push_fire:
        raise AssertionError("push refused after a pop from the full queue")
    for _ in range(bench.depth + 4):
        await bench.cycle(0.0, 1.0)
    if bench.model:
        raise AssertionError("queue did not drain")
    # Pop requests against an empty queue are ignored
    for _ in range(10):
        _, pop_fire = await bench.cycle(0.0, 1.0)
        if pop_fire:
            raise AssertionError("pop from an empty queue")


@watchdog(30000)
async def queue_reset_mid_traffic(dut):
    """An asynchronous reset between edges empties the queue in mid-traffic,
    and a push in the first cycle after reset goes through in order."""
    bench = QueueBench(dut, "reset")
    await bench.start()
    for _ in range(6):
        for _ in range(bench.rng.randrange(5, 300)):
            await bench.cycle(0.7, 0.4)
        await RisingEdge(dut.clk)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        bench.quiet()
        await Timer(CLOCK_NS / 4, unit="ns")
        if int(dut.pop_valid.value) or int(dut.count.value) or not int(dut.empty.value):
            raise AssertionError("queue not empty during reset")
        await bench.reset()
        for _ in range(300):
            await bench.cycle(0.6, 0.6)
    if bench.popped < 500:
        raise AssertionError(f"only {bench.popped} words went through")
