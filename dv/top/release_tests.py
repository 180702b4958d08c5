# ============================================================================
# release_tests.py : management stall, register map and fault probes
# ============================================================================
from __future__ import annotations

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from top_env import CLOCK_NS, INBOUND_BASE, LOCAL, NODE, PEER_NODES, PORT, BenchError, Env, seeded_random
from top_axi import Txn
from model import defs as D
from model import flit as F
from model.linkend import LinkConfig
from model.refmodel import DECERR, OKAY, SLVERR, Burst, NotificationModel, abort_completion_bound
from model.switch import Manager
from mgmt_tests import FAST_TIMING, IrqProbe
from recovery_tests import IRQ_DELAY, NTF_LATENCY
from regmap_doc import doc_registers, doc_text

TIMEOUT_US = 3000
NTF_UNIT = 1024


def release_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def report(dut, text):
    dut._log.info("measured: %s", text)


# ----------------------------------------------------------------------------
# Notification behind a stalled response
# ----------------------------------------------------------------------------
STALL_PORT = 8
STALL_MANAGER = 0x201
STALL_INTERVAL = 1
STALL_TIMEOUT = 4
STALL_READS = (D.REG_DEV_ID, D.REG_PORT_OWNER, D.REG_TMO_TICK)
HELD_READS = (D.REG_DEV_VENDOR, D.REG_DEV_VERSION, D.ntf_reg(D.REG_NTF_TIMING, 0), D.REG_QUARANTINE)
LATE_READS = (D.REG_ABORT_BOUND, D.REG_LINK_CTRL)


class RecordingManager(Manager):
    """A manager that keeps the arrival order of everything it receives."""

    def __init__(self, node_id, manager_id, ack_after=None):
        super().__init__(node_id, manager_id, ack_after)
        self.arrivals = []  # (cycle, opcode, tid)

    def receive(self, msg, cycle):
        self.arrivals.append((cycle, msg.opcode, msg.tid))
        super().receive(msg, cycle)

    def since(self, cycle):
        return [entry for entry in self.arrivals if entry[0] >= cycle]


def stall_request(env, manager, paddr):
    """Queue one path-addressed READ of a and return (tid, expected)."""
    expected = env.system.management("a", D.MGT_OP_READ, paddr, 0, manager.manager_id)
    tid = manager.request(D.MGT_OP_READ, paddr, 0, [PORT["a"]])
    return tid, expected


async def stall_wait(env, manager, tid, expected, limit=20000):
    for _ in range(limit):
        if tid in manager.mgt_responses:
            cycle, rsp = manager.mgt_responses.pop(tid)
            env.mgt_seen.append((cycle, rsp))
            env._check_mgt("a", rsp, tid, expected, True)
            return cycle
        await env.cycles(1)
    raise BenchError(f"no management response for tid {tid}")


