# ============================================================================
# common_crc32.py : dsl_crc32 against zlib.crc32
# ============================================================================

import zlib
from collections import deque

from cocotb.triggers import FallingEdge

from common_util import make_rng, reset, start_clock, watchdog

DATA_BYTES = 124
LATENCY = 2


def reference_crc(value):
    return zlib.crc32(value.to_bytes(DATA_BYTES, "little"))


class CrcBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.side_width = len(dut.in_side)
        self.rng = make_rng(salt)
        self.expected = deque([None] * LATENCY)
        self.checked = 0

    async def start(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.in_side.value = 0
        await start_clock(dut)
        await reset(dut)

    async def cycle(self, data=None):
        """Offer one flit (or none) and check the output of two cycles ago."""
        dut = self.dut
        await FallingEdge(dut.clk)
        due = self.expected.popleft()
        assert int(dut.out_valid.value) == (due is not None), "out_valid not two cycles after in_valid"
        if due is not None:
            crc, side = due
            got = int(dut.out_crc.value)
            assert got == crc, f"crc {got:#010x}, zlib {crc:#010x}"
            assert int(dut.out_side.value) == side, "sideband mismatch"
            self.checked += 1

        if data is None:
            dut.in_valid.value = 0
            dut.in_data.value = self.rng.getrandbits(DATA_BYTES * 8)
            self.expected.append(None)
        else:
            side = self.rng.getrandbits(self.side_width)
            dut.in_valid.value = 1
            dut.in_data.value = data
            dut.in_side.value = side
            self.expected.append((reference_crc(data), side))

    async def drain(self):
        for _ in range(LATENCY + 1):
            await self.cycle()


@watchdog(200)
async def fixed_flits(dut):
    """Known patterns, including the standard check string."""
    bench = CrcBench(dut, "fixed")
    await bench.start()
    check_string = int.from_bytes(b"123456789".ljust(DATA_BYTES, b"\0"), "little")
    patterns = [
        0,
        (1 << (DATA_BYTES * 8)) - 1,
        1,
        1 << (DATA_BYTES * 8 - 1),
        int.from_bytes(bytes(range(DATA_BYTES)), "little"),
        int.from_bytes(bytes(0xA5 for _ in range(DATA_BYTES)), "little"),
        check_string,
    ]
    for value in patterns:
        await bench.cycle(value)
    await bench.drain()
    assert bench.checked == len(patterns)
    # Independent anchors for the reference itself
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert reference_crc(0) == zlib.crc32(bytes(DATA_BYTES))


@watchdog(12000)
async def random_flits(dut):
    """Random flits, back to back and with gaps, single-bit flits at random."""
    bench = CrcBench(dut, "random")
    await bench.start()
    for _ in range(4000):
        choice = bench.rng.random()
        if choice < 0.6:
            await bench.cycle(bench.rng.getrandbits(DATA_BYTES * 8))
        elif choice < 0.7:
            await bench.cycle(1 << bench.rng.randrange(DATA_BYTES * 8))
        else:
            await bench.cycle()
    await bench.drain()
    assert bench.checked > 2500, f"only {bench.checked} CRCs compared"


@watchdog(1200)
async def every_bit_once(dut):
    """Every single-bit flit, so each of the 992 mask columns is used."""
    bench = CrcBench(dut, "bits")
    await bench.start()
    for bit in range(DATA_BYTES * 8):
        await bench.cycle(1 << bit)
    await bench.drain()
    assert bench.checked == DATA_BYTES * 8
