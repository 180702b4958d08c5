# ============================================================================
# ib_exe_bench.py : drivers, memory model and response sink for dsl_ib_exe
# ============================================================================
"""Cycle loop around dsl_ib_exe.

Inputs are driven and outputs sampled at the falling clock edge. The unit's
outputs and readies come from registers, so a transfer at the next rising
edge happens when the valid read now and the ready driven now are both high.
The memory model on the manager port never interleaves R bursts, keeps B and
R in order per ID, adds random latency and backpressure, and answers SLVERR
inside its error ranges.
"""

from __future__ import annotations

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from ib_exe_model import (
    OKAY,
    SLVERR,
    ExeModel,
    Request,
    compare_response,
    expected_axi,
    D,
    M,
)

CLOCK_NS = 2
NODE_ID = 0x2A5
MEMORY_NODE = 7
SLOTS = 128
SWEEP_CYCLES = 1024


def watchdog(cycles):
    """cocotb.test with a time limit of `cycles` clock periods."""
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class MemoryModel:
    """AXI5 subordinate with atomics behind the manager port."""

    def __init__(self, rng, error_ranges):
        self.rng = rng
        self.mem = M.SparseMemory(MEMORY_NODE)
        self.error_ranges = list(error_ranges)
        self.aw = deque()
        self.w = deque()
        self.pending_b = []
        self.pending_r = []
        self.pending_ops = []
        self.r_burst = None
        self.b_drive = None
        self.seq = 0
        # Knobs
        self.aw_ready_p = 0.8
        self.w_ready_p = 0.8
        self.ar_ready_p = 0.8
        self.r_valid_p = 0.8
        self.b_valid_p = 0.8
        self.latency = (2, 40)
        self.hold = False
        # Observations
        self.ar_log = []
        self.aw_log = []
        self.w_log = []
        self.b_log = []
        self.outstanding_r = 0
        self.outstanding_b = 0
        self.max_outstanding = 0
        self.errors = []

    def in_error_range(self, lo, hi):
        return any(lo < end and start < hi for start, end in self.error_ranges)

    def _delay(self, now):
        return now + self.rng.randint(*self.latency)

    def _outstanding(self):
        total = self.outstanding_r + self.outstanding_b
        self.max_outstanding = max(self.max_outstanding, total)

    # ------------------------------------------------------------------------
    # Requests
    # ------------------------------------------------------------------------
    def take_ar(self, now, arid, araddr, arlen, arsize):
        self.ar_log.append((now, arid, araddr, arlen, arsize))
        self.pending_ops.append([self._delay(now), arid, "read", (araddr, arlen, arsize), self.seq])
        self.seq += 1
        self.outstanding_r += 1
        self._outstanding()

    def _perform_read(self, now, arid, araddr, arlen, arsize):
        nbytes = 1 << arsize
        aligned = araddr & ~(nbytes - 1)
        beats = []
        for i in range(arlen + 1):
            beat_addr = aligned + i * nbytes
            lanes = bytearray(self.rng.getrandbits(8) for _ in range(128))
            content = self.mem.read(beat_addr, nbytes)
            lane = beat_addr & 0x7F
            lanes[lane : lane + nbytes] = content
            # Only the beats that touch an error range fail
            error = self.in_error_range(beat_addr, beat_addr + nbytes)
            beats.append((int.from_bytes(bytes(lanes), "little"), SLVERR if error else OKAY))
        self.pending_r.append([now, arid, beats, self.seq])
        self.seq += 1

    def perform_due(self, now):
        """Perform the transactions whose latency has passed, in order per ID.
        Different IDs complete out of order, as in a network-on-chip."""
        seen = set()
        done = []
        for entry in self.pending_ops:
            ident = entry[1]
            if ident in seen:
                continue
            seen.add(ident)
            if entry[0] <= now:
                done.append(entry)
        for entry in done:
            self.pending_ops.remove(entry)
            if entry[2] == "read":
                self._perform_read(now, entry[1], *entry[3])
            else:
                self._perform(now, *entry[3])

    def take_aw(self, now, fields):
        self.aw_log.append((now, dict(fields)))
        self.aw.append(dict(fields))
        self.outstanding_b += 1
        self._outstanding()

    def take_w(self, data, strb, last):
        self.w.append((data, strb, last))
        self.w_log.append((data, strb, last))

    def complete_writes(self, now):
        """Perform every write whose AW and W beats have all arrived."""
        while self.aw:
            aw = self.aw[0]
            beats_needed = aw["len"] + 1
            if len(self.w) < beats_needed:
                return
            beats = [self.w.popleft() for _ in range(beats_needed)]
            self.aw.popleft()
            if not beats[-1][2] or any(last for _, _, last in beats[:-1]):
                self.errors.append(f"WLAST misplaced for AW {aw}")
            self.pending_ops.append([self._delay(now), aw["id"], "write", (aw, beats), self.seq])
            self.seq += 1

    def _perform(self, now, aw, beats):
        nbytes = 1 << aw["size"]
        aligned = aw["addr"] & ~(nbytes - 1)
        error = self.in_error_range(aligned, aligned + len(beats) * nbytes)
        if aw["atop"]:
            if len(beats) != 1:
                self.errors.append(f"atomic with {len(beats)} beats")
            data, strb, _ = beats[0]
            lane = aligned & 0x7F
            raw = data.to_bytes(128, "little")
            wdata = raw[lane : lane + nbytes]
            expected_strb = ((1 << nbytes) - 1) << lane
            if strb != expected_strb:
                self.errors.append(f"atomic strobes {strb:#x} != {expected_strb:#x}")
            original = bytes(nbytes)
            if not error:
                original = M.perform_atomic(self.mem, aw["addr"], aw["size"], aw["atop"], wdata)
            if M.atomic_returns_data(aw["atop"]):
                lanes = bytearray(self.rng.getrandbits(8) for _ in range(128))
                lanes[lane : lane + nbytes] = original
                beat = (int.from_bytes(bytes(lanes), "little"), SLVERR if error else OKAY)
                self.pending_r.append([now, aw["id"], [beat], self.seq])
                self.seq += 1
                self.outstanding_r += 1
        else:
            for i, (data, strb, _) in enumerate(beats):
                beat_addr = aw["addr"] if i == 0 else aligned + i * nbytes
                container = beat_addr & ~(nbytes - 1)
                lane = container & 0x7F
                allowed = ((1 << nbytes) - 1) << lane
                if strb & ~allowed:
                    self.errors.append(f"strobes outside the beat container: {strb:#x}")
                if error:
                    continue
                raw = data.to_bytes(128, "little")
                for b in range(128):
                    if (strb >> b) & 1:
                        self.mem.write((beat_addr & ~0x7F) + b, raw[b : b + 1])
        self.pending_b.append([now, aw["id"], SLVERR if error else OKAY, self.seq])
        self.seq += 1

    # ------------------------------------------------------------------------
    # Responses, in order per ID, R bursts never interleaved
    # ------------------------------------------------------------------------
    @staticmethod
    def _eligible(entries, now):
        seen = set()
        for entry in entries:
            if entry[1] in seen:
                continue
            seen.add(entry[1])
            if entry[0] <= now:
                return entry
        return None

    def next_b(self, now):
        if self.hold or self.rng.random() > self.b_valid_p:
            return None
        return self._eligible(self.pending_b, now)

    def next_r_burst(self, now):
        if self.hold:
            return None
        return self._eligible(self.pending_r, now)