@release_test()
async def ntf_behind_stall(dut):
    """The switch withholds a's MGT credits. After the attach notification
    and three responses have used all four, a fourth response stalls, three
    more requests follow it, and the first resend of the notification falls
    due behind them. Two requests arrive after that. Nothing may leave
    without a credit, and one credit releases only the oldest response.
    With all credits back, the resend must leave ahead of the second of the
    late responses, because a notification waits behind at most one
    response loaded after it became due. Responses, notification copies,
    the entry timeout and the counters are checked against the models."""
    env = Env(dut, max_cycles=60000)
    probe = IrqProbe(env)
    manager = env.switch.add_peer(STALL_PORT, RecordingManager(0x3E0 + STALL_PORT, STALL_MANAGER))
    await env.start()

    # Entry 0 registered over APB before the first attach, resent every unit
    model = NotificationModel()
    model.policy(STALL_MANAGER, None)
    await env.reg_write("a", D.ntf_reg(D.REG_NTF_REG, 0), STALL_MANAGER)
    model.write_manager(env.cycle, 0, STALL_MANAGER)
    await env.reg_write("a", D.ntf_reg(D.REG_NTF_ROUTE0, 0), 1 | STALL_PORT << 8)
    await env.reg_write("a", D.ntf_reg(D.REG_NTF_TIMING, 0), STALL_INTERVAL | STALL_TIMEOUT << 16)
    model.write_timing(env.cycle, 0, STALL_INTERVAL, STALL_TIMEOUT)
    counters = (D.CNT_NTF_SENT, D.CNT_NTF_RESENT, D.CNT_NTF_TMO)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_ATTACH)

    # The switch frees no MGT slot of a's port from here on
    env.switch.hold_vc = {D.VC_MGT}
    since = env.cycle
    await env.bring_up(names=("a",), timing=FAST_TIMING)
    rise = probe.first_high("a", since)
    if rise is None:
        raise BenchError("irq did not mark the attach")
    attach = rise - IRQ_DELAY
    model.attach(attach)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 0)

    # Three responses use the credits the attach notification left
    for paddr in STALL_READS:
        tid, expected = stall_request(env, manager, paddr)
        await stall_wait(env, manager, tid, expected)
    await env.cycles(4)
    first_exam = attach + 1 + NTF_UNIT
    if env.cycle + 64 >= first_exam:
        raise BenchError(f"the credits were used up only in cycle {env.cycle}, the first resend falls due "
                         f"in {first_exam}")
    if len(env.switch.held_frees) != D.MGT_SLOTS:
        raise BenchError(f"{len(env.switch.held_frees)} MGT slots held at the switch, expected {D.MGT_SLOTS}, "
                         f"the manager received {manager.arrivals}, attach in {attach}")

    # A fourth response stalls, three more requests wait behind it, and the
    # resend falls due meanwhile
    stalled_since = env.cycle
    waiting = [stall_request(env, manager, paddr) for paddr in HELD_READS]
    await env.cycles(first_exam + 256 - env.cycle)
    early = manager.since(stalled_since)
    if early:
        env.errors.append(f"a sent {early} without an MGT credit")

    # Requests that reach a only after the resend fell due, so at most one
    # of their responses may be loaded ahead of it
    late = [stall_request(env, manager, paddr) for paddr in LATE_READS]
    await env.cycles(200)

    # One credit: only the oldest response leaves
    one_credit = env.cycle
    port, vc = env.switch.held_frees.pop(0)
    env.switch.ports[port].free(vc)
    await env.cycles(400)
    seen = manager.since(one_credit)
    want = [(D.OPC_MGT_RSP, waiting[0][0])]
    if [(opcode, tid) for _, opcode, tid in seen] != want:
        env.errors.append(f"after one credit a sent {seen}, expected only the response to tid {waiting[0][0]}")

    # All credits back: the resend leaves ahead of the second late response
    all_credits = env.cycle
    env.switch.hold_vc = set()
    await stall_wait(env, manager, *waiting[0])
    for tid, expected in waiting[1:] + late:
        await stall_wait(env, manager, tid, expected)
    order = [(opcode, tid) for _, opcode, tid in manager.since(all_credits)]
    resend = next((k for k, (opcode, _) in enumerate(order) if opcode == D.OPC_MGT_NTF), None)
    last_late = order.index((D.OPC_MGT_RSP, late[-1][0])) if (D.OPC_MGT_RSP, late[-1][0]) in order else None
    if resend is None or last_late is None or resend > last_late:
        env.errors.append(f"after the credits returned a sent {order}, expected the resend ahead of the "
                          f"response to tid {late[-1][0]}, whose request arrived after the resend fell due")

    # Rest of the round, to the entry timeout
    await env.cycles(attach + 2 + NTF_UNIT * STALL_TIMEOUT + 200 - env.cycle)
    notices = model.run(env.cycle)
    copies = [(cycle, tid) for cycle, opcode, tid in manager.arrivals if opcode == D.OPC_MGT_NTF]
    got = {cycle: msg for cycle, msg in manager.notifications}
    if len(notices) != 1:
        raise BenchError(f"the model expects {len(notices)} notifications, the test is built for one")
    notice = notices[0]
    if len(copies) != len(notice.units):
        env.errors.append(f"{len(copies)} copies in cycles {[c for c, _ in copies]}, expected "
                          f"{len(notice.units)} (units {notice.units})")
    for (cycle, tid), unit in zip(copies, notice.units):
        msg = got[cycle]
        if msg.value != notice.value or tid != notice.tid or msg.manager != STALL_MANAGER:
            env.errors.append(f"copy of unit {unit}: value {msg.value:#x}, tid {tid:#x}, manager "
                              f"{msg.manager:#x}, expected {notice.value:#x}, {notice.tid:#x}, {STALL_MANAGER:#x}")
        if msg.path != 1 or msg.src != NODE["a"] or msg.paddr != D.REG_EVT_STATUS:
            env.errors.append(f"copy of unit {unit}: path {msg.path}, src {msg.src:#x}, paddr {msg.paddr:#x}")
        earliest = notice.copy_cycle(unit)
        if cycle < earliest:
            env.errors.append(f"copy of unit {unit} in cycle {cycle}, before it was due in {earliest}")
        if unit >= 2 and cycle > earliest + NTF_LATENCY:
            env.errors.append(f"copy of unit {unit} in cycle {cycle}, due in {earliest}")
    sent, resent = len(notices), sum(len(n.units) - 1 for n in notices)
    for index, expected in zip(counters, (sent, resent, len(model.timeouts))):
        value = await env.reg_read("a", D.counter_reg(index), check=False)
        if value != expected:
            env.errors.append(f"counter {index} is {value}, expected {expected}")
    report(dut, f"attach {attach}, stall from {stalled_since}, one credit in {one_credit}, all in {all_credits}, "
                f"copies {[c for c, _ in copies]}")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Register map over APB
# ----------------------------------------------------------------------------
APB_WAIT_LIMIT = 8
UNMAPPED_PROBES = (0x0002, 0x0009, 0x001C, 0x00FC, 0x0118, 0x01FC, 0x0220, 0x0308, 0x037C, 0x0394,
                   0x0454, 0x07FC, 0x0814, 0x0BFC, 0x0C0C, 0x0DFC, 0x0E00, 0x1000, 0x8000, 0xFFFC)
PATTERNS = (0xA5A5_A5A5, 0x5A5A_5A5A)
LIVE_STATES = (D.LST_DISABLED, D.LST_WAIT_PCS)


async def apb_access(env, name, addr, write=False, value=0):
    """One APB access driven pin by pin. Returns (prdata, pslverr, cycle),
    where the access takes effect at the rising edge that ends cycle."""
    dut = env.dut
    pins = {pin: getattr(dut, f"{name}_apb_{pin}") for pin in
            ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "pready", "prdata", "pslverr")}
    await FallingEdge(dut.clk)
    pins["pwrite"].value = int(write)
    pins["paddr"].value = addr
    pins["pwdata"].value = value if write else 0
    pins["pstrb"].value = 0xF if write else 0
    pins["pprot"].value = 0
    pins["penable"].value = 0
    pins["psel"].value = 1
    await FallingEdge(dut.clk)
    pins["penable"].value = 1
    for _ in range(APB_WAIT_LIMIT):
        await ReadOnly()
        if int(pins["pready"].value):
            break
        await FallingEdge(dut.clk)
    else:
        raise BenchError(f"{name}: APB access of {addr:#06x} never completed")
    data, error, cycle = int(pins["prdata"].value), int(pins["pslverr"].value), env.cycle
    await RisingEdge(dut.clk)
    pins["psel"].value = 0
    pins["penable"].value = 0
    return data, error, cycle


async def start_at_reset(env, reset_cycles=20):
    """Env.start without its link setup, so every register keeps the value
    it leaves reset with."""
    env.clock_task = cocotb.start_soon(Clock(env.dut.clk, CLOCK_NS, unit="ns").start())
    for side in env.sides.values():
        side.rst.value = 0
        side.in_reset = True
        side.axi.in_reset = side.mem.in_reset = True
    env.loop_task = cocotb.start_soon(env._loop())
    await env.cycles(reset_cycles)
    for side in env.sides.values():
        env._release(side)
    await env.cycles(4)


