# ============================================================================
# csr_env.py : dsl_csr testbench, drivers and cycle scoreboard
# ============================================================================
"""Drivers for the management, firewall and event ports, the APB host, and a
scoreboard that replays every cycle through CsrModel using the timing rules of
the register chapter and compares every output."""

from __future__ import annotations

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from csr_model import (
    BY_NAME,
    CMD,
    COUNTER_OF_INPUT,
    EVENT_INPUTS,
    FLUSH_INPUT,
    IRQ_BITS,
    MASK32,
    REGS,
    RWF,
    CsrModel,
    strobe_mask,
)

CLOCK_NS = 10
CFG_SIGNALS = [
    "cfg_node_id",
    "cfg_id_set",
    "cfg_link_en",
    "cfg_tmo_tick",
    "cfg_abort_bound",
    "cfg_quarantine",
    "cfg_replay_tmo",
    "cfg_retrain_limit",
    "cfg_retrain_tmo",
    "cfg_ack_count",
    "cfg_ack_timer",
    "cfg_param_interval",
    "cfg_obw_en",
    "cfg_obw_base",
    "cfg_obw_mask",
    "cfg_obw_dst",
    "cfg_obw_rbase",
    "cfg_ibw_en",
    "cfg_ibw_base",
    "cfg_ibw_mask",
    "cfg_ntf_registrant",
    "cfg_ntf_route",
    "cfg_ntf_interval",
    "cfg_ntf_timeout",
]


class MgtRequest:
    def __init__(self, op: int, addr: int, wdata: int, mgr: int) -> None:
        self.op = op
        self.addr = addr
        self.wdata = wdata
        self.mgr = mgr
        self.status = None
        self.rdata = None
        self.accept_cycle = None
        self.rsp_cycle = None
        self.abandoned = False
        self.done = cocotb.triggers.Event()


