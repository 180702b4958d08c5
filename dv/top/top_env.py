# ============================================================================
# top_env.py : two controllers, PCS-and-switch model and checkers
# ============================================================================
from __future__ import annotations

import logging
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from cocotbext.apb import ApbBus, ApbMaster  # noqa: E402
from cocotbext.axi import AxiBus, AxiMaster, AxiRam  # noqa: E402

from model import defs as D  # noqa: E402
from model import flit as F  # noqa: E402
from model.memory import byte_text  # noqa: E402
from model.linkend import Channel, LinkConfig, LinkEnd, PcsLink  # noqa: E402
from model.refmodel import OKAY, Burst, System  # noqa: E402
from model.switch import PortWire, PythonPeer, Switch  # noqa: E402
from top_axi import AxiDriver, NocMemory, Signals, Txn  # noqa: E402
from cover_points import rejected_points, txn_points  # noqa: E402

# ----------------------------------------------------------------------------
# Address plan
# ----------------------------------------------------------------------------
NODE = {"a": 0x011, "b": 0x022}
PEER_NODES = (0x3A0, 0x155)
MANAGER_NODE = 0x3F0
MANAGER_PORT = 7
MISSING_NODE = 0x2AA
PORT = {"a": 0, "b": 1}
PEER_PORTS = {0x3A0: 2, 0x155: 3}

INBOUND_BASE = 0x8000_0000  # inbound window 0, 1 MB, granted
INBOUND_CLOSED = 0x9000_0000  # inbound window 1, 64 KB, never granted
WINDOW_SIZE = 20
LOCAL = {  # outbound window: (local base, destination, remote base)
    0: (0x1000_0000, None, INBOUND_BASE),  # the other instance
    1: (0x2000_0000, PEER_NODES[0], 0x4000_0000),
    2: (0x3000_0000, PEER_NODES[1], 0x5000_0000),
    3: (0x6000_0000, MISSING_NODE, 0x0),
    4: (0x7000_0000, None, INBOUND_CLOSED),  # the other instance, closed window
}
UNMAPPED = 0x0F00_0000

CLOCK_NS = 2
PCS_SIGNALS = "pcs_tx_valid pcs_tx_ready pcs_tx_flit pcs_rx_valid pcs_rx_flit pcs_rx_uncorr pcs_enable pcs_retrain pcs_locked".split()


class BenchError(AssertionError):
    pass


class RamView:
    """The bytes of an AxiRam at the addresses its port monitor saw written."""

    def __init__(self, ram, mirror):
        self.ram = ram
        self.data = mirror.data

    def read(self, addr, nbytes):
        return bytes(self.ram.read(addr, nbytes))


def other(side):
    return "b" if side == "a" else "a"


def seeded_random(salt):
    """Generator for a fixed salt under the run seed. Seed 1 gives the salt
    itself, so CI keeps the stimulus it has always drawn, and every other
    run seed moves the salts into a range of its own above 2**32. The run
    seed is read from COCOTB_RANDOM_SEED, because cocotb.RANDOM_SEED is
    mixed with the test name once the test starts."""
    run_seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    return random.Random(salt + ((run_seed - 1) << 32))