def documented_registers():
    """(address, name, access, reset) of every register of the register table."""
    text = doc_text()
    ranges = {"": 1, "n": D.NTF_ENTRIES, "w": D.NUM_OB_WIN, "i": D.CNT_NUM}
    for row in doc_registers(text):
        for k in range(ranges[row.index]):
            suffix = f"({k})" if row.index else ""
            name = f"CNT{k}" if row.name == "CNT_*" else row.name
            yield row.base + k * row.stride, f"{name}{suffix}", row.access, row.reset


async def mgt_reset_values(env, registers, limit=40000):
    """The link comes up by itself, because LINK_CTRL.EN resets to 1, and a
    manager reads every register by path. Only the link state, the attach
    count and its counter and interrupt bit may differ from reset."""
    await env.wait_link_state("a", D.LST_UP)
    for _ in range(limit):
        if env.ends["a"].data_allowed():
            break
        await env.cycles(1)
    else:
        raise BenchError("the switch port never saw a UP")
    live = {
        D.REG_EVT_STATUS: (D.LST_UP << D.EVT_STATE_LSB) | 1,
        D.REG_LINK_STATUS: D.LST_UP,
        D.counter_reg(D.CNT_ATTACH): 1,
        D.REG_IRQ_STATUS: 1 << D.IRQ_ATTACH,
    }
    sent = {}
    for addr, name, _, reset in registers:
        tid, _ = env.mgt_send("a", D.MGT_OP_READ, addr)
        sent[tid] = (addr, name, live.get(addr, reset))
    for addr in UNMAPPED_PROBES:
        tid, _ = env.mgt_send("a", D.MGT_OP_READ, addr)
        sent[tid] = (addr, f"unmapped {addr:#06x}", None)
    for _ in range(limit):
        if all(tid in env.manager.mgt_responses for tid in sent):
            break
        await env.cycles(1)
    else:
        missing = [sent[tid][1] for tid in sent if tid not in env.manager.mgt_responses]
        raise BenchError(f"{len(missing)} management reads got no response, first {missing[:4]}")
    for tid, (addr, name, expected) in sent.items():
        _, rsp = env.manager.mgt_responses.pop(tid)
        want = (D.MGT_ST_OK, expected) if expected is not None else (D.MGT_ST_BADADDR, 0)
        if (rsp.status, rsp.value) != want:
            env.errors.append(f"management READ of {name}: status {rsp.status}, value {rsp.value:#x}, "
                              f"expected status {want[0]}, value {want[1]:#x}")


@release_test()
async def regmap_apb_reset_access(dut):
    """Every register of the register table is read over APB right after
    reset and must hold the table's reset value. The link state fields may
    have left DISABLED, because LINK_CTRL.EN resets to 1. Once the link is
    UP, a manager reads every register by path in the parameter space and
    gets the same values. Unmapped and
    misaligned addresses answer PSLVERR with zero. Every register is then
    written with two patterns (LINK_CTRL.EN kept clear), and the PSLVERR
    of each write follows its access type in the table, and the value read
    back follows the reference model."""
    env = Env(dut)
    await start_at_reset(env)
    registers = list(documented_registers())
    csr = env.system.nodes["a"].csr

    # Reset values
    for addr, name, _, reset in registers:
        value, error, _ = await apb_access(env, "a", addr)
        if error:
            env.errors.append(f"{name} at {addr:#06x}: PSLVERR on a read after reset")
        if name in ("LINK_STATUS", "EVT_STATUS"):
            lsb = D.LINK_STATUS_STATE_LSB if name == "LINK_STATUS" else D.EVT_STATE_LSB
            state = (value >> lsb) & 7
            if state in LIVE_STATES:
                value &= ~(7 << lsb)
        if value != reset:
            env.errors.append(f"{name} at {addr:#06x}: {value:#010x} after reset, the register table gives "
                              f"{reset:#010x}")
    await mgt_reset_values(env, registers)
    for addr in UNMAPPED_PROBES:
        value, error, _ = await apb_access(env, "a", addr)
        if not error or value:
            env.errors.append(f"unmapped {addr:#06x}: read {value:#x} with PSLVERR {error}")
        value, error, _ = await apb_access(env, "a", addr, write=True, value=0xFFFF_FFFF)
        if not error:
            env.errors.append(f"unmapped {addr:#06x}: write without PSLVERR")

    # Access types, with the link held down so no event sets a status bit
    await env.link_enable("a", False)
    await env.wait_link_state("a", D.LST_DISABLED)
    await env.cycles(64)
    for addr, name, access, _ in registers:
        for pattern in PATTERNS:
            if addr == D.REG_LINK_CTRL:
                pattern &= ~(1 << D.LINK_CTRL_EN)
            if access == "CMD":
                pattern &= ~(1 << D.FW_CMD_START)
                csr.apb_write(addr, pattern)
                _, error, _ = await apb_access(env, "a", addr, write=True, value=pattern)
                value, _, _ = await apb_access(env, "a", addr)
                if error or value & ~(1 << D.FW_CMD_WRITE):
                    env.errors.append(f"{name} ({access}) write of {pattern:#x}: PSLVERR {error}, read {value:#x}, "
                                      "only WRITE may read back")
                continue
            model_error = csr.apb_write(addr, pattern)
            _, error, _ = await apb_access(env, "a", addr, write=True, value=pattern)
            documented = access == "RO"
            if bool(error) != documented:
                env.errors.append(f"{name} ({access}) write of {pattern:#x}: PSLVERR {error}, expected {int(documented)}")
            if model_error != documented:
                env.errors.append(f"{name} ({access}): the reference model gives PSLVERR {int(model_error)}")
            value, error, _ = await apb_access(env, "a", addr)
            _, expected = csr.apb_read(addr)
            if access == "W1C":
                # Bits written 1 read back clear, others keep their events
                value &= pattern
                expected = 0
            elif expected is None:
                expected = 0 if access == "RC" else None
            if error or (expected is not None and access != "RO" and value != expected):
                env.errors.append(f"{name} ({access}) after writing {pattern:#x}: read {value:#x} with PSLVERR "
                                  f"{error}, expected {expected if expected is None else hex(expected)}")
    report(dut, f"{len(registers)} registers and {len(UNMAPPED_PROBES)} unmapped addresses probed over APB")
    await env.finish(memories=False)


