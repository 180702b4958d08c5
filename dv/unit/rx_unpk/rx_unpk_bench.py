# ============================================================================
# rx_unpk_bench.py : driver, monitor and checks around dsl_rx_unpk
# ============================================================================
"""Drives verified DATA flits into dsl_rx_unpk at the falling edge and
samples every output after each rising edge. A flit's arrival edge is the
rising edge that samples it. Deliveries are compared per VC, in order, with
the model's expectations."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rx_unpk_model import QMASK, VC_MGT, VC_REQ, VC_RSP, VCS

CLOCK_NS = 2
# Register stages from the flit to a delivery: stage A samples the flit at
# its arrival edge. A message that starts in its last flit is delivered two
# edges later, and one completed by a continuation one edge later.
START_EDGES = 2
CONT_EDGES = 1


def starts_in(flit, message):
    """True when the whole message lies in this flit's body."""
    quanta = message.quanta
    body = flit.body
    return any(body[index:index + len(quanta)] == quanta
               for index in range(len(body) - len(quanta) + 1))


def delivery_edges(flit, message):
    return START_EDGES if starts_in(flit, message) else CONT_EDGES


def watchdog(cycles):
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class BenchError(AssertionError):
    pass


class Delivery:
    def __init__(self, edge, **fields):
        self.edge = edge
        self.__dict__.update(fields)


class UnpkBench:
    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.got = {vc: [] for vc in VCS}
        self.credits = []
        self.malformed = 0
        self.errors = []
        self.arrivals = []  # (edge, flit)
        self.losses = []

    # ------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        dut.lnk_loss.value = 0
        dut.chk_unpk_valid.value = 0
        dut.chk_unpk_flit.value = 0
        # Reset before the first rising edge, so no register starts from
        # its random initial value
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            await ReadOnly()
            exe = int(dut.unpk_exe_valid.value)
            trk = int(dut.unpk_trk_valid.value)
            mgt = int(dut.unpk_mgt_valid.value)
            crd_msg = int(dut.unpk_crd_msg.value)
            if crd_msg != (exe | (trk << 1) | (mgt << 2)):
                self.errors.append(f"edge {self.edge}: unpk_crd_msg {crd_msg:03b} does not match deliveries")
            if exe:
                self.got[VC_REQ].append(Delivery(
                    self.edge,
                    hdr=int(dut.unpk_exe_hdr.value),
                    err=int(dut.unpk_exe_err.value),
                    data=int(dut.unpk_exe_data.value),
                    mask=int(dut.unpk_exe_mask.value),
                ))
            if trk:
                self.got[VC_RSP].append(Delivery(
                    self.edge,
                    hdr=int(dut.unpk_trk_hdr.value),
                    data=int(dut.unpk_trk_data.value),
                ))
            if mgt:
                self.got[VC_MGT].append(Delivery(self.edge, msg=int(dut.unpk_mgt_msg.value)))
            if int(dut.unpk_crd_ret_valid.value):
                self.credits.append((self.edge, int(dut.unpk_crd_ret_vc.value),
                                     int(dut.unpk_crd_ret_cnt.value)))
            if int(dut.unpk_evt_malformed.value):
                self.malformed += 1

    # ------------------------------------------------------------------
    async def send(self, flit, loss=False):
        """Present one flit in the next cycle; returns its arrival edge."""
        dut = self.dut
        dut.chk_unpk_valid.value = 1
        dut.chk_unpk_flit.value = flit.value(len(self.arrivals))
        dut.lnk_loss.value = 1 if loss else 0
        arrival = self.edge + 1
        self.arrivals.append((arrival, flit))
        if loss:
            self.losses.append(arrival)
        await FallingEdge(dut.clk)
        dut.chk_unpk_valid.value = 0
        dut.lnk_loss.value = 0
        return arrival

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def loss(self):
        dut = self.dut
        dut.lnk_loss.value = 1
        self.losses.append(self.edge + 1)
        await FallingEdge(dut.clk)
        dut.lnk_loss.value = 0

    async def reset(self, cycles=2):
        """Assert rst_n at a falling edge and release it at a later one;
        returns the last rising edge before the reset."""
        dut = self.dut
        last = self.edge
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        return last

    async def drain(self, cycles=12):
        await self.idle(cycles)

    # ------------------------------------------------------------------
    def check(self, expected, malformed=None, credits=None):
        """Compare deliveries per VC in order; raise on the first problem."""
        problems = list(self.errors)
        for vc in VCS:
            want = expected[vc]
            got = self.got[vc]
            if len(want) != len(got):
                problems.append(f"VC {vc}: {len(got)} deliveries, expected {len(want)}")
            for index, (message, delivery) in enumerate(zip(want, got)):
                issue = compare(vc, message, delivery)
                if issue:
                    problems.append(f"VC {vc} delivery {index} ({message.note}): {issue}")
                    break
        if malformed is not None and malformed != self.malformed:
            problems.append(f"malformed events {self.malformed}, expected {malformed}")
        if credits is not None:
            seen = [(vc, cnt) for _, vc, cnt in self.credits]
            if seen != credits:
                problems.append(f"credit returns {seen[:8]}..., expected {credits[:8]}...")
        if problems:
            raise BenchError("\n".join(problems[:12]))


def line_quantum(data, index):
    return (data >> (64 * index)) & QMASK


def compare(vc, message, delivery):
    expect = message.expect
    if vc == VC_REQ:
        if delivery.hdr != expect["hdr"]:
            return f"hdr {delivery.hdr:#x} expected {expect['hdr']:#x}"
        if delivery.err != expect["err"]:
            return f"err {delivery.err} expected {expect['err']}"
        if expect["err"]:
            return None
        for position, quantum in expect["line"].items():
            if line_quantum(delivery.data, position) != quantum:
                return f"line quantum {position} {line_quantum(delivery.data, position):#x} expected {quantum:#x}"
        if delivery.mask != expect["mask"]:
            return f"mask {delivery.mask:#x} expected {expect['mask']:#x}"
    elif vc == VC_RSP:
        if delivery.hdr != expect["hdr"]:
            return f"hdr {delivery.hdr:#x} expected {expect['hdr']:#x}"
        for position, quantum in expect["line"].items():
            if line_quantum(delivery.data, position) != quantum:
                return f"line quantum {position} {line_quantum(delivery.data, position):#x} expected {quantum:#x}"
    else:
        quanta = expect.get("mask_quanta", 5)
        keep = (1 << (64 * quanta)) - 1
        if (delivery.msg & keep) != (expect["msg"] & keep):
            return f"msg {delivery.msg:#x} expected {expect['msg']:#x}"
    return None
