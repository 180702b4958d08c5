# ============================================================================
# ob_axi_cases.py : cocotb tests of dsl_ob_axi
# ============================================================================

from ob_axi_bench import Bench, watchdog
from ob_axi_model import (
    DECERR, FIXED, INCR, SLVERR, WIN_ALL, Burst, Window, atop_returns_data, split, window_mask,
)

REGION = 0x1234500  # page number of the test region, 1 MB aligned
PAGES = 320  # windows cover the first 256 pages, the rest misses


def one_window(bench):
    """Window 0 maps the whole 1 MB test region."""
    bench.windows[0] = Window(enable=True, base=REGION, mask=window_mask(20), dst=5,
                              rbase=0xABCDE00)
    bench.apply_windows()


def log(bench, text):
    bench.dut._log.info(text)


async def mixed_traffic(bench, count, kinds=("incr", "wrap"), write_share=0.5, **queue_args):
    rng = bench.rng
    for _ in range(count):
        write = rng.random() < write_share
        kind = rng.choice(kinds)
        if kind == "incr":
            burst = bench.random_incr(write, REGION, PAGES)
        elif kind == "wrap":
            burst = bench.random_wrap(write, REGION, PAGES)
        else:
            burst = bench.random_atomic(REGION, PAGES)
        bench.queue_burst(burst, **queue_args)


# ----------------------------------------------------------------------------
# Burst shapes
# ----------------------------------------------------------------------------
@watchdog(200000)
async def incr_random(dut):
    """INCR bursts of every size, length and alignment, reads and writes."""
    bench = Bench(dut, "incr")
    await bench.start()
    bench.random_windows(REGION, disabled=0.1)
    for round_index in range(4):
        await mixed_traffic(bench, 120, kinds=("incr",))
        await bench.drain()
    log(bench, f"{bench.pieces_seen} pieces, {bench.bursts_done} bursts")
    assert bench.bursts_done == 480


@watchdog(200000)
async def wrap_all(dut):
    """WRAP of 2, 4, 8 and 16 beats at every size and several start beats."""
    bench = Bench(dut, "wrap")
    await bench.start()
    bench.random_windows(REGION, disabled=0.0)
    rng = bench.rng
    for size in range(8):
        for beats in (2, 4, 8, 16):
            for write in (False, True):
                for _ in range(3):
                    burst = bench.random_wrap(write, REGION, 256, size=size, beats=beats)
                    container = beats << size
                    start = rng.randrange(beats)
                    burst.addr = (burst.addr & ~(container - 1)) | (start << size)
                    bench.queue_burst(burst)
        await bench.drain()
    log(bench, f"{bench.pieces_seen} pieces, {bench.bursts_done} bursts")
    assert bench.bursts_done == 8 * 4 * 2 * 3


@watchdog(200000)
async def narrow_partial(dut):
    """Narrow and unaligned bursts with mostly partial strobes."""
    bench = Bench(dut, "narrow")
    await bench.start()
    bench.random_windows(REGION, disabled=0.0)
    rng = bench.rng
    for size in range(7):
        for _ in range(24):
            write = rng.random() < 0.7
            burst = bench.random_incr(write, REGION, 256, size=size)
            bench.queue_burst(burst, full_prob=0.2)
        await bench.drain()
    # Full-width bursts starting at every third byte of a beat
    for offset in range(0, 128, 3):
        burst = Burst(write=True, id=offset, addr=((REGION + 5) << 12) | 0x80 | offset,
                      length=2, size=7, burst=INCR)
        bench.queue_burst(burst, full_prob=0.5)
    await bench.drain()