# ----------------------------------------------------------------------------
# Traffic under link faults
# ----------------------------------------------------------------------------
FAULT_TIMING = {
    D.REG_TMO_TICK: 20000,
    D.REG_ABORT_BOUND: 3000,
    D.REG_QUARANTINE: 400,
    D.REG_RETRAIN_TMO: 3000,
}
FAULT_LINK = LinkConfig(param_interval=256, retrain_tmo=3000)
FAULT_MODES = (
    ("corrupt", {"corrupt_rate": 0.05}),
    ("drop", {"drop_rate": 0.05}),
    ("delay", {"delay_max": 40}),
    ("uncorrectable", {"uncorr_rate": 0.05}),
)
MIXED_FAULTS = {"corrupt_rate": 0.02, "drop_rate": 0.02, "uncorr_rate": 0.02, "delay_max": 12}
MIN_FAULTS = 8
SHORT_CUT = 300
# The bench's cycle of the irq rise and the loss may differ by a few cycles
# either way, so the bound is checked with this allowance
LOSS_SLACK = 4


class Traffic:
    """Seeded reads, writes and atomics from one or both instances to the
    other instance and the Python peers. Writes and atomics go to fresh
    slots, and reads go to bytes written before, so no two outstanding
    requests touch the same bytes."""

    def __init__(self, env, seed, windows=(0, 0, 1, 2)):
        self.env = env
        self.rng = seeded_random(seed)
        self.windows = windows
        self.slot = 0
        self.written = []
        self.atomic_id = 0x80

    def one(self, name):
        env, rng = self.env, self.rng
        window = rng.choice(self.windows)
        kind = rng.random()
        axi_id = rng.randrange(6)
        done = [w for w in self.written if w[0] == name and w[4].done]
        if kind < 0.45 or (kind < 0.85 and not done):
            self.slot += 1
            size = rng.randrange(8)
            length = rng.randrange(4) if size > 4 else rng.randrange(3)
            offset = rng.randrange(0x200) & ~((1 << size) - 1)
            addr = LOCAL[window][0] + 0x40000 + 0x1000 * self.slot + (0x800 if name == "b" else 0) + offset
            txn = env.write(name, addr, self.slot, length, size, axi_id=axi_id,
                            strobe_chance=rng.choice((1.0, 0.6)))
            self.written.append((name, addr, length, size, txn))
            return txn
        if kind < 0.85:
            _, addr, length, size, _ = rng.choice(done)
            return env.read(name, addr, length, size, axi_id=axi_id)
        self.slot += 1
        atop = rng.choice((0x10, 0x23, 0x30))
        size = rng.randrange(4)
        addr = LOCAL[window][0] + 0x40000 + 0x1000 * self.slot + (0x800 if name == "b" else 0)
        self.atomic_id = 0x80 + (self.atomic_id + 1) % 0x40
        operand = bytes(rng.randrange(256) for _ in range(1 << size))
        return env.atomic(name, addr, size, atop, operand, axi_id=self.atomic_id)

    def burst(self, count, names="ab"):
        return [self.one(self.rng.choice(names)) for _ in range(count)]

    async def run(self, count, names="ab", batch=12, limit=60000):
        txns = []
        while count > 0:
            txns += self.burst(min(batch, count), names)
            count -= batch
            await self.env.wait_done(txns, limit=limit)
        return txns


def set_faults(env, knobs, names=("a", "b")):
    for name in names:
        for channel in env.channels(name):
            channel.clear_knobs()
            for key, value in knobs.items():
                setattr(channel, key, value)


def fault_count(env):
    return sum(channel.faults for name in ("a", "b") for channel in env.channels(name))


async def detach_counts(env, names=("a", "b")):
    return {name: ((await env.reg_read(name, D.REG_EVT_STATUS, check=False)) >> 8) & 0xFF for name in names}


def owed(txns):
    """R beats and write responses still owed by the port for txns."""
    beats = writes = 0
    for txn in txns:
        if txn.burst.write:
            writes += int(not txn.b_seen)
            beats += int(txn.needs_r and txn.r_beats == 0)
        else:
            beats += txn.burst.len + 1 - txn.r_beats
    return beats, writes


def check_abort_bound(env, name, txns, loss, abort_bound):
    """Every request accepted before the loss completes within the abort
    completion bound of the epoch the loss starts."""
    beats, writes = owed(txns)
    bound_r = abort_completion_bound(loss, abort_bound, "R", beats) + LOSS_SLACK
    bound_b = abort_completion_bound(loss, abort_bound, "B", writes) + LOSS_SLACK
    late = []
    early = [txn.label for txn in txns if txn.done_cycle is not None and txn.done_cycle < loss - LOSS_SLACK
             and SLVERR in txn.r_resp + [txn.b_resp]]
    if early:
        env.errors.append(f"{name}: {len(early)} requests answered SLVERR before the loss in {loss}: {early[:4]}")
    for txn in txns:
        if txn.accepted is None or txn.accepted > loss:
            continue
        bound = bound_b if txn.burst.write and not txn.needs_r else max(bound_r, bound_b if txn.burst.write else 0)
        if txn.done_cycle is None or txn.done_cycle > bound:
            late.append(f"{txn.label} done in {txn.done_cycle}, bound {bound}")
    if late:
        env.errors.append(f"{name}: {len(late)} requests past the abort completion bound after the loss in "
                          f"{loss}: {late[:4]}")
    return max(bound_r, bound_b)


async def cut_to_loss(env, probe, name, extra=1500):
    """Holds the lock of name's wire low until well past RETRAIN_TMO and the
    abort bound. Returns the loss cycle seen through irq DETACH."""
    await env.reg_write(name, D.REG_IRQ_STATUS, (1 << D.IRQ_W) - 1)
    await env.reg_write(name, D.REG_IRQ_ENABLE, 1 << D.IRQ_DETACH)
    outstanding = env.sides[name].axi.outstanding()
    for txn in outstanding:
        txn.uncertain = True
    env._effects_uncertain(outstanding, None)
    start = env.cycle
    length = FAULT_TIMING[D.REG_RETRAIN_TMO] + FAULT_TIMING[D.REG_ABORT_BOUND] + extra
    env.wires[name].pcs.cut(start, length)
    env.system.nodes[name].link_up = False
    await env.cycles(length)
    rise = probe.first_high(name, start)
    await env.reg_write(name, D.REG_IRQ_ENABLE, 0)
    if rise is None:
        raise BenchError(f"{name}: irq did not mark the loss")
    return outstanding, rise - IRQ_DELAY