# ----------------------------------------------------------------------------
# Monitor of one controller's transmit stream
# ----------------------------------------------------------------------------
class TxMonitor:
    """Checks every flit an instance presents, before any injected fault:
    CRC, CTRL format, the quiet period, sequence numbering, replay contents
    and the packing rules of its DATA stream."""

    def __init__(self, name, errors):
        self.name = name
        self.errors = errors
        self.reset()

    def reset(self):
        self.locked_cycles = 0
        self.epoch = None
        self.resume_round = None
        self.next_new = 0
        self.copies = {}
        self.unpacker = F.Unpacker()
        self.params = []
        self.resumes = []
        self.flits = 0
        self.data_flits = 0
        self.first_flit_cycle = None
        self.flit_cycles = []
        self.data_flit_cycles = []

    def error(self, cycle, text):
        self.errors.append(f"{self.name} tx cycle {cycle}: {text}")

    def on_locked(self, locked):
        if locked:
            self.locked_cycles += 1

    def on_resume(self, cycle, ctrl):
        # A round can only begin in RETRAIN, because going UP needs the
        # peer's RESUME of the round, which needs one from this side first
        self.resumes.append((cycle, ctrl))
        if ctrl.state not in (D.LST_RETRAIN, D.LST_UP):
            self.error(cycle, f"RESUME with state {D.LST_NAMES.get(ctrl.state, ctrl.state)}")
        if ctrl.epoch != self.epoch:
            self.error(cycle, f"RESUME with epoch {ctrl.epoch} in session {self.epoch}")
        if self.resume_round is None and ctrl.round != 1:
            self.error(cycle, "first RESUME of a session with round 0")
        if ctrl.round != self.resume_round and ctrl.state != D.LST_RETRAIN:
            self.error(cycle, f"round {ctrl.round} begins with a RESUME marked UP")
        if ctrl.state == D.LST_UP and ctrl.echo:
            self.error(cycle, "RESUME marked UP with echo 1, the echo bit clears when the sender goes UP")
        self.resume_round = ctrl.round

    def on_flit(self, cycle, flit):
        self.flits += 1
        self.flit_cycles.append(cycle)
        if self.first_flit_cycle is None:
            self.first_flit_cycle = cycle
        if not F.crc_ok(flit):
            self.error(cycle, "CRC does not match zlib.crc32 of bytes 0 to 123")
            return
        if self.locked_cycles < D.RESET_QUIET:
            self.error(cycle, f"flit after only {self.locked_cycles} locked cycles since reset")
        header, quanta = F.split_flit(flit)
        if header.kind == D.KIND_CTRL:
            ctrl = F.Ctrl.decode(quanta)
            if ctrl is None:
                self.error(cycle, "CTRL flit with a wrong magic or type")
                return
            if header.seq or header.cvc or header.ccnt:
                self.error(cycle, "CTRL flit with seq or credit fields set")
            if not ctrl.reserved_clear(quanta):
                self.error(cycle, "CTRL flit with unlisted bits set")
            if ctrl.type == D.CTRL_PARAM:
                self.params.append((cycle, ctrl))
                if ctrl.epoch != self.epoch:
                    self.epoch = ctrl.epoch
                    self.resume_round = None
                    self.next_new = 0
                    self.copies = {}
                    self.unpacker = F.Unpacker()
            elif ctrl.type == D.CTRL_RESUME:
                self.on_resume(cycle, ctrl)
            return
        self.data_flits += 1
        self.data_flit_cycles.append(cycle)
        record = (tuple(quanta), header.cvc, header.ccnt)
        distance = D.seq_diff(header.seq, self.next_new)
        if distance == 0:
            self.copies[header.seq] = record
            self.copies.pop(D.seq_add(header.seq, -D.RPLY_DEPTH), None)
            self.next_new = D.seq_add(header.seq, 1)
            before = len(self.unpacker.violations)
            self.unpacker.feed(quanta)
            for text in self.unpacker.violations[before:]:
                self.error(cycle, f"packing rule: {text}")
        elif header.seq in self.copies:
            if self.copies[header.seq] != record:
                self.error(cycle, f"replay of seq {header.seq} differs from the first copy")
        else:
            self.error(cycle, f"DATA seq {header.seq} is neither new ({self.next_new}) nor in the window")