# ----------------------------------------------------------------------------
# Windows
# ----------------------------------------------------------------------------
@watchdog(100000)
async def windows(dut):
    """Hit, miss, lowest window wins, translation with every window size."""
    bench = Bench(dut, "windows")
    await bench.start()
    rng = bench.rng
    wins = bench.windows
    # Window 3 (64 KB) covers window 7 (4 KB) and window 9 (16 KB): 3 wins.
    # Window 12 (4 KB) lies inside window 20 (1 MB), so 12 wins there.
    # Window 0 is disabled on top of window 3.
    def put(index, size_log2, page, enable=True):
        mask = window_mask(size_log2)
        wins[index] = Window(enable=enable, base=page, mask=mask, dst=0x200 + index,
                             rbase=rng.getrandbits(36) & mask | rng.getrandbits(36) & ~mask & WIN_ALL)
    put(0, 16, REGION)
    wins[0].enable = False
    put(3, 16, REGION)
    put(7, 12, REGION + 2)
    put(9, 14, REGION + 4)
    put(20, 20, REGION + 256)
    put(12, 12, REGION + 256 + 7)
    for index in range(32):
        if index not in (0, 3, 7, 9, 12, 20):
            size_log2 = 12 + index % 9
            span = 1 << (size_log2 - 12)
            put(index, size_log2, ((REGION + 0x4000 + index * 0x200) // span) * span)
    bench.apply_windows()
    pages = [REGION + k for k in (0, 2, 3, 4, 7, 15, 16, 17)] + \
            [REGION + 256 + k for k in (0, 7, 8, 255, 256)] + \
            [REGION + 0x4000 + index * 0x200 for index in range(32)] + [0, 0xFFFFFFFFF]
    for page in pages:
        for write in (False, True):
            burst = bench.random_incr(write, page, 1, max_len=8)
            bench.queue_burst(burst)
    await bench.drain()
    # Windows changed between bursts
    for _ in range(6):
        bench.random_windows(REGION, disabled=0.5)
        await mixed_traffic(bench, 40, kinds=("incr", "wrap"))
        await bench.drain()
    assert bench.errors_expected[DECERR] > 10, "too few misses"


async def fill_until_refused(bench, write, limit=64):
    """Offer bursts on AW or AR until the port refuses one. Nothing leaves
    the unit meanwhile, so a refusal lasts, and the last burst taken was
    accepted at the rising edge just before the return."""
    channel = bench.aw if write else bench.ar
    ready = bench.dut.s_axi_awready if write else bench.dut.s_axi_arready
    taken = []
    for _ in range(limit):
        await bench.step()
        if not int(ready.value):
            return taken
        burst = bench.random_incr(write, REGION, 256, max_len=8)
        bench.queue_burst(burst)
        taken.append(burst)
        # Offered and taken in the next cycle, accepted at the edge after it
        await bench.step()
        assert not channel.busy(), "burst refused with the ready seen high"
    raise AssertionError(f"{'AW' if write else 'AR'} never refused a burst")


@watchdog(100000)
async def window_change_held(dut):
    """Bursts accepted while a window is enabled, disabled or overtaken by a
    lower window, and still held in the input slice when the change takes
    effect, keep the hit decided at their handshake. The change lands on the
    edge right after the last handshake of one channel."""
    bench = Bench(dut, "window_held")
    await bench.start()
    for name in ("p_aw", "p_w", "p_ar", "p_b", "p_r", "p_trk_r", "p_trk_b", "p_rd"):
        setattr(bench, name, 1.0)
    wins = bench.windows
    wins[0] = Window(enable=False, base=REGION, mask=window_mask(20), dst=0x100,
                     rbase=0x5550000)
    wins[1] = Window(enable=True, base=REGION, mask=window_mask(20), dst=0x101,
                     rbase=0x7770000)
    bench.apply_windows()
    # Window 0 overtakes window 1, both go off, window 0 comes back alone,
    # then window 1 takes over from it. Every step changes a held outcome.
    states = [(True, True), (False, False), (True, False), (False, True)]
    for step_index, (enable0, enable1) in enumerate(states * 2):
        bench.p_pc = 0.0
        bench.w_gate = lambda: False
        last_write = step_index % 2 == 0
        first = await fill_until_refused(bench, not last_write)
        last = await fill_until_refused(bench, last_write)
        held = first + last
        assert len(first) >= 3 and len(last) >= 3, "too few bursts held"
        log(bench, f"change {step_index}: {len(first)} {'reads' if last_write else 'writes'} "
                   f"and {len(last)} {'writes' if last_write else 'reads'} held")

        # The change takes effect at the next rising edge
        before = [split(burst, wins, 0)[0] for burst in held]
        wins[0].enable, wins[1].enable = enable0, enable1
        bench.apply_windows()
        after = [split(burst, wins, 0)[0] for burst in held]
        changed = sum(old.err != new.err or old.dst != new.dst
                      for old, new in zip(before, after))
        assert changed == len(held), "a held burst has the same outcome either way"

        # Bursts accepted after the change
        for write in (False, True):
            for _ in range(3):
                bench.queue_burst(bench.random_incr(write, REGION, 256, max_len=8))
        for _ in range(20):
            await bench.step()
        bench.p_pc = 1.0
        bench.w_gate = None
        await bench.drain()
    assert bench.errors_expected[DECERR] > 0


# ----------------------------------------------------------------------------
# Errors, exclusive access and atomics
# ----------------------------------------------------------------------------
@watchdog(100000)
async def errors_and_exclusive(dut):
    """FIXED longer than one beat, reserved burst, bad WRAP, 4 KB crossing,
    exclusive accesses, mixed with normal bursts on the same IDs."""
    bench = Bench(dut, "errors")
    await bench.start()
    bench.random_windows(REGION, disabled=0.0)
    rng = bench.rng
    for _ in range(160):
        write = rng.random() < 0.5
        case = rng.randrange(8)
        burst = bench.random_incr(write, REGION, 256)
        burst.id = rng.randrange(4)
        if case == 0:
            burst.burst, burst.length = FIXED, rng.randint(1, 255)
        elif case == 1:
            burst.burst, burst.length = FIXED, 0
        elif case == 2:
            burst.burst = 3
        elif case == 3:
            burst = bench.random_wrap(write, REGION, 256)
            burst.length = rng.choice([0, 2, 5, 31, 255])
        elif case == 4:
            burst = bench.random_wrap(write, REGION, 256, size=rng.randint(1, 7))
            burst.addr |= 1
        elif case == 5:
            burst.size = 7
            burst.addr = (burst.addr & ~0xFFF) | 0xF80
            burst.length = rng.randint(1, 40)
        elif case == 6:
            burst.lock = 1
        burst.id = rng.randrange(4)
        bench.queue_burst(burst)
    await bench.drain()
    log(bench, f"errors expected {bench.errors_expected}")
    assert bench.errors_expected[SLVERR] > 40


@watchdog(100000)
async def atomics(dut):
    """AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare (INCR and WRAP),
    hits and misses, mixed with reads and writes."""
    bench = Bench(dut, "atomics")
    await bench.start()
    bench.random_windows(REGION, disabled=0.1)
    for kind in ("store", "load", "swap", "compare"):
        for _ in range(30):
            bench.queue_burst(bench.random_atomic(REGION, PAGES, kind=kind), full_prob=0.8)
    await bench.drain()
    await mixed_traffic(bench, 200, kinds=("incr", "wrap", "atomic"))
    await bench.drain()
    # Atomic with more than one beat is refused
    burst = bench.random_atomic(REGION, 256, kind="store")
    burst.length = 1
    bench.queue_burst(burst)
    await bench.drain()
    # A refused data-returning atomic still owes exactly one R beat
    for kind in ("load", "swap", "compare"):
        burst = bench.random_atomic(REGION, PAGES, kind=kind)
        burst.length = bench.rng.randint(1, 3)
        bench.queue_burst(burst)
    await bench.drain()
    # Reserved AWATOP values are refused with a B only
    for atop in [*range(0x01, 0x10), *range(0x32, 0x40)]:
        burst = bench.random_atomic(REGION, PAGES, kind="store")
        burst.atop = atop
        pieces = bench.queue_burst(burst)
        assert pieces[0].atomic == 0 and pieces[0].err != 0
    await mixed_traffic(bench, 40, kinds=("incr", "wrap", "atomic"))
    await bench.drain()


# ----------------------------------------------------------------------------
# Lines, backpressure and ordering
# ----------------------------------------------------------------------------
@watchdog(100000)
async def line_exhaustion(dut):
    """With every line held W stalls and nothing is lost."""
    bench = Bench(dut, "lines")
    await bench.start()
    one_window(bench)
    bench.hold_lines = True
    bench.p_aw = bench.p_w = bench.p_pc = 1.0
    for index in range(50):
        burst = Burst(write=True, id=index, addr=((REGION + index) << 12) | 0x100, length=3,
                      size=7, burst=INCR)
        bench.queue_burst(burst)
    await bench.run(3000, until=lambda: bench.write_pieces_seen >= 64)
    stalled_before = bench.w_stall_cycles
    for _ in range(300):
        await bench.step()
    assert bench.write_pieces_seen == 64, f"{bench.write_pieces_seen} pieces with 64 lines"
    assert len(bench.lines_busy) == 64
    assert bench.w_stall_cycles - stalled_before >= 290, "W was not stalled"
    # Free one line at a time: one more piece each time, then W stalls again
    for extra in range(1, 4):
        bench.route_line(bench.held.pop(0))
        await bench.run(200, until=lambda: bench.write_pieces_seen >= 64 + extra)
        for _ in range(60):
            await bench.step()
        assert bench.write_pieces_seen == 64 + extra
    bench.release_lines()
    await bench.drain()
    assert bench.max_lines_busy == 64


@watchdog(200000)
async def backpressure(dut):
    """Low valid and ready rates on every channel, then R held off while B
    responses keep flowing."""
    bench = Bench(dut, "backpressure")
    await bench.start()
    bench.random_windows(REGION, disabled=0.1)
    for rate in (0.3, 0.1, 0.9):
        for name in ("p_aw", "p_w", "p_ar", "p_b", "p_r", "p_pc", "p_trk_r", "p_trk_b", "p_rd"):
            setattr(bench, name, bench.rng.uniform(rate * 0.5, min(1.0, rate * 1.5)))
        await mixed_traffic(bench, 100, kinds=("incr", "wrap", "atomic"))
        await bench.drain(60000)
    # RREADY low: every B still arrives
    bench.p_r = 0.0
    bench.p_b = 1.0
    await mixed_traffic(bench, 40, kinds=("incr",))
    await bench.run(20000, until=lambda: not bench.axi_b_bursts and not bench.aw.busy()
                    and not bench.w.busy())
    bench.p_r = 1.0
    await bench.drain()


@watchdog(100000)
async def reads_pass_waiting_write(dut):
    """A write whose W data comes late does not hold later reads."""
    bench = Bench(dut, "late_w")
    await bench.start()
    one_window(bench)
    for name in ("p_aw", "p_w", "p_ar", "p_b", "p_r", "p_pc", "p_trk_r", "p_trk_b", "p_rd"):
        setattr(bench, name, 1.0)
    gate = {"open": False}
    bench.w_gate = lambda: gate["open"]
    for index in range(3):
        bench.queue_burst(Burst(write=True, id=index, addr=((REGION + index) << 12), length=7,
                                size=7, burst=INCR))
    for _ in range(60):
        bench.queue_burst(bench.random_incr(False, REGION, 256, max_len=16))
    await bench.run(3000, until=lambda: not bench.expect_rd)
    assert bench.w_beats_taken <= 2, "W moved while held"
    assert len(bench.expect_wr) == 12
    gate["open"] = True
    await bench.drain()


@watchdog(100000)
async def writes_pass_held_reads(dut):
    """Read pieces held by the tracker do not hold write pieces, and the
    other way round."""
    bench = Bench(dut, "held_reads")
    await bench.start()
    one_window(bench)
    for name in ("p_aw", "p_w", "p_ar", "p_b", "p_r", "p_trk_r", "p_trk_b", "p_rd"):
        setattr(bench, name, 1.0)
    bench.p_pc_rd, bench.p_pc_wr = 0.0, 1.0
    await mixed_traffic(bench, 80, kinds=("incr", "wrap"))
    reads = len(bench.expect_rd)
    await bench.run(8000, until=lambda: not bench.expect_wr and not bench.axi_b_bursts)
    assert len(bench.expect_rd) == reads and reads > 0, "read pieces moved while held"
    bench.p_pc_rd = 1.0
    await bench.drain()
    bench.p_pc_rd, bench.p_pc_wr = 1.0, 0.0
    await mixed_traffic(bench, 80, kinds=("incr", "wrap", "atomic"))
    writes = len(bench.expect_wr)
    await bench.run(8000, until=lambda: not bench.expect_rd)
    assert len(bench.expect_wr) == writes and writes > 0, "write pieces moved while held"
    bench.p_pc_wr = 1.0
    await bench.drain()


@watchdog(100000)
async def error_events_both_channels(dut):
    """Read and write error pieces in the same cycles, each counted once."""
    bench = Bench(dut, "error_events")
    await bench.start()
    one_window(bench)
    for name in ("p_aw", "p_w", "p_ar", "p_b", "p_r", "p_pc", "p_trk_r", "p_trk_b", "p_rd"):
        setattr(bench, name, 1.0)
    for index in range(120):
        write = index % 2 == 1
        burst = bench.random_incr(write, REGION, PAGES, max_len=0)
        if index % 6 < 4:
            burst.burst = 3
        bench.queue_burst(burst)
    await bench.drain()
    assert bench.errors_expected[DECERR] > 0 and bench.errors_expected[SLVERR] > 30


@watchdog(100000)
async def idle_latency(dut):
    """AR handshake to piece valid with everything idle."""
    bench = Bench(dut, "latency")
    await bench.start()
    bench.random_windows(REGION, disabled=0.0)
    for name in ("p_aw", "p_w", "p_ar", "p_b", "p_r", "p_pc", "p_trk_r", "p_trk_b", "p_rd"):
        setattr(bench, name, 1.0)
    for _ in range(20):
        bench.queue_burst(bench.random_incr(False, REGION, 256, max_len=4))
        await bench.drain()
        for _ in range(5):
            await bench.step()
    log(bench, f"AR to piece latency in cycles: {sorted(set(bench.latency))}")
    assert len(bench.latency) == 20
    assert max(bench.latency) <= 3, f"idle latency {max(bench.latency)} cycles"
    # Single-beat writes with AW and W in the same cycle, for information
    for _ in range(5):
        burst = bench.random_incr(True, REGION, 256, max_len=0)
        bench.queue_burst(burst)
        await bench.drain()
        for _ in range(5):
            await bench.step()
    log(bench, f"AW and W to piece latency in cycles: {sorted(set(bench.wr_latency))}")


@watchdog(100000)
async def full_rate_writes(dut):
    """Aligned 4 KB writes with every ready high: one W beat per cycle and
    one 256-byte piece every two cycles."""
    bench = Bench(dut, "rate")
    await bench.start()
    one_window(bench)
    for name in ("p_aw", "p_w", "p_ar", "p_b", "p_r", "p_pc", "p_trk_r", "p_trk_b", "p_rd"):
        setattr(bench, name, 1.0)
    bench.trk_free_share = 0.0
    bench.free_delay = (0, 2)
    bursts = 24
    for index in range(bursts):
        bench.queue_burst(Burst(write=True, id=index, addr=(REGION + index) << 12, length=31,
                                size=7, burst=INCR), full_prob=1.0)
    await bench.run(400, until=lambda: bench.write_pieces_seen >= 8)
    start_cycle, start_pieces, start_beats = bench.cycle, bench.write_pieces_seen, bench.w_beats_taken
    await bench.run(4000, until=lambda: bench.write_pieces_seen >= bursts * 16 - 8)
    cycles = bench.cycle - start_cycle
    pieces = bench.write_pieces_seen - start_pieces
    beats = bench.w_beats_taken - start_beats
    log(bench, f"{pieces} pieces and {beats} W beats in {cycles} cycles")
    assert pieces * 2 >= cycles * 0.97, f"piece rate {pieces / cycles:.3f} per cycle"
    assert beats >= cycles * 0.97, f"W rate {beats / cycles:.3f} per cycle"
    await bench.drain()


@watchdog(100000)
async def reset_mid_traffic(dut):
    """Reset in mid traffic, traffic from the first cycle after reset."""
    bench = Bench(dut, "reset")
    await bench.start()
    bench.random_windows(REGION, disabled=0.1)
    bench.p_aw = bench.p_w = bench.p_ar = 1.0
    for cycles in (37, 150, 411):
        await mixed_traffic(bench, 60, kinds=("incr", "wrap", "atomic"))
        for _ in range(cycles):
            await bench.step()
        await bench.reset_mid_traffic(
            lambda: mixed_traffic(bench, 40, kinds=("incr", "wrap", "atomic")))
        await bench.drain()


@watchdog(400000)
async def soak(dut):
    """Every burst kind with changing rates, late W data and window changes."""
    bench = Bench(dut, "soak")
    await bench.start()
    rng = bench.rng
    responses = 0
    for phase in range(8):
        bench.random_windows(REGION, disabled=rng.choice([0.0, 0.2, 0.6]))
        for name in ("p_aw", "p_w", "p_ar", "p_b", "p_r", "p_pc", "p_trk_r", "p_trk_b", "p_rd"):
            setattr(bench, name, rng.choice([0.2, 0.5, 0.9, 1.0]))
        bench.trk_free_share = rng.choice([0.0, 0.3, 1.0])
        for _ in range(150):
            kind = rng.choice(["incr", "incr", "wrap", "atomic"])
            write = rng.random() < 0.6
            if kind == "incr":
                burst = bench.random_incr(write, REGION, PAGES)
            elif kind == "wrap":
                burst = bench.random_wrap(write, REGION, PAGES)
            else:
                burst = bench.random_atomic(REGION, PAGES)
            burst.id = rng.randrange(6)
            responses += 2 if atop_returns_data(burst.atop) else 1
            bench.queue_burst(burst, full_prob=rng.random(), w_delay=rng.choice([0, 0, 0, 40]))
        await bench.drain(60000)
    log(bench, f"{bench.pieces_seen} pieces, {bench.bursts_done} bursts, "
               f"at most {bench.max_lines_busy} lines busy")
    assert bench.bursts_done == responses
