# ============================================================================
# csr_tests.py : cocotb tests of dsl_csr
# ============================================================================
"""Every test runs the cycle scoreboard of csr_env, which checks all outputs
in every cycle against CsrModel. The tests add directed expectations that
follow from the scenario alone."""

from __future__ import annotations

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from csr_env import CsrEnv, fw_reg
from csr_model import (
    BY_NAME,
    CNT_BASE,
    CNT_MAX,
    COUNTERS,
    EVENT_INPUTS,
    IRQ_BITS,
    MASK32,
    OP_CWRITE,
    OP_READ,
    OP_RESET,
    OP_WRITE,
    REGS,
    RO,
    ST_BADADDR,
    ST_DENIED,
    ST_FAILED,
    ST_OK,
    stored_value,
    window_mask,
)

WATCHDOG_US = 400


def addr(name: str) -> int:
    return BY_NAME[name].addr


def unmapped_addresses(env: CsrEnv, count: int) -> list[int]:
    found = []
    while len(found) < count:
        candidate = env.rng.randrange(0, 0x1000) if env.rng.random() < 0.8 else \
            env.rng.randrange(0, 0x10000)
        if candidate not in REGS:
            found.append(candidate)
    return found


async def start(dut, salt: int = 1) -> CsrEnv:
    env = CsrEnv(dut, salt=salt)
    await env.reset()
    await env.cycles(2)
    return env


async def fw_wait_idle(env: CsrEnv, limit: int = 200) -> None:
    for _ in range(limit):
        status = await env.apb_read(addr("FW_STATUS"))
        if not status & 1:
            return
    raise AssertionError("firewall access never completed")


# ----------------------------------------------------------------------------
# Reset values and access types
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_values(dut):
    env = await start(dut)
    for reg in sorted(REGS.values(), key=lambda r: r.addr):
        value = await env.apb_read(reg.addr)
        assert value == reg.reset, f"{reg.name} reads {value:#x} after reset"
    for address in unmapped_addresses(env, 100):
        value = await env.apb_read(address, error=True)
        assert value == 0, f"unmapped {address:#06x} reads {value:#x}"
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rw_access(dut):
    env = await start(dut, salt=2)
    regs = sorted(REGS.values(), key=lambda r: r.addr)
    for reg in regs:
        if fw_reg(reg.addr) or reg.name == "IRQ_STATUS":
            continue
        data = env.rng.getrandbits(32)
        await env.apb_write(reg.addr, data)
        value = await env.apb_read(reg.addr)
        if reg.access == RO:
            assert value == env.model.read(reg.addr, 0), f"{reg.name} changed by a write"
        elif reg.stored:
            assert value == stored_value(reg, data), f"{reg.name} reads {value:#x} after {data:#x}"
    # Unmapped and unaligned addresses
    for address in unmapped_addresses(env, 60):
        await env.apb_write(address, env.rng.getrandbits(32), error=True)
    for reg in env.rng.sample(regs, 20):
        await env.apb_write(reg.addr + env.rng.randint(1, 3), 0x5A5A_5A5A, error=True)
        await env.apb_read(reg.addr + env.rng.randint(1, 3), error=True)
    # Every register again, against the model
    for reg in regs:
        await env.apb_read(reg.addr)
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_pstrb(dut):
    env = await start(dut, salt=3)
    targets = [reg for reg in REGS.values() if reg.stored and not fw_reg(reg.addr)]
    for _ in range(300):
        reg = env.rng.choice(targets)
        before = await env.apb_read(reg.addr)
        data = env.rng.getrandbits(32)
        strobe = env.rng.randrange(16)
        await env.apb_write(reg.addr, data, strobe=strobe)
        after = await env.apb_read(reg.addr)
        mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        expected = stored_value(reg, (before & ~mask) | (data & mask))
        assert after == expected, f"{reg.name}: {after:#x} after strobe {strobe:#x}"
    env.finish()


