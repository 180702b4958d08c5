# ============================================================================
# netlist_tests.py : top-level cocotb tests for the gate-level bench
# ============================================================================
from __future__ import annotations

import json
import os
import random
import re
import time
from pathlib import Path

import cocotb
from cocotb.handle import (
    ArrayObject,
    HierarchyArrayObject,
    HierarchyObject,
    LogicArrayObject,
    LogicObject,
    PackedObject,
)

from top_env import Env, other
from top_tests import TIMEOUT_US, incr_case, rw_cases, rw_run
from model import defs as D

BENCH = Path(__file__).resolve().parents[1] / "top" / "tb_dual.sv"
QUARANTINE = 400
PROGRESS_CYCLES = 500
RANDOMIZE_CYCLE = 10
CELL_SUFFIX = "_ASAP7_75t_R"
VALUE_TYPES = (LogicObject, LogicArrayObject, PackedObject)


# ----------------------------------------------------------------------------
# Bench helpers
# ----------------------------------------------------------------------------
def bench_inputs():
    text = BENCH.read_text()
    return re.findall(r"^\s*input\s+logic\s+(?:\[[^\]]+\]\s*)?(\w+)\s*,?\s*$", text, re.MULTILINE)


def drive_inputs_low(dut):
    """Icarus leaves an undriven input at z, where Verilator starts it at a
    known value. Every input is set to 0 before the agents take over, so
    the few that no agent drives (pcs_rx_flit before the first flit) carry
    no X into either instance."""
    names = bench_inputs()
    if len(names) < 100:
        raise RuntimeError(f"found only {len(names)} inputs in {BENCH.name}")
    for name in names:
        getattr(dut, name).value = 0


def randomize_flops(handle, module, flops, rng, counts):
    """Replace the X and Z bits of every flop and memory word below handle
    with random bits. Flops are the names assigned with <= in the module's
    source. A generate scope belongs to the module around it, and cell
    instances are not entered, because the flop models start at a random
    value of their own."""
    names = flops.get(module, ())
    for child in handle:
        if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
            definition = child._def_name
            if definition.endswith(CELL_SUFFIX):
                continue
            if definition not in flops and definition == child._name:
                definition = module
            randomize_flops(child, definition, flops, rng, counts)
        elif child._name in names:
            words = child if isinstance(child, ArrayObject) else [child]
            for word in words:
                randomize_value(word, rng, counts)


def randomize_value(handle, rng, counts):
    if not isinstance(handle, VALUE_TYPES):
        return
    text = str(handle.value)
    counts["values"] += 1
    if not text.strip("01"):
        return
    counts["randomized"] += 1
    handle.value = int("".join(c if c in "01" else rng.choice("01") for c in text), 2)


def scope_handles(dut):
    """DSL_RANDOMIZE_SCOPES lists instance paths, with / between levels."""
    handles = []
    for path in os.environ.get("DSL_RANDOMIZE_SCOPES", "u_a u_b").split():
        handle = dut
        for name in path.split("/"):
            handle = handle._id(name, extended=False)
        handles.append((path, handle))
    return handles


async def randomize_state(env, dut):
    """Verilator starts every variable without reset at a random value
    (--x-initial unique), and Icarus at X. The flops without reset are given
    random values during reset, so both simulators start the tests alike.
    Without this, an unwritten byte of a partial write (a don't-care the link
    still carries) makes the flit CRC unknown."""
    flops = {module: set(names) for module, names in json.loads(Path(os.environ["DSL_FLOP_NAMES"]).read_text()).items()}
    await env.cycles(RANDOMIZE_CYCLE)
    rng = random.Random(cocotb.RANDOM_SEED)
    for path, handle in scope_handles(dut):
        counts = {"values": 0, "randomized": 0}
        start = time.monotonic()
        randomize_flops(handle, handle._def_name, flops, rng, counts)
        dut._log.info("randomized %d of %d flops and words in %s (%.0f s)", counts["randomized"], counts["values"],
                      path, time.monotonic() - start)


class Mirrored:
    """The traffic calls of rw_run with the two instances swapped, so that
    instance b issues the requests and instance a serves them."""

    def __init__(self, env):
        self.env = env

    def write(self, name, *args, **kwargs):
        return self.env.write(other(name), *args, **kwargs)

    def read(self, name, *args, **kwargs):
        return self.env.read(other(name), *args, **kwargs)

    async def wait_done(self, *args, **kwargs):
        await self.env.wait_done(*args, **kwargs)


async def report_progress(env, dut):
    start = time.monotonic()
    last_cycle, last_time = 0, start
    while True:
        await env.cycles(PROGRESS_CYCLES)
        now = time.monotonic()
        rate = (env.cycle - last_cycle) / max(now - last_time, 1e-6)
        dut._log.info("progress: cycle %d, %.0f s, %.2f cycles/s", env.cycle, now - start, rate)
        last_cycle, last_time = env.cycle, now


# ----------------------------------------------------------------------------
# Directed reads and writes
# ----------------------------------------------------------------------------
async def rw_directed_from(dut, mirrored):
    drive_inputs_low(dut)
    env = Env(dut, axi="cocotbext")
    cocotb.start_soon(randomize_state(env, dut))
    cocotb.start_soon(report_progress(env, dut))
    await env.start()
    await env.bring_up(timing={D.REG_QUARANTINE: QUARANTINE})
    for side in env.sides.values():
        side.tx_ready_chance = 0.8
        pause = random.Random(env.rng.random())
        side.axi.master.read_if.r_channel.set_pause_generator(iter(lambda: pause.random() < 0.2, None))
    cases = [case for case in rw_cases() if incr_case(case)]
    await rw_run(Mirrored(env) if mirrored else env, cases)
    await env.quiesce()
    await env.finish()
    dut._log.info("%s: %d cycles", "rw_directed_target" if mirrored else "rw_directed", env.cycle)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def rw_directed(dut):
    """rw_directed of top_tests, with the reset quarantine lowered to 400
    cycles over APB before the first request, so the netlist does not idle
    for 4,096 cycles."""
    await rw_directed_from(dut, mirrored=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def rw_directed_target(dut):
    """The same with the requests from instance b, so that instance a
    serves them at its manager port."""
    await rw_directed_from(dut, mirrored=True)