class CsrEnv:
    def __init__(self, dut, salt: int = 1, max_errors: int = 10) -> None:
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.model = CsrModel()
        self.max_errors = max_errors
        self.errors: list[str] = []
        self.checks = 0

        # Cycle state of the scoreboard
        self.cycle = 0
        self.since_reset = 0
        self.in_reset = True
        self.apb_pending = None
        self.prev_events = 0
        self.prev_flush = 0
        self.prev_irq = 0
        self.mgt_state = "IDLE"
        self.mgt_ready = False
        self.mgt_current: MgtRequest | None = None
        self.mgt_cur = 0
        self.mgt_decision = None
        self.rsp_expected = None

        # Records for directed checks
        self.apb_log: list[dict] = []
        self.commit_cycles: list[int] = []

        # Drivers
        self.mgt_queue: deque[MgtRequest] = deque()
        self.mgt_in_flight: deque[MgtRequest] = deque()
        self.mgt_gap = 0.0
        self.fw_rows: dict[int, int] = {}
        self.fw_latency = (1, 6)
        self.event_rates = [0.0] * len(EVENT_INPUTS)
        self.event_pulses = [0] * len(EVENT_INPUTS)
        self.one_shot: set[int] = set()
        self.lnk_state_random = False

        for name in EVENT_INPUTS:
            getattr(dut, name).value = 0
        dut.lnk_state.value = 0
        dut.exe_csr_fw_done.value = 0
        dut.exe_csr_fw_rdata.value = 0
        dut.mgt_csr_req_valid.value = 0
        dut.mgt_csr_req_op.value = 0
        dut.mgt_csr_req_addr.value = 0
        dut.mgt_csr_req_wdata.value = 0
        dut.mgt_csr_req_mgr.value = 0
        dut.rst_n.value = 0

        self.apb = ApbMaster(
            Apb4Bus.from_prefix(dut, "apb"), dut.clk, seednum=self.rng.getrandbits(24)
        )
        self.apb.return_int = True

        cocotb.start_soon(self._start_clock())
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._mgt_driver())
        cocotb.start_soon(self._fw_responder())
        cocotb.start_soon(self._event_driver())

    # ------------------------------------------------------------------------
    # Reset and helpers
    # ------------------------------------------------------------------------
    async def _start_clock(self) -> None:
        # A falling reset edge ahead of the first clock edge of either
        # direction, so the asynchronous reset acts whatever the random
        # initial state
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False)

    async def reset(self, cycles: int = 4) -> None:
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def settle(self) -> None:
        """Wait until the effects of the access that just returned are
        visible: the host returns before the edge that completes it."""
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def cycles(self, count: int) -> None:
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def error(self, message: str) -> None:
        if len(self.errors) < self.max_errors:
            self.dut._log.error(f"cycle {self.cycle}: {message}")
        self.errors.append(f"cycle {self.cycle}: {message}")

    def expect(self, name: str, actual: int, expected: int) -> None:
        self.checks += 1
        if actual != expected:
            self.error(f"{name} is {actual:#x}, expected {expected:#x}")

    def finish(self) -> None:
        assert self.checks > 0, "the scoreboard checked nothing"
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    # ------------------------------------------------------------------------
    # APB access with the expected error taken from the address alone
    # ------------------------------------------------------------------------
    async def apb_read(self, addr: int, error: bool | None = None) -> int:
        if error is None:
            error = addr not in REGS
        return await self.apb.read(addr, error_expected=error)

    async def apb_write(self, addr: int, data: int, strobe: int = 0xF,
                        error: bool | None = None) -> None:
        if error is None:
            error = self.model.apb_error(addr, True, False)
        await self.apb.write(addr, data, strb=strobe, error_expected=error)

    # ------------------------------------------------------------------------
    # Management operations
    # ------------------------------------------------------------------------
    def mgt_submit(self, op: int, addr: int, wdata: int = 0, mgr: int = 0) -> MgtRequest:
        request = MgtRequest(op, addr, wdata & MASK32, mgr & MASK32)
        self.mgt_queue.append(request)
        return request

    async def mgt(self, op: int, addr: int, wdata: int = 0, mgr: int = 0) -> MgtRequest:
        request = self.mgt_submit(op, addr, wdata, mgr)
        await request.done.wait()
        return request

    async def _mgt_driver(self) -> None:
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk)
            if current is not None and current.accept_cycle is not None:
                current = None
            if current is None and self.mgt_queue and self.rng.random() >= self.mgt_gap:
                current = self.mgt_queue.popleft()
            if current is None:
                dut.mgt_csr_req_valid.value = 0
                continue
            dut.mgt_csr_req_valid.value = 1
            dut.mgt_csr_req_op.value = current.op
            dut.mgt_csr_req_addr.value = current.addr
            dut.mgt_csr_req_wdata.value = current.wdata
            dut.mgt_csr_req_mgr.value = current.mgr
            self._mgt_driving = current

    # ------------------------------------------------------------------------
    # Firewall side of dsl_ib_exe: answers each request after a random delay
    # ------------------------------------------------------------------------
    async def _fw_responder(self) -> None:
        dut = self.dut
        countdown = None
        done_now = False
        while True:
            await FallingEdge(dut.clk)
            answer = None
            if int(dut.rst_n.value) == 1 and int(dut.csr_exe_fw_req.value) == 1 and not done_now:
                if countdown is None:
                    countdown = self.rng.randint(*self.fw_latency)
                countdown -= 1
                if countdown <= 0:
                    countdown = None
                    row = int(dut.csr_exe_fw_row.value)
                    if int(dut.csr_exe_fw_we.value):
                        self.fw_rows[row] = int(dut.csr_exe_fw_wdata.value)
                        answer = self.rng.getrandbits(64)
                    else:
                        answer = self.fw_rows.get(row, 0)
            elif int(dut.rst_n.value) != 1:
                countdown = None
            await RisingEdge(dut.clk)
            done_now = answer is not None
            dut.exe_csr_fw_done.value = int(done_now)
            if done_now:
                dut.exe_csr_fw_rdata.value = answer

    # ------------------------------------------------------------------------
    # Event pulses at programmed rates
    # ------------------------------------------------------------------------
    async def _event_driver(self) -> None:
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            for index, name in enumerate(EVENT_INPUTS):
                rate = self.event_rates[index]
                bit = 1 if rate and self.rng.random() < rate else 0
                if index in self.one_shot:
                    bit = 1
                # The flush input carries a count of one or two
                if bit and name == FLUSH_INPUT:
                    bit = self.rng.randint(1, 2)
                getattr(dut, name).value = bit
                self.event_pulses[index] += bit
            self.one_shot.clear()
            if self.lnk_state_random and self.rng.random() < 0.05:
                dut.lnk_state.value = self.rng.randint(0, 4)

    async def pulse(self, name: str) -> None:
        """One cycle of one event input, driven after the next clock edge."""
        self.one_shot.add(EVENT_INPUTS.index(name))
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    def counted_pulses(self, counter: int) -> int:
        """Event count driven so far on every input of one counter."""
        return sum(self.event_pulses[index] for index, name in enumerate(EVENT_INPUTS)
                   if COUNTER_OF_INPUT.get(name) == counter)

    def set_event_rates(self, rate) -> None:
        if isinstance(rate, (int, float)):
            self.event_rates = [float(rate)] * len(EVENT_INPUTS)
        else:
            self.event_rates = list(rate)

    # ------------------------------------------------------------------------
    # Scoreboard
    # ------------------------------------------------------------------------
    async def _monitor(self) -> None:
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self._step()

    def _reset_state(self) -> None:
        self.model.reset()
        self.since_reset = 0
        self.apb_pending = None
        self.prev_events = 0
        self.prev_flush = 0
        self.prev_irq = 0
        self.mgt_state = "IDLE"
        self.mgt_ready = False
        self.rsp_expected = None
        for request in list(self.mgt_in_flight):
            request.abandoned = True
            request.done.set()
        self.mgt_in_flight.clear()
        self.mgt_current = None

    def _step(self) -> None:
        dut = self.dut
        if int(dut.rst_n.value) != 1:
            self._reset_state()
            self.in_reset = True
            for name in ("apb_pready", "csr_mgt_rsp_valid", "csr_exe_fw_req",
                         "mgt_csr_req_ready", "irq"):
                self.expect(f"{name} in reset", int(getattr(dut, name).value), 0)
            return
        self.in_reset = False
        self.since_reset += 1
        model = self.model
        lnk_state = int(dut.lnk_state.value)

        # Inputs of this cycle
        psel = int(dut.apb_psel.value)
        penable = int(dut.apb_penable.value)
        pwrite = int(dut.apb_pwrite.value)
        paddr = int(dut.apb_paddr.value)
        pwdata = int(dut.apb_pwdata.value)
        pstrb = int(dut.apb_pstrb.value)
        req_valid = int(dut.mgt_csr_req_valid.value)
        fw_done = int(dut.exe_csr_fw_done.value)
        fw_rdata = int(dut.exe_csr_fw_rdata.value) if fw_done else 0
        events = 0
        for index, name in enumerate(EVENT_INPUTS):
            events |= int(int(getattr(dut, name).value) != 0) << index
        flush = int(getattr(dut, FLUSH_INPUT).value)

        # Outputs: APB handshake
        commit_now = self.mgt_state == "COMMIT"
        pready_expected = int(self.since_reset >= 2 and not commit_now)
        pready = int(dut.apb_pready.value)
        self.expect("apb_pready", pready, pready_expected)
        apb_done = psel and penable and pready
        apb_capture = psel and not (penable and pready)
        apb_write_effect = None
        if apb_done:
            pending = self.apb_pending
            if pending is None:
                self.error("APB access phase without a captured setup")
            else:
                addr = pending["addr"]
                write = pending["write"]
                reg = REGS.get(addr)
                busy_error = bool(write and reg and reg.access in (RWF, CMD) and model.fw_busy)
                error = pending["static_error"] or busy_error
                self.expect("apb_pslverr", int(dut.apb_pslverr.value), int(error))
                if not write:
                    self.expect(f"apb_prdata of {addr:#06x}", int(dut.apb_prdata.value),
                                pending["rdata"])
                if write and not error:
                    apb_write_effect = (addr, pending["data"], strobe_mask(pending["strobe"]))
                self.apb_log.append({
                    "addr": addr, "write": write, "data": pending["data"], "error": error,
                    "setup_since_reset": pending["setup_since_reset"],
                    "done_since_reset": self.since_reset, "done_cycle": self.cycle,
                })
            self.apb_pending = None
        if apb_capture:
            first = self.apb_pending["setup_since_reset"] if self.apb_pending else self.since_reset
            self.apb_pending = {
                "addr": paddr, "write": pwrite, "rdata": model.read(paddr, lnk_state),
                "static_error": model.apb_error(paddr, bool(pwrite), False),
                "data": pwdata, "strobe": pstrb, "setup_since_reset": first,
            }

        # Outputs: management port
        self.expect("mgt_csr_req_ready", int(dut.mgt_csr_req_ready.value), int(self.mgt_ready))
        rsp_valid = int(dut.csr_mgt_rsp_valid.value)
        self.expect("csr_mgt_rsp_valid", rsp_valid, int(self.rsp_expected is not None))
        if rsp_valid and self.rsp_expected is not None:
            request, status, rdata = self.rsp_expected
            actual_status = int(dut.csr_mgt_rsp_status.value)
            actual_rdata = int(dut.csr_mgt_rsp_rdata.value)
            self.expect(f"rsp status of op {request.op} at {request.addr:#06x}",
                        actual_status, status)
            self.expect(f"rsp rdata of op {request.op} at {request.addr:#06x}",
                        actual_rdata, rdata)
            request.status = actual_status
            request.rdata = actual_rdata
            request.rsp_cycle = self.cycle
            if self.mgt_in_flight and self.mgt_in_flight[0] is request:
                self.mgt_in_flight.popleft()
            request.done.set()
        self.rsp_expected = None

        # Outputs: firewall request, interrupt, configuration
        fw_req = int(dut.csr_exe_fw_req.value)
        self.expect("csr_exe_fw_req", fw_req, int(model.fw_busy))
        if fw_req and model.fw_busy:
            we, row, wdata = model.fw_request()
            self.expect("csr_exe_fw_we", int(dut.csr_exe_fw_we.value), int(we))
            self.expect("csr_exe_fw_row", int(dut.csr_exe_fw_row.value), row)
            self.expect("csr_exe_fw_wdata", int(dut.csr_exe_fw_wdata.value), wdata)
        self.expect("irq", int(dut.irq.value), self.prev_irq)
        expected_cfg = model.cfg()
        for name in CFG_SIGNALS:
            self.expect(name, int(getattr(dut, name).value), expected_cfg[name])

        # Management engine, evaluated on the values of this cycle
        mgt_effect = None
        ready_next = self.mgt_ready
        state_next = self.mgt_state
        if self.mgt_state == "IDLE":
            ready_next = True
            if req_valid and self.mgt_ready:
                request = getattr(self, "_mgt_driving", None)
                if request is None or request.addr != int(dut.mgt_csr_req_addr.value):
                    self.error("management request accepted that the driver did not present")
                else:
                    request.accept_cycle = self.cycle
                    self.mgt_in_flight.append(request)
                    self.mgt_current = request
                state_next = "READ"
                ready_next = False
        elif self.mgt_state == "READ":
            request = self.mgt_current
            self.mgt_cur = model.read(request.addr, lnk_state)
            hold = (apb_done and pwrite) or fw_done
            if not hold:
                state_next = "COMMIT"
        elif self.mgt_state == "COMMIT":
            request = self.mgt_current
            status, write, value = model.mgt_decide(
                request.op, request.addr, self.mgt_cur, request.mgr, model.fw_busy)
            self.mgt_decision = status
            if write:
                mgt_effect = (request.addr, request.wdata if value is None else value, MASK32)
            self.commit_cycles.append(self.cycle)
            state_next = "POST"
        else:
            request = self.mgt_current
            self.rsp_expected = (request, self.mgt_decision, model.read(request.addr, lnk_state))
            state_next = "IDLE"
            ready_next = True

        # Effects at the end of this cycle, in the documented order
        irq_now = int(bool(model.irq_status & model.values[BY_NAME["IRQ_ENABLE"].addr]))
        fw_finish = bool(fw_done and model.fw_busy)
        for effect in (apb_write_effect, mgt_effect):
            if effect is not None:
                model.write(*effect)
        for index, name in enumerate(EVENT_INPUTS):
            if self.prev_events >> index & 1 and name in COUNTER_OF_INPUT:
                amount = self.prev_flush if name == FLUSH_INPUT else 1
                model.count(COUNTER_OF_INPUT[name], amount)
        for name, (bit, inputs) in IRQ_BITS.items():
            for event in inputs:
                if self.prev_events >> EVENT_INPUTS.index(event) & 1:
                    model.irq_status |= 1 << bit
        if self.prev_events >> EVENT_INPUTS.index("lnk_attach") & 1:
            model.attach = (model.attach + 1) & 0xFF
        if self.prev_events >> EVENT_INPUTS.index("lnk_detach") & 1:
            model.detach = (model.detach + 1) & 0xFF
        if fw_finish:
            model.fw_finish(fw_rdata)

        self.prev_events = events
        self.prev_flush = flush
        self.prev_irq = irq_now
        self.mgt_state = state_next
        self.mgt_ready = ready_next


def fw_reg(addr: int) -> bool:
    reg = REGS.get(addr)
    return bool(reg and reg.access in (RWF, CMD))