# ----------------------------------------------------------------------------
# Counters and interrupts
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_counters(dut):
    env = await start(dut, salt=4)

    # Directed: a burst of pulses with no clear in flight
    rates = [0.05 + 0.05 * (i % 5) for i in range(len(EVENT_INPUTS))]
    start_pulses = [env.counted_pulses(index) for index in range(len(COUNTERS))]
    env.set_event_rates(rates)
    await env.cycles(600)
    env.set_event_rates(0)
    await env.cycles(4)
    for index, (name, event) in enumerate(COUNTERS):
        value = await env.apb_read(addr(name))
        pulses = env.counted_pulses(index) - start_pulses[index]
        assert pulses > 0, f"no pulse was driven on {event}"
        assert value == pulses, f"{name} counted {value}, {pulses} events driven"

    # Clears under traffic, full and partial strobes, by APB and management
    env.set_event_rates(0.3)
    for _ in range(120):
        index = env.rng.randrange(len(COUNTERS))
        choice = env.rng.random()
        if choice < 0.4:
            await env.apb_write(CNT_BASE + 4 * index, env.rng.getrandbits(32),
                                strobe=env.rng.randrange(16))
        elif choice < 0.6:
            await env.mgt(env.rng.choice([OP_WRITE, OP_RESET, OP_CWRITE]),
                          CNT_BASE + 4 * index, env.rng.getrandbits(32))
        else:
            await env.apb_read(CNT_BASE + 4 * index)
    env.set_event_rates(0)
    await env.cycles(4)
    for name, _ in COUNTERS:
        await env.apb_read(addr(name))
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_counter_saturation(dut):
    env = await start(dut, salt=5)
    for index in range(len(COUNTERS)):
        start_value = CNT_MAX - env.rng.randint(0, 20)
        await RisingEdge(dut.clk)
        dut.u_cnt.g_cnt[index].count_q.value = start_value
        env.model.counters[index] = start_value
    env.set_event_rates(0.5)
    await env.cycles(100)
    env.set_event_rates(0)
    await env.cycles(4)
    for name, _ in COUNTERS:
        value = await env.apb_read(addr(name))
        assert value == CNT_MAX, f"{name} is {value:#x}, not saturated"
    # A clear restarts counting from zero
    env.set_event_rates(0.5)
    for name, _ in COUNTERS:
        await env.apb_write(addr(name), 0)
    await env.cycles(20)
    env.set_event_rates(0)
    await env.cycles(4)
    for name, _ in COUNTERS:
        value = await env.apb_read(addr(name))
        assert 0 < value < 300, f"{name} is {value:#x} after a clear"
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_interrupts(dut):
    env = await start(dut, salt=6)
    all_bits = sum(1 << bit for bit, _ in IRQ_BITS.values())

    # Events with every bit disabled never raise irq
    env.set_event_rates(0.1)
    await env.cycles(200)
    env.set_event_rates(0)
    await env.cycles(4)
    assert int(dut.irq.value) == 0, "irq raised with every enable clear"
    status = await env.apb_read(addr("IRQ_STATUS"))
    assert status == all_bits & ~(1 << IRQ_BITS["FW_DONE"][0]), f"status {status:#x}"

    # Each bit alone
    await env.apb_write(addr("IRQ_STATUS"), MASK32)
    for name, (bit, inputs) in IRQ_BITS.items():
        if not inputs:
            continue
        await env.apb_write(addr("IRQ_ENABLE"), 1 << bit)
        await env.cycles(3)
        assert int(dut.irq.value) == 0, f"irq high before the {name} event"
        await env.pulse(env.rng.choice(inputs))
        await env.cycles(4)
        assert int(dut.irq.value) == 1, f"irq low after the {name} event"
        await env.apb_write(addr("IRQ_STATUS"), 1 << bit)
        await env.cycles(3)
        assert int(dut.irq.value) == 0, f"irq still high after clearing {name}"

    # Random enables, clears and events together
    env.set_event_rates(0.02)
    for _ in range(150):
        choice = env.rng.random()
        if choice < 0.3:
            await env.apb_write(addr("IRQ_ENABLE"), env.rng.getrandbits(32),
                                strobe=env.rng.randrange(16))
        elif choice < 0.6:
            await env.apb_write(addr("IRQ_STATUS"), env.rng.getrandbits(32),
                                strobe=env.rng.randrange(16))
        elif choice < 0.7:
            await env.mgt(env.rng.choice([OP_WRITE, OP_RESET]), addr("IRQ_STATUS"),
                          env.rng.getrandbits(32))
        else:
            await env.apb_read(addr("IRQ_STATUS"))
    env.set_event_rates(0)
    await env.cycles(4)
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_irq_event_classes(dut):
    """Notification timeout, abort and stale response: irq rises for each
    enabled class from each of its inputs, stays low for the class left
    disabled, and falls after the write-one-to-clear."""
    env = await start(dut, salt=16)
    classes = ["NTF_TMO", "ABORT", "STALE"]
    for disabled in classes:
        enabled = [name for name in classes if name != disabled]
        await env.apb_write(addr("IRQ_STATUS"), MASK32)
        await env.apb_write(addr("IRQ_ENABLE"),
                            sum(1 << IRQ_BITS[name][0] for name in enabled))

        # The disabled class sets its status bit only
        bit, inputs = IRQ_BITS[disabled]
        for event in inputs:
            await env.pulse(event)
            await env.cycles(4)
            assert int(dut.irq.value) == 0, f"irq raised by {event} with {disabled} disabled"
            status = await env.apb_read(addr("IRQ_STATUS"))
            assert status == 1 << bit, f"status {status:#x} after {event}"
            await env.apb_write(addr("IRQ_STATUS"), 1 << bit)

        for name in enabled:
            bit, inputs = IRQ_BITS[name]
            for event in inputs:
                await env.cycles(2)
                assert int(dut.irq.value) == 0, f"irq high before {event}"
                await env.pulse(event)
                await env.cycles(4)
                assert int(dut.irq.value) == 1, f"irq low after {event} with {name} enabled"
                status = await env.apb_read(addr("IRQ_STATUS"))
                assert status == 1 << bit, f"status {status:#x} after {event}"
                await env.apb_write(addr("IRQ_STATUS"), 1 << bit)
                await env.cycles(3)
                assert int(dut.irq.value) == 0, f"irq still high after clearing {name}"
    env.finish()


