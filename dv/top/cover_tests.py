# ============================================================================
# cover_tests.py : top-level tests for cover points no other test reaches
# ============================================================================
from __future__ import annotations

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from top_env import INBOUND_BASE, LOCAL, MANAGER_NODE, MANAGER_PORT, NODE, PEER_NODES, BenchError, Env
from model import defs as D
from model import flit as F
from model.refmodel import DECERR, SLVERR
from abort_tests import TIMEOUT_NEVER, Observer, make_holding, release, stale_count

TIMEOUT_US = 3000
APB_WAIT_LIMIT = 8


def top_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@top_test()
async def apb_first_cycle(dut):
    """An APB read whose access phase falls in the first cycle after reset
    gets one wait state and returns the reset value of the register map."""
    env = Env(dut)
    await env.start()

    reset = cocotb.start_soon(env.reset_side("a", 8))

    # Setup phase in the last cycle of reset, access phase in the first cycle
    # after it. Signals are sampled in the middle of the cycle, as the
    # design sees them at the next rising edge.
    released = dut.u_a.rst_sync_n
    await RisingEdge(dut.clk)
    await ReadOnly()
    if int(released.value) != 0:
        raise BenchError("a did not enter reset")
    expected_error, expected = env.system.nodes["a"].csr.apb_read(D.REG_DEV_ID)
    await FallingEdge(dut.clk)
    dut.a_apb_pwrite.value = 0
    dut.a_apb_paddr.value = D.REG_DEV_ID
    dut.a_apb_pwdata.value = 0
    dut.a_apb_pstrb.value = 0
    dut.a_apb_pprot.value = 0
    dut.a_apb_penable.value = 0
    dut.a_apb_psel.value = 1
    for _ in range(64):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(released.value):
            break
    else:
        raise BenchError("a did not leave reset")
    await FallingEdge(dut.clk)
    dut.a_apb_penable.value = 1

    waits = 0
    while True:
        await ReadOnly()
        if int(dut.a_apb_pready.value):
            break
        waits += 1
        if waits > APB_WAIT_LIMIT:
            raise BenchError("APB read in the first cycle after reset never completed")
        await FallingEdge(dut.clk)
    value = int(dut.a_apb_prdata.value)
    error = int(dut.a_apb_pslverr.value)
    await RisingEdge(dut.clk)
    dut.a_apb_psel.value = 0
    dut.a_apb_penable.value = 0
    await reset

    if waits != 1:
        env.errors.append(f"APB access in the first cycle after reset took {waits} wait states, expected 1")
    if bool(error) != expected_error:
        env.errors.append(f"APB read of DEV_ID after reset: pslverr {error}")
    if value != expected:
        env.errors.append(f"APB read of DEV_ID after reset = {value:#x}, expected {expected:#x}")

    # The register map still answers normally afterwards
    await env.reg_read("a", D.REG_DEV_ID)
    await env.finish()