# ----------------------------------------------------------------------------
# One controller instance and its attachments
# ----------------------------------------------------------------------------
class Side:
    def __init__(self, env, name):
        self.env = env
        self.name = name
        dut = env.dut
        self.pcs = Signals(dut, name, PCS_SIGNALS)
        self.rst = getattr(dut, f"{name}_rst_n")
        self.axi = AxiDriver(dut, f"{name}_s_axi", random.Random(env.rng.random()), env.errors, f"{name}.s_axi")
        self.mem = NocMemory(dut, f"{name}_m_axi", NODE[name], random.Random(env.rng.random()), env.errors, f"{name}.m_axi")
        self.apb = ApbMaster(ApbBus.from_prefix(dut, f"{name}_apb"), dut.clk)
        self.monitor = TxMonitor(name, env.errors)
        self.tx_ready_chance = 1.0
        self.tx_ready = 0
        self.rx_next = None
        self.locked = False
        self.in_reset = True
        self.reset_cycles = 0
        self.rx_log = []  # cycles with a flit presented on pcs_rx
        self.m_ar_cycles = []
        self.enable = 0
        self.retrain = 0

    def pre(self, cycle):
        rx = self.rx_next
        self.rx_next = None
        p = self.pcs
        if rx is not None and self.locked:
            flit, uncorr = rx
            p.set("pcs_rx_flit", F.flit_to_int(flit))
            p.set("pcs_rx_uncorr", int(uncorr))
            p.set("pcs_rx_valid", 1)
            self.rx_log.append((cycle, flit[0] & 1 == D.KIND_DATA))
        else:
            p.set("pcs_rx_valid", 0)
            p.set("pcs_rx_uncorr", 0)
        p.set("pcs_locked", int(self.locked))
        self.tx_ready = int(self.locked and self.env.rng.random() < self.tx_ready_chance)
        p.set("pcs_tx_ready", self.tx_ready)
        self.axi.pre(cycle)
        self.mem.pre(cycle)

    def post(self, cycle):
        p = self.pcs
        self.enable = p.get("pcs_enable")
        self.retrain = p.get("pcs_retrain")
        valid = p.get("pcs_tx_valid")
        if self.in_reset:
            if valid or self.enable or self.retrain:
                self.env.errors.append(f"{self.name} cycle {cycle}: PCS outputs active in reset")
            valid = 0
        self.monitor.on_locked(self.locked)
        flit = None
        if valid and self.tx_ready:
            flit = F.int_to_flit(p.get("pcs_tx_flit"))
            self.monitor.on_flit(cycle, flit)
        if self.mem.sig.get("arvalid"):
            self.m_ar_cycles.append(cycle)
        self.axi.post(cycle)
        self.mem.post(cycle)
        return flit


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------
class Env:
    """mode "switch": each instance on its own switch port, Python peers on
    further ports. mode "direct": the two instances joined flit for flit."""

    def __init__(self, dut, mode="switch", seed=None, wire_latency=8, peer_latency=64,
                 link_config=None, max_cycles=200000, axi="bench"):
        self.dut = dut
        self.mode = mode
        seed = seed if seed is not None else cocotb.RANDOM_SEED
        self.rng = random.Random(seed)
        self.errors = []
        self.cycle = 0
        self.max_cycles = max_cycles
        self.sides = {name: Side(self, name) for name in ("a", "b")}
        if axi == "cocotbext":
            for name, side in self.sides.items():
                self._attach_cocotbext(name, side)
        self.system = System()
        for name in ("a", "b"):
            node = self.system.add_controller(name)
            node.memory.node = NODE[name]
        self.hooks = []
        self.link_config = link_config or LinkConfig(param_interval=256)
        if mode == "switch":
            self.switch = Switch(random.Random(self.rng.random()))
            self.wires = {}
            self.ends = {}
            for name in ("a", "b"):
                end = self.switch.add_link_port(PORT[name], f"sw.{name}", self.link_config, strict=False)
                self.ends[name] = end
                wire = PortWire(wire_latency, random.Random(self.rng.random()))
                self.wires[name] = wire
                wire.from_far.on_fault = end.note_rx_fault
                self.switch.map_node(NODE[name], PORT[name])
            self.peers = {}
            for node_id in PEER_NODES:
                peer = PythonPeer(node_id, latency=peer_latency, rng=random.Random(node_id))
                self.switch.add_peer(PEER_PORTS[node_id], peer)
                self.peers[node_id] = peer
                ref = self.system.add_peer(f"peer{node_id:#x}", node_id)
                ref.error_ranges = peer.error_ranges
            self.manager = self.switch.add_peer(MANAGER_PORT, PythonPeer(MANAGER_NODE, latency=1))
        else:
            self.switch = None
            self.peers = {}
            self.ends = {}
            self.ab = Channel("a_to_b", wire_latency, random.Random(self.rng.random()))
            self.ba = Channel("b_to_a", wire_latency, random.Random(self.rng.random()))
            self.pcs_link = PcsLink((self.ab, self.ba))
        self.tid = 1
        self.tags = {}
        self.mgt_seen = []
        self.clock_task = None
        self.loop_task = None

    def _attach_cocotbext(self, name, side):
        """cocotbext-axi drives s_axi and models the memory at m_axi, and the
        bench's agents watch both ports."""
        master = AxiMaster(AxiBus.from_prefix(self.dut, f"{name}_s_axi"), self.dut.clk, side.rst,
                           reset_active_level=False)
        ram = AxiRam(AxiBus.from_prefix(self.dut, f"{name}_m_axi"), self.dut.clk, side.rst,
                     reset_active_level=False, size=2**D.ADDR_W)
        for agent in (master.write_if, master.read_if, ram.write_if, ram.read_if):
            agent.log.setLevel(logging.WARNING)
        # The default depth of two bursts on AW and two beats on W leaves
        # gaps in a stream of two-beat writes
        for queue in (master.write_if.write_command_queue, master.write_if.aw_channel, master.write_if.w_channel):
            queue.queue_occupancy_limit = 16
        side.axi.attach_master(master)
        side.mem.attach_ram(ram)

    # ------------------------------------------------------------------
    # Clock, reset, cycle loop
    # ------------------------------------------------------------------
    async def start(self, reset_cycles=20):
        # Reset is asserted before the first clock edge, so no flop or bound
        # checker sees a clock edge with the random power-up state released
        for side in self.sides.values():
            side.rst.value = 0
            side.in_reset = True
            side.axi.in_reset = side.mem.in_reset = True
        await Timer(1, unit="ns")
        self.clock_task = cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.loop_task = cocotb.start_soon(self._loop())
        await self.cycles(reset_cycles)
        for side in self.sides.values():
            self._release(side)
        await self.cycles(4)
        # LINK_CTRL.EN resets to 1; every test enables the links it uses
        for name in self.sides:
            await self.link_enable(name, False)

    def _release(self, side):
        side.rst.value = 1
        side.in_reset = False
        side.axi.in_reset = side.mem.in_reset = False
        side.monitor.reset()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def _loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.max_cycles:
                self.errors.append(f"watchdog: {self.max_cycles} cycles passed")
                raise BenchError(f"watchdog: test ran past {self.max_cycles} cycles")
            for side in self.sides.values():
                side.pre(cycle)
            await ReadOnly()
            flits = {name: side.post(cycle) for name, side in self.sides.items()}
            if self.mode == "switch":
                self._switch_cycle(cycle, flits)
            else:
                self._direct_cycle(cycle, flits)
            for hook in list(self.hooks):
                hook(cycle)

    def _switch_cycle(self, cycle, flits):
        self.switch.tick(cycle)
        for name, side in self.sides.items():
            wire, end = self.wires[name], self.ends[name]
            if flits[name] is not None:
                wire.from_far.push(cycle, flits[name])
            locked = wire.pcs.tick(cycle, side.enable, end.enabled, side.retrain, end.retrain_request)
            rx = wire.from_far.pop(cycle) if side.locked else None
            out = end.tick(cycle, side.locked, rx, True)
            if out is not None:
                wire.to_far.push(cycle, out)
            side.locked = locked
            side.rx_next = wire.to_far.pop(cycle + 1) if locked else None

    def _direct_cycle(self, cycle, flits):
        a, b = self.sides["a"], self.sides["b"]
        if flits["a"] is not None:
            self.ab.push(cycle, flits["a"])
        if flits["b"] is not None:
            self.ba.push(cycle, flits["b"])
        locked = self.pcs_link.tick(cycle, a.enable, b.enable, a.retrain, b.retrain)
        a.locked = b.locked = locked
        a.rx_next = self.ba.pop(cycle + 1) if locked else None
        b.rx_next = self.ab.pop(cycle + 1) if locked else None

    def channels(self, name):
        """(toward the instance, from the instance) for fault injection."""
        if self.mode == "switch":
            return self.wires[name].to_far, self.wires[name].from_far
        return (self.ba, self.ab) if name == "a" else (self.ab, self.ba)

    def pcs_of(self, name):
        return self.wires[name].pcs if self.mode == "switch" else self.pcs_link

    # ------------------------------------------------------------------
    # Reset of one instance
    # ------------------------------------------------------------------
    async def reset_side(self, name, cycles, hold_lock=False):
        """Reset one instance. Outstanding requests of the other side become
        uncertain, since their target may have lost them."""
        side = self.sides[name]
        side.rst.value = 0
        side.in_reset = True
        side.axi.in_reset = side.mem.in_reset = True
        abandoned = side.axi.outstanding()
        survivors = self.sides[other(name)].axi.outstanding()
        side.axi.abandon()
        side.mem.abandon()
        for txn in survivors:
            txn.uncertain = True
        self._effects_uncertain(abandoned, None)
        self._effects_uncertain(survivors, None if self.mode == "direct" else self.system.nodes[name].memory)
        node = self.system.nodes[name]
        node.csr.reset()
        node.link_up = False
        if self.mode == "direct":
            self.system.nodes[other(name)].link_up = False
        if hold_lock:
            self.pcs_of(name).hold = True
        await self.cycles(cycles)
        self._release(side)

    @staticmethod
    def _effects_uncertain(txns, memory):
        """The writes of txns may or may not be performed. memory limits this
        to one target, None means every target."""
        for txn in txns:
            for target, addr, before, after in txn.outcome.effects:
                if memory is None or target is memory:
                    target.mark_uncertain(addr, before, after)

    # ------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------
    async def reg_write(self, name, addr, value, strobes=0xF):
        side = self.sides[name]
        expect_error = self.system.nodes[name].csr.apb_write(addr, value, strobes)
        await side.apb.write(addr, value, strb=strobes, error_expected=expect_error)

    async def reg_read(self, name, addr, check=True):
        side = self.sides[name]
        expect_error, expected = self.system.nodes[name].csr.apb_read(addr)
        raw = await side.apb.read(addr, error_expected=expect_error)
        value = int.from_bytes(raw, "little") if isinstance(raw, (bytes, bytearray)) else int(raw)
        if check and expected is not None and value != expected:
            self.errors.append(f"{name} APB read {addr:#06x} = {value:#x}, expected {expected:#x}")
        return value

    async def firewall_write(self, name, row, bits):
        await self.reg_write(name, D.REG_FW_ROW, row)
        await self.reg_write(name, D.REG_FW_DATA_LO, bits & 0xFFFFFFFF)
        await self.reg_write(name, D.REG_FW_DATA_HI, bits >> 32)
        await self.reg_write(name, D.REG_FW_CMD, (1 << D.FW_CMD_START) | (1 << D.FW_CMD_WRITE))
        await self.firewall_wait(name)

    async def firewall_wait(self, name, limit=4000):
        for _ in range(limit):
            status = await self.reg_read(name, D.REG_FW_STATUS)
            if not status & 1 and status & 2:
                return
            await self.cycles(8)
        raise BenchError(f"{name}: firewall access did not complete")

    async def program_windows(self, name):
        for w, (local, dst, remote) in LOCAL.items():
            if dst is None:
                dst = NODE[other(name)]
            ctrl = 1 | (WINDOW_SIZE << D.WIN_CTRL_SIZE_LSB) | (dst << D.OBW_CTRL_DST_LSB)
            await self.reg_write(name, D.obw_reg(D.REG_OBW_LBASE_LO, w), local & 0xFFFFF000)
            await self.reg_write(name, D.obw_reg(D.REG_OBW_LBASE_HI, w), local >> 32)
            await self.reg_write(name, D.obw_reg(D.REG_OBW_RBASE_LO, w), remote & 0xFFFFF000)
            await self.reg_write(name, D.obw_reg(D.REG_OBW_RBASE_HI, w), remote >> 32)
            await self.reg_write(name, D.obw_reg(D.REG_OBW_CTRL, w), ctrl)
        for w, (base, size) in enumerate(((INBOUND_BASE, WINDOW_SIZE), (INBOUND_CLOSED, 16))):
            await self.reg_write(name, D.ibw_reg(D.REG_IBW_BASE_LO, w), base & 0xFFFFF000)
            await self.reg_write(name, D.ibw_reg(D.REG_IBW_BASE_HI, w), base >> 32)
            await self.reg_write(name, D.ibw_reg(D.REG_IBW_CTRL, w), 1 | (size << D.WIN_CTRL_SIZE_LSB))

    async def configure(self, name, set_id=True, grant=True, timing=None):
        if set_id:
            await self.reg_write(name, D.REG_DEV_ID, NODE[name])
        await self.program_windows(name)
        for reg, value in (timing or {}).items():
            await self.reg_write(name, reg, value)
        if grant:
            sources = [NODE[other(name)]] + list(self.peers) + [MANAGER_NODE]
            for source in sources:
                await self.firewall_write(name, source, 0b11)

    async def link_enable(self, name, enable=True):
        await self.reg_write(name, D.REG_LINK_CTRL, int(enable))

    async def wait_link_state(self, name, state, limit=20000):
        for _ in range(limit // 16):
            value = await self.reg_read(name, D.REG_LINK_STATUS, check=False)
            if value & 7 == state:
                return
            await self.cycles(16)
        raise BenchError(f"{name}: LINK_STATUS did not reach {D.LST_NAMES[state]}")

    async def bring_up(self, names=("a", "b"), grant=True, timing=None):
        for name in names:
            await self.configure(name, grant=grant, timing=timing)
            await self.link_enable(name)
        for name in names:
            await self.wait_link_state(name, D.LST_UP)
        await self.wait_data_allowed(names)

    async def wait_data_allowed(self, names=("a", "b"), limit=20000):
        if self.mode == "switch":
            for _ in range(limit):
                if all(self.ends[n].data_allowed() for n in names):
                    break
                await self.cycles(1)
            else:
                raise BenchError("switch ports never saw the instances UP")
        await self.cycles(4 * 8 + 64)
        for name in names:
            self.system.nodes[name].link_up = True

    # ------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------
    def submit(self, name, burst: Burst, label="", uncertain=False):
        outcome = self.system.predict(name, burst)
        txn = Txn(burst, outcome, label or f"{name}:{'W' if burst.write else 'R'}{burst.addr:#x}", uncertain)
        return self.sides[name].axi.submit(txn)

    def read(self, name, addr, length=0, size=7, burst=D.AXI_BURST_INCR, axi_id=0, label=""):
        return self.submit(name, Burst(False, axi_id, addr, length, size, burst), label)

    def write(self, name, addr, data, length=0, size=7, burst=D.AXI_BURST_INCR, axi_id=0,
              strobe_chance=1.0, label="", atop=0):
        """data: a seed or bytes pattern; strobes follow the AXI beat lanes."""
        b = Burst(True, axi_id, addr, length, size, burst, atop=atop)
        rng = random.Random(data if isinstance(data, int) else 0)
        for i, beat_addr in enumerate(b.beat_addrs()):
            lanes = [x % 128 for x in b.beat_bytes(i, beat_addr)]
            beat = bytes(rng.randrange(256) for _ in range(128))
            strb = 0
            for lane in lanes:
                if strobe_chance >= 1.0 or rng.random() < strobe_chance:
                    strb |= 1 << lane
            b.data.append(beat)
            b.strb.append(strb)
        return self.submit(name, b, label)

    def atomic(self, name, addr, size, atop, operand: bytes, axi_id=0x40, label=""):
        nbytes = 1 << size
        container = addr & ~(nbytes - 1)
        lane0 = container % 128
        beat = bytearray(128)
        beat[lane0 : lane0 + nbytes] = operand
        strb = ((1 << nbytes) - 1) << lane0
        b = Burst(True, axi_id, addr, 0, size, D.AXI_BURST_INCR, data=[bytes(beat)], strb=[strb], atop=atop)
        return self.submit(name, b, label or f"{name}:ATM{atop:#04x}@{addr:#x}")

    async def wait_done(self, txns, limit=50000):
        for _ in range(limit):
            if all(t.done for t in txns):
                return
            await self.cycles(1)
        missing = [t.label for t in txns if not t.done]
        raise BenchError(f"{len(missing)} requests got no complete response: {missing[:6]}")

    async def quiesce(self, limit=60000):
        for _ in range(limit):
            busy = any(not s.axi.idle() or not s.mem.idle() for s in self.sides.values())
            if self.mode == "switch":
                busy = busy or any(not e.quiescent() for e in self.ends.values())
                busy = busy or any(not p.idle() for p in self.switch.peers().values())
                busy = busy or any(not self._port_caught_up(name) for name in self.ends)
            if not busy:
                await self.cycles(600)
                return
            await self.cycles(1)
        raise BenchError("bench did not go idle")

    def _port_caught_up(self, name):
        """The switch port has accepted every new DATA flit the instance sent
        in this session. After a lost NAK the instance's last flits, and the
        credits they return, wait for its replay timer."""
        end = self.ends[name]
        if end.state not in (D.LST_UP, D.LST_RETRAIN):
            return True
        return end.expected == self.sides[name].monitor.next_new

    # ------------------------------------------------------------------
    # Python peers as requesters and managers
    # ------------------------------------------------------------------
    def peer_request(self, peer: PythonPeer, msg, port=None):
        msg.src = peer.node_id
        msg.tag = self._next_tag(peer)
        peer.responses.pop(msg.tag, None)
        if port is None:
            self.switch.route(peer.port, msg)
        else:
            self.switch.deliver_to(port, msg)
        return msg.tag

    def _next_tag(self, peer):
        tag = self.tags.get(peer.node_id, 0)
        self.tags[peer.node_id] = (tag + 1) % 256
        return tag

    async def peer_wait(self, peer, tag, limit=20000):
        for _ in range(limit):
            if tag in peer.responses:
                return peer.responses.pop(tag)[1]
            await self.cycles(1)
        raise BenchError(f"peer {peer.node_id:#x}: no response for tag {tag}")

    def mgt_send(self, name, op, paddr, value=0, manager=0x51, path=True):
        tid = self.tid
        self.tid = (self.tid + 1) % 65536
        msg = F.Mgt(
            D.OPC_MGT_REQ,
            dst=0 if path else NODE[name],
            src=MANAGER_NODE,
            path=int(path),
            op=op,
            tid=tid,
            manager=manager,
            paddr=paddr,
            route=[PORT[name]] if path else [],
            value=value,
        )
        expected = self.system.management(name, op, paddr, value, manager)
        self.switch.route(MANAGER_PORT, msg)
        return tid, expected

    async def mgt_wait(self, name, tid, expected, path=True, limit=20000):
        for _ in range(limit):
            if tid in self.manager.mgt_responses:
                cycle, rsp = self.manager.mgt_responses.pop(tid)
                self.mgt_seen.append((cycle, rsp))
                self._check_mgt(name, rsp, tid, expected, path)
                return rsp
            await self.cycles(1)
        raise BenchError(f"{name}: no management response for tid {tid}")

    def _check_mgt(self, name, rsp, tid, expected, path):
        status, value = expected
        problems = []
        if rsp.status != status:
            problems.append(f"status {rsp.status}, expected {status}")
        if value is not None and rsp.value != value:
            problems.append(f"value {rsp.value:#x}, expected {value:#x}")
        if rsp.path != int(path):
            problems.append(f"path {rsp.path}")
        if path and rsp.route != [PORT[name]]:
            problems.append(f"return route {rsp.route}")
        if not path and rsp.dst != MANAGER_NODE:
            problems.append(f"dst {rsp.dst:#x}")
        csr = self.system.nodes[name].csr
        if csr.id_set and rsp.src != csr.node_id:
            problems.append(f"src {rsp.src:#x}")
        if problems:
            self.errors.append(f"{name} management tid {tid}: " + ", ".join(problems))

    async def mgt(self, name, op, paddr, value=0, manager=0x51, path=True):
        tid, expected = self.mgt_send(name, op, paddr, value, manager, path)
        return await self.mgt_wait(name, tid, expected, path)

    # ------------------------------------------------------------------
    # End of test
    # ------------------------------------------------------------------
    def check_memories(self):
        for name in ("a", "b"):
            bench = self.sides[name].mem.memory
            ref = self.system.nodes[name].memory
            self._compare(name, bench, ref)
            if self.sides[name].mem.ram is not None:
                self._compare(f"{name} AxiRam", RamView(self.sides[name].mem.ram, bench), ref)
        for node_id, peer in self.peers.items():
            ref = self.system.nodes[f"peer{node_id:#x}"].memory
            self._compare(f"peer {node_id:#x}", peer.memory, ref)

    def _compare(self, label, bench, ref):
        addrs = set(bench.data) | set(ref.data) | set(ref.choices)
        wrong = [a for a in sorted(addrs) if not ref.allows(a, bench.read(a, 1)[0])]
        if wrong:
            a = wrong[0]
            self.errors.append(
                f"{label} memory differs at {len(wrong)} bytes, first {a:#x}: "
                f"{bench.read(a, 1)[0]:#04x}, expected {byte_text(ref.expect(a))}"
            )

    def check_link_ends(self, credits=True):
        if self.mode != "switch":
            return
        for name, end in self.ends.items():
            for cycle, text in end.violations:
                self.errors.append(f"switch port {name} cycle {cycle}: {text}")
            end.violations.clear()
            if credits and end.data_allowed() and end.quiescent():
                self.errors.extend(end.check_credits_conserved())
        for cycle, port, msg in self.switch.malformed:
            self.errors.append(f"switch cycle {cycle}: malformed message from port {port}: {msg.reason}")
        self.switch.malformed.clear()

    def cover_points(self):
        """Counts of the test plan's cover points seen in this test."""
        cover = {}

        def add(name, count=1):
            cover[name] = cover.get(name, 0) + count

        for name, side in self.sides.items():
            for txn in side.axi.completed:
                for resp in txn.r_resp + ([txn.b_resp] if txn.b_resp is not None else []):
                    add(f"s_axi status {resp}")
                for point in txn_points(txn) + rejected_points(txn):
                    add(point)
        for end in self.ends.values():
            for key in ("naks_sent", "naks_rx", "rx_dup", "replays"):
                add(key, end.stats[key])
            for _, text in end.events:
                add("event " + text.split(" (")[0].split(" from")[0].split(" epoch")[0])
        if self.switch is not None:
            for _, _, msg in self.switch.log:
                add(f"opcode {msg.opcode:#04x}")
        for rsp_cycle, rsp in getattr(self, "mgt_seen", []):
            add(f"management status {rsp.status}")
        return {k: v for k, v in cover.items() if v}

    def write_cover(self, path="cover.json"):
        import json

        with open(path, "w") as handle:
            json.dump(self.cover_points(), handle, indent=1, sort_keys=True)

    async def finish(self, memories=True, credits=True, outstanding=True):
        self.write_cover()
        if outstanding:
            for name, side in self.sides.items():
                left = side.axi.outstanding()
                if left:
                    self.errors.append(f"{name}: {len(left)} requests without a response, first {left[0].label}")
        if memories:
            self.check_memories()
        self.check_link_ends(credits)
        if self.errors:
            text = "\n".join(self.errors[:30])
            raise BenchError(f"{len(self.errors)} check failures:\n{text}")

    # ------------------------------------------------------------------
    # Measurement helpers
    # ------------------------------------------------------------------
    def record_flits(self, name):
        return list(self.sides[name].monitor.flit_cycles)


def all_okay(txns):
    return all(t.b_resp in (None, OKAY) and all(r == OKAY for r in t.r_resp) for t in txns)