# ----------------------------------------------------------------------------
# Firewall indirect access
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_firewall(dut):
    env = await start(dut, salt=7)
    env.fw_latency = (1, 12)
    await env.apb_write(addr("IRQ_ENABLE"), 1 << IRQ_BITS["FW_DONE"][0])
    written = {}
    for _ in range(40):
        row = env.rng.randrange(1024)
        data = env.rng.getrandbits(64)
        await env.apb_write(addr("FW_ROW"), row)
        await env.apb_write(addr("FW_DATA_LO"), data & MASK32)
        await env.apb_write(addr("FW_DATA_HI"), data >> 32)
        await env.apb_write(addr("FW_CMD"), 0x3)
        await fw_wait_idle(env)
        written[row] = data
        assert env.fw_rows.get(row) == data, f"row {row} holds {env.fw_rows.get(row)}"
        assert int(dut.irq.value) == 1, "irq low after a firewall access"
        await env.apb_write(addr("IRQ_STATUS"), 1 << IRQ_BITS["FW_DONE"][0])
    for row, data in written.items():
        await env.apb_write(addr("FW_ROW"), row)
        await env.apb_write(addr("FW_CMD"), 0x1)
        await fw_wait_idle(env)
        low = await env.apb_read(addr("FW_DATA_LO"))
        high = await env.apb_read(addr("FW_DATA_HI"))
        assert low | high << 32 == data, f"row {row} read {low | high << 32:#x}"
        status = await env.apb_read(addr("FW_STATUS"))
        assert status == 0x2, f"FW_STATUS {status:#x} after a read"

    # Accesses while busy: slow answers, writes refused, reads served
    env.fw_latency = (40, 60)
    await env.apb_write(addr("FW_ROW"), 5)
    await env.apb_write(addr("FW_CMD"), 0x1)
    held = await env.apb_read(addr("FW_DATA_LO"))
    for name in ("FW_ROW", "FW_DATA_LO", "FW_DATA_HI", "FW_CMD"):
        await env.apb_write(addr(name), env.rng.getrandbits(32), error=True)
        await env.apb_read(addr(name))
    request = await env.mgt(OP_WRITE, addr("FW_DATA_HI"), 0x1234)
    assert request.status == ST_FAILED, f"management write while busy: {request.status}"
    request = await env.mgt(OP_READ, addr("FW_DATA_LO"))
    assert request.status == ST_OK and request.rdata == held
    assert await env.apb_read(addr("FW_ROW")) == 5
    await fw_wait_idle(env)

    # Management starts an access too
    request = await env.mgt(OP_WRITE, addr("FW_ROW"), 77)
    assert request.status == ST_OK
    request = await env.mgt(OP_WRITE, addr("FW_CMD"), 0x1)
    assert request.status == ST_OK
    await fw_wait_idle(env)
    env.finish()