@release_test()
async def fault_modes_seeded(dut):
    """Seeded traffic between both instances and the peers under each fault
    mode of the switch model in turn (corrupted, dropped, delayed and
    uncorrectable flits), then across a short cut that the link rides out
    in RETRAIN, across a cut that ends in a loss and a re-attach, and under
    all faults at once. Every request is checked against the reference
    model, no fault mode before the long cut may cost the link a detach,
    and every request outstanding at the loss completes within the abort
    completion bound."""
    env = Env(dut, wire_latency=16, peer_latency=30, link_config=FAULT_LINK, max_cycles=150000)
    probe = IrqProbe(env)
    await env.start()
    await env.bring_up(timing=FAULT_TIMING)
    traffic = Traffic(env, seed=2101)
    base = await detach_counts(env)
    summary = []

    # One fault mode at a time
    for mode, knobs in FAULT_MODES:
        before = fault_count(env)
        set_faults(env, knobs)
        await traffic.run(24)
        set_faults(env, {})
        injected = fault_count(env) - before
        if mode != "delay" and injected < MIN_FAULTS:
            env.errors.append(f"{mode}: the switch model injected {injected} faults, the phase needs {MIN_FAULTS}")
        summary.append(f"{mode} {injected}")
    if await detach_counts(env) != base:
        env.errors.append(f"detach counts went from {base} to {await detach_counts(env)} under single faults")

    # Short cut of a's wire under traffic, ridden out in RETRAIN
    resumes = len(env.sides["a"].monitor.resumes)
    txns = traffic.burst(16)
    await env.cycles(40)
    env.wires["a"].pcs.cut(env.cycle, SHORT_CUT)
    await env.wait_done(txns, limit=60000)
    if await detach_counts(env) != base:
        env.errors.append(f"a cut of {SHORT_CUT} cycles ended in a loss")
    if len(env.sides["a"].monitor.resumes) == resumes:
        env.errors.append("a sent no RESUME flit after the short cut")

    # Long cut of a's wire: loss, abort of every outstanding tag, re-attach
    txns = traffic.burst(16, names="a")
    await env.cycles(60)
    outstanding, loss = await cut_to_loss(env, probe, "a")
    await env.wait_done(txns, limit=20000)
    bound = check_abort_bound(env, "a", outstanding, loss, FAULT_TIMING[D.REG_ABORT_BOUND])
    summary.append(f"loss in {loss}, {len(outstanding)} outstanding, bound {bound}")
    await env.wait_link_state("a", D.LST_UP)
    await env.wait_data_allowed()
    await traffic.run(12)

    # Everything at once
    before = fault_count(env)
    set_faults(env, MIXED_FAULTS)
    await traffic.run(36)
    set_faults(env, {})
    injected = fault_count(env) - before
    if injected < MIN_FAULTS:
        env.errors.append(f"mixed faults: the switch model injected {injected} faults, the phase needs {MIN_FAULTS}")
    summary.append(f"mixed {injected}")
    report(dut, f"faults per phase: {', '.join(summary)}")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Notifications under link faults
# ----------------------------------------------------------------------------
FAULT_NTF_PORTS = (8, 9)
FAULT_NTF_MANAGERS = (0x301, 0x302)
FAULT_NTF_ACKS = (None, 1)  # never, and after the first resend
FAULT_NTF_TIMEOUT = 3


def watch_ntf_acks(env, name, model):
    """Tells the model in which cycle the last flit of each MGT_NTF_ACK is
    accepted on the pcs_rx of an instance, by the receive rule of the link
    layer (CRC-good, not uncorrectable, the expected seq)."""
    side, end = env.sides[name], env.ends[name]
    state = {"epoch": None, "expected": 0, "unpacker": F.Unpacker()}

    def hook(cycle):
        if end.epoch != state["epoch"]:
            state.update(epoch=end.epoch, expected=0, unpacker=F.Unpacker())
        if side.rx_next is None or not side.locked:
            return
        flit, uncorr = side.rx_next
        if uncorr or not F.crc_ok(flit):
            return
        header, quanta = F.split_flit(flit)
        if header.kind != D.KIND_DATA or header.seq != state["expected"]:
            return
        state["expected"] = D.seq_add(header.seq, 1)
        for msg in state["unpacker"].feed(quanta):
            if isinstance(msg, F.Mgt) and msg.opcode == D.OPC_MGT_NTF_ACK:
                model.ack_arrived(cycle + 1, msg.manager, msg.tid)

    env.hooks.append(hook)


