# ============================================================================
# common_rst_sync.py : dsl_rst_sync assertion and release timing
# ============================================================================

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from common_util import CLOCK_NS, make_rng, start_clock, watchdog

STAGES = 2


@watchdog(2000)
async def assert_async_release_sync(dut):
    rng = make_rng("sync")
    dut.rst_async_n.value = 0
    await start_clock(dut)
    for _ in range(3):
        await RisingEdge(dut.clk)

    for _ in range(40):
        # Release at a random point of the low clock phase
        await FallingEdge(dut.clk)
        await Timer(rng.randrange(1, 9) * CLOCK_NS / 20, unit="ns")
        dut.rst_async_n.value = 1
        for edge in range(1, STAGES + 1):
            await RisingEdge(dut.clk)
            await ReadOnly()
            expected = int(edge == STAGES)
            assert int(dut.rst_sync_n.value) == expected, f"rst_sync_n after edge {edge}"
        for _ in range(rng.randrange(0, 4)):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.rst_sync_n.value) == 1

        # Assertion takes effect without a clock edge
        await RisingEdge(dut.clk)
        await Timer(CLOCK_NS / 8, unit="ns")
        dut.rst_async_n.value = 0
        await Timer(CLOCK_NS / 8, unit="ns")
        assert int(dut.rst_sync_n.value) == 0, "rst_sync_n did not follow the asynchronous assertion"
        for _ in range(rng.randrange(1, 3)):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.rst_sync_n.value) == 0