# ----------------------------------------------------------------------------
# Management operations
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_mgt_ops(dut):
    env = await start(dut, salt=8)
    owner = addr("PORT_OWNER")
    first, second = 0x1111_0001, 0x2222_0002

    # Claim, a second claim, releases
    request = await env.mgt(OP_CWRITE, owner, first, first)
    assert (request.status, request.rdata) == (ST_OK, first)
    request = await env.mgt(OP_CWRITE, owner, second, second)
    assert (request.status, request.rdata) == (ST_FAILED, first)
    request = await env.mgt(OP_RESET, owner, 0, second)
    assert (request.status, request.rdata) == (ST_DENIED, first)
    request = await env.mgt(OP_WRITE, owner, second, second)
    assert (request.status, request.rdata) == (ST_DENIED, first)
    request = await env.mgt(OP_RESET, owner, 0, first)
    assert (request.status, request.rdata) == (ST_OK, 0)
    request = await env.mgt(OP_RESET, owner, 0, first)
    assert (request.status, request.rdata) == (ST_DENIED, 0)
    request = await env.mgt(OP_CWRITE, owner, second, second)
    assert (request.status, request.rdata) == (ST_OK, second)

    # Notification registrants follow the same rules
    for entry in range(4):
        registrant = addr(f"NTF_REG{entry}")
        request = await env.mgt(OP_CWRITE, registrant, first + entry, first + entry)
        assert (request.status, request.rdata) == (ST_OK, first + entry)
        request = await env.mgt(OP_CWRITE, registrant, second, second)
        assert (request.status, request.rdata) == (ST_FAILED, first + entry)
        request = await env.mgt(OP_RESET, registrant, 0, second)
        assert request.status == ST_DENIED
        route = addr(f"NTF_ROUTE{entry % 4}_{entry}")
        request = await env.mgt(OP_CWRITE, route, 0xA5A5_0000 + entry)
        assert (request.status, request.rdata) == (ST_OK, 0xA5A5_0000 + entry)
        request = await env.mgt(OP_RESET, registrant, 0, first + entry)
        assert (request.status, request.rdata) == (ST_OK, 0)

    # Device identifier and configuration registers
    dev_id = addr("DEV_ID")
    request = await env.mgt(OP_CWRITE, dev_id, 0x0000_0123)
    assert (request.status, request.rdata) == (ST_OK, 0x123)
    assert int(dut.cfg_node_id.value) == 0x123 and int(dut.cfg_id_set.value) == 1
    request = await env.mgt(OP_CWRITE, dev_id, 0x0000_0222)
    assert (request.status, request.rdata) == (ST_FAILED, 0x123)
    request = await env.mgt(OP_RESET, dev_id, 0, 0x999)
    assert (request.status, request.rdata) == (ST_OK, 0xFFFF_FFFF)
    assert int(dut.cfg_id_set.value) == 0
    request = await env.mgt(OP_WRITE, addr("TMO_TICK"), 0xFFFF_FFFF)
    assert (request.status, request.rdata) == (ST_OK, 0xFF_FFFF)
    request = await env.mgt(OP_CWRITE, addr("TMO_TICK"), 5)
    assert request.status == ST_FAILED
    request = await env.mgt(OP_RESET, addr("TMO_TICK"))
    assert (request.status, request.rdata) == (ST_OK, BY_NAME["TMO_TICK"].reset)

    # Read-only, unmapped and undefined operations
    request = await env.mgt(OP_READ, addr("DEV_VENDOR"))
    assert (request.status, request.rdata) == (ST_OK, BY_NAME["DEV_VENDOR"].reset)
    for op in (OP_WRITE, OP_CWRITE, OP_RESET):
        request = await env.mgt(op, addr("DEV_VERSION"), 7)
        assert (request.status, request.rdata) == (ST_BADADDR, BY_NAME["DEV_VERSION"].reset)
    for address in unmapped_addresses(env, 10):
        request = await env.mgt(env.rng.randrange(4), address, 1)
        assert (request.status, request.rdata) == (ST_BADADDR, 0)
    for op in range(4, 8):
        request = await env.mgt(op, addr("LINK_CTRL"), 1)
        assert (request.status, request.rdata) == (ST_FAILED, BY_NAME["LINK_CTRL"].reset)
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_mgt_back_to_back(dut):
    env = await start(dut, salt=9)
    owner = addr("PORT_OWNER")
    for round_index in range(8):
        managers = [0x100 + 16 * round_index + k for k in range(4)]
        requests = [env.mgt_submit(OP_CWRITE, owner, mgr, mgr) for mgr in managers]
        for request in requests:
            await request.done.wait()
        assert (requests[0].status, requests[0].rdata) == (ST_OK, managers[0])
        for request in requests[1:]:
            assert (request.status, request.rdata) == (ST_FAILED, managers[0])
        # Each request was accepted in the response cycle of the one before
        for earlier, later in zip(requests, requests[1:]):
            assert later.accept_cycle == earlier.rsp_cycle, "requests were not back to back"
        release = await env.mgt(OP_RESET, owner, 0, managers[0])
        assert release.status == ST_OK
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_mgt_random(dut):
    env = await start(dut, salt=10)
    env.mgt_gap = 0.3
    env.set_event_rates(0.01)
    targets = list(REGS) + unmapped_addresses(env, 30)
    claims = [addr("PORT_OWNER")] + [addr(f"NTF_REG{n}") for n in range(4)]
    requests = []
    for _ in range(400):
        address = env.rng.choice(claims) if env.rng.random() < 0.3 else env.rng.choice(targets)
        if fw_reg(address):
            continue
        mgr = env.rng.choice([0, 1, 2, 3])
        value = env.rng.choice([0, mgr, env.rng.getrandbits(32)])
        requests.append(env.mgt_submit(env.rng.randrange(8), address, value, mgr))
    for request in requests:
        await request.done.wait()
    assert {request.status for request in requests} == {ST_OK, ST_FAILED, ST_DENIED, ST_BADADDR}
    env.finish()