@release_test()
async def ntf_timeout_under_faults(dut):
    """Two managers register for a's events by path, one never
    acknowledging and one after the first resend, with resends every unit.
    A link flap starts a round while every channel of a corrupts, drops and
    delays flits and data traffic runs. The link layer must deliver exactly
    the copies the notification model gives, the silent manager's entry
    must time out exactly TIMEOUT units after the attach, and the
    notification counters must match."""
    env = Env(dut, wire_latency=12, link_config=FAULT_LINK, max_cycles=60000)
    probe = IrqProbe(env)
    managers = [env.switch.add_peer(port, Manager(0x3E0 + port, manager_id, ack_after=policy))
                for port, manager_id, policy in zip(FAULT_NTF_PORTS, FAULT_NTF_MANAGERS, FAULT_NTF_ACKS)]
    await env.start()
    model = NotificationModel()
    # Under faults an ack can reach a after the next examination of its
    # entry, so the model takes the ack arrivals from the wire
    watch_ntf_acks(env, "a", model)
    for entry, manager in enumerate(managers):
        model.policy(manager.manager_id, manager.ack_after)
        await env.reg_write("a", D.ntf_reg(D.REG_NTF_REG, entry), manager.manager_id)
        model.write_manager(env.cycle, entry, manager.manager_id)
        await env.reg_write("a", D.ntf_reg(D.REG_NTF_ROUTE0, entry), 1 | manager.port << 8)
        await env.reg_write("a", D.ntf_reg(D.REG_NTF_TIMING, entry), 1 | FAULT_NTF_TIMEOUT << 16)
        model.write_timing(env.cycle, entry, 1, FAULT_NTF_TIMEOUT)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_ATTACH)
    since = env.cycle
    await env.bring_up(timing=FAULT_TIMING)
    rise = probe.first_high("a", since)
    if rise is None:
        raise BenchError("irq did not mark the first attach")
    model.attach(rise - IRQ_DELAY)

    # Flap of a under faults
    set_faults(env, MIXED_FAULTS, names=("a",))
    await env.reg_write("a", D.REG_IRQ_STATUS, (1 << D.IRQ_W) - 1)
    await env.cycles(8)
    flap = env.cycle
    if probe.last["a"]:
        raise BenchError("irq still high after IRQ_STATUS was cleared")
    await env.link_enable("a", False)
    model.detach(env.cycle)
    env.system.nodes["a"].link_up = False
    await env.wait_link_state("a", D.LST_DISABLED)
    await env.link_enable("a", True)
    await env.wait_link_state("a", D.LST_UP)
    attach_rise = probe.first_high("a", flap)
    if attach_rise is None:
        raise BenchError("irq did not mark the attach after the flap")
    attach = attach_rise - IRQ_DELAY
    model.attach(attach)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_NTF_TMO)
    await env.reg_write("a", D.REG_IRQ_STATUS, 1 << D.IRQ_ATTACH)
    tmo_since = env.cycle + 2
    await env.wait_data_allowed()
    traffic = Traffic(env, seed=2202)
    end = attach + NTF_UNIT * (FAULT_NTF_TIMEOUT + 1) + 200
    while env.cycle < end:
        await traffic.run(12)
    set_faults(env, {}, names=("a",))
    if await detach_counts(env, ("a",)) != {"a": 1}:
        env.errors.append("the faults cost a a detach besides the flap")

    # Copies against the model
    notices = model.run(env.cycle)
    for manager in managers:
        who = f"manager {manager.manager_id:#x}"
        mine = [n for n in notices if n.manager == manager.manager_id]
        got = [(cycle, msg) for cycle, msg in manager.notifications if cycle >= flap]
        values = list(dict.fromkeys(msg.value for _, msg in got))
        if values != [n.value for n in mine if n.attach_cycle == attach]:
            env.errors.append(f"{who}: values {[hex(v) for v in values]}, expected "
                              f"{[hex(n.value) for n in mine if n.attach_cycle == attach]}")
        for notice in (n for n in mine if n.attach_cycle == attach):
            copies = [cycle for cycle, msg in got if msg.value == notice.value]
            units = notice.units
            without = [unit for unit in units if unit not in notice.optional]
            if notice.optional and len(copies) == len(without):
                units = without
            if len(copies) != len(units):
                optional = f", unit {notice.optional} optional" if notice.optional else ""
                env.errors.append(f"{who} {notice.kind}: {len(copies)} copies in {copies}, expected "
                                  f"{len(notice.units)} (units {notice.units}{optional})")
            for cycle, unit in zip(copies, units):
                if cycle < notice.copy_cycle(unit):
                    env.errors.append(f"{who} {notice.kind} copy of unit {unit} in {cycle}, due in "
                                      f"{notice.copy_cycle(unit)}")

    # The silent manager's entry (entry 0) times out at the stated cycle
    tmo_rise = probe.first_high("a", tmo_since)
    expected_gap = 2 + NTF_UNIT * FAULT_NTF_TIMEOUT
    if tmo_rise is None or tmo_rise - attach_rise != expected_gap:
        env.errors.append(f"entry timeout irq {tmo_rise and tmo_rise - attach_rise} cycles after the attach irq, "
                          f"expected {expected_gap}")
    sent = len(notices)
    resent = sum(len(n.units) - 1 for n in notices)
    optional = (0, sum(len(n.optional) for n in notices), len(model.optional_timeouts))
    for index, expected, spare in zip((D.CNT_NTF_SENT, D.CNT_NTF_RESENT, D.CNT_NTF_TMO),
                                      (sent, resent, len(model.timeouts)), optional):
        value = await env.reg_read("a", D.counter_reg(index), check=False)
        if not expected - spare <= value <= expected:
            allowed = f"{expected - spare} to {expected}" if spare else f"{expected}"
            env.errors.append(f"counter {index} is {value}, expected {allowed}")
    report(dut, f"{sent} notifications, {resent} resends, {len(model.timeouts)} timeouts, "
                f"{fault_count(env)} faults injected")
    await env.reg_write("a", D.REG_IRQ_ENABLE, 0)
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Reset of one side under traffic
# ----------------------------------------------------------------------------
# An ABORT_BOUND below 528 puts the deadline two cycles after the loss, and
# the bound counts 528
SHORT_ABORT_TIMING = {**FAULT_TIMING, D.REG_ABORT_BOUND: 100}

