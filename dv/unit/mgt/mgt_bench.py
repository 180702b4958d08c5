# ============================================================================
# mgt_bench.py : drivers, register port model and monitor for dsl_mgt
# ============================================================================
"""Testbench for dsl_mgt. With the dsl_mgt_tb top the agent runs against the
real dsl_csr; with dsl_mgt alone a register port model answers with random
acceptance and response delays. Packets are sent only against the four MGT
credits, and mgt_pack_ready is driven with random backpressure."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mgt_model import OPC_MGT_NTF, OPC_MGT_REQ, RegisterModel, describe

CLOCK_NS = 2
CREDITS = 4
FIXED_NODE = 0x155


def watchdog(cycles):
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class BenchError(AssertionError):
    pass


class MgtBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.real_csr = hasattr(dut, "apb_psel")
        self.expect_model = RegisterModel()
        self.port_model = RegisterModel()
        self.to_send = deque()
        self.sent = []
        self.sent_edges = []
        self.expected = []
        self.responses = []
        self.notifications = []
        self.attach_edges = []
        self.tmo_edges = []
        self.ntf_counts = {"sent": 0, "resent": 0}
        self.frees = 0
        self.bad = 0
        self.edge = 0
        self.credits = CREDITS
        self.ready_chance = 1.0
        self.stall = 0
        self.gap_chance = 0.0
        self.csr_delay = (0, 0)
        self.csr_latency = (2, 2)
        self.hold = False

    # ------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        dut.lnk_loss.value = 0
        dut.lnk_attach.value = 0
        dut.lnk_detach.value = 0
        dut.unpk_mgt_valid.value = 0
        dut.unpk_mgt_msg.value = 0
        dut.mgt_pack_ready.value = 0
        if self.real_csr:
            for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata"):
                getattr(dut, name).value = 0
        else:
            dut.cfg_node_id.value = FIXED_NODE
            for name in ("cfg_ntf_registrant", "cfg_ntf_route", "cfg_ntf_interval",
                         "cfg_ntf_timeout"):
                getattr(dut, name).value = 0
            dut.mgt_csr_req_ready.value = 0
            dut.csr_mgt_rsp_valid.value = 0
            dut.csr_mgt_rsp_status.value = 0
            dut.csr_mgt_rsp_rdata.value = 0
        # Reset before the first rising edge, so no register starts from
        # its random initial value
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._sender())
        cocotb.start_soon(self._ready_driver())
        if not self.real_csr:
            cocotb.start_soon(self._csr_port())
        for _ in range(2):
            await FallingEdge(dut.clk)

    def node_id(self):
        return self.expect_model.node_id() if self.real_csr else FIXED_NODE

    def queue(self, request):
        """Queue a packet and compute the response it must get."""
        self.to_send.append(request)
        if request.opcode == OPC_MGT_REQ:
            status, value = self.expect_model.apply(request.op, request.addr, request.wdata, request.mgr)
            self.expected.append((request, request.response(status, value, self.node_id())))

    # ------------------------------------------------------------------
    async def _sender(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.hold:
                continue
            dut.unpk_mgt_valid.value = 0
            if self.to_send and self.credits > 0 and self.rng.random() >= self.gap_chance:
                request = self.to_send.popleft()
                dut.unpk_mgt_valid.value = 1
                dut.unpk_mgt_msg.value = request.message()
                self.credits -= 1
                self.sent.append(request)
                self.sent_edges.append(self.edge)

    async def _ready_driver(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.stall > 0:
                self.stall -= 1
                dut.mgt_pack_ready.value = 0
            else:
                dut.mgt_pack_ready.value = 1 if self.rng.random() < self.ready_chance else 0

    async def _csr_port(self):
        """Register port model: one operation at a time, in order."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            for _ in range(self.rng.randint(*self.csr_delay)):
                await FallingEdge(dut.clk)
            dut.mgt_csr_req_ready.value = 1
            # Sampled before the rising edge at which the transfer happens
            while True:
                await ReadOnly()
                if int(dut.mgt_csr_req_valid.value):
                    break
                await FallingEdge(dut.clk)
                dut.mgt_csr_req_ready.value = 1
            op = int(dut.mgt_csr_req_op.value)
            addr = int(dut.mgt_csr_req_addr.value)
            wdata = int(dut.mgt_csr_req_wdata.value)
            mgr = int(dut.mgt_csr_req_mgr.value)
            await FallingEdge(dut.clk)
            dut.mgt_csr_req_ready.value = 0
            status, value = self.port_model.apply(op, addr, wdata, mgr)
            for _ in range(self.rng.randint(*self.csr_latency)):
                await FallingEdge(dut.clk)
            dut.csr_mgt_rsp_valid.value = 1
            dut.csr_mgt_rsp_status.value = status
            dut.csr_mgt_rsp_rdata.value = value
            await FallingEdge(dut.clk)
            dut.csr_mgt_rsp_valid.value = 0
            # The agent's next operation follows the response
            await RisingEdge(dut.clk)

    async def _monitor(self):
        # Inputs change at the falling edge and outputs at the rising edge,
        # so the read-only phase after the falling edge shows what the next
        # rising edge samples
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.edge += 1
            await ReadOnly()
            if int(dut.mgt_pack_valid.value) and int(dut.mgt_pack_ready.value):
                message = int(dut.mgt_pack_msg.value)
                if message & 0x3F == OPC_MGT_NTF:
                    self.notifications.append((self.edge, message))
                else:
                    self.responses.append((self.edge, message))
            if int(dut.lnk_attach.value):
                self.attach_edges.append(self.edge)
            if int(dut.mgt_evt_ntf_tmo.value):
                self.tmo_edges.append(self.edge)
            self.ntf_counts["sent"] += int(dut.mgt_evt_ntf_sent.value)
            self.ntf_counts["resent"] += int(dut.mgt_evt_ntf_resent.value)
            if int(dut.mgt_crd_free.value):
                self.frees += 1
                self.credits += 1
            if int(dut.mgt_evt_bad.value):
                self.bad += 1

    def new_session(self):
        """Forget every packet after a reset of the agent and the registers."""
        self.expect_model = RegisterModel()
        self.to_send.clear()
        self.sent = []
        self.expected = []
        self.responses = []
        self.notifications = []
        self.attach_edges = []
        self.tmo_edges = []
        self.ntf_counts = {"sent": 0, "resent": 0}
        self.frees = 0
        self.bad = 0
        self.credits = CREDITS

    def send_now(self, request):
        """Drive one packet in this cycle, bypassing the sender."""
        status, value = self.expect_model.apply(request.op, request.addr, request.wdata, request.mgr)
        self.expected.append((request, request.response(status, value, self.node_id())))
        self.dut.unpk_mgt_valid.value = 1
        self.dut.unpk_mgt_msg.value = request.message()
        self.credits -= 1
        self.sent.append(request)

    # ------------------------------------------------------------------
    async def wait_idle(self, limit=4000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not self.to_send and self.frees == len(self.sent):
                for _ in range(20):
                    await FallingEdge(self.dut.clk)
                return
        raise BenchError(f"not idle after {limit} cycles: {len(self.to_send)} unsent, "
                         f"{self.frees} of {len(self.sent)} slots freed")

    def check(self, bad=0):
        problems = []
        if len(self.responses) != len(self.expected):
            problems.append(f"{len(self.responses)} responses, expected {len(self.expected)}")
        for index, ((request, want), (_, got)) in enumerate(zip(self.expected, self.responses)):
            if got != want:
                problems.append(
                    f"response {index} to {request}:\n  got      {describe(got)}\n  expected {describe(want)}"
                )
                break
        if self.frees != len(self.sent):
            problems.append(f"{self.frees} slots freed for {len(self.sent)} packets")
        if self.bad != bad:
            problems.append(f"{self.bad} bad packets counted, expected {bad}")
        if problems:
            for index, (request, want) in enumerate(self.expected[:40]):
                self.dut._log.info(f"expected {index}: {describe(want)}")
            for index, (edge, got) in enumerate(self.responses[:40]):
                self.dut._log.info(f"got {index} at cycle {edge}: {describe(got)}")
            raise BenchError("\n".join(problems))