# ----------------------------------------------------------------------------
# APB write racing a management operation on one register
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_apb_mgt_race(dut):
    env = await start(dut, salt=11)
    orders = set()
    for target, op in ((addr("PORT_OWNER"), OP_CWRITE), (addr("DEV_ID"), OP_WRITE),
                       (addr("NTF_REG2"), OP_CWRITE)):
        reset_value = REGS[target].reset
        for offset in range(-2, 8):
            await env.apb_write(target, reset_value)
            await env.cycles(3)
            manager = 0x4000 + offset + 10
            software = 0x7700 + offset + 10
            await FallingEdge(dut.clk)
            log_start = len(env.apb_log)

            async def apb_side():
                await env.cycles(max(offset, 0))
                await env.apb_write(target, software)

            if offset < 0:
                apb_task = cocotb.start_soon(apb_side())
                await env.cycles(-offset)
                request = await env.mgt(op, target, manager, manager)
            else:
                request_future = env.mgt_submit(op, target, manager, manager)
                apb_task = cocotb.start_soon(apb_side())
                await request_future.done.wait()
                request = request_future
            await apb_task
            await env.cycles(2)
            apb_done = [entry["done_cycle"] for entry in env.apb_log[log_start:]
                        if entry["addr"] == target and entry["write"]][0]
            commit = request.rsp_cycle - 2
            assert apb_done != commit, "APB completed in a commit cycle"
            final = await env.apb_read(target)
            if apb_done < commit:
                orders.add("apb first")
                if op == OP_CWRITE:
                    assert (request.status, request.rdata) == (ST_FAILED, software)
                    assert final == software
                else:
                    assert (request.status, request.rdata) == (ST_OK, manager)
                    assert final == manager
            else:
                orders.add("management first")
                assert (request.status, request.rdata) == (ST_OK, manager)
                assert final == software
    assert orders == {"apb first", "management first"}, f"only {orders} was exercised"
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_apb_mgt_window_race(dut):
    """A management WRITE or RESET and an APB write to one window register,
    with the APB write completing from two cycles before the commit cycle to
    several after it, including the cycles next to it. The management write
    enable and value are registered in the read cycle, so the register must
    end with the value of whichever write took effect last."""
    env = await start(dut, salt=13)
    orders = set()
    adjacent = 0
    targets = ("OBW_LBASE_LO3", "OBW_CTRL5", "IBW_BASE_HI7", "IBW_CTRL2")
    for name in targets:
        reg = BY_NAME[name]
        target = reg.addr
        for op in (OP_WRITE, OP_RESET):
            for offset in range(-2, 8):
                await env.apb_write(target, env.rng.getrandbits(32))
                await env.cycles(3)
                manager = env.rng.getrandbits(32)
                software = env.rng.getrandbits(32)
                landed = stored_value(reg, manager) if op == OP_WRITE else reg.reset
                await FallingEdge(dut.clk)
                log_start = len(env.apb_log)

                async def apb_side():
                    await env.cycles(max(offset, 0))
                    await env.apb_write(target, software)

                if offset < 0:
                    apb_task = cocotb.start_soon(apb_side())
                    await env.cycles(-offset)
                    request = await env.mgt(op, target, manager, 0)
                else:
                    request = env.mgt_submit(op, target, manager, 0)
                    apb_task = cocotb.start_soon(apb_side())
                    await request.done.wait()
                await apb_task
                await env.cycles(2)
                apb_done = [entry["done_cycle"] for entry in env.apb_log[log_start:]
                            if entry["addr"] == target and entry["write"]][0]
                commit = request.rsp_cycle - 2
                assert apb_done != commit, "APB completed in a commit cycle"
                if abs(apb_done - commit) == 1:
                    adjacent += 1
                final = await env.apb_read(target)
                assert (request.status, request.rdata) == (ST_OK, landed)
                if apb_done < commit:
                    orders.add("apb first")
                    assert final == landed, f"{name}: {final:#x}, management wrote {landed:#x}"
                else:
                    orders.add("management first")
                    assert final == stored_value(reg, software), \
                        f"{name}: {final:#x}, APB wrote {stored_value(reg, software):#x}"
    assert orders == {"apb first", "management first"}, f"only {orders} was exercised"
    assert adjacent >= len(targets) * 2, f"only {adjacent} APB writes next to a commit cycle"
    env.finish()