# ----------------------------------------------------------------------------
# Error statuses
# ----------------------------------------------------------------------------
@top_test()
async def inbound_error_statuses(dut):
    """The network-on-chip of b answers SLVERR in one range and DECERR in
    another. Reads, writes, an AtomicStore and an AtomicLoad from a into each
    range return the status that the reference model predicts, and FIXED
    bursts of several beats are rejected at a."""
    env = Env(dut)
    await env.start()
    await env.bring_up()
    ranges = ((0x8000, SLVERR), (0xA000, DECERR))
    for offset, status in ranges:
        error_range = (INBOUND_BASE + offset, INBOUND_BASE + offset + 0x1000, status)
        env.sides["b"].mem.error_ranges.append(error_range)
        env.system.nodes["b"].error_ranges.append(error_range)

    txns = []
    for index, (offset, status) in enumerate(ranges):
        base = LOCAL[0][0] + offset
        name = "SLVERR" if status == SLVERR else "DECERR"
        txns += [
            env.read("a", base, 1, axi_id=4 + index, label=f"{name} read"),
            env.write("a", base + 0x200, 11 + index, 0, axi_id=4 + index, label=f"{name} write"),
            env.atomic("a", base + 0x400, 3, 0x10, bytes(range(8)), axi_id=0x50 + index,
                       label=f"{name} AtomicStore"),
            env.atomic("a", base + 0x440, 3, 0x20, bytes(range(8, 16)), axi_id=0x52 + index,
                       label=f"{name} AtomicLoad"),
        ]
    await env.wait_done(txns)

    fixed = [
        env.read("a", LOCAL[0][0] + 0x100, 3, 3, D.AXI_BURST_FIXED, axi_id=6, label="FIXED read of 4 beats"),
        env.write("a", LOCAL[0][0] + 0x180, 21, 3, 3, D.AXI_BURST_FIXED, axi_id=6,
                  label="FIXED write of 4 beats"),
    ]
    await env.wait_done(fixed)
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Link
# ----------------------------------------------------------------------------
@top_test()
async def loss_during_replay(dut):
    """Every flit from a is lost, so a replays its outstanding writes again
    and again without a retrain request. LINK_CTRL.EN is cleared while a
    replay is in progress. Every write completes with SLVERR by its abort
    deadline, and after re-attach a write and a read of the same bytes
    complete OKAY."""
    abort_bound = 3000
    env = Env(dut, max_cycles=60000)
    await env.start()
    await env.bring_up(names=("a",), timing={D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_ABORT_BOUND: abort_bound})
    await env.reg_write("a", D.REG_REPLAY_TMO, 100)
    await env.reg_write("a", D.REG_RETRAIN_LIMIT, 0)
    _, from_a = env.channels("a")
    observer = Observer(env)

    from_a.drop_rate = 1.0
    stuck = [observer.write(LOCAL[1][0] + 0x400 * k, 50 + k, 1, 7, axi_id=k % 4, label=f"stuck {k}")
             for k in range(40)]
    active = dut.u_a.u_tx_rply.rply_active_q
    replays = 0
    was_active = False
    for _ in range(20000):
        await env.cycles(1)
        now = bool(int(active.value))
        if now and not was_active:
            replays += 1
        was_active = now
        if now and replays >= 3:
            break
    else:
        from_a.drop_rate = 0.0
        raise BenchError(f"a replayed {replays} times without staying in a replay")
    await observer.disable_loss()
    from_a.drop_rate = 0.0
    # A write aborted at the loss may or may not have been performed
    env._effects_uncertain(stuck, None)

    await env.wait_done(stuck, limit=4 * abort_bound)
    for txn in stuck:
        if txn.b_resp != SLVERR:
            env.errors.append(f"{txn.label}: BRESP {txn.b_resp} after the loss, expected SLVERR")

    await observer.reattach()
    await env.reg_write("a", D.REG_REPLAY_TMO, D.RST_REPLAY_TMO)
    await env.reg_write("a", D.REG_RETRAIN_LIMIT, D.RST_RETRAIN_LIMIT)
    check = env.write("a", LOCAL[1][0] + 0x20000, 7, 1, 7, axi_id=5, label="write after re-attach")
    await env.wait_done([check])
    check = env.read("a", LOCAL[1][0] + 0x20000, 1, 7, axi_id=5, label="read after re-attach")
    await env.wait_done([check])
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Management
# ----------------------------------------------------------------------------
@top_test()
async def stray_notification(dut):
    """An MGT_NTF and an MGT_NTF_ACK that match nothing reach b from a
    manager. The notification is dropped and counted once on CNT_MGT_BAD,
    the acknowledgement is dropped without a count, and a management read
    afterwards is answered as usual."""
    env = Env(dut)
    await env.start()
    await env.bring_up()
    counter = D.counter_reg(D.CNT_MGT_BAD)

    before = await env.reg_read("b", counter, check=False)
    notice = F.Mgt(D.OPC_MGT_NTF, dst=NODE["b"], src=MANAGER_NODE, tid=0x1234, manager=0x51,
                   paddr=D.REG_EVT_STATUS, value=1 << 16)
    env.switch.route(MANAGER_PORT, notice)
    ack = F.Mgt(D.OPC_MGT_NTF_ACK, dst=NODE["b"], src=MANAGER_NODE, tid=0x4321, manager=0x51)
    env.switch.route(MANAGER_PORT, ack)
    await env.cycles(600)
    after = await env.reg_read("b", counter, check=False)
    if after != before + 1:
        env.errors.append(f"CNT_MGT_BAD went from {before} to {after} for one MGT_NTF and one MGT_NTF_ACK")

    await env.mgt("b", D.MGT_OP_READ, D.REG_DEV_ID, path=False)
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Quarantine
# ----------------------------------------------------------------------------
@top_test()
async def quarantine_ring_full(dut):
    """Every write tag times out against a peer that holds its responses, so
    all of them wait in quarantine at once. Each write is answered SLVERR, the
    late responses are dropped and counted as stale, and writes to the other
    peer complete once tags leave quarantine."""
    tick = 100
    quarantine = 3000
    env = Env(dut, peer_latency=30, max_cycles=90000)
    await env.start()
    await env.bring_up(names=("a",), timing={D.REG_TMO_TICK: tick, D.REG_QUARANTINE: quarantine,
                                             D.REG_ABORT_BOUND: 50000})
    observer = Observer(env)
    base = await stale_count(env, "a")
    holder = env.peers[PEER_NODES[0]]
    make_holding(holder)
    holder.holding = True

    stuck = [observer.write(LOCAL[1][0] + 0x100 * k, k + 1, 0, 6, axi_id=k % 8, label=f"stuck {k}")
             for k in range(D.NUM_WTAGS)]
    await env.wait_done(stuck, limit=30000)
    for txn in stuck:
        if txn.b_resp != SLVERR:
            env.errors.append(f"{txn.label}: BRESP {txn.b_resp} after its timeout, expected SLVERR")

    released = release(holder)
    holder.holding = False
    await env.cycles(300)
    stale_seen = await stale_count(env, "a") - base
    if stale_seen != released:
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen} for {released} responses after the timeout")

    after = [env.write("a", LOCAL[2][0] + 0x100 * k, 1000 + k, 0, 6, axi_id=k % 8, label=f"after {k}")
             for k in range(64)]
    await env.wait_done(after, limit=2 * quarantine + 20000)
    await env.quiesce()
    await env.finish()