@release_test()
async def reset_side_direct_abort(dut):
    """The two instances joined flit for flit carry seeded traffic both ways
    with corrupted flits, and b is reset in the middle of it. a must declare
    the loss and complete every request it had outstanding within the abort
    completion bound of that loss, with ABORT_BOUND 100, below the minimum
    of 528, and none with SLVERR before it. After b is configured again the
    link comes back and traffic both ways is checked against the reference
    model."""
    env = Env(dut, mode="direct", wire_latency=12, max_cycles=80000)
    probe = IrqProbe(env)
    await env.start()
    await env.bring_up(timing=SHORT_ABORT_TIMING)
    traffic = Traffic(env, seed=2303, windows=(0,))
    for channel in (env.ab, env.ba):
        channel.corrupt_rate = 0.005
    await traffic.run(24)

    await env.reg_write("a", D.REG_IRQ_STATUS, (1 << D.IRQ_W) - 1)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_DETACH)
    txns = traffic.burst(24)
    await env.cycles(80)
    reset_at = env.cycle
    survivors = env.sides["a"].axi.outstanding()
    await env.reset_side("b", 40)
    await env.wait_done(survivors, limit=20000)
    rise = probe.first_high("a", reset_at)
    if rise is None:
        raise BenchError("a did not report the loss")
    loss = rise - IRQ_DELAY
    pending = [txn for txn in survivors if txn.accepted is not None and txn.accepted <= loss]
    bound = check_abort_bound(env, "a", pending, loss, SHORT_ABORT_TIMING[D.REG_ABORT_BOUND])
    await env.reg_write("a", D.REG_IRQ_ENABLE, 0)

    await env.configure("b", timing=SHORT_ABORT_TIMING)
    await env.link_enable("b")
    await env.wait_link_state("b", D.LST_UP)
    await env.wait_link_state("a", D.LST_UP)
    await env.wait_data_allowed()
    await traffic.run(24)
    for channel in (env.ab, env.ba):
        channel.clear_knobs()
    report(dut, f"reset of b in {reset_at}, loss at a in {loss}, {len(pending)} requests aborted by {bound}")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Replay run limit
# ----------------------------------------------------------------------------
RUN_REPLAY_TMO = 200
RUN_LIMIT = 4
# The retrain request follows the first DATA flit by RETRAIN_LIMIT replay
# timeouts. Each replay start may lag its trigger by a few cycles, and
# pcs_retrain is a flop behind the request.
RUN_EARLY = 4
RUN_LATE = 40
# The switch port sees no CRC-good flit from a while its DATA flits are lost,
# so the run stays well below the loss limit of 1,024 cycles
IDLE_RUN_CYCLES = 700


def is_data(flit):
    return flit[0] & 1 == D.KIND_DATA


async def counter(env, name, index):
    return await env.reg_read(name, D.counter_reg(index), check=False)


@release_test()
async def replay_run_limit(dut):
    """Every DATA flit from a is lost while its CTRL flits pass, so its
    replays make no ack progress. With RETRAIN_LIMIT 4, the fourth trigger
    requests a retrain instead of a replay, RETRAIN_LIMIT x REPLAY_TMO
    cycles after the first DATA flit, after three replays, with one retrain
    counted and IRQ_STATUS.RETRAIN set. The link resumes and the write
    completes. With RETRAIN_LIMIT 0 the replays go on and no retrain is
    requested."""
    env = Env(dut)
    await env.start()
    await env.bring_up(names=("a",), timing={**FAULT_TIMING, D.REG_REPLAY_TMO: RUN_REPLAY_TMO,
                                             D.REG_RETRAIN_LIMIT: RUN_LIMIT})
    _, from_a = env.channels("a")
    monitor = env.sides["a"].monitor
    await env.reg_write("a", D.REG_IRQ_STATUS, (1 << D.IRQ_W) - 1)
    replays = await counter(env, "a", D.CNT_REPLAY)
    retrains = await counter(env, "a", D.CNT_RETRAIN)

    # Run to the limit
    start = env.cycle
    from_a.drop_filter = is_data
    txn = env.write("a", LOCAL[1][0] + 0x3000, 31, 1, 7, axi_id=2)
    for _ in range(RUN_LIMIT * RUN_REPLAY_TMO + 400):
        if env.sides["a"].retrain:
            break
        await env.cycles(1)
    else:
        from_a.drop_filter = None
        raise BenchError("a did not request a retrain after its replay run")
    request = env.cycle
    from_a.drop_filter = None
    first = next((cycle for cycle in monitor.data_flit_cycles if cycle >= start), None)
    if first is None:
        raise BenchError("a sent no DATA flit")
    expected = first + RUN_LIMIT * RUN_REPLAY_TMO
    if not expected - RUN_EARLY <= request <= expected + RUN_LATE:
        env.errors.append(f"pcs_retrain rose in cycle {request}, {request - first} cycles after the first DATA flit, "
                          f"expected {RUN_LIMIT} x {RUN_REPLAY_TMO}")
    replayed = await counter(env, "a", D.CNT_REPLAY) - replays
    retrained = await counter(env, "a", D.CNT_RETRAIN) - retrains
    if (replayed, retrained) != (RUN_LIMIT - 1, 1):
        env.errors.append(f"{replayed} replays and {retrained} retrains counted, expected {RUN_LIMIT - 1} and 1")
    status = await env.reg_read("a", D.REG_IRQ_STATUS, check=False)
    if not status >> D.IRQ_RETRAIN & 1:
        env.errors.append(f"IRQ_STATUS {status:#x} without RETRAIN")
    await env.wait_link_state("a", D.LST_UP)
    await env.wait_done([txn])

    # No limit
    await env.reg_write("a", D.REG_RETRAIN_LIMIT, 0)
    replays = await counter(env, "a", D.CNT_REPLAY)
    retrains = await counter(env, "a", D.CNT_RETRAIN)
    start = env.cycle
    from_a.drop_filter = is_data
    txn = env.write("a", LOCAL[1][0] + 0x4000, 32, 1, 7, axi_id=2)
    raised = False
    for _ in range(IDLE_RUN_CYCLES):
        raised = raised or bool(env.sides["a"].retrain)
        await env.cycles(1)
    from_a.drop_filter = None
    replayed = await counter(env, "a", D.CNT_REPLAY) - replays
    retrained = await counter(env, "a", D.CNT_RETRAIN) - retrains
    floor = (IDLE_RUN_CYCLES - 2 * RUN_LATE) // RUN_REPLAY_TMO
    if raised or retrained or replayed < floor:
        env.errors.append(f"with RETRAIN_LIMIT 0: pcs_retrain {'rose' if raised else 'stayed low'}, {replayed} "
                          f"replays and {retrained} retrains in {IDLE_RUN_CYCLES} cycles, expected at least "
                          f"{floor} replays and no retrain")
    await env.wait_done([txn])
    report(dut, f"retrain requested {request - first} cycles after the first DATA flit")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# Window reprogramming under traffic
# ----------------------------------------------------------------------------
WINDOW_READS = 48
WINDOW_APPLY = 4  # a window write applies to bursts accepted this many cycles later
INBOUND_READS = 24
INBOUND_SPACING = 20
INBOUND_APPLY = 16  # and to inbound requests whose last flit arrives this many cycles later


