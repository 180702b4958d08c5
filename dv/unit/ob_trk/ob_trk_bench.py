# ============================================================================
# ob_trk_bench.py : drivers, packer and peer models for dsl_ob_trk
# ============================================================================
"""Cycle loop around dsl_ob_trk.

Everything is driven and sampled at the falling clock edge. Every output of
the unit is registered, so the handshakes of the next rising edge are known
there: a transfer happens when the valid read now and the ready driven now
are both high.
"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from ob_trk_model import (
    OKAY,
    OPC_ATM,
    OPC_ATM_RSP,
    OPC_RD,
    OPC_RD_RSP,
    OPC_WR_RSP,
    SLVERR,
    DECERR,
    OrderModel,
    PieceMaker,
    decode_request,
    expected_request,
    response_header,
)

CLOCK_NS = 2
NODE_ID = 0x155
NUM_LINES = 64
NUM_TAGS = 256
READ_FIELDS = ("id", "dst", "addr", "nbm1", "err", "last", "beat_addr", "size", "beats_m1",
               "wrap_mask", "prot", "cache", "qos")
WRITE_FIELDS = READ_FIELDS + ("atomic", "full", "line", "atop")


def watchdog(cycles):
    """cocotb.test with a time limit of `cycles` clock periods."""
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class Request:
    """A request taken by the packer model, waiting for its response."""

    def __init__(self, piece, fields, cycle):
        self.piece = piece
        self.tag = fields["tag"]
        self.gen = fields["gen"]
        self.opcode = fields["opcode"]
        self.read_tag = piece.needs_read_tag
        self.cycle = cycle
        self.start_cycle = None
        self.ready_cycle = None


class Bench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.maker = PieceMaker(self.rng)
        self.model = OrderModel()
        self.cycle = 0

        # Knobs
        self.piece_prob = 0.8
        self.req_ready_prob = 0.8
        self.r_ready_prob = 0.8
        self.b_ready_prob = 0.8
        self.rsp_prob = 0.6
        self.rsp_delay = (2, 60)
        self.drop_prob = 0.0
        self.start_prob = 0.0
        self.stale_prob = 0.0
        self.wrong_src_prob = 0.0
        self.wrong_gen_prob = 0.0
        self.error_status_prob = 0.05
        self.hold_responses = False
        self.lose_next = False
        self.lost = []
        self.lost_dropped = []
        self.allow_local = False
        # Like tx_pack, take no request from the cycle after a loss until the
        # link is up again
        self.ready_follows_link = False
        self.r_ready_force = None
        self.b_ready_force = None
        # Called in each cycle before the peer's own response, returns True
        # when it has driven a response itself
        self.peer_hook = None
        self.lnk_up = 1
        self.id_set = 1
        # Request ready and response valid driven in the current cycle
        self.req_ready = False
        self.rsp_driven = False

        # Piece source, one driver per channel (True for writes)
        self.pending_pieces = deque()
        self.channel = {False: None, True: None}
        self.pieces_accepted = 0
        self.by_addr = {}
        self.accepted = []
        self.free_lines = deque(range(NUM_LINES))
        self.lines_in_use = set()
        self.local_lines = []

        # Packer and peer
        self.outstanding = {True: {}, False: {}}
        self.responses = []
        self.start_queue = deque()
        self.drop_queue = deque()
        self.answered = []
        self.taken = []
        self.requests = 0
        self.drops = 0

        # Counters
        self.rsp_sent = 0
        self.stale_sent = 0
        self.crd_free = 0
        self.stale_seen = 0
        self.timeout_seen = 0
        self.timeout_cycles = []
        self.b_cycles = []
        self.pc_ready_low = 0
        self.loss_cycles = []
        self.abort_seen = 0
        self.abort_cycles = []

    # ------------------------------------------------------------------------
    # Setup
    # ------------------------------------------------------------------------
    async def start(self, tmo_tick=0, abort_bound=0, quarantine=0, clock=True):
        """Configure and reset. A bench that follows another on the same
        unit passes clock=False, so the running clock is kept."""
        dut = self.dut
        self.drive_idle(tmo_tick, abort_bound, quarantine)
        if clock:
            cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        else:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def power_up(self, cycles):
        """Start the clock with reset not yet asserted, so the unit and its
        checkers run from the random power-up state. start(clock=False)
        follows."""
        dut = self.dut
        self.drive_idle()
        dut.rst_n.value = 1
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(cycles):
            await FallingEdge(dut.clk)

    def drive_idle(self, tmo_tick=0, abort_bound=0, quarantine=0):
        dut = self.dut
        dut.cfg_node_id.value = NODE_ID
        dut.cfg_id_set.value = self.id_set
        dut.cfg_tmo_tick.value = tmo_tick
        dut.cfg_abort_bound.value = abort_bound
        dut.cfg_quarantine.value = quarantine
        dut.lnk_up.value = self.lnk_up
        dut.lnk_loss.value = 0
        self.drive_piece(False, None)
        self.drive_piece(True, None)
        dut.trk_axi_r_ready.value = 0
        dut.trk_axi_b_ready.value = 0
        dut.trk_pack_req_ready.value = 0
        dut.pack_trk_start.value = 0
        dut.pack_trk_start_write.value = 0
        dut.pack_trk_start_tag.value = 0
        dut.pack_trk_drop.value = 0
        dut.pack_trk_drop_write.value = 0
        dut.pack_trk_drop_tag.value = 0
        dut.unpk_trk_valid.value = 0
        self.rsp_driven = False
        dut.unpk_trk_hdr.value = 0
        dut.unpk_trk_data.value = 0

    def loss(self):
        """Pulse lnk_loss for one cycle and take the link down. Like tx_pack,
        the packer model drops every request whose message has not left."""
        self.dut.lnk_loss.value = 1
        self.set_link(0, self.id_set)
        self.loss_cycles.append(self.cycle)
        for request in list(self.start_queue):
            live = self.outstanding[request.read_tag].get(request.tag) is request
            if live or request in self.lost:
                self.drop_queue.append(request)
                if not live:
                    self.lost_dropped.append(request)
                if request in self.responses:
                    self.responses.remove(request)
        self.start_queue.clear()

    def set_link(self, up, id_set=1):
        self.lnk_up = up
        self.id_set = id_set
        self.dut.lnk_up.value = up
        self.dut.cfg_id_set.value = id_set

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------
    def take_line(self):
        assert self.free_lines, "bench ran out of write lines"
        line = self.free_lines.popleft()
        self.lines_in_use.add(line)
        return line

    def release_line(self, line):
        assert line in self.lines_in_use, f"line {line} released twice"
        self.lines_in_use.remove(line)
        self.free_lines.append(line)

    def lines_needed(self, count):
        return len(self.free_lines) >= count

    def add(self, transaction):
        for piece in transaction.pieces:
            self.pending_pieces.append((piece, transaction))

    def random_transaction(self, ids, dsts, write_prob=0.5, atomic_prob=0.05, err_prob=0.05,
                           narrow_prob=0.3, wrap_prob=0.15):
        rng = self.rng
        axi_id = rng.choice(ids)
        dst = rng.choice(dsts)
        err = rng.choice([SLVERR, DECERR]) if rng.random() < err_prob else 0
        if rng.random() < atomic_prob:
            atop = rng.choice([0x10 | rng.randrange(8), 0x20 | rng.randrange(8), 0x30, 0x31])
            if not err and not self.lines_needed(1):
                return None
            return self.maker.atomic(axi_id, dst, atop, rng.randrange(0, 6), err=err,
                                     line_source=self.take_line)
        write = rng.random() < write_prob
        if rng.random() < narrow_prob:
            size = rng.randrange(0, 7)
        else:
            size = 7
        wrap = rng.random() < wrap_prob
        if wrap:
            length = rng.choice([2, 4, 8, 16])
        else:
            length = rng.randrange(1, min(32, 4096 >> size) + 1)
        unaligned = (not wrap) and rng.random() < 0.2
        pieces = ((length << size) + 511) // 256 + 1
        if write and not err and not self.lines_needed(pieces):
            return None
        return self.maker.burst(write, axi_id, dst, size, length, wrap=wrap, unaligned=unaligned,
                                err=err, full=rng.random() < 0.5, line_source=self.take_line)

    @property
    def driving(self):
        """The piece offered on either channel, None when both are idle."""
        return self.channel[False] or self.channel[True]

    def drive_piece(self, write, piece):
        dut = self.dut
        prefix = "axi_trk_wr" if write else "axi_trk_rd"
        fields = piece.fields() if piece else None
        for name in WRITE_FIELDS if write else READ_FIELDS:
            getattr(dut, f"{prefix}_{name}").value = fields[name] if fields else 0
        getattr(dut, f"{prefix}_valid").value = int(piece is not None)

    def next_pending(self, write):
        for index, entry in enumerate(self.pending_pieces):
            if bool(entry[0].write) == write:
                del self.pending_pieces[index]
                return entry
        return None

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        rng = self.rng

        # Events of the cycle that just ended
        if int(dut.trk_crd_free.value):
            self.crd_free += 1
        if int(dut.trk_evt_stale.value):
            self.stale_seen += 1
        if int(dut.trk_evt_timeout.value):
            self.timeout_seen += 1
            self.timeout_cycles.append(self.cycle)
        if int(dut.trk_evt_abort.value):
            self.abort_seen += 1
            self.abort_cycles.append(self.cycle)
        dut.lnk_loss.value = 0
        if int(dut.trk_axi_line_free.value):
            line = int(dut.trk_axi_line_idx.value)
            self.local_lines.append(line)
            self.release_line(line)

        self.step_pieces()
        self.step_requests()
        self.step_r()
        self.step_b()
        self.step_peer()

    def step_pieces(self):
        dut = self.dut
        for write in (False, True):
            prefix = "axi_trk_wr" if write else "axi_trk_rd"
            ready = int(getattr(dut, f"{prefix}_ready").value)
            driving = self.channel[write]
            if driving is None:
                if self.rng.random() < self.piece_prob:
                    driving = self.next_pending(write)
                    self.channel[write] = driving
                self.drive_piece(write, driving[0] if driving else None)
            if driving is not None and not ready:
                self.pc_ready_low += 1
            if driving is not None and ready:
                piece, transaction = driving
                self.by_addr[piece.addr] = piece
                self.accepted.append(piece)
                self.model.accept(piece, transaction)
                if piece.err:
                    piece.outcome = piece.err
                self.pieces_accepted += 1
                self.channel[write] = None

    def step_requests(self):
        dut = self.dut
        ready = self.rng.random() < self.req_ready_prob
        if self.ready_follows_link and not self.lnk_up:
            ready = False
        dut.trk_pack_req_ready.value = int(ready)
        self.req_ready = ready
        if not (ready and int(dut.trk_pack_req_valid.value)):
            return
        hdr = int(dut.trk_pack_req_hdr.value)
        fields = decode_request(hdr)
        piece = self.by_addr.get(fields["addr"])
        assert piece is not None, f"request for unknown address {fields['addr']:#x}"
        assert not piece.requested, f"piece {piece.seq} requested twice"
        assert piece.err == 0, f"piece {piece.seq} with error {piece.err} went to the link"
        assert self.lnk_up or self.allow_local, "request while the link is down"
        expect = expected_request(piece, NODE_ID)
        for name, value in expect.items():
            assert fields[name] == value, (
                f"piece {piece.seq} header {name}: {fields[name]:#x}, expected {value:#x}"
            )
        if piece.write:
            line = int(dut.trk_pack_req_line.value)
            assert line == piece.line, f"piece {piece.seq} line {line}, expected {piece.line}"
            # The packer has read the line once the request is queued
            self.release_line(line)
        piece.requested = True
        request = Request(piece, fields, self.cycle)
        table = self.outstanding[request.read_tag]
        assert request.tag not in table, (
            f"{'read' if request.read_tag else 'write'} tag {request.tag} reused while outstanding"
        )
        table[request.tag] = request
        self.taken.append(request)
        self.requests += 1
        if self.rng.random() < self.start_prob:
            self.start_queue.append(request)
        if self.lose_next:
            # Never answered, the tracker must time it out
            self.lose_next = False
            self.lost.append(request)
            self.complete(request, SLVERR)
        elif self.rng.random() < self.drop_prob:
            self.drop_queue.append(request)
        else:
            low, high = self.rsp_delay
            request.ready_cycle = self.cycle + self.rng.randint(low, high)
            self.responses.append(request)

    def step_r(self):
        dut = self.dut
        if self.r_ready_force is None:
            ready = self.rng.random() < self.r_ready_prob
        else:
            ready = self.r_ready_force
        dut.trk_axi_r_ready.value = int(ready)
        if ready and int(dut.trk_axi_r_valid.value):
            self.model.r_beat(
                int(dut.trk_axi_r_id.value),
                int(dut.trk_axi_r_data.value),
                int(dut.trk_axi_r_resp.value),
                int(dut.trk_axi_r_last.value),
                self.allow_local,
            )

    def step_b(self):
        dut = self.dut
        if self.b_ready_force is None:
            ready = self.rng.random() < self.b_ready_prob
        else:
            ready = self.b_ready_force
        dut.trk_axi_b_ready.value = int(ready)
        if ready and int(dut.trk_axi_b_valid.value):
            self.model.b_resp(int(dut.trk_axi_b_id.value), int(dut.trk_axi_b_resp.value),
                              self.allow_local)
            self.b_cycles.append(self.cycle)

    # ------------------------------------------------------------------------
    # Peer: starts, drops and responses in random order
    # ------------------------------------------------------------------------
    def complete(self, request, status, data=0):
        del self.outstanding[request.read_tag][request.tag]
        request.piece.outcome = status
        request.piece.data = data

    def step_peer(self):
        dut = self.dut
        rng = self.rng

        # Sent marks
        # Only requests taken at an earlier edge can be started or dropped
        dut.pack_trk_start.value = 0
        while self.start_queue and self.start_queue[0].cycle < self.cycle:
            request = self.start_queue.popleft()
            live = self.outstanding[request.read_tag].get(request.tag) is request
            if live or request in self.lost:
                dut.pack_trk_start.value = 1
                dut.pack_trk_start_write.value = int(not request.read_tag)
                dut.pack_trk_start_tag.value = request.tag
                request.start_cycle = self.cycle
                break

        # Drops
        dut.pack_trk_drop.value = 0
        if self.drop_queue and self.drop_queue[0].cycle < self.cycle and rng.random() < 0.5:
            request = self.drop_queue.popleft()
            dut.pack_trk_drop.value = 1
            dut.pack_trk_drop_write.value = int(not request.read_tag)
            dut.pack_trk_drop_tag.value = request.tag
            if self.outstanding[request.read_tag].get(request.tag) is request:
                self.complete(request, SLVERR)
            self.drops += 1

        # Responses
        dut.unpk_trk_valid.value = 0
        self.rsp_driven = False
        if self.peer_hook is not None and self.peer_hook():
            return
        if rng.random() >= self.rsp_prob:
            return
        if self.answered and rng.random() < self.stale_prob:
            if self.send_stale():
                return
        if self.responses and rng.random() < self.wrong_src_prob:
            request = rng.choice(self.responses)
            self.send_response(request, src_delta=rng.randrange(1, 1024))
            return
        if self.responses and rng.random() < self.wrong_gen_prob:
            request = rng.choice(self.responses)
            self.send_response(request, gen_delta=rng.randrange(1, 16))
            return
        if self.hold_responses:
            return
        ready = [i for i, r in enumerate(self.responses) if r.ready_cycle <= self.cycle]
        if not ready:
            return
        index = rng.choice(ready)
        request = self.responses.pop(index)
        status = OKAY
        if rng.random() < self.error_status_prob:
            status = rng.choice([SLVERR, DECERR])
        data = rng.getrandbits(2048) if request.piece.returns_data else 0
        self.send_response(request, status=status, data=data)
        self.complete(request, status, data)
        self.answered.append((request, status, data))
        # A long history, so repeats also hit tags that are outstanding again
        # under a newer generation
        if len(self.answered) > 2000:
            self.answered.pop(0)

    def send_response(self, request, status=OKAY, data=0, src_delta=0, gen_delta=0):
        """Drive one response for one cycle. A wrong source or generation is
        counted stale."""
        piece = request.piece
        if request.opcode == OPC_RD:
            opcode = OPC_RD_RSP
        elif request.opcode == OPC_ATM and request.read_tag:
            opcode = OPC_ATM_RSP
        else:
            opcode = OPC_WR_RSP
        nq = ((piece.addr & 7) + piece.nbm1 + 8) >> 3
        hdr = response_header(opcode, NODE_ID, (piece.dst + src_delta) % 1024, request.tag,
                              (request.gen + gen_delta) % 16, status, piece.addr, nq)
        dut = self.dut
        dut.unpk_trk_valid.value = 1
        self.rsp_driven = True
        dut.unpk_trk_hdr.value = hdr
        dut.unpk_trk_data.value = data
        self.rsp_sent += 1
        if src_delta or gen_delta:
            self.stale_sent += 1

    def send_stale(self):
        """Repeat an answered response, unless its tag and generation are
        outstanding again (then it would be a legal response)."""
        request, status, data = self.rng.choice(self.answered)
        current = self.outstanding[request.read_tag].get(request.tag)
        if current is not None and current.gen == request.gen:
            return False
        self.send_response(request, status=status, data=data)
        self.stale_sent += 1
        return True

    # ------------------------------------------------------------------------
    # Runs
    # ------------------------------------------------------------------------
    async def run(self, cycles, feeder=None):
        for _ in range(cycles):
            if feeder is not None:
                feeder()
            await self.step()

    async def drain(self, limit=20000):
        """Stop new pieces and wait until every response has been delivered."""
        self.hold_responses = False
        for _ in range(limit):
            await self.step()
            reads, writes = self.model.pending()
            if (
                not reads
                and not writes
                and not self.pending_pieces
                and self.driving is None
                and not self.responses
                and not self.drop_queue
            ):
                break
        # Quiet cycles so the last pulses are counted
        self.stale_prob = self.wrong_src_prob = self.wrong_gen_prob = 0.0
        for _ in range(8):
            await self.step()
        self.check_end()

    def check_end(self):
        reads, writes = self.model.pending()
        assert not self.pending_pieces and self.driving is None, "pieces not taken"
        assert not reads, f"{reads} read pieces never delivered"
        assert not writes, f"{writes} write transactions never answered"
        assert not self.responses, f"{len(self.responses)} responses not sent"
        assert not any(self.outstanding.values()), "requests still outstanding"
        assert self.crd_free == self.rsp_sent, (
            f"credit frees {self.crd_free}, responses sent {self.rsp_sent}"
        )
        assert self.stale_seen == self.stale_sent, (
            f"stale events {self.stale_seen}, stale responses sent {self.stale_sent}"
        )
        assert not self.lines_in_use, f"write lines never released: {sorted(self.lines_in_use)}"
        local_writes = sorted(
            p.line for p in self.accepted if p.write and not p.err and not p.requested
        )
        assert local_writes == sorted(self.local_lines), (
            f"lines freed by the tracker {sorted(self.local_lines)}, local writes {local_writes}"
        )
        cocotb.log.info(
            "pieces %d, requests %d, R beats %d, B %d, drops %d, stale %d, local lines %d",
            self.pieces_accepted, self.requests, self.model.r_beats, self.model.b_count,
            self.drops, self.stale_seen, len(self.local_lines),
        )
