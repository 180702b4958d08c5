# ============================================================================
# tx_pack_bench.py : drivers, monitors and checks around dsl_tx_pack
# ============================================================================
"""Testbench for dsl_tx_pack. One coroutine drives every input at the falling
edge and samples every handshake in the read-only phase of the same cycle.
The outbound write SRAM, the credit counters and the peer's credit returns
are modelled here from the interface description."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tx_pack_model import (
    BODY_QUANTA,
    PRIORITY,
    VC_MGT,
    VC_NAMES,
    VC_REQ,
    VC_RSP,
    VCS,
    FlitParser,
    body_quanta,
    eligible,
    make_management,
    random_request,
    random_response,
)

CLOCK_NS = 2
LINES = 64
READ_LATENCY = 2
VC_BIT = {VC_REQ: 0, VC_RSP: 1, VC_MGT: 2}
# A message accepted this many cycles before a fill decision must be staged
STAGE_SLACK = 2


def watchdog(cycles):
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class BenchError(AssertionError):
    pass


class Source:
    """A valid/ready source that holds valid and payload until accepted."""

    def __init__(self, name):
        self.name = name
        self.pending = deque()
        self.current = None
        self.gap = 0.0
        self.accepted = 0


class TxPackBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.cycle = 0
        self.errors = []

        # Knobs
        self.rply_ready = 1.0
        self.rd_ready = 1.0
        self.offer_rate = 0.0
        self.return_credits = True
        self.return_delay = (1, 20)
        self.lnk_up = 1
        self.loss_now = False
        self.stopped = False
        self.loss_requests = []
        self.loss_partial = None
        # Responses taken but not sent whole at a loss, and the count reported
        self.rsp_lost = 0
        self.rsp_lost_most = 0
        self.rsp_flush_reported = 0
        # Bodies offered with ready high but lnk_up low, which are not taken
        self.refused = 0
        self.refused_at_loss = 0
        self.after_loss = False

        # Sources
        self.req = Source("req")
        self.rsp = Source("rsp")
        self.mgt = Source("mgt")
        self.sources = {VC_REQ: self.req, VC_RSP: self.rsp, VC_MGT: self.mgt}
        self.uid = 0

        # Expectations per VC: accepted messages in order, not yet delivered
        self.expected = {vc: deque() for vc in VCS}
        self.accepted_log = {vc: [] for vc in VCS}
        # Responses are used in place and taken when placed, so a response
        # counts as staged from the cycle it is first presented
        self.presented_log = []
        # After a loss the packer takes a response from the second cycle of UP
        self.rsp_visible_from = 0
        self.started_count = {vc: 0 for vc in VCS}
        # Start decisions seen inside the fill stage, one cycle ahead of the
        # registered consume
        self.decided_count = {vc: 0 for vc in VCS}
        self.decided_cycles = {vc: [] for vc in VCS}
        self.delivered = {vc: 0 for vc in VCS}

        # Credits
        self.credits = {vc: 0 for vc in VCS}
        self.decision_view = (0, {vc: False for vc in VCS}, {})
        self.credit_returns = []
        self.offer = None
        self.returns_taken = deque()
        self.returns_seen = 0
        # Offers with the ready high in a loss cycle, taken by neither side
        self.returns_refused_at_loss = 0

        # Outbound write SRAM
        self.free_lines = deque(range(LINES))
        self.lines = {}
        self.lines_read = set()
        self.read_pipe = deque()

        # Requests
        self.start_order = deque()
        self.drops = []
        self.all_requests = []
        self.req_inflight = {}

        # Output
        self.parser = FlitParser()
        self.consume_log = deque()
        self.flits = []
        self.flit_cycles = []
        self.last_rply = None
        self.first_valid = None
        self.last_rd = None
        self.lnk_ready = 0

    # ------------------------------------------------------------------------
    # Setup
    # ------------------------------------------------------------------------
    async def start(self, credits=None, clock=True):
        dut = self.dut
        # Reset from time 0, ahead of the first clock edge
        dut.rst_n.value = 0
        for name in (
            "lnk_up",
            "lnk_loss",
            "trk_pack_req_valid",
            "trk_pack_req_hdr",
            "trk_pack_req_line",
            "pack_axi_rd_ready",
            "axi_pack_rd_data_valid",
            "axi_pack_rd_data",
            "exe_pack_rsp_valid",
            "exe_pack_rsp_hdr",
            "exe_pack_rsp_data",
            "mgt_pack_valid",
            "mgt_pack_msg",
            "crd_pack_avail",
            "crd_pack_more",
            "crd_pack_ret_valid",
            "crd_pack_ret_vc",
            "crd_pack_ret_cnt",
            "pack_rply_ready",
        ):
            getattr(dut, name).value = 0
        if clock:
            cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        if credits is not None:
            self.credits.update(credits)
        # The first cycle after reset is driven like any other
        self.cycle += 1
        self._drive()
        await ReadOnly()
        self._sample()
        cocotb.start_soon(self._run())

    def fail(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.errors.append(message)
        raise BenchError(message)

    def check(self):
        if self.errors:
            raise BenchError(self.errors[0])

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------
    def next_uid(self):
        self.uid += 1
        return self.uid

    def add_request(self, kind=None, message=None):
        """Queue a request. Write data goes into a line of the write SRAM when
        the request is presented."""
        uid = self.next_uid()
        self.req.pending.append(("random", kind, uid) if message is None else ("fixed", message, uid))

    def add_request_built(self, builder):
        """builder(rng, tag, line, line_value) returns a Message."""
        uid = self.next_uid()
        self.req.pending.append(("builder", builder, uid))

    def add_response(self, message=None):
        uid = self.next_uid()
        message = message or random_response(self.rng, uid & 0xFF)
        message.uid = uid
        self.rsp.pending.append(message)

    def add_management(self, message=None):
        uid = self.next_uid()
        message = message or make_management(self.rng)
        message.uid = uid
        self.mgt.pending.append(message)

    def _build_request(self, entry):
        how, what, uid = entry
        line = self.free_lines[0] if self.free_lines else None
        data = self.rng.getrandbits(2048)
        mask = self.rng.getrandbits(256)
        if how == "random":
            message = random_request(self.rng, uid & 0xFF, line, (data, mask), what)
        elif how == "builder":
            message = what(self.rng, uid & 0xFF, line, (data, mask))
        else:
            message = what
        message.uid = uid
        if message.needs_line:
            if line is None:
                return None
            self.free_lines.popleft()
            self.lines[line] = (data, mask)
        return message

    def staged(self, vc):
        """Messages the packer can start, in order. The output register of
        the response source is the second response stage, so the response
        it presents counts as staged."""
        messages = list(self.expected[vc])
        if vc == VC_RSP and self.rsp.current is not None:
            messages.append(self.rsp.current)
        return messages

    def idle(self):
        return (
            all(not s.pending and s.current is None for s in self.sources.values())
            and all(not q for q in self.expected.values())
            and self.parser.progress is None
            and not self.returns_taken
        )

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------
    async def _run(self):
        try:
            while not self.stopped:
                await FallingEdge(self.dut.clk)
                if self.stopped:
                    self._quiet()
                    return
                self.cycle += 1
                self._drive()
                await ReadOnly()
                self._sample()
        except BenchError:
            return

    def _quiet(self):
        """Every valid and strobe low, for a reset in mid-traffic."""
        dut = self.dut
        for name in (
            "lnk_loss",
            "trk_pack_req_valid",
            "axi_pack_rd_data_valid",
            "exe_pack_rsp_valid",
            "mgt_pack_valid",
            "crd_pack_ret_valid",
        ):
            getattr(dut, name).value = 0

    def _drive(self):
        dut, rng = self.dut, self.rng
        dut.lnk_up.value = self.lnk_up
        if self.lnk_up and self.rsp_visible_from is None:
            self.rsp_visible_from = self.cycle + 1
        dut.lnk_loss.value = 1 if self.loss_now else 0

        # Sources
        if self.req.current is None and self.req.pending and rng.random() >= self.req.gap:
            message = self._build_request(self.req.pending[0])
            if message is not None:
                self.req.pending.popleft()
                self.req.current = message
        if self.req.current is not None:
            dut.trk_pack_req_valid.value = 1
            dut.trk_pack_req_hdr.value = self.req.current.hdr
            dut.trk_pack_req_line.value = self.req.current.line or 0
        else:
            dut.trk_pack_req_valid.value = 0
        for source, valid, fields in (
            (self.rsp, dut.exe_pack_rsp_valid, ("exe_pack_rsp_hdr", "exe_pack_rsp_data")),
            (self.mgt, dut.mgt_pack_valid, ("mgt_pack_msg",)),
        ):
            if source.current is None and source.pending and rng.random() >= source.gap:
                source.current = source.pending.popleft()
                if source is self.rsp:
                    source.current.presented = self.cycle
                    self.presented_log.append(source.current)
            if source.current is not None:
                valid.value = 1
                if source is self.rsp:
                    dut.exe_pack_rsp_hdr.value = source.current.hdr
                    dut.exe_pack_rsp_data.value = source.current.data
                else:
                    dut.mgt_pack_msg.value = source.current.msg
            else:
                valid.value = 0

        # Credits, the returns of delivered messages come back after a delay
        for due, vc in list(self.credit_returns):
            if due <= self.cycle:
                self.credit_returns.remove((due, vc))
                self.credits[vc] += 1
        # Counters of dsl_crd, with the consume of the last cycle applied
        dut.crd_pack_avail.value = sum(1 << VC_BIT[vc] for vc in VCS if self.credits[vc] > 0)
        dut.crd_pack_more.value = sum(1 << VC_BIT[vc] for vc in VCS if self.credits[vc] > 1)

        # Credit return offers
        if self.offer is None and rng.random() < self.offer_rate:
            self.offer = (rng.choice(VCS), rng.randint(1, 255))
        if self.offer is not None:
            dut.crd_pack_ret_valid.value = 1
            dut.crd_pack_ret_vc.value = self.offer[0]
            dut.crd_pack_ret_cnt.value = self.offer[1]
        else:
            dut.crd_pack_ret_valid.value = 0

        # Write SRAM
        dut.pack_axi_rd_ready.value = 1 if rng.random() < self.rd_ready else 0
        if self.read_pipe and self.read_pipe[0][0] == self.cycle:
            _, line = self.read_pipe.popleft()
            data, mask = self.lines[line]
            dut.axi_pack_rd_data_valid.value = 1
            dut.axi_pack_rd_data.value = data | (mask << 2048)
            self.lines_read.add(line)
        else:
            # The output register of dsl_ob_axi holds the line until the
            # next read lands
            dut.axi_pack_rd_data_valid.value = 0

        dut.pack_rply_ready.value = 1 if rng.random() < self.rply_ready else 0

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        loss = self.loss_now

        # Inputs accepted
        for vc, source, valid, ready in (
            (VC_REQ, self.req, dut.trk_pack_req_valid, dut.trk_pack_req_ready),
            (VC_RSP, self.rsp, dut.exe_pack_rsp_valid, dut.exe_pack_rsp_ready),
            (VC_MGT, self.mgt, dut.mgt_pack_valid, dut.mgt_pack_ready),
        ):
            if int(valid.value) and int(ready.value):
                message = source.current
                source.current = None
                source.accepted += 1
                message.accepted = cycle
                self.expected[vc].append(message)
                self.accepted_log[vc].append(message)
                if vc == VC_REQ:
                    self.start_order.append(message)
                    self.all_requests.append(message)
                    self.req_inflight[message.uid] = message

        # Credits consumed by fill decisions. The consume is registered, so
        # it belongs to the decision of the cycle before, and is checked
        # against the credits and staged messages of that cycle.
        consume = int(dut.pack_crd_consume.value)
        started = [vc for vc in VCS if consume >> VC_BIT[vc] & 1]
        decided, decision_credit, snapshot = self.decision_view
        claim = int(dut.u_ctl.u_fill.claim.value)
        for vc in VCS:
            if claim >> VC_BIT[vc] & 1:
                self.decided_count[vc] += 1
                self.decided_cycles[vc].append(self.cycle)
        for vc in started:
            if not decision_credit[vc]:
                self.fail(f"{VC_NAMES[vc]} credit consumed without one available")
            self.credits[vc] -= 1
        if started:
            self.consume_log.append((decided, set(started), snapshot))
            for vc in started:
                self.started_count[vc] += 1

        # Credit return taken, by the rule dsl_crd applies to the ready
        handshake = (
            int(dut.crd_pack_ret_valid.value)
            and int(dut.pack_crd_ret_ready.value)
            and int(dut.lnk_up.value)
            and not int(dut.lnk_loss.value)
        )
        if handshake:
            self.returns_taken.append(self.offer)
            self.offer = None
        elif int(dut.crd_pack_ret_valid.value) and int(dut.pack_crd_ret_ready.value) and loss:
            self.returns_refused_at_loss += 1

        # Write SRAM reads and line frees
        rd_valid = int(dut.pack_axi_rd_valid.value)
        if rd_valid:
            line = int(dut.pack_axi_rd_line.value)
            if self.last_rd is not None and self.last_rd != line:
                self.fail("pack_axi_rd_line changed while waiting for ready")
            if line not in self.lines:
                self.fail(f"read of line {line} that holds no queued request")
            if int(dut.pack_axi_rd_ready.value):
                self.read_pipe.append((cycle + READ_LATENCY, line))
                self.last_rd = None
            else:
                self.last_rd = line
        elif self.last_rd is not None:
            self.fail("pack_axi_rd_valid dropped before ready")
        if int(dut.pack_axi_line_free.value):
            line = int(dut.pack_axi_line_idx.value)
            if line not in self.lines:
                self.fail(f"line {line} freed but not allocated")
            if line not in self.lines_read:
                self.fail(f"line {line} freed before it was read")
            del self.lines[line]
            self.lines_read.discard(line)
            self.free_lines.append(line)

        # Request start and drop
        if int(dut.pack_trk_start.value):
            tag = int(dut.pack_trk_start_tag.value)
            write = int(dut.pack_trk_start_write.value)
            if not self.start_order:
                self.fail("pack_trk_start without a queued request")
            message = self.start_order.popleft()
            if (tag, write) != (message.tag, int(message.write)):
                self.fail(
                    f"start tag {tag} write {write}, expected {message.tag} {int(message.write)}"
                )
        if int(dut.pack_trk_drop.value):
            self._drop(int(dut.pack_trk_drop_tag.value), int(dut.pack_trk_drop_write.value))

        # Flits. The valid leaves a flop and can stay high while lnk_up is
        # low. A body is taken, here as in dsl_tx_rply, only with lnk_up
        # high, so nothing leaves in a loss cycle or a pause.
        valid = int(dut.pack_rply_valid.value)
        up = int(dut.lnk_up.value)
        if valid and self.first_valid is None:
            self.first_valid = cycle
        if valid and self.after_loss:
            self.fail("pack_rply_valid after a loss before the link is up again")
        if valid:
            item = (
                int(dut.pack_rply_body.value),
                int(dut.pack_rply_cvc.value),
                int(dut.pack_rply_ccnt.value),
            )
            if self.last_rply is not None and self.last_rply != item:
                self.fail("pack_rply payload changed while waiting for ready")
            if int(dut.pack_rply_ready.value) and up:
                self._flit(*item)
                self.last_rply = None
            else:
                self.last_rply = item
                if int(dut.pack_rply_ready.value):
                    self.refused += 1
                    if loss:
                        self.refused_at_loss += 1
        elif self.last_rply is not None and not loss:
            self.fail("pack_rply_valid dropped before ready")
        if loss:
            self.last_rply = None
            self.after_loss = True
        elif up:
            self.after_loss = False

        self.rsp_flush_reported += int(dut.pack_evt_rsp_flush.value)
        self.lnk_ready = int(dut.pack_lnk_ready.value)
        if loss:
            self._loss()
        self.decision_view = self._decision_view()

    def _decision_view(self):
        """Credits and the next staged message per VC as the fill decision of
        this cycle sees them, after the consume of the cycle before."""
        credit = {vc: self.credits[vc] > 0 for vc in VCS}
        snapshot = {}
        for vc in (VC_MGT, VC_RSP):
            index = self.started_count[vc]
            log = self.presented_log if vc == VC_RSP else self.accepted_log[vc]
            if index < len(log):
                if vc == VC_RSP:
                    visible = self.rsp_visible_from
                    staged = max(log[index].presented, self.cycle if visible is None else visible)
                else:
                    staged = log[index].accepted
                snapshot[vc] = (staged, len(log[index]), credit[vc])
        return self.cycle, credit, snapshot

    # ------------------------------------------------------------------------
    # Flit checks
    # ------------------------------------------------------------------------
    def _flit(self, body_value, cvc, ccnt):
        body = body_quanta(body_value)
        continued = self.parser.progress[0] if self.parser.progress else None
        self.flits.append(body)
        self.flit_cycles.append(self.cycle)
        try:
            done, starts, _ = self.parser.feed(body)
        except AssertionError as error:
            self.fail(str(error))

        # Credit field
        if cvc != 0:
            if not self.returns_taken:
                self.fail(f"credit field {cvc}/{ccnt} without a taken return")
            expected = self.returns_taken.popleft()
            if (cvc, ccnt) != expected:
                self.fail(f"credit field {cvc}/{ccnt}, expected {expected}")
            self.returns_seen += 1
        elif ccnt != 0:
            self.fail("credit count without a credit VC")
        if not starts and self.parser.progress is None and not done and cvc == 0:
            self.fail("empty DATA flit without a credit return")

        # Fill decision of this flit and the priority at each boundary
        if starts:
            if not self.consume_log:
                self.fail("flit with message starts but no credit consumed")
            decided, vcs, snapshot = self.consume_log.popleft()
            if vcs != {s.vc for s in starts}:
                self.fail(f"consumed {vcs} but started {[s.vc for s in starts]}")
            self._check_priority(decided, snapshot, starts, continued)

        # Messages
        for vc, quanta in done:
            if not self.expected[vc]:
                self.fail(f"{VC_NAMES[vc]} message delivered that was never accepted")
            message = self.expected[vc].popleft()
            if quanta != message.quanta:
                self.fail(f"{VC_NAMES[vc]} message {message} differs from the expected quanta")
            self.delivered[vc] += 1
            if vc == VC_REQ:
                self.req_inflight.pop(message.uid, None)
            if self.return_credits:
                low, high = self.return_delay
                self.credit_returns.append((self.cycle + self.rng.randint(low, high), vc))

    def _check_priority(self, decided, snapshot, starts, continued):
        """At each boundary where a message starts, and at the padding after
        the last one, no higher-priority message that was staged with a credit
        and could legally start there may be waiting."""
        started = set()
        completed = {continued} if continued is not None else set()
        boundaries = [(s.position, s.vc, (s.header >> 6) & 0x3F) for s in starts]
        last_position, _, last_length = boundaries[-1]
        if last_position + last_length <= BODY_QUANTA:
            boundaries.append((last_position + last_length, None, 0))
        for position, vc, length in boundaries:
            for higher in PRIORITY:
                if higher == vc:
                    break
                if higher not in snapshot or higher in started:
                    continue
                accepted, higher_length, avail = snapshot[higher]
                if not avail or accepted > decided - STAGE_SLACK:
                    continue
                if eligible(higher, higher_length, position, started, completed):
                    where = "padding" if vc is None else f"{VC_NAMES[vc]} start"
                    self.fail(
                        f"priority: {VC_NAMES[higher]} staged since cycle {accepted} could "
                        f"start at quantum {position} before the {where} (decided {decided})"
                    )
            if vc is not None:
                started.add(vc)
                if position + length <= BODY_QUANTA:
                    completed.add(vc)

    # ------------------------------------------------------------------------
    # Link loss
    # ------------------------------------------------------------------------
    def _drop(self, tag, write):
        match = [m for m in self.req_inflight.values() if m.tag == tag and int(m.write) == write]
        if len(match) != 1:
            history = [
                (m.uid, m.accepted, m in self.drops, m in self.start_order)
                for m in self.all_requests
                if m.tag == tag
            ]
            self.fail(
                f"drop of tag {tag} write {write} matches {len(match)} queued requests {history}"
            )
        message = match[0]
        del self.req_inflight[message.uid]
        self.drops.append(message)
        if message in self.start_order:
            self.start_order.remove(message)

    def _loss(self):
        """Everything not delivered is gone. Requests must be dropped, except
        one placed whole in a flit that the loss discarded."""
        progress = self.parser.progress
        self.loss_partial = progress if progress is not None and progress[0] == VC_REQ else None
        self.parser.reset()
        self.consume_log.clear()
        self.loss_requests = list(self.expected[VC_REQ])
        lost = len(self.expected[VC_RSP])
        self.rsp_lost += lost
        self.rsp_lost_most = max(self.rsp_lost_most, lost)
        for vc in VCS:
            self.expected[vc].clear()
            self.accepted_log[vc] = []
            self.started_count[vc] = 0
        # A response still presented after the loss is sent in the next session
        self.presented_log = [self.rsp.current] if self.rsp.current is not None else []
        self.rsp_visible_from = None
        self.credits = {vc: 0 for vc in VCS}
        self.credit_returns.clear()

    def check_loss_cleanup(self):
        """Called once pack_lnk_ready is up after a loss."""
        for message in self.loss_requests:
            if message.uid not in self.req_inflight:
                continue
            started = message not in self.start_order
            if not started:
                self.fail(f"request {message} neither sent nor dropped after the loss")
        if self.loss_partial is not None:
            quanta = self.loss_partial[1]
            for message in self.loss_requests:
                if message.quanta[: len(quanta)] == quanta and message.uid in self.req_inflight:
                    self.fail(f"request {message} was cut by the loss but not dropped")
        # Started whole requests in a discarded flit are left to the tracker
        for message in self.loss_requests:
            self.req_inflight.pop(message.uid, None)
            if message in self.start_order:
                self.start_order.remove(message)

    # ------------------------------------------------------------------------
    # Waiting
    # ------------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
        self.check()

    async def wait_idle(self, limit):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            self.check()
            if self.idle():
                await self.cycles(8)
                if self.idle():
                    return
        raise BenchError(
            f"not idle after {limit} cycles: expected "
            f"{ {VC_NAMES[vc]: len(q) for vc, q in self.expected.items()} }, pending "
            f"{ {s.name: len(s.pending) + (s.current is not None) for s in self.sources.values()} }"
        )

    def final_checks(self):
        self.check()
        if self.lines:
            raise BenchError(f"lines never freed: {sorted(self.lines)}")
        if self.returns_taken:
            raise BenchError(f"{len(self.returns_taken)} taken credit returns never sent")
        if self.start_order:
            raise BenchError(f"{len(self.start_order)} requests never started")