class EitherStatus(int):
    """An expected RRESP that the test decides after the run, from the
    acceptance cycle: OKAY (data checked) or DECERR both pass the driver."""

    def __eq__(self, other):
        return int(other) in (OKAY, DECERR)

    __hash__ = int.__hash__


def predict_hit(env, burst, ctrl_addr):
    """The outcome of a read with its window enabled, the model left as is."""
    reg = env.system.nodes["a"].csr.regs[ctrl_addr]
    saved = reg.value
    reg.value = saved | 1 << D.WIN_CTRL_EN
    try:
        outcome = env.system.predict("a", burst)
    finally:
        reg.value = saved
    outcome.rresp = [EitherStatus(status) for status in outcome.rresp]
    return outcome


@release_test()
async def window_change_reads(dut):
    """A stream of reads hits outbound window 1 while an APB write disables
    the window, and a second stream runs while it is enabled again. A read
    accepted before the write took effect keeps the old decision, and one
    accepted 4 or more cycles after it gets the new one (DECERR while
    disabled, the peer's data while enabled). Each stream must straddle
    the write."""
    env = Env(dut, peer_latency=30)
    await env.start()
    await env.bring_up(names=("a",), timing=FAST_TIMING)
    csr = env.system.nodes["a"].csr
    ctrl_addr = D.obw_reg(D.REG_OBW_CTRL, 1)
    enabled = csr.value(ctrl_addr)
    summary = []
    for phase, value, old, new in (("disable", enabled & ~1, OKAY, DECERR), ("enable", enabled, DECERR, OKAY)):
        txns = []
        for k in range(WINDOW_READS):
            burst = Burst(False, k % 8, LOCAL[1][0] + 0x10000 + 0x100 * k, 0, 7)
            txn = Txn(burst, predict_hit(env, burst, ctrl_addr), f"{phase} read {k}")
            txns.append(env.sides["a"].axi.submit(txn))
        await env.cycles(WINDOW_READS // 3)
        csr.apb_write(ctrl_addr, value)
        _, error, effect = await apb_access(env, "a", ctrl_addr, write=True, value=value)
        if error:
            raise BenchError("write of OBW_CTRL(1) answered PSLVERR")
        await env.wait_done(txns)
        before = [t for t in txns if t.accepted < effect]
        after = [t for t in txns if t.accepted >= effect + WINDOW_APPLY]
        wrong = [f"{t.label} accepted in {t.accepted}: {t.r_resp}" for t in before if t.r_resp != [old]]
        wrong += [f"{t.label} accepted in {t.accepted}: {t.r_resp}" for t in after if t.r_resp != [new]]
        if wrong:
            env.errors.append(f"{phase} took effect at the end of cycle {effect}: {wrong[:4]}")
        if not before or not after:
            env.errors.append(f"{phase}: {len(before)} reads accepted before the write and {len(after)} after, "
                              "the stream must straddle it")
        summary.append(f"{phase} in {effect}: {len(before)} before, {len(txns) - len(before) - len(after)} "
                       f"between, {len(after)} after")
    report(dut, "; ".join(summary))
    await env.quiesce()
    await env.finish()


@release_test()
async def inbound_window_change(dut):
    """A peer reads a's inbound window 0 once every 20 cycles while an APB
    write disables the window. A request whose flit reaches a's pcs_rx 16
    or more cycles after the write took effect is answered DECERR, and one
    whose response left a before the write began is answered OKAY. The
    switch holds its RSP slot frees meanwhile, so every DATA flit toward a
    carries a request and no credit return."""
    env = Env(dut, peer_latency=30)
    await env.start()
    await env.bring_up(names=("a",), timing=FAST_TIMING)
    peer = env.peers[PEER_NODES[0]]
    side = env.sides["a"]
    csr = env.system.nodes["a"].csr
    ctrl_addr = D.ibw_reg(D.REG_IBW_CTRL, 0)
    enabled = csr.value(ctrl_addr)
    env.switch.hold_vc = {D.VC_RSP}
    await env.cycles(64)

    sends = []
    write = None
    for k in range(INBOUND_READS):
        msg = F.Request(D.OPC_RD, NODE["a"], 0, 0, 1, INBOUND_BASE + 0x20000 + 0x100 * k, 64, size=6)
        sends.append((env.peer_request(peer, msg), env.cycle))
        if k == INBOUND_READS // 2:
            began = env.cycle
            csr.apb_write(ctrl_addr, enabled & ~1)
            write = cocotb.start_soon(apb_access(env, "a", ctrl_addr, write=True, value=enabled & ~1))
        await env.cycles(INBOUND_SPACING)
    _, error, effect = await write
    if error:
        raise BenchError("write of IBW_CTRL(0) answered PSLVERR")
    for _ in range(4000):
        if all(tag in peer.responses for tag, _ in sends):
            break
        await env.cycles(1)
    else:
        raise BenchError("a peer read got no response")

    early = late = 0
    for tag, sent in sends:
        arrival = next((cycle for cycle, data in side.rx_log if cycle > sent and data), None)
        answered, rsp = peer.responses.pop(tag)
        if arrival is None:
            env.errors.append(f"tag {tag}: no DATA flit reached a after cycle {sent}")
        elif arrival >= effect + INBOUND_APPLY:
            late += 1
            if rsp.status != DECERR:
                env.errors.append(f"tag {tag} arrived in {arrival}, {arrival - effect} cycles after the write took "
                                  f"effect, status {rsp.status}, expected DECERR")
        if answered < began:
            early += 1
            if rsp.status != OKAY:
                env.errors.append(f"tag {tag} answered in {answered}, before the write began, status {rsp.status}")
    if not early or not late:
        env.errors.append(f"{early} reads answered before the write and {late} after it, the stream must straddle it")
    env.switch.hold_vc = set()
    await env.reg_write("a", ctrl_addr, enabled)
    report(dut, f"IBW_CTRL(0) cleared at the end of cycle {effect}, {early} reads answered before, {late} after")
    await env.quiesce()
    await env.finish()
