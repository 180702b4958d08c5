# ============================================================================
# common_util.py : clock, reset and watchdog for the primitive tests
# ============================================================================
"""Helpers shared by the cocotb modules of the common primitives."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_NS = 2


def watchdog(cycles):
    """cocotb.test with a time limit of `cycles` clock periods."""
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


def plusarg_int(name):
    if name not in cocotb.plusargs:
        raise RuntimeError(f"plusarg +{name}= is missing")
    return int(cocotb.plusargs[name])


def make_rng(salt):
    return random.Random(f"{cocotb.RANDOM_SEED}-{salt}")


async def start_clock(dut):
    """Start the clock low 2 ns after the call. A unit with rst_n gets a
    falling reset edge 1 ns after the call, so its asynchronous reset acts
    before the first clock edge whatever the random initial state."""
    if hasattr(dut, "rst_n"):
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))


async def reset(dut, cycles=3):
    """Assert rst_n between clock edges and release it at a falling edge."""
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def pulse_reset_mid_cycle(dut, idle):
    """Assert the asynchronous reset a quarter cycle after a rising edge, with
    traffic still driven, then call idle() to stop it while reset is held."""
    await RisingEdge(dut.clk)
    await Timer(CLOCK_NS / 4, unit="ns")
    dut.rst_n.value = 0
    idle()
    await reset(dut, cycles=2)