# ----------------------------------------------------------------------------
# Configuration outputs
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_cfg_outputs(dut):
    env = await start(dut, salt=12)
    # Mask of every SIZE value, from an independent formula
    for size in range(64):
        window = env.rng.randrange(32)
        await env.apb_write(addr(f"OBW_CTRL{window}"), size << 8 | 1)
        await env.apb_write(addr(f"IBW_CTRL{window}"), size << 8 | 1)
        await env.settle()
        limited = min(max(size, 12), 47)
        expected = ((1 << 36) - 1) & ~((1 << (limited - 12)) - 1)
        assert expected == window_mask(size)
        for signal in (dut.cfg_obw_mask, dut.cfg_ibw_mask):
            mask = int(signal.value) >> (36 * window) & ((1 << 36) - 1)
            assert mask == expected, f"size {size}: mask {mask:#x}"
        for name in (f"OBW_CTRL{window}", f"IBW_CTRL{window}"):
            ctrl = await env.apb_read(addr(name))
            assert ctrl >> 8 & 0x3F == limited, f"size {size} reads back {ctrl >> 8 & 0x3F}"
    # Random windows and timers through both ports
    names = [reg.name for reg in REGS.values()
             if reg.stored and reg.name.startswith(("OBW", "IBW", "TMO", "ABORT", "QUAR",
                                                    "REPLAY", "RETRAIN", "ACK", "PARAM",
                                                    "DEV_ID", "LINK_CTRL"))]
    for _ in range(400):
        name = env.rng.choice(names)
        if env.rng.random() < 0.7:
            await env.apb_write(addr(name), env.rng.getrandbits(32), strobe=env.rng.randrange(16))
        else:
            await env.mgt(OP_WRITE, addr(name), env.rng.getrandbits(32))
    # A programmed window, field by field
    await env.apb_write(addr("OBW_CTRL3"), 1 | 20 << 8 | 0x2AB << 16)
    await env.apb_write(addr("OBW_LBASE_LO3"), 0x8765_4000)
    await env.apb_write(addr("OBW_LBASE_HI3"), 0xBEEF)
    await env.apb_write(addr("OBW_RBASE_LO3"), 0x1230_0000)
    await env.apb_write(addr("OBW_RBASE_HI3"), 0x00CA)
    await env.settle()
    field = lambda signal, width: int(signal.value) >> (width * 3) & ((1 << width) - 1)  # noqa
    assert int(dut.cfg_obw_en.value) >> 3 & 1 == 1
    assert field(dut.cfg_obw_dst, 10) == 0x2AB
    assert field(dut.cfg_obw_base, 36) == 0xBEEF_87654
    assert field(dut.cfg_obw_rbase, 36) == 0x00CA_12300
    assert field(dut.cfg_obw_mask, 36) == ((1 << 36) - 1) & ~0xFF
    env.finish()


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_first_cycle(dut):
    env = CsrEnv(dut, salt=13)
    for round_index in range(3):
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        await env.cycles(3)
        # Queued now, the host drives its setup phase right after the next
        # edge, which is the edge that releases reset
        read = cocotb.start_soon(env.apb_read(addr("DEV_ID")))
        request = env.mgt_submit(OP_READ, addr("RETRAIN_LIMIT"))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        value = await read
        assert value == 0xFFFF_FFFF
        await request.done.wait()
        assert (request.status, request.rdata) == (ST_OK, 8)
        first = [entry for entry in env.apb_log if entry["setup_since_reset"] == 1]
        assert first and first[-1]["done_since_reset"] == 2, "first-cycle access not zero wait"
        assert request.accept_cycle is not None
        # Write something to see the next reset clear it
        await env.apb_write(addr("LINK_CTRL"), 1)
        await env.apb_write(addr("OBW_CTRL0"), 0x31F01)
        assert int(dut.cfg_link_en.value) == 1
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_first_cycle_reads(dut):
    """After traffic has changed every kind of register, reset is asserted
    and an APB read whose setup phase is the first cycle after reset returns
    the reset value, for a spread of registers including every counter."""
    env = CsrEnv(dut, salt=17)
    await env.reset()
    await env.cycles(2)
    targets = [reg for reg in REGS.values() if not fw_reg(reg.addr)]
    counters = [BY_NAME[name] for name, _ in COUNTERS]
    plan = counters + env.rng.sample(targets, 40)
    for reg in plan:
        # Disturb the register, and run events so counters and status move
        env.set_event_rates(0.3)
        if reg.stored and reg.access != RO:
            await env.apb_write(reg.addr, env.rng.getrandbits(32))
        await env.apb_write(addr("IRQ_ENABLE"), MASK32)
        await env.cycles(10)
        env.set_event_rates(0)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        await env.cycles(2)
        read = cocotb.start_soon(env.apb_read(reg.addr))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        value = await read
        assert value == reg.reset, f"{reg.name} reads {value:#x} in the first cycle"
        entry = env.apb_log[-1]
        assert entry["setup_since_reset"] == 1, "the read did not start in the first cycle"
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    env = await start(dut, salt=14)
    env.fw_latency = (30, 40)
    env.set_event_rates(0.2)
    env.lnk_state_random = True
    requests = []
    for round_index in range(6):
        await env.apb_write(addr("FW_CMD"), 0x1)
        for _ in range(env.rng.randint(2, 12)):
            await env.apb_write(addr("LINK_CTRL"), env.rng.getrandbits(1))
        # Reset lands in the read, commit or post cycle of an operation
        first = env.mgt_submit(OP_CWRITE, addr("PORT_OWNER"), 5 + round_index, 5 + round_index)
        requests.append(first)
        for _ in range(2):
            requests.append(env.mgt_submit(OP_CWRITE, addr("PORT_OWNER"), 9, 9))
        apb_task = cocotb.start_soon(env.apb_write(addr("DEV_ID"), round_index))
        while first.accept_cycle is None:
            await RisingEdge(dut.clk)
        await env.cycles(env.rng.randint(0, 2))
        dut.rst_n.value = 0
        await env.cycles(env.rng.randint(1, 3))
        dut.rst_n.value = 1
        await apb_task
        assert int(dut.csr_exe_fw_req.value) == 0
        for name in ("PORT_OWNER", "LINK_CTRL", "FW_STATUS", "DEV_ID", "CNT_CRC"):
            await env.apb_read(addr(name))
        while env.mgt_queue:
            await env.cycles(1)
        await env.cycles(20)
    env.set_event_rates(0)
    await env.cycles(10)
    assert all(request.abandoned for request in requests[0::3]), "an operation outlived reset"
    assert all(request.done.is_set() for request in requests)
    env.finish()


