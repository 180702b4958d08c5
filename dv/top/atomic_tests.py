# ============================================================================
# atomic_tests.py : AtomicCompare at the end of a 256-byte block
# ============================================================================
from __future__ import annotations

import random

import cocotb

from top_env import LOCAL, PEER_NODES, BenchError, Env, all_okay
from model import defs as D
from model.refmodel import Burst

TIMEOUT_US = 2000

# Outbound windows of a toward b and toward the first peer
TARGETS = ((0, "b"), (1, f"peer{PEER_NODES[0]:#x}"))

# Container offsets in the target window, one 256-byte block per case
BLOCK_BASE = 0xD000


def atomic_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def compare_burst(axi_id, addr, size, compare, swap):
    """AtomicCompare as one WRAP beat. The compare value sits in the half
    that addr points to, the swap value in the other half."""
    nbytes = 1 << size
    container = addr & ~(nbytes - 1)
    upper = addr - container >= nbytes // 2
    operand = swap + compare if upper else compare + swap
    lane = container % (D.AXI_DATA_W // 8)
    beat = bytearray(D.AXI_DATA_W // 8)
    beat[lane : lane + nbytes] = operand
    strb = ((1 << nbytes) - 1) << lane
    return Burst(True, axi_id, addr, 0, size, D.AXI_BURST_WRAP, data=[bytes(beat)], strb=[strb],
                 atop=D.ATOP_COMPARE)


@atomic_test()
async def compare_wrap_block_end(dut):
    """AtomicCompare with AWBURST WRAP and AWLEN 0, AWSIZE 1 to 5, whose
    container ends at a 256-byte boundary, addressed at the upper and at the
    lower half, with a matching and a differing compare value, to b and to a
    peer. R data, B and the target memory must follow the reference model."""
    env = Env(dut)
    await env.start()
    await env.bring_up()
    env.sides["a"].tx_ready_chance = 0.7
    rng = random.Random(env.rng.getrandbits(32))

    axi_id = 0x40
    block = 0
    swapped = []
    for window, node in TARGETS:
        memory = env.system.nodes[node].memory
        txns = []
        for size in range(1, 6):
            nbytes = 1 << size
            half = nbytes // 2
            for upper in (1, 0):
                for match in (True, False):
                    offset = BLOCK_BASE + 0x100 * block + 0x100 - nbytes
                    block += 1
                    remote = LOCAL[window][2] + offset + upper * half
                    current = memory.read(remote, half)
                    compare = current if match else bytes(b ^ 0x5A for b in current)
                    swap = bytes(rng.randrange(256) for _ in range(half))
                    addr = LOCAL[window][0] + offset + upper * half
                    burst = compare_burst(axi_id, addr, size, compare, swap)
                    label = f"{node} AtomicCompare size {size} at {addr:#x} {'match' if match else 'differ'}"
                    txns.append(env.submit("a", burst, label))
                    if match:
                        swapped.append((node, remote, swap))
                    axi_id = 0x40 + (axi_id + 1) % 0x30
        await env.wait_done(txns)
        if not all_okay(txns):
            failed = [t.label for t in txns if not all_okay([t])]
            raise BenchError(f"atomics answered with an error: {failed[:4]}")

    # Each matching compare has stored its swap value at the target
    targets = {"b": env.sides["b"].mem.memory, TARGETS[1][1]: env.peers[PEER_NODES[0]].memory}
    for node, remote, swap in swapped:
        stored = targets[node].read(remote, len(swap))
        if stored != swap:
            env.errors.append(f"{node} {remote:#x}: {stored.hex()} after the compare, expected {swap.hex()}")
    await env.quiesce()
    await env.finish()
