# ============================================================================
# ob_axi_bench.py : AXI master, tracker and packer models around dsl_ob_axi
# ============================================================================
"""Cycle bench for dsl_ob_axi.

Every channel is driven and sampled at the falling clock edge. All outputs of
the unit are registered, so a transfer at the next rising edge is known at the
falling edge from the driven valid or ready and the sampled partner."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from ob_axi_model import (
    BUS_BYTES, DECERR, FIXED, INCR, NUM_WINDOWS, OKAY, SLVERR, WIN_ALL, WRAP,
    ATOP_COMPARE, ATOP_SWAP, Burst, Window, atomic_beat, atop_load, atop_store,
    atop_returns_data, burst_beats, split, window_mask,
)

CLOCK_NS = 2
LINES = 64
READ_FIELDS = ("id", "dst", "addr", "nbm1", "err", "last", "beat_addr", "size", "beats_m1",
               "wrap_mask", "prot", "cache", "qos")
WRITE_FIELDS = READ_FIELDS + ("atomic", "full", "line", "atop")


def watchdog(cycles):
    """cocotb.test with a time limit of `cycles` clock periods."""
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


class Channel:
    """A source channel of the bench: holds its item until the handshake."""

    def __init__(self):
        self.queue = deque()
        self.current = None

    def offer(self, rng, prob, allowed=True):
        if self.current is None and self.queue and allowed and rng.random() < prob:
            self.current = self.queue.popleft()
        return self.current

    def take(self):
        item, self.current = self.current, None
        return item

    def busy(self):
        return bool(self.queue) or self.current is not None


class Bench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        self.cycle = 0
        # Handshake probabilities
        self.p_aw = self.p_w = self.p_ar = 0.8
        self.p_b = self.p_r = 0.8
        self.p_pc_rd = self.p_pc_wr = 0.8
        self.p_trk_r = self.p_trk_b = 0.8
        self.p_rd = 0.8
        self.trk_free_share = 0.2
        self.free_delay = (0, 6)
        self.hold_lines = False
        self.w_gate = None
        self.windows = [Window() for _ in range(NUM_WINDOWS)]
        self.reset_state()

    @property
    def p_pc(self):
        return min(self.p_pc_rd, self.p_pc_wr)

    @p_pc.setter
    def p_pc(self, value):
        self.p_pc_rd = self.p_pc_wr = value

    # ------------------------------------------------------------------------
    # State
    # ------------------------------------------------------------------------
    def reset_state(self):
        self.aw = Channel()
        self.w = Channel()
        self.ar = Channel()
        self.trk_r = Channel()
        self.trk_b = Channel()
        self.expect_wr = deque()
        self.expect_rd = deque()
        self.expect_r = deque()  # beats sent by the tracker, in order
        self.expect_b = deque()
        self.ar_expect = deque()  # (id, beats, resp) per AR in order
        self.axi_r_bursts = deque()  # the same, in the order R is produced
        self.rd_first = True
        self.r_gather = []
        self.axi_b_bursts = deque()  # (id, resp) per AW in order
        self.r_count = 0
        self.w_beats_queued = 0
        self.w_beats_taken = 0
        self.lines_busy = {}
        self.read_queue = deque()
        self.read_due = {}
        self.free_queue = []
        self.held = []
        self.wr_worst = OKAY
        self.errors_expected = {DECERR: 0, SLVERR: 0}
        self.events = {DECERR: 0, SLVERR: 0}
        self.ar_cycle = deque()
        self.aw_cycle = deque()
        self.latency = []
        self.wr_latency = []
        self.wr_first = True
        self.pieces_seen = 0
        self.write_pieces_seen = 0
        self.w_stall_cycles = 0
        self.max_lines_busy = 0
        self.bursts_done = 0

    # ------------------------------------------------------------------------
    # Start, windows, reset
    # ------------------------------------------------------------------------
    def drive_idle(self):
        dut = self.dut
        for name in ("s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "s_axi_bready",
                     "s_axi_rready", "axi_trk_rd_ready", "axi_trk_wr_ready", "trk_axi_line_free",
                     "pack_axi_line_free", "pack_axi_rd_valid", "trk_axi_r_valid",
                     "trk_axi_b_valid"):
            getattr(dut, name).value = 0

    async def start(self):
        dut = self.dut
        self.drive_idle()
        for name in ("s_axi_awid", "s_axi_awaddr", "s_axi_awlen", "s_axi_awsize",
                     "s_axi_awburst", "s_axi_awlock", "s_axi_awcache", "s_axi_awprot",
                     "s_axi_awqos", "s_axi_awatop", "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast",
                     "s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize",
                     "s_axi_arburst", "s_axi_arlock", "s_axi_arcache", "s_axi_arprot",
                     "s_axi_arqos", "trk_axi_line_idx", "pack_axi_line_idx",
                     "pack_axi_rd_line", "trk_axi_r_id", "trk_axi_r_data", "trk_axi_r_resp",
                     "trk_axi_r_last", "trk_axi_b_id", "trk_axi_b_resp"):
            getattr(dut, name).value = 0
        self.apply_windows()
        # A falling reset edge before the first clock edge, so the
        # asynchronous reset acts whatever the random initial state
        dut.rst_n.value = 1
        dut.clk.value = 0
        await Timer(CLOCK_NS / 2, unit="ns")
        dut.rst_n.value = 0
        await Timer(CLOCK_NS / 2, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def reset_mid_traffic(self, queue_traffic):
        """Assert the asynchronous reset a quarter cycle after a rising edge
        and release it at a falling edge two cycles later, with new traffic
        offered in that same cycle."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(2):
            await RisingEdge(dut.clk)
            self.check_refused("in reset")
        await FallingEdge(dut.clk)
        self.check_refused("in reset")
        dut.rst_n.value = 1
        self.reset_state()
        await queue_traffic()
        self.step_body()
        assert self.aw.current is not None and self.ar.current is not None, "nothing offered"

    def check_refused(self, when):
        for name in ("s_axi_awready", "s_axi_wready", "s_axi_arready"):
            assert int(getattr(self.dut, name).value) == 0, f"{name} high {when}"
        for name in ("s_axi_bvalid", "s_axi_rvalid", "axi_trk_rd_valid", "axi_trk_wr_valid",
                     "axi_pack_rd_data_valid", "axi_evt_decerr", "axi_evt_slverr"):
            assert int(getattr(self.dut, name).value) == 0, f"{name} high {when}"

    def apply_windows(self):
        en = base = mask = dst = rbase = 0
        for index, win in enumerate(self.windows):
            en |= int(win.enable) << index
            base |= win.base << (36 * index)
            mask |= win.mask << (36 * index)
            dst |= win.dst << (10 * index)
            rbase |= win.rbase << (36 * index)
        self.dut.cfg_obw_en.value = en
        self.dut.cfg_obw_base.value = base
        self.dut.cfg_obw_mask.value = mask
        self.dut.cfg_obw_dst.value = dst
        self.dut.cfg_obw_rbase.value = rbase

    def random_windows(self, region_page, pages=256, disabled=0.2):
        """Windows of 4 KB to 256 KB inside a region of `pages` pages, some
        overlapping, some disabled."""
        rng = self.rng
        for index in range(NUM_WINDOWS):
            size_log2 = rng.choice([12, 12, 12, 13, 14, 15, 16, 18])
            span = 1 << (size_log2 - 12)
            page = region_page + (rng.randrange(pages) // span) * span
            win_mask = window_mask(size_log2)
            self.windows[index] = Window(
                enable=rng.random() >= disabled, base=page & WIN_ALL, mask=win_mask,
                dst=rng.getrandbits(10),
                rbase=rng.getrandbits(36) & win_mask | rng.getrandbits(36) & ~win_mask & WIN_ALL)
        self.apply_windows()

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------
    def random_strobe(self, lower, upper, full_prob):
        lanes = ((1 << (upper + 1)) - 1) ^ ((1 << lower) - 1)
        if self.rng.random() < full_prob:
            return lanes
        return lanes & self.rng.getrandbits(BUS_BYTES)

    def queue_burst(self, burst, full_prob=0.6, w_delay=0):
        """Queue one burst on AW/W or AR and its expected pieces."""
        rng = self.rng
        if burst.write:
            if burst.atop and burst.length:
                beats = [(0, 0, BUS_BYTES - 1)] * (burst.length + 1)
            elif burst.atop:
                beats = atomic_beat(burst.addr, burst.size)
            elif burst.burst in (INCR, WRAP) or burst.length == 0:
                kind = WRAP if burst.burst == WRAP else INCR
                length_ok = kind != WRAP or burst.length in (1, 3, 7, 15)
                if length_ok:
                    beats = burst_beats(burst.addr, burst.length, burst.size, kind)
                else:
                    beats = [(0, 0, 0)] * (burst.length + 1)
            else:
                beats = burst_beats(burst.addr, burst.length, burst.size, FIXED)
            burst.data = []
            for _, lower, upper in beats:
                strobe = self.random_strobe(lower, upper, full_prob) if upper >= lower else 0
                burst.data.append((rng.getrandbits(8 * BUS_BYTES), strobe))
            pieces = split(burst, self.windows, self.w_beats_queued)
            self.aw.queue.append(burst)
            gate = self.cycle + w_delay
            for number, (data, strobe) in enumerate(burst.data):
                self.w.queue.append((data, strobe, int(number == burst.length), gate))
            self.w_beats_queued += len(burst.data)
            self.expect_wr.extend(pieces)
            self.axi_b_bursts.append((burst.id, max(p.err for p in pieces)))
        else:
            pieces = split(burst, self.windows)
            self.ar.queue.append(burst)
            self.expect_rd.extend(pieces)
            self.ar_expect.append((burst.id, burst.length + 1, pieces[0].err))
        if pieces[0].err != OKAY:
            self.errors_expected[pieces[0].err] += 1
        return pieces

    def pick_addr(self, region_page, pages, page_offset=None):
        page = region_page + self.rng.randrange(pages)
        offset = self.rng.randrange(4096) if page_offset is None else page_offset
        return (page << 12) | offset

    def random_incr(self, write, region_page, pages, size=None, max_len=255):
        rng = self.rng
        size = rng.randrange(8) if size is None else size
        number_bytes = 1 << size
        addr = self.pick_addr(region_page, pages)
        aligned = addr & ~(number_bytes - 1)
        room = (4096 - (aligned & 0xFFF)) // number_bytes - 1
        top = min(room, max_len)
        length = rng.choice([0, rng.randint(0, min(top, 3)), rng.randint(0, top), top])
        burst_type = FIXED if length == 0 and rng.random() < 0.2 else INCR
        return Burst(write=write, id=rng.getrandbits(8), addr=addr, length=length, size=size,
                     burst=burst_type, lock=int(rng.random() < 0.1), cache=rng.getrandbits(4),
                     prot=rng.getrandbits(3), qos=rng.getrandbits(4))

    def random_wrap(self, write, region_page, pages, size=None, beats=None):
        rng = self.rng
        size = rng.randrange(8) if size is None else size
        beats = rng.choice([2, 4, 8, 16]) if beats is None else beats
        addr = self.pick_addr(region_page, pages) & ~((1 << size) - 1)
        return Burst(write=write, id=rng.getrandbits(8), addr=addr, length=beats - 1,
                     size=size, burst=WRAP, lock=int(rng.random() < 0.1),
                     cache=rng.getrandbits(4), prot=rng.getrandbits(3), qos=rng.getrandbits(4))

    def random_atomic(self, region_page, pages, kind=None):
        rng = self.rng
        kind = rng.choice(["store", "load", "swap", "compare"]) if kind is None else kind
        if kind == "compare":
            size = rng.randint(1, 5)
            atop = ATOP_COMPARE
        else:
            size = rng.randint(0, 3)
            atop = {"store": atop_store(rng.getrandbits(3) | rng.getrandbits(1) << 3),
                    "load": atop_load(rng.getrandbits(3) | rng.getrandbits(1) << 3),
                    "swap": ATOP_SWAP}[kind]
        addr = self.pick_addr(region_page, pages)
        if kind == "compare":
            addr &= ~((1 << (size - 1)) - 1)
            burst_type = INCR if addr % (1 << size) == 0 else WRAP
        else:
            addr &= ~((1 << size) - 1)
            burst_type = INCR
        return Burst(write=True, id=rng.getrandbits(8), addr=addr, length=0, size=size,
                     burst=burst_type, cache=rng.getrandbits(4), prot=rng.getrandbits(3),
                     qos=rng.getrandbits(4), atop=atop)

    # ------------------------------------------------------------------------
    # One clock cycle
    # ------------------------------------------------------------------------
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.step_body()

    def step_body(self):
        dut = self.dut
        rng = self.rng
        self.cycle += 1

        # AXI address and write data channels
        burst = self.aw.offer(rng, self.p_aw)
        dut.s_axi_awvalid.value = int(burst is not None)
        if burst is not None:
            dut.s_axi_awid.value = burst.id
            dut.s_axi_awaddr.value = burst.addr
            dut.s_axi_awlen.value = burst.length
            dut.s_axi_awsize.value = burst.size
            dut.s_axi_awburst.value = burst.burst
            dut.s_axi_awlock.value = burst.lock
            dut.s_axi_awcache.value = burst.cache
            dut.s_axi_awprot.value = burst.prot
            dut.s_axi_awqos.value = burst.qos
            dut.s_axi_awatop.value = burst.atop
            if int(dut.s_axi_awready.value):
                self.aw.take()
                self.aw_cycle.append(self.cycle)

        gate_open = not self.w.queue or self.w.queue[0][3] <= self.cycle
        gate_open = gate_open and (self.w_gate is None or self.w_gate())
        beat = self.w.offer(rng, self.p_w, gate_open)
        dut.s_axi_wvalid.value = int(beat is not None)
        if beat is not None:
            dut.s_axi_wdata.value = beat[0]
            dut.s_axi_wstrb.value = beat[1]
            dut.s_axi_wlast.value = beat[2]
            if int(dut.s_axi_wready.value):
                self.w.take()
                self.w_beats_taken += 1
            else:
                self.w_stall_cycles += 1

        burst = self.ar.offer(rng, self.p_ar)
        dut.s_axi_arvalid.value = int(burst is not None)
        if burst is not None:
            dut.s_axi_arid.value = burst.id
            dut.s_axi_araddr.value = burst.addr
            dut.s_axi_arlen.value = burst.length
            dut.s_axi_arsize.value = burst.size
            dut.s_axi_arburst.value = burst.burst
            dut.s_axi_arlock.value = burst.lock
            dut.s_axi_arcache.value = burst.cache
            dut.s_axi_arprot.value = burst.prot
            dut.s_axi_arqos.value = burst.qos
            if int(dut.s_axi_arready.value):
                self.ar.take()
                self.ar_cycle.append(self.cycle)

        self.step_pieces()
        self.step_lines()
        self.step_responses()

        # Events
        if int(dut.axi_evt_decerr.value):
            self.events[DECERR] += 1
        if int(dut.axi_evt_slverr.value):
            self.events[SLVERR] += 1

    def read_piece(self, channel):
        """Fields of the piece on a channel. The read channel carries no write,
        atomic or ATOP fields, so they are filled with the values every read
        piece must have."""
        dut = self.dut
        if channel == "rd":
            got = {name: int(getattr(dut, f"axi_trk_rd_{name}").value) for name in READ_FIELDS}
            got.update(write=0, atomic=0, atop=0, full=0, line=0)
        else:
            got = {name: int(getattr(dut, f"axi_trk_wr_{name}").value) for name in WRITE_FIELDS}
            got.update(write=1)
        return got

    def step_pieces(self):
        dut = self.dut
        fired = []
        for channel, prob in (("rd", self.p_pc_rd), ("wr", self.p_pc_wr)):
            ready = self.rng.random() < prob
            getattr(dut, f"axi_trk_{channel}_ready").value = int(ready)
            if ready and int(getattr(dut, f"axi_trk_{channel}_valid").value):
                fired.append(self.read_piece(channel))
        for got in fired:
            self.take_piece(got)

    def take_piece(self, got):
        self.pieces_seen += 1
        queue = self.expect_wr if got["write"] else self.expect_rd
        assert queue, f"cycle {self.cycle}: unexpected piece {got}"
        piece = queue.popleft()
        problems = piece.compare(got)
        assert not problems, (
            f"cycle {self.cycle}: {'write' if got['write'] else 'read'} piece mismatch: "
            f"{'; '.join(problems)}; piece {got}")

        if got["write"]:
            self.write_pieces_seen += 1
            if self.wr_first:
                self.wr_latency.append(self.cycle - self.aw_cycle.popleft())
            self.wr_first = bool(piece.last)
            assert self.w_beats_taken >= piece.beats_through, (
                f"cycle {self.cycle}: write piece presented before its W beats "
                f"({self.w_beats_taken} of {piece.beats_through} taken)")
            self.wr_worst = max(self.wr_worst, piece.err)
            if piece.err == OKAY:
                line = got["line"]
                assert line not in self.lines_busy, (
                    f"cycle {self.cycle}: line {line} handed out twice")
                self.lines_busy[line] = piece
                self.max_lines_busy = max(self.max_lines_busy, len(self.lines_busy))
                if self.hold_lines:
                    self.held.append(line)
                else:
                    self.route_line(line)
            if piece.last:
                self.trk_b.queue.append((piece.id, self.wr_worst))
                self.wr_worst = OKAY
        # The tracker model answers reads and data-returning atomics on R.
        # A burst's R beats go out once its last piece is in, so bursts of
        # different IDs never interleave on R.
        if not got["write"]:
            if self.rd_first:
                self.r_burst = self.ar_expect.popleft()
                self.latency.append(self.cycle - self.ar_cycle.popleft())
            self.rd_first = bool(piece.last)
            self.r_gather.extend(self.r_beats(piece))
            if piece.last:
                self.axi_r_bursts.append(self.r_burst)
                self.trk_r.queue.extend(self.r_gather)
                self.r_gather = []
        elif piece.atomic and atop_returns_data(piece.atop):
            self.axi_r_bursts.append((piece.id, piece.beats_m1 + 1, piece.err))
            self.trk_r.queue.extend(self.r_beats(piece))

    def r_beats(self, piece):
        return [(piece.id, self.rng.getrandbits(8 * BUS_BYTES), piece.err,
                 int(piece.last and beat == piece.beats_m1))
                for beat in range(piece.beats_m1 + 1)]

    def route_line(self, line):
        if self.rng.random() < self.trk_free_share:
            self.schedule_free(line, "trk")
        else:
            self.read_queue.append(line)

    def schedule_free(self, line, port):
        due = self.cycle + self.rng.randint(*self.free_delay)
        self.free_queue.append((due, line, port))

    def release_lines(self):
        self.hold_lines = False
        held, self.held = self.held, []
        for line in held:
            self.route_line(line)

    def step_lines(self):
        dut = self.dut
        rng = self.rng

        # Packer reads, data exactly two cycles after the accepted request
        valid = self.read_queue and rng.random() < self.p_rd
        dut.pack_axi_rd_valid.value = int(bool(valid))
        if valid:
            line = self.read_queue[0]
            dut.pack_axi_rd_line.value = line
            if int(dut.pack_axi_rd_ready.value):
                self.read_queue.popleft()
                self.read_due[self.cycle + 2] = line
        data_valid = int(dut.axi_pack_rd_data_valid.value)
        line = self.read_due.pop(self.cycle, None)
        assert data_valid == int(line is not None), (
            f"cycle {self.cycle}: read data valid {data_valid}, expected {int(line is not None)}")
        if line is not None:
            self.check_line(line)
            self.schedule_free(line, "pack")

        # Frees, at most one per port per cycle
        used = {}
        for entry in sorted(self.free_queue):
            due, line, port = entry
            if due <= self.cycle and port not in used:
                used[port] = line
                self.free_queue.remove(entry)
        for port, prefix in (("trk", "trk_axi_line"), ("pack", "pack_axi_line")):
            line = used.get(port)
            getattr(dut, f"{prefix}_free").value = int(line is not None)
            if line is not None:
                getattr(dut, f"{prefix}_idx").value = line
                del self.lines_busy[line]

    def check_line(self, line):
        piece = self.lines_busy[line]
        raw = self.dut.axi_pack_rd_data.value
        assert raw.is_resolvable, f"cycle {self.cycle}: line {line} read data has unknown bits"
        value = int(raw)
        mask = value >> 2048
        assert mask == piece.line_mask, (
            f"cycle {self.cycle}: line {line} mask {mask:#066x}, expected {piece.line_mask:#066x}")
        for position, byte in piece.line_data.items():
            got = value >> (8 * position) & 0xFF
            assert got == byte, (
                f"cycle {self.cycle}: line {line} byte {position} is {got:#04x}, "
                f"expected {byte:#04x}")

    def step_responses(self):
        dut = self.dut
        rng = self.rng

        # Tracker side R and B
        beat = self.trk_r.offer(rng, self.p_trk_r)
        dut.trk_axi_r_valid.value = int(beat is not None)
        if beat is not None:
            dut.trk_axi_r_id.value = beat[0]
            dut.trk_axi_r_data.value = beat[1]
            dut.trk_axi_r_resp.value = beat[2]
            dut.trk_axi_r_last.value = beat[3]
            if int(dut.trk_axi_r_ready.value):
                self.expect_r.append(self.trk_r.take())
        resp = self.trk_b.offer(rng, self.p_trk_b)
        dut.trk_axi_b_valid.value = int(resp is not None)
        if resp is not None:
            dut.trk_axi_b_id.value = resp[0]
            dut.trk_axi_b_resp.value = resp[1]
            if int(dut.trk_axi_b_ready.value):
                self.expect_b.append(self.trk_b.take())

        # AXI side R and B
        ready = rng.random() < self.p_r
        dut.s_axi_rready.value = int(ready)
        if ready and int(dut.s_axi_rvalid.value):
            got = (int(dut.s_axi_rid.value), int(dut.s_axi_rdata.value),
                   int(dut.s_axi_rresp.value), int(dut.s_axi_rlast.value))
            assert self.expect_r, f"cycle {self.cycle}: R beat with nothing sent"
            sent = self.expect_r.popleft()
            assert got == sent, f"cycle {self.cycle}: R beat changed on its way"
            burst_id, beats, resp = self.axi_r_bursts[0]
            self.r_count += 1
            assert got[0] == burst_id and got[2] == resp, (
                f"cycle {self.cycle}: R id/resp {got[0]:#x}/{got[2]}, "
                f"expected {burst_id:#x}/{resp}")
            assert got[3] == int(self.r_count == beats), (
                f"cycle {self.cycle}: RLAST {got[3]} on beat {self.r_count} of {beats}")
            if got[3]:
                self.axi_r_bursts.popleft()
                self.r_count = 0
                self.bursts_done += 1
        ready = rng.random() < self.p_b
        dut.s_axi_bready.value = int(ready)
        if ready and int(dut.s_axi_bvalid.value):
            got = (int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value))
            assert self.expect_b, f"cycle {self.cycle}: B with nothing sent"
            assert got == self.expect_b.popleft(), f"cycle {self.cycle}: B changed on its way"
            expected = self.axi_b_bursts.popleft()
            assert got == expected, f"cycle {self.cycle}: B {got}, expected {expected}"
            self.bursts_done += 1

    # ------------------------------------------------------------------------
    # Completion
    # ------------------------------------------------------------------------
    def idle(self):
        return not (self.aw.busy() or self.w.busy() or self.ar.busy() or self.trk_r.busy()
                    or self.trk_b.busy() or self.expect_wr or self.expect_rd or self.expect_r
                    or self.expect_b or self.ar_expect or self.axi_r_bursts or self.axi_b_bursts
                    or self.lines_busy or self.read_queue or self.read_due or self.free_queue)

    async def run(self, limit, until=None):
        for _ in range(limit):
            await self.step()
            if (until() if until else self.idle()):
                return
        raise AssertionError(self.status(f"no progress to the end within {limit} cycles"))

    async def drain(self, limit=20000):
        await self.run(limit)
        for _ in range(4):
            await self.step()
        assert self.events == self.errors_expected, (
            f"events {self.events}, expected {self.errors_expected}")

    def status(self, text):
        return (f"{text}: cycle {self.cycle}, aw {len(self.aw.queue)}, w {len(self.w.queue)}, "
                f"ar {len(self.ar.queue)}, write pieces left {len(self.expect_wr)}, "
                f"read pieces left {len(self.expect_rd)}, lines busy {len(self.lines_busy)}, "
                f"R bursts left {len(self.axi_r_bursts)}, B left {len(self.axi_b_bursts)}")