# ----------------------------------------------------------------------------
# Everything at once
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def test_random_mix(dut):
    env = await start(dut, salt=15)
    env.mgt_gap = 0.5
    env.fw_latency = (1, 20)
    env.lnk_state_random = True
    env.set_event_rates([env.rng.choice([0.0, 0.01, 0.1, 0.5]) for _ in EVENT_INPUTS])
    addresses = list(REGS) + unmapped_addresses(env, 40)

    management_targets = [address for address in addresses if not fw_reg(address)]

    async def management():
        for _ in range(250):
            address = env.rng.choice(management_targets)
            await env.mgt(env.rng.randrange(5), address, env.rng.getrandbits(32),
                          env.rng.randrange(3))

    task = cocotb.start_soon(management())
    for _ in range(900):
        address = env.rng.choice(addresses)
        if env.rng.random() < 0.5:
            await env.apb_read(address)
        else:
            # Only this loop starts firewall accesses, so once idle the
            # firewall stays idle until the write below
            if fw_reg(address):
                await fw_wait_idle(env)
            await env.apb_write(address, env.rng.getrandbits(32), strobe=env.rng.randrange(16))
    await task
    env.set_event_rates(0)
    await env.cycles(10)
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_obw_write_strobes(dut):
    """The outbound window registers take their APB write enable from the
    APB pins and the armed condition of dsl_csr. Writes back to back with
    reads of the same word, with management writes to the same window
    committing in between, read back the value the model expects, and the
    configuration outputs follow every write."""
    env = await start(dut, salt=23)
    rng = env.rng
    names = ["OBW_CTRL", "OBW_LBASE_LO", "OBW_LBASE_HI", "OBW_RBASE_LO", "OBW_RBASE_HI"]
    for _ in range(60):
        window = rng.choice([0, 1, 17, 31])
        target = addr(f"{rng.choice(names)}{window}")
        await env.apb_write(target, rng.getrandbits(32), strobe=rng.randrange(1, 16))
        await env.apb_read(target)
        if rng.random() < 0.5:
            other = addr(f"{rng.choice(names)}{window}")
            value = rng.getrandbits(32)
            request_future = env.mgt_submit(OP_WRITE, other, value, value)
            await env.apb_write(target, rng.getrandbits(32))
            await request_future.done.wait()
            await env.apb_read(other)
            await env.apb_read(target)
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_ibw_write_strobes(dut):
    """The inbound window registers take their write enable from the APB pins
    and the armed condition of dsl_csr, as the outbound ones do. Writes back
    to back with reads of the same word, with management writes to the same
    window committing in between, read back the value the model expects, and
    the configuration outputs follow every write."""
    env = await start(dut, salt=29)
    rng = env.rng
    names = ["IBW_CTRL", "IBW_BASE_LO", "IBW_BASE_HI"]
    for _ in range(60):
        window = rng.choice([0, 1, 14, 31])
        target = addr(f"{rng.choice(names)}{window}")
        await env.apb_write(target, rng.getrandbits(32), strobe=rng.randrange(1, 16))
        await env.apb_read(target)
        if rng.random() < 0.5:
            other = addr(f"{rng.choice(names)}{window}")
            value = rng.getrandbits(32)
            request_future = env.mgt_submit(OP_WRITE, other, value, value)
            await env.apb_write(target, rng.getrandbits(32))
            await request_future.done.wait()
            await env.apb_read(other)
            await env.apb_read(target)
    env.finish()