class Bench:
    def __init__(self, dut, salt, error_ranges=()):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.model = ExeModel(NODE_ID, MEMORY_NODE, error_ranges)
        self.mem = MemoryModel(self.rng, error_ranges)
        self.cycle = 0
        self.sent = deque()
        self.queue = deque()
        self.expected = {}
        self.responses = []
        self.errors = []
        self.credits_used = 0
        self.events = {"denied": 0, "nowin": 0, "dstmis": 0, "stale": 0, "stray": 0}
        self.expected_events = {"denied": 0, "nowin": 0, "dstmis": 0, "stray": 0}
        self.rsp_ready_p = 0.8
        self.send_p = 1.0
        self.pace = None
        self.tokens = 0.0
        self.max_credits = 0
        self.first_send_cycle = None
        self.last_w_cycle = None
        self.arrival_cycle = {}
        self.first_ar_cycle = None
        self.first_arvalid_cycle = None
        self.last_send_cycle = None
        self.fw_busy = False
        self.stop_sending = False
        self.stale_keys = set()
        self.loss_pending = False
        self.response_cycles = {}
        self.flex = None
        self.expected_ar = deque()
        self.expected_aw = deque()

    # ------------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------------
    def apply_config(self):
        dut = self.dut
        dut.cfg_node_id.value = self.model.node_id
        dut.cfg_id_set.value = int(self.model.id_set)
        enable = base = mask = 0
        for index, (en, b, m) in enumerate(self.model.windows):
            enable |= int(en) << index
            base |= b << (36 * index)
            mask |= m << (36 * index)
        dut.cfg_ibw_en.value = enable
        dut.cfg_ibw_base.value = base
        dut.cfg_ibw_mask.value = mask

    async def reset(self, wait_sweep=True, start_clock=True):
        dut = self.dut
        if start_clock:
            # A falling reset edge ahead of the first clock edge, so the
            # asynchronous reset acts whatever the random initial state
            dut.rst_n.value = 1
            await Timer(1, unit="ns")
            dut.rst_n.value = 0
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.apply_config()
        dut.lnk_up.value = 1
        dut.lnk_loss.value = 0
        dut.csr_exe_fw_req.value = 0
        dut.csr_exe_fw_we.value = 0
        dut.csr_exe_fw_row.value = 0
        dut.csr_exe_fw_wdata.value = 0
        dut.unpk_exe_valid.value = 0
        dut.unpk_exe_err.value = 0
        dut.unpk_exe_hdr.value = 0
        dut.unpk_exe_data.value = 0
        dut.unpk_exe_mask.value = 0
        dut.exe_pack_rsp_ready.value = 0
        for name in ("awready", "wready", "arready", "bvalid", "rvalid", "rlast"):
            getattr(dut, f"m_axi_{name}").value = 0
        dut.m_axi_bid.value = 0
        dut.m_axi_bresp.value = 0
        dut.m_axi_rid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.loop_task = cocotb.start_soon(self.loop())
        if wait_sweep:
            await self.wait_ready()

    async def wait_ready(self, limit=SWEEP_CYCLES + 64):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if int(self.dut.exe_lnk_ready.value):
                return
        raise AssertionError("exe_lnk_ready did not rise")

    # ------------------------------------------------------------------------
    # Firewall software port
    # ------------------------------------------------------------------------
    async def fw_access(self, row, write, data=0, limit=4000):
        dut = self.dut
        while self.fw_busy:
            await FallingEdge(dut.clk)
        self.fw_busy = True
        dut.csr_exe_fw_req.value = 1
        dut.csr_exe_fw_we.value = int(write)
        dut.csr_exe_fw_row.value = row
        dut.csr_exe_fw_wdata.value = data
        start = self.cycle
        result = None
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if int(dut.exe_csr_fw_done.value):
                if not write:
                    result = int(dut.exe_csr_fw_rdata.value)
                break
        else:
            raise AssertionError(f"firewall access to row {row} never completed")
        dut.csr_exe_fw_req.value = 0
        self.fw_busy = False
        return result, self.cycle - start

    async def grant(self, src, window, read, write):
        self.model.grant(src, window, read, write)
        await self.fw_access(src, True, self.model.firewall[src])

    # ------------------------------------------------------------------------
    # Requests
    # ------------------------------------------------------------------------
    def submit(self, req: Request):
        """Queue a request; the model computes its response when it is sent."""
        self.queue.append(req)

    def _present(self, req):
        dut = self.dut
        line, mask = req.line_and_mask(self.rng)
        dut.unpk_exe_valid.value = 1
        dut.unpk_exe_err.value = int(req.err)
        dut.unpk_exe_hdr.value = req.header()
        dut.unpk_exe_data.value = line
        dut.unpk_exe_mask.value = mask
        if self.flex is not None and req.src == self.flex["src"]:
            # Inside the window of a firewall change either outcome is allowed
            current = self.model.firewall.get(req.src, 0)
            self.model.firewall[req.src] = self.flex["old_row"]
            req.alternative = dict(self.model.expect(req))
            self.model.firewall[req.src] = current
        expect = self.model.expect(req)
        if expect["event"]:
            self.expected_events[expect["event"]] += 1
        self.expected.setdefault(req.key, deque()).append(req)
        alternative = getattr(req, "alternative", None)
        optional = alternative is not None and alternative["issued"] != expect["issued"]
        if expect["issued"] or optional:
            target = self.expected_ar if req.opcode == D.OPC_RD else self.expected_aw
            target.append([req, expected_axi(req), optional])
        self.arrival_cycle[req.key] = self.cycle
        self.credits_used += 1
        self.sent.append(req)
        self.last_send_cycle = self.cycle

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------
    async def loop(self):
        dut = self.dut
        mem = self.mem
        r_beats = None
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            now = self.cycle

            # Credits returned
            if int(dut.exe_crd_free.value):
                self.credits_used -= 1
            for name in ("denied", "nowin", "dstmis", "stale", "stray"):
                if int(getattr(dut, f"exe_evt_{name}").value):
                    self.events[name] += 1

            # Request arrival, at most one per cycle, optionally at a fixed
            # average interval
            dut.unpk_exe_valid.value = 0
            if self.pace is not None and self.queue:
                self.tokens = min(self.tokens + 1.0 / self.pace, 2.0)
            if (
                self.queue
                and not self.stop_sending
                and self.credits_used < SLOTS
                and self.rng.random() < self.send_p
                and (self.pace is None or self.tokens >= 1.0)
            ):
                if self.pace is not None:
                    self.tokens -= 1.0
                if self.first_send_cycle is None:
                    self.first_send_cycle = now
                self._present(self.queue.popleft())
            self.max_credits = max(self.max_credits, self.credits_used)

            # AR
            if int(dut.m_axi_arvalid.value):
                if self.first_arvalid_cycle is None:
                    self.first_arvalid_cycle = now
                ready = self.rng.random() < mem.ar_ready_p
                dut.m_axi_arready.value = int(ready)
                if ready:
                    if self.first_ar_cycle is None:
                        self.first_ar_cycle = now
                    fields = {
                        name: int(getattr(dut, f"m_axi_ar{name}").value)
                        for name in ("id", "addr", "len", "size", "cache", "prot", "qos")
                    }
                    self._check_issue(self.expected_ar, fields, "AR")
                    mem.take_ar(now, fields["id"], fields["addr"], fields["len"], fields["size"])
                    if int(dut.m_axi_arburst.value) != D.AXI_BURST_INCR or int(
                        dut.m_axi_arlock.value
                    ):
                        self.errors.append("AR burst type or lock wrong")
            else:
                dut.m_axi_arready.value = int(self.rng.random() < mem.ar_ready_p)

            # AW
            if int(dut.m_axi_awvalid.value):
                ready = self.rng.random() < mem.aw_ready_p
                dut.m_axi_awready.value = int(ready)
                if ready:
                    fields = {
                        name: int(getattr(dut, f"m_axi_aw{name}").value)
                        for name in ("id", "addr", "len", "size", "cache", "prot", "qos", "atop")
                    }
                    if int(dut.m_axi_awburst.value) != D.AXI_BURST_INCR or int(
                        dut.m_axi_awlock.value
                    ):
                        self.errors.append("AW burst type or lock wrong")
                    self._check_issue(self.expected_aw, fields, "AW")
                    mem.take_aw(now, fields)
            else:
                dut.m_axi_awready.value = int(self.rng.random() < mem.aw_ready_p)

            # W
            if int(dut.m_axi_wvalid.value):
                ready = self.rng.random() < mem.w_ready_p
                dut.m_axi_wready.value = int(ready)
                if ready:
                    self.last_w_cycle = now
                    mem.take_w(
                        int(dut.m_axi_wdata.value),
                        int(dut.m_axi_wstrb.value),
                        int(dut.m_axi_wlast.value),
                    )
            else:
                dut.m_axi_wready.value = int(self.rng.random() < mem.w_ready_p)
            mem.complete_writes(now)
            mem.perform_due(now)

            # B, held until taken. BREADY and RREADY come from registers, so
            # the values read now are the ones the next rising edge samples.
            if mem.b_drive is None:
                mem.b_drive = mem.next_b(now)
            if mem.b_drive is not None:
                dut.m_axi_bvalid.value = 1
                dut.m_axi_bid.value = mem.b_drive[1]
                dut.m_axi_bresp.value = mem.b_drive[2]
                if int(dut.m_axi_bready.value):
                    mem.b_log.append((now, mem.b_drive[1], mem.b_drive[2]))
                    mem.pending_b.remove(mem.b_drive)
                    mem.outstanding_b -= 1
                    mem.b_drive = None
            else:
                dut.m_axi_bvalid.value = 0

            # R, whole bursts, gaps allowed inside
            if r_beats is None:
                entry = mem.next_r_burst(now)
                if entry is not None:
                    r_beats = {"entry": entry, "index": 0, "driving": False}
            if r_beats is not None and (r_beats["driving"] or self.rng.random() < mem.r_valid_p):
                beat_data, beat_resp = r_beats["entry"][2][r_beats["index"]]
                dut.m_axi_rvalid.value = 1
                dut.m_axi_rid.value = r_beats["entry"][1]
                dut.m_axi_rdata.value = beat_data
                dut.m_axi_rresp.value = beat_resp
                dut.m_axi_rlast.value = int(r_beats["index"] == len(r_beats["entry"][2]) - 1)
                r_beats["driving"] = True
                if int(dut.m_axi_rready.value):
                    r_beats["index"] += 1
                    r_beats["driving"] = False
                    if r_beats["index"] == len(r_beats["entry"][2]):
                        mem.pending_r.remove(r_beats["entry"])
                        mem.outstanding_r -= 1
                        r_beats = None
            else:
                dut.m_axi_rvalid.value = 0

            # Responses to tx_pack
            ready = self.rng.random() < self.rsp_ready_p
            dut.exe_pack_rsp_ready.value = int(ready)
            if ready and int(dut.exe_pack_rsp_valid.value):
                hdr = int(dut.exe_pack_rsp_hdr.value)
                line = int(dut.exe_pack_rsp_data.value).to_bytes(256, "little")
                self._check_response(hdr, line)

    def _check_issue(self, queue, fields, channel):
        """Issued requests leave in arrival order with the fields of their
        header."""
        # Requests caught by a firewall change may or may not be issued
        while queue and queue[0][2] and any(
            fields[name] != queue[0][1][name] for name in ("addr", "len", "size")
        ):
            queue.popleft()
        if not queue:
            self.errors.append(f"cycle {self.cycle}: {channel} {fields} for no issued request")
            return
        req, want, _ = queue.popleft()
        for name, value in want.items():
            if name not in fields:
                if value:
                    self.errors.append(f"cycle {self.cycle}: {channel} of {req.key} has {name}")
            elif name == "id" and value is None:
                if not fields["id"] >> 7:
                    self.errors.append(f"cycle {self.cycle}: atomic {channel} ID {fields['id']:#x}")
            elif fields[name] != value:
                self.errors.append(
                    f"cycle {self.cycle}: {channel} of {req.key} {name} {fields[name]:#x} "
                    f"!= expected {value:#x}"
                )

    def _check_response(self, hdr, line):
        src = D.field(hdr, D.MQ_DST_LSB, 10)
        tag = D.field(hdr, D.RS_TAG_LSB, 8)
        gen = D.field(hdr, D.RS_GEN_LSB, 4)
        key = (src, tag, gen)
        pending = self.expected.get(key)
        if not pending:
            self.errors.append(f"cycle {self.cycle}: unexpected response {hdr:#x}")
            return
        req = pending.popleft()
        if not pending:
            del self.expected[key]
        if key in self.stale_keys:
            self.errors.append(f"cycle {self.cycle}: response to an old-session request {key}")
        problems = compare_response(req.expect, hdr, line)
        alternative = getattr(req, "alternative", None)
        if alternative is None and self.flex is not None and req.src == self.flex["src"]:
            # Looked up after the change began: the denial is also allowed
            alternative = dict(req.expect, status=SLVERR, len=1, data=None)
        if problems and alternative is not None and self._flexible(req):
            if not compare_response(alternative, hdr, line):
                problems = []
                req.status = alternative["status"]
        req.observed_status = D.field(hdr, D.RS_STAT_LSB, 2)
        if problems:
            self.errors.append(
                f"cycle {self.cycle}: response to {key} (opcode {req.opcode:#x} addr {req.addr:#x} "
                f"nbytes {req.nbytes} size {req.size} atop {req.atop:#x} err {int(req.err)} "
                f"dst {req.dst:#x}): " + "; ".join(problems)
            )
        self.responses.append((self.cycle, req))
        self.response_cycles[key] = self.cycle

    def _flexible(self, req):
        arrival = self.arrival_cycle[req.key]
        end = self.flex["end"]
        return self.cycle >= self.flex["start"] and (end is None or arrival < end)

    # ------------------------------------------------------------------------
    # Firewall change under traffic
    # ------------------------------------------------------------------------
    def begin_firewall_change(self, src):
        self.flex = {
            "src": src,
            "old_row": self.model.firewall.get(src, 0),
            "start": self.cycle,
            "end": None,
        }
        for queue in (self.expected_ar, self.expected_aw):
            for entry in queue:
                if entry[0].src == src:
                    entry[2] = True

    def end_firewall_change(self, settle=16):
        self.flex["end"] = self.cycle + settle

    # ------------------------------------------------------------------------
    # Link loss
    # ------------------------------------------------------------------------
    async def pulse_loss(self, stale):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.lnk_loss.value = 1
        for req in stale:
            pending = self.expected.get(req.key)
            if pending and req in pending:
                pending.remove(req)
                if not pending:
                    del self.expected[req.key]
            self.stale_keys.add(req.key)
        await FallingEdge(dut.clk)
        dut.lnk_loss.value = 0

    # ------------------------------------------------------------------------
    # Completion
    # ------------------------------------------------------------------------
    def outstanding(self):
        return sum(len(v) for v in self.expected.values())

    async def drain(self, limit=20000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not self.queue and self.outstanding() == 0:
                break
        else:
            raise AssertionError(
                f"{self.outstanding()} responses missing, {len(self.queue)} requests unsent"
            )
        for _ in range(40):
            await FallingEdge(self.dut.clk)

    def finish(self, check_memory=True, check_events=True):
        errors = list(self.errors) + list(self.mem.errors)
        if check_memory:
            for addr in set(self.model.memory.data) | set(self.mem.mem.data):
                want = self.model.memory.read(addr, 1)
                got = self.mem.mem.read(addr, 1)
                if want != got:
                    errors.append(f"memory {addr:#x}: {got.hex()} != expected {want.hex()}")
                    if len(errors) > 40:
                        break
        for queue in (self.expected_ar, self.expected_aw):
            while queue and queue[-1][2]:
                queue.pop()
        if self.expected_ar or self.expected_aw:
            errors.append(
                f"{len(self.expected_ar)} reads and {len(self.expected_aw)} writes never issued"
            )
        if self.credits_used != 0:
            errors.append(f"{self.credits_used} REQ credits not returned")
        if check_events:
            for name, count in self.expected_events.items():
                if self.events[name] != count:
                    errors.append(f"event {name}: {self.events[name]} != expected {count}")
        if errors:
            raise AssertionError("\n".join(errors[:40]))
