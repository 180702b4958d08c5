# ============================================================================
# abort_tests.py : link-loss abort, timeout, quarantine and R/B progress
# ============================================================================
from __future__ import annotations

import random

import cocotb
from cocotb.triggers import FallingEdge

from top_env import (
    LOCAL,
    MISSING_NODE,
    NODE,
    PEER_NODES,
    BenchError,
    Env,
    all_okay,
    seeded_random,
)
from model import defs as D
from model import flit as F
from model.linkend import LinkConfig
from model.memory import byte_allowed, byte_text
from model.refmodel import (
    OKAY,
    PLAIN_READ_TAGS,
    SLVERR,
    AbortModel,
    QuarantineModel,
    abort_completion_bound,
    abort_deadline,
    abort_sweep_end,
    piece_statuses_to_outcome,
    quarantine_window,
    split_pieces,
    timeout_window,
    translate,
    window_hit,
)
from model.switch import PythonPeer
from mgmt_tests import IrqProbe, irq_clear

TIMEOUT_US = 3000
THIRD_PEER = MISSING_NODE
THIRD_PEER_PORT = 4
PEER_WINDOW = {PEER_NODES[0]: 1, PEER_NODES[1]: 2, THIRD_PEER: 3}
TIMEOUT_NEVER = 20000  # TMO_TICK that keeps timeouts out of the abort tests
RETRAIN_LIMIT_CYCLES = 1200

# A response commits some cycles after its last flit reaches pcs_rx (rx_chk,
# rx_unpk and the tracker). Arrivals are kept this far from every deadline,
# so the outcome never depends on the exact figure.
COMMIT_MIN = 1
COMMIT_MAX = 48

# Allowance from a tag's request at tag allocation to the switch (ob_trk,
# tx_pack, tx_rply, wire and switch port), used only for the upper bound
# of the quarantine return.
REQUEST_PATH = 64

# Interrupt classes that a loss and its aborts never raise
IRQ_UNRELATED = sum(1 << bit for bit in (D.IRQ_FW_DONE, D.IRQ_DENIED, D.IRQ_NOWIN, D.IRQ_DSTMIS,
                                         D.IRQ_MALFORMED, D.IRQ_MGT_BAD))


def abort_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def remote_of(window, offset):
    return LOCAL[window][0] + offset


def report(dut, text):
    dut._log.info("measured: %s", text)


# ----------------------------------------------------------------------------
# Peers that hold their responses
# ----------------------------------------------------------------------------
def add_third_peer(env, latency):
    """Window 3 points at a node no port owns; give it a Python peer so that
    reads of one ID can span three peers."""
    peer = PythonPeer(THIRD_PEER, latency=latency, rng=random.Random(THIRD_PEER))
    env.switch.add_peer(THIRD_PEER_PORT, peer)
    env.peers[THIRD_PEER] = peer
    ref = env.system.add_peer(f"peer{THIRD_PEER:#x}", THIRD_PEER)
    ref.error_ranges = peer.error_ranges
    return peer


def make_holding(peer):
    """While peer.holding is set, responses due to leave are kept in
    peer.held instead of being routed."""
    peer.holding = False
    peer.held = []
    original = peer.tick

    def tick(cycle):
        released = len(peer.outbox)
        original(cycle)
        if peer.holding:
            due = [peer.outbox.pop() for _ in range(len(peer.outbox) - released)]
            peer.held.extend(reversed(due))

    peer.tick = tick


def release(peer, choose=None):
    keep, send = [], []
    for msg in peer.held:
        (send if choose is None or choose(msg) else keep).append(msg)
    peer.held = keep
    peer.outbox.extend(send)
    return len(send)


# ----------------------------------------------------------------------------
# Observation of one requester
# ----------------------------------------------------------------------------
class Piece:
    def __init__(self, txn, index, dst, remote, kind, status):
        self.txn = txn
        self.index = index
        self.dst = dst
        self.remote = remote
        self.kind = kind  # "R" read tag or "W" write tag
        self.predicted = status
        self.request_cycle = None
        self.tag = None
        self.gen = None
        self.response_cycle = None

    def __repr__(self):
        return f"{self.txn.label} piece {self.index}"


class Loss:
    def __init__(self, first, last, how):
        self.first = first  # earliest cycle the link can have left UP or RETRAIN
        self.last = last  # latest cycle
        self.how = how


class Observer:
    """Pieces of every burst of one instance, their request messages at the
    switch, their responses as delivered to pcs_rx, the cycle of every R
    beat and B, and the losses, so that the abort model can decide the
    outcome of each piece after the test."""

    def __init__(self, env, name="a"):
        self.env = env
        self.name = name
        self.node = NODE[name]
        self.side = env.sides[name]
        self.pieces = []
        self.txns = []
        self.losses = []
        self.by_request = {}  # (kind, dst, tag, gen) -> Piece
        self.unmatched = []  # (cycle, message)
        self.stale_arrivals = []
        self.log_pos = 0
        self.rx_epoch = None
        self.rx_expected = 0
        self.rx_unpacker = F.Unpacker()
        self.requests = []  # (cycle, Request)
        self.responses = []  # (cycle, Response)
        self._wrap()
        env.hooks.append(self._hook)

    # ------------------------------------------------------------------
    def _wrap(self):
        side = self.side
        pre = side.pre

        def wrapped_pre(cycle):
            rx = side.rx_next if side.locked else None
            pre(cycle)
            if rx is not None:
                self._on_rx(cycle, *rx)

        side.pre = wrapped_pre
        axi = side.axi
        on_r, on_b = axi._on_r, axi._on_b

        def wrapped_r(cycle, rid, rresp, rlast):
            queue = axi.reads.get(rid)
            txn = queue[0] if queue else None
            on_r(cycle, rid, rresp, rlast)
            if txn is not None and hasattr(txn, "r_cycles"):
                txn.r_cycles.append(cycle)

        def wrapped_b(cycle, bid, bresp):
            queue = axi.writes.get(bid)
            txn = queue[0] if queue else None
            on_b(cycle, bid, bresp)
            if txn is not None:
                txn.b_cycle = cycle

        axi._on_r, axi._on_b = wrapped_r, wrapped_b

    def _on_rx(self, cycle, flit, uncorr):
        if uncorr or not F.crc_ok(flit):
            return
        header, quanta = F.split_flit(flit)
        if header.kind == D.KIND_CTRL:
            ctrl = F.Ctrl.decode(quanta)
            if ctrl is not None and ctrl.type == D.CTRL_PARAM and ctrl.epoch != self.rx_epoch:
                self.rx_epoch = ctrl.epoch
                self.rx_expected = 0
                self.rx_unpacker.reset()
            return
        if header.seq != self.rx_expected:
            return
        self.rx_expected = D.seq_add(header.seq, 1)
        for msg in self.rx_unpacker.feed(quanta):
            if isinstance(msg, F.Response) and msg.dst == self.node:
                self._on_response(cycle, msg)

    def _on_response(self, cycle, msg):
        self.responses.append((cycle, msg))
        kind = "W" if msg.opcode == D.OPC_WR_RSP else "R"
        key = (kind, msg.src, msg.tag, msg.gen)
        if key not in self.by_request:
            self.unmatched.append((cycle, msg))
            return
        piece = self.by_request[key]
        if piece is not None:
            if piece.response_cycle is not None:
                self.unmatched.append((cycle, msg))
                return
            piece.response_cycle = cycle

    def _hook(self, cycle):
        log = self.env.switch.log
        while self.log_pos < len(log):
            seen, _, msg = log[self.log_pos]
            self.log_pos += 1
            if isinstance(msg, F.Request) and msg.src == self.node:
                self._on_request(seen, msg)

    def _on_request(self, cycle, msg):
        self.requests.append((cycle, msg))
        kind = "R" if msg.read_tag else "W"
        for piece in self.pieces:
            if piece.request_cycle is None and piece.kind == kind and piece.dst == msg.dst and piece.remote == msg.addr:
                piece.request_cycle = cycle
                piece.tag, piece.gen = msg.tag, msg.gen
                self.by_request[(kind, msg.dst, msg.tag, msg.gen)] = piece
                return
        self.by_request[(kind, msg.dst, msg.tag, msg.gen)] = None

    # ------------------------------------------------------------------
    def track(self, txn):
        """Record the pieces of a submitted burst. The driver checks only
        that each status is the prediction or SLVERR; check() decides."""
        txn.uncertain = True
        txn.r_cycles = []
        txn.b_cycle = None
        txn.submitted = self.env.cycle
        burst = txn.burst
        csr = self.env.system.nodes[self.name].csr
        windows = csr.outbound_windows()
        entry = windows[window_hit(windows, burst.addr)]
        kind = "W" if burst.write else "R"
        txn.pieces = []
        beat = 0
        for index, piece in enumerate(split_pieces(burst)):
            if burst.write:
                status = txn.outcome.bresp
            else:
                status = txn.outcome.rresp[beat]
                beat += len(piece.beats)
            record = Piece(txn, index, entry[3], translate(entry, piece.start), kind, status)
            for other_piece in self.pieces:
                if (other_piece.dst, other_piece.remote, other_piece.kind) == (record.dst, record.remote, kind):
                    raise BenchError(f"{txn.label}: two pieces of the test share {record.remote:#x}")
            txn.pieces.append(record)
            self.pieces.append(record)
        self.txns.append(txn)
        return txn

    def read(self, addr, length=0, size=7, axi_id=0, label=""):
        return self.track(self.env.read(self.name, addr, length, size, axi_id=axi_id, label=label))

    def write(self, addr, seed, length=0, size=7, axi_id=0, label=""):
        return self.track(self.env.write(self.name, addr, seed, length, size, axi_id=axi_id, label=label))

    # ------------------------------------------------------------------
    # Losses
    # ------------------------------------------------------------------
    async def poll_state_change(self, state, limit):
        """Poll LINK_STATUS until it leaves `state`. Returns the cycle of the
        completed read that showed the change."""
        for _ in range(limit):
            value = await self.env.reg_read(self.name, D.REG_LINK_STATUS, check=False)
            if value & 7 != state:
                return self.env.cycle
        raise BenchError(f"{self.name}: LINK_STATUS stayed {D.LST_NAMES[state]}")

    async def cut_loss(self, length, retrain_tmo):
        """Cut the link for `length` cycles. The link enters RETRAIN when the
        lock falls and is lost RETRAIN_TMO cycles later."""
        env = self.env
        env.wires[self.name].pcs.cut(env.cycle, length)
        lock_fall = env.cycle + 1
        await env.cycles(retrain_tmo - 64)
        last = await self.poll_state_change(D.LST_RETRAIN, 400)
        loss = Loss(lock_fall + retrain_tmo, last, "cut")
        self.losses.append(loss)
        env.system.nodes[self.name].link_up = False
        return loss

    async def disable_loss(self):
        """Clear LINK_CTRL.EN. The loss is no later than the first cycle with
        pcs_enable low."""
        env = self.env
        await env.link_enable(self.name, False)
        first = env.cycle - 2
        for _ in range(64):
            if not self.side.enable:
                break
            await env.cycles(1)
        else:
            raise BenchError(f"{self.name}: pcs_enable stayed high after LINK_CTRL.EN was cleared")
        loss = Loss(first, env.cycle + 1, "disable")
        self.losses.append(loss)
        env.system.nodes[self.name].link_up = False
        return loss

    async def reattach(self):
        await self.env.link_enable(self.name, True)
        await self.env.wait_link_state(self.name, D.LST_UP, limit=40000)
        await self.env.wait_data_allowed((self.name,))

    # ------------------------------------------------------------------
    # Expected outcome
    # ------------------------------------------------------------------
    def _run_model(self, abort_bound, late):
        """One pass of the abort model. late=False takes every loss at its
        earliest cycle, every commit at its latest and every abort at its
        deadline, late=True the reverse."""
        model = AbortModel(abort_bound, sweep="last" if late else "first")
        events = []
        for order, piece in enumerate(self.pieces):
            if piece.txn.accepted is None:
                continue
            events.append((piece.txn.accepted, 0, order, "issue", piece))
            if piece.request_cycle is not None:
                events.append((piece.request_cycle, 1, order, "sent", piece))
            if piece.response_cycle is not None:
                delay = COMMIT_MIN if late else COMMIT_MAX
                events.append((piece.response_cycle + delay, 2, order, "commit", piece))
        for order, loss in enumerate(self.losses):
            events.append((loss.last if late else loss.first, 3, order, "loss", None))
        events.sort(key=lambda e: e[:3])
        stale = []
        for cycle, _, _, what, piece in events:
            if what == "issue":
                model.issue(piece)
            elif what == "sent":
                model.sent(piece)
            elif what == "commit":
                if not model.commit(piece, cycle, piece.predicted):
                    stale.append(piece)
            else:
                model.loss(cycle)
        model.advance(1 << 40)
        return model, stale

    def decide(self, abort_bound):
        """Expected status of every piece, the deadline of every aborted
        piece (earliest and latest), and the responses that must be stale."""
        early, stale = self._run_model(abort_bound, late=False)
        late, stale_late = self._run_model(abort_bound, late=True)
        result = {}
        for piece in self.pieces:
            if piece.txn.accepted is None:
                continue
            first, second = early.tags[piece], late.tags[piece]
            if (first.end is None) != (second.end is None) or first.status != second.status:
                self.env.errors.append(
                    f"{piece}: the stimulus lets it end as {first.end} or {second.end}, "
                    f"the test cannot decide (response at {piece.response_cycle})"
                )
            deadlines = (first.deadline, second.deadline) if first.end == "aborted" else None
            status = first.status if first.end is not None else SLVERR
            result[piece] = (status, first.end, deadlines)
        if set(stale) != set(stale_late):
            self.env.errors.append("the stimulus puts a response on both sides of a deadline")
        return result, stale

    def check(self, abort_bound, rready_high=True):
        """Exact statuses, data and cycle bounds of every tracked burst."""
        decided, stale = self.decide(abort_bound)
        errors = self.env.errors
        for txn in self.txns:
            if txn.accepted is None:
                errors.append(f"{txn.label}: never accepted")
                continue
            statuses = [decided[p][0] for p in txn.pieces]
            want = piece_statuses_to_outcome(txn.burst, txn.outcome, statuses)
            if txn.burst.write:
                if txn.b_resp != want.bresp:
                    errors.append(f"{txn.label}: BRESP {txn.b_resp}, expected {want.bresp} (pieces {statuses})")
            if want.has_r:
                if txn.r_resp != want.rresp:
                    errors.append(f"{txn.label}: RRESP {txn.r_resp}, expected {want.rresp}")
                    continue
                for beat, expected in enumerate(want.rdata):
                    if want.rresp[beat] != OKAY or beat >= len(txn.r_data):
                        continue
                    data = txn.r_data[beat]
                    wrong = [lane for lane, byte in expected.items() if not byte_allowed(data[lane], byte)]
                    if wrong:
                        lane = wrong[0]
                        errors.append(
                            f"{txn.label}: R beat {beat} lane {lane} is {data[lane]:#04x}, "
                            f"expected {byte_text(expected[lane])}"
                        )
            # Writes that did not end OKAY may or may not have reached memory
            if txn.burst.write and txn.b_resp != OKAY:
                self.env._effects_uncertain([txn], None)
        self._check_deadlines(decided)
        self._check_bounds(decided, abort_bound)
        return decided, stale

    def _check_deadlines(self, decided):
        """No aborted piece completes before its deadline."""
        for piece, (status, end, deadlines) in decided.items():
            if end != "aborted":
                continue
            earliest = min(d for d in deadlines if d is not None)
            txn = piece.txn
            if txn.burst.write:
                cycles = [txn.b_cycle] if txn.b_cycle is not None else []
            else:
                beats = [i for i, _ in split_pieces(txn.burst)[piece.index].beats]
                cycles = [txn.r_cycles[i] for i in beats if i < len(txn.r_cycles)]
            early = [c for c in cycles if c < earliest]
            if early:
                self.env.errors.append(
                    f"{piece}: SLVERR in cycle {early[0]}, before its deadline {earliest}"
                )

    def owed(self, loss):
        """R beats and B (plus write tags) owed at a loss, counted generously
        over the uncertainty of the loss cycle."""
        beats = writes = 0
        for txn in self.txns:
            if txn.accepted is None or txn.accepted >= loss.last:
                continue
            if txn.outcome.has_r:
                total = len(txn.outcome.rresp)
                beats += total - sum(1 for c in txn.r_cycles if c < loss.first)
            if txn.burst.write and (txn.b_cycle is None or txn.b_cycle >= loss.first):
                writes += len(txn.pieces) + 1
        return beats, writes

    def higher(self, loss, abort_bound, decided):
        """Completion slots taken after the deadline of the epoch started by
        `loss`, counted generously: every response delivered from the
        deadline to the end of the sweep, and every piece dropped at a later
        loss in that span."""
        first = abort_deadline(loss.first, abort_bound) - COMMIT_MAX
        last = abort_sweep_end(loss.last, abort_bound)
        later = [other for other in self.losses if other is not loss and first <= other.last <= last]
        responses = sum(1 for cycle, _ in self.responses if first <= cycle <= last)
        drops = 0
        if later:
            drops = sum(1 for piece, (_, end, _) in decided.items()
                        if end == "dropped" and piece.txn.accepted > loss.last)
        return responses + drops

    def epoch_loss(self, piece, decided, abort_bound):
        """The loss that started the epoch whose deadline the piece took."""
        deadlines = decided[piece][2]
        if not deadlines or deadlines[0] is None:
            return None
        for loss in self.losses:
            if abort_deadline(loss.first, abort_bound) == deadlines[0]:
                return loss
        return None

    def _check_bounds(self, decided, abort_bound):
        """Abort completion bound, counted from the loss that started the
        epoch of a burst's aborted pieces, or from the first loss at which
        the burst was outstanding."""
        assigned = set()
        self.bound_margins = []
        for loss in self.losses:
            owed_r, owed_b = self.owed(loss)
            higher = self.higher(loss, abort_bound, decided)
            bound_r = abort_completion_bound(loss.last, abort_bound, "R", owed_r, higher)
            bound_b = abort_completion_bound(loss.last, abort_bound, "B", owed_b, higher)
            latest = None
            for txn in self.txns:
                if id(txn) in assigned or txn.accepted is None:
                    continue
                # Bursts that joined an epoch at a later loss count from its start
                epochs = {self.epoch_loss(p, decided, abort_bound) for p in txn.pieces} - {None}
                if epochs:
                    if loss not in epochs:
                        continue
                elif txn.accepted >= loss.last or (txn.done_cycle is not None and txn.done_cycle < loss.first):
                    continue
                assigned.add(id(txn))
                if all(decided[p][0] == OKAY for p in txn.pieces):
                    continue
                ends = []
                if txn.outcome.has_r:
                    errors = [c for c, r in zip(txn.r_cycles, txn.r_resp) if r != OKAY]
                    ends.append((errors[-1] if errors else None, bound_r, "R"))
                if txn.burst.write:
                    ends.append((txn.b_cycle, bound_b, "B"))
                for cycle, bound, channel in ends:
                    if cycle is None or cycle > bound:
                        self.env.errors.append(
                            f"{txn.label}: last {channel} error in cycle {cycle}, bound {bound} "
                            f"(loss in {loss.first}..{loss.last}, ABORT_BOUND {abort_bound}, H {higher})"
                        )
                    elif latest is None or cycle - bound > latest:
                        latest = cycle - bound
            self.bound_margins.append(latest)

    def stale_expected(self, stale):
        return len(stale) + len(self.unmatched)


async def stale_count(env, name):
    return await env.reg_read(name, D.counter_reg(D.CNT_TRK_STALE), check=False)


async def settle(env, txns, limit):
    """Wait for the responses of txns without failing at once, so that the
    checks that follow can say which bursts are late."""
    for _ in range(limit):
        if all(t.done for t in txns):
            return True
        await env.cycles(1)
    missing = [t.label for t in txns if not t.done]
    env.errors.append(f"{len(missing)} bursts incomplete after {limit} cycles, first {missing[:4]}")
    return False


async def wait_answers(env, peers, limit=2000):
    """Wait until every peer has executed the requests it received."""
    for _ in range(limit):
        if not any(peer.pending for peer in peers):
            return
        await env.cycles(1)
    raise BenchError("peers did not answer their requests")


async def wait_requests(env, observer, pieces, limit=20000):
    for _ in range(limit):
        if all(p.request_cycle is not None for p in pieces):
            return
        await env.cycles(1)
    missing = [str(p) for p in pieces if p.request_cycle is None]
    raise BenchError(f"requests never reached the switch: {missing[:4]}")


async def wait_accepted(env, txns, limit=20000):
    for _ in range(limit):
        if all(t.accepted is not None for t in txns):
            return
        await env.cycles(1)
    raise BenchError("bursts were not accepted")


# ----------------------------------------------------------------------------
# 1 The link is lost while same-ID reads are pending to three peers
# ----------------------------------------------------------------------------
@abort_test()
async def abort_same_id_peers(dut):
    """Same-ID reads spread over three peers that hold their responses. Some
    responses arrive before a cut that ends in a loss. Reads whose response
    arrived return their data, the rest SLVERR, in issue order for the ID,
    within the abort completion bound."""
    abort_bound = 3000
    retrain_tmo = 1500
    env = Env(dut, peer_latency=40, link_config=LinkConfig(param_interval=256, retrain_tmo=retrain_tmo),
              max_cycles=60000)
    third = add_third_peer(env, 40)
    await env.start()
    timing = {D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_ABORT_BOUND: abort_bound, D.REG_RETRAIN_TMO: retrain_tmo}
    await env.bring_up(names=("a",), timing=timing)
    observer = Observer(env)
    probe = IrqProbe(env)
    base = await stale_count(env, "a")
    peers = [env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]], third]
    for peer in peers:
        make_holding(peer)
    peers[1].holding = peers[2].holding = True

    # ID 5 spans all three peers, ID 6 the two holding ones
    txns = []
    for k in range(12):
        peer = peers[k % 3]
        window = PEER_WINDOW[peer.node_id]
        length = (0, 1, 3)[k % 3 if k < 9 else 0]
        txns.append(observer.read(remote_of(window, 0x1000 * k + 0x80 * (k % 2)), length, axi_id=5, label=f"R5.{k}"))
        if k % 4 == 1:
            txns.append(observer.read(remote_of(PEER_WINDOW[peers[1 + k % 2].node_id], 0x800 + 0x1000 * k), 0,
                                 axi_id=6, label=f"R6.{k}"))
    await wait_requests(env, observer, observer.pieces)
    await wait_answers(env, peers)
    # Later reads of both holding peers get their responses before the cut
    late = {p.tag for p in observer.pieces if p.txn.label in ("R5.7", "R5.10", "R5.11") and p.tag is not None}
    early = release(peers[1], lambda msg: msg.tag in late) + release(peers[2], lambda msg: msg.tag in late)
    await env.cycles(400)
    held = sum(len(p.held) for p in peers)
    report(dut, f"{early} responses released before the cut, {held} held, {len(observer.responses)} delivered "
                f"(late tags {sorted(late)})")

    # ABORT disabled through the loss and its aborts
    await env.reg_write("a", D.REG_IRQ_ENABLE, IRQ_UNRELATED)
    await env.reg_write("a", D.REG_IRQ_STATUS, (1 << D.IRQ_W) - 1)
    await env.cycles(4)
    quiet = env.cycle

    loss = await observer.cut_loss(retrain_tmo + abort_bound + 800, retrain_tmo)
    await settle(env, txns, abort_bound + 2000)
    await env.cycles(200)

    # Pending ABORT raises irq once enabled, and its clear drops it
    status = await env.reg_read("a", D.REG_IRQ_STATUS, check=False)
    if not status >> D.IRQ_ABORT & 1:
        env.errors.append(f"IRQ_STATUS {status:#x} without ABORT after the aborts")
    high = probe.high_in("a", quiet, env.cycle)
    if high:
        env.errors.append(f"irq high in cycle {high[0]} with ABORT disabled (IRQ_STATUS {status:#x})")
    before = env.cycle
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_ABORT)
    written = env.cycle
    await env.cycles(4)
    rise = probe.first_high("a", before)
    if rise is None or rise > written + 2:
        env.errors.append(f"irq rose in cycle {rise} after the ABORT enable written in {written}")
    await irq_clear(env, probe, "a", D.IRQ_ABORT)
    await env.reg_write("a", D.REG_IRQ_ENABLE, 0)

    # The link returns after the deadline; the held responses are stale now
    await env.wait_link_state("a", D.LST_UP, limit=40000)
    await env.wait_data_allowed(("a",))
    released = sum(release(peer) for peer in peers)
    for peer in peers:
        peer.holding = False
    await env.cycles(600)
    stale_seen = await stale_count(env, "a") - base
    decided, stale = observer.check(abort_bound)
    aborted = [p for p, d in decided.items() if d[0] == SLVERR]
    report(dut, f"loss in cycles {loss.first}..{loss.last}, {len(aborted)} pieces aborted, "
                f"last SLVERR margin to the bound {observer.bound_margins}")
    if not aborted or all(d[0] == SLVERR for d in decided.values()):
        env.errors.append("the stimulus did not give both completed and aborted reads")
    if stale_seen != released or stale_seen != observer.stale_expected(stale):
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen}, {released} responses came after the deadline")
    await env.wait_done([env.read("a", remote_of(1, 0x40000), 1, axi_id=5, label="after re-attach")])
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 2 Loss under random traffic, re-attach inside the bound
# ----------------------------------------------------------------------------
@abort_test()
async def abort_random_reattach(dut):
    """Random reads and writes from a to three peers and to b, a cut that
    ends in a loss and a re-attach well inside ABORT_BOUND. Responses that
    arrive before the deadline complete OKAY, the rest SLVERR, none twice."""
    abort_bound = 6000
    retrain_tmo = RETRAIN_LIMIT_CYCLES
    env = Env(dut, peer_latency=60, max_cycles=90000)
    third = add_third_peer(env, 60)
    await env.start()
    timing = {D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_ABORT_BOUND: abort_bound, D.REG_RETRAIN_TMO: retrain_tmo}
    await env.bring_up(timing=timing)
    observer = Observer(env)
    base = await stale_count(env, "a")
    fast, slow, late = env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]], third
    for peer in (fast, slow, late):
        make_holding(peer)
    rng = seeded_random(23)
    for side in env.sides.values():
        side.tx_ready_chance = 0.9
        side.mem.ready_chance = 0.8

    def traffic(count, base):
        out = []
        for k in range(count):
            window = rng.choice((0, 1, 2, 3))
            offset = base + 0x1000 * k + rng.randrange(0x10) * 8
            axi_id = rng.randrange(6)
            if rng.random() < 0.5:
                size = rng.choice((3, 5, 7))
                out.append(observer.write(remote_of(window, offset), base + k, rng.randrange(4), size,
                                     axi_id=axi_id, label=f"W{base >> 16}.{k}"))
            else:
                out.append(observer.read(remote_of(window, offset), rng.randrange(4), axi_id=axi_id,
                                    label=f"R{base >> 16}.{k}"))
        return out

    # Settled traffic, then a burst of traffic that the cut meets
    await env.wait_done(traffic(24, 0x10000))
    slow.holding = late.holding = True
    batch = traffic(60, 0x30000)
    await wait_accepted(env, batch)
    await env.cycles(20)
    cut = retrain_tmo + 200
    loss = await observer.cut_loss(cut, retrain_tmo)
    await observer.reattach()
    attach = env.cycle
    if attach > abort_deadline(loss.first, abort_bound) - 1000:
        env.errors.append(f"re-attach in cycle {attach} is too close to the deadline")
    # The slow peer answers after the re-attach, the late one after the bound
    release(slow)
    slow.holding = False
    await env.cycles(400)
    batch += traffic(24, 0x70000)
    await env.cycles(abort_sweep_end(loss.last, abort_bound) + 400 - env.cycle)
    released = release(late)
    late.holding = False
    await settle(env, batch, 20000)
    await env.cycles(600)
    stale_seen = await stale_count(env, "a") - base
    decided, stale = observer.check(abort_bound)
    counts = {}
    for status, end, _ in decided.values():
        counts[end] = counts.get(end, 0) + 1
    report(dut, f"loss {loss.first}..{loss.last}, re-attach {attach}, piece ends {counts}, "
                f"{released} late responses, bound margin {observer.bound_margins}")
    if not counts.get("aborted") or not counts.get("response"):
        env.errors.append(f"the stimulus did not give both committed and aborted pieces ({counts})")
    if stale_seen != observer.stale_expected(stale):
        expected = observer.stale_expected(stale)
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen}, {expected} stale responses expected")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 3 Two losses inside one bound
# ----------------------------------------------------------------------------
@abort_test()
async def abort_two_losses(dut):
    """Losses by LINK_CTRL.EN with re-attach in between: the tags of the
    first loss keep its deadline, the second loss gives its own, and a third
    loss while both epochs run joins the later one."""
    abort_bound = 5000
    env = Env(dut, peer_latency=40, max_cycles=60000)
    third = add_third_peer(env, 40)
    await env.start()
    await env.bring_up(names=("a",), timing={D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_ABORT_BOUND: abort_bound})
    observer = Observer(env)
    base = await stale_count(env, "a")
    holders = (env.peers[PEER_NODES[1]], third)
    for peer in holders:
        make_holding(peer)
        peer.holding = True

    phases = []
    for phase in range(3):
        txns = []
        for k in range(6):
            window = PEER_WINDOW[holders[k % 2].node_id]
            axi_id = 1 + phase if k % 3 == 0 else 1
            txns.append(observer.read(remote_of(window, 0x10000 * phase + 0x1000 * k), k % 3, axi_id=axi_id,
                                      label=f"P{phase}.{k}"))
        await wait_requests(env, observer, [p for t in txns for p in t.pieces])
        check = observer.read(remote_of(1, 0x80000 + 0x1000 * phase), 0, axi_id=9, label=f"fast {phase}")
        await env.wait_done([check])
        phases.append(txns)
        await observer.disable_loss()
        await env.cycles(50)
        await observer.reattach()
    report(dut, "losses at " + ", ".join(f"{l.first}..{l.last}" for l in observer.losses))
    first, second, third_loss = observer.losses
    if third_loss.last >= abort_deadline(first.first, abort_bound) - 200:
        env.errors.append("the third loss came too late to find both epochs busy")
    await settle(env, [t for txns in phases for t in txns], 3 * abort_bound)
    await env.cycles(100)
    decided, stale = observer.check(abort_bound)

    # Deadlines per phase: the first keeps its own, the third joins the second
    expected = [(first, first), (second, second), (second, second)]
    for txns, (early, late) in zip(phases, expected):
        lo = abort_deadline(early.first, abort_bound)
        hi = abort_completion_bound(late.last, abort_bound, "R", observer.owed(late)[0])
        for txn in txns:
            cycles = txn.r_cycles
            if not cycles or cycles[0] < lo or cycles[-1] > hi:
                env.errors.append(f"{txn.label}: R in cycles {cycles[:1]}..{cycles[-1:]}, deadline {lo}, bound {hi}")
    released = sum(release(peer) for peer in holders)
    for peer in holders:
        peer.holding = False
    await env.cycles(400)
    stale_seen = await stale_count(env, "a") - base
    if stale_seen != released:
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen} for {released} late responses")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 4 Timeout on a live link, stale response, quarantine
# ----------------------------------------------------------------------------
@abort_test()
async def timeout_stale_quarantine(dut):
    """All 252 read tags open to plain reads time out against a peer that
    holds its responses. The next read waits for a tag to leave quarantine,
    the late responses are dropped and counted, and no tag index is reused
    inside QUARANTINE."""
    tick = 100
    quarantine = 3000
    env = Env(dut, peer_latency=30, max_cycles=80000)
    await env.start()
    await env.bring_up(names=("a",), timing={D.REG_TMO_TICK: tick, D.REG_QUARANTINE: quarantine,
                                             D.REG_ABORT_BOUND: 50000})
    observer = Observer(env)
    base = await stale_count(env, "a")
    holder, fast = env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]]
    make_holding(holder)
    holder.holding = True
    rules = QuarantineModel(quarantine)

    stuck = [observer.read(remote_of(1, 0x100 * k), 0, 6, axi_id=k % 8, label=f"stuck {k}")
             for k in range(PLAIN_READ_TAGS)]
    waiting_addr = 0x100
    waiting = env.read("a", remote_of(2, waiting_addr), 0, 6, axi_id=20, label="waits for a tag")

    # Data-returning atomics take the four read tags that plain reads leave
    atomics = [env.atomic("a", remote_of(2, 0x800 + 0x40 * k), 3, 0x20, bytes([k + 1] * 8), axi_id=0x40 + k,
                          label=f"atomic {k}") for k in range(D.NUM_RTAGS - PLAIN_READ_TAGS)]
    await env.wait_done(stuck, limit=20000)
    for txn in stuck:
        if txn.r_resp != [SLVERR]:
            env.errors.append(f"{txn.label}: RRESP {txn.r_resp} after its timeout, expected SLVERR")
    first_slverr = min(t.r_cycles[0] for t in stuck)
    last_slverr = max(t.r_cycles[-1] for t in stuck)

    # Timeout window of each tag, from its acceptance and the switch arrival
    pieces = [t.pieces[0] for t in stuck]
    for piece in pieces:
        if piece.request_cycle is None:
            env.errors.append(f"{piece}: request never seen")
            continue
        earliest, _ = timeout_window(piece.txn.accepted, tick)
        _, latest = timeout_window(piece.request_cycle, tick)
        cycle = piece.txn.r_cycles[0]
        if cycle < earliest or cycle > latest + 16 + D.NUM_RTAGS:
            env.errors.append(f"{piece}: SLVERR in cycle {cycle}, timeout window {earliest}..{latest}")
        env.errors.extend(rules.use("R", piece.tag, piece.gen, piece.request_cycle))
        rules.completed_by_timer("R", piece.tag, earliest)

    # The late responses arrive while every tag is in quarantine
    released = release(holder)
    holder.holding = False
    await env.cycles(300)
    stale_seen = await stale_count(env, "a") - base
    if stale_seen != released:
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen} for {released} responses after the timeout")
    await env.wait_done([waiting], limit=2 * quarantine + 2000)
    earliest_completion = min(timeout_window(p.txn.accepted, tick)[0] for p in pieces)
    first_free, _ = quarantine_window(earliest_completion, quarantine)
    _, last_free = quarantine_window(first_slverr, quarantine)
    sent = [c for c, msg in observer.requests if msg.dst == fast.node_id and msg.addr == LOCAL[2][2] + waiting_addr]
    sent = sent[0] if sent else None
    report(dut, f"timeouts seen {first_slverr}..{last_slverr}, waiting read sent in {sent}, "
                f"quarantine window {first_free}..{last_free}, stale {stale_seen} of {released}")
    if sent is None or sent > last_free + REQUEST_PATH:
        env.errors.append(f"waiting read sent in {sent}, a tag is free again by {last_free}")
    if sent is not None and sent < first_free:
        env.errors.append(f"waiting read sent in {sent} with {PLAIN_READ_TAGS} plain reads held, "
                          f"before a tag can leave quarantine in {first_free}")
    for txn in atomics:
        if not txn.done or txn.done_cycle >= first_free:
            env.errors.append(f"{txn.label}: done in {txn.done_cycle}, it must not wait for a read tag "
                              f"behind plain reads (first tag free in {first_free})")

    # Reuse of every tag index, the waiting read first
    more = [env.read("a", remote_of(2, 0x20000 + 0x100 * k), 0, 6, axi_id=k % 8, label=f"reuse {k}")
            for k in range(600)]
    await env.wait_done(more, limit=40000)
    for cycle, msg in sorted(observer.requests, key=lambda item: item[0]):
        if msg.read_tag and msg.dst == fast.node_id:
            env.errors.extend(rules.use("R", msg.tag, msg.gen, cycle))
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 5 Reads and writes progress apart
# ----------------------------------------------------------------------------
@abort_test()
async def rready_stall_writes(dut):
    """RREADY low for 20,000 cycles with more reads outstanding than read
    tags, while 1,000 writes complete."""
    env = Env(dut, peer_latency=40, max_cycles=90000)
    await env.start()
    await env.bring_up(names=("a",))
    axi = env.sides["a"].axi
    axi.rready_chance = 0.0
    start = env.cycle
    reads = [env.read("a", remote_of(2, 0x100 * k), 0, axi_id=k % 4, label=f"R{k}") for k in range(300)]
    writes = [env.write("a", remote_of(1, 0x100 * k), k, 0, axi_id=k % 4, label=f"W{k}") for k in range(1000)]
    await env.cycles(20000)
    done = [t for t in writes if t.done]
    last_b = max((t.done_cycle for t in done), default=None)
    report(dut, f"{len(done)} of 1000 writes completed while RREADY was low for 20,000 cycles, "
                f"last B {None if last_b is None else last_b - start} cycles after the stall began")
    if len(done) != len(writes):
        env.errors.append(f"{len(writes) - len(done)} writes without B after 20,000 cycles of RREADY low")
    axi.rready_chance = 1.0
    await env.wait_done(reads + writes, limit=20000)
    await env.quiesce()
    await env.finish()


@abort_test()
async def bready_stall_reads(dut):
    """BREADY low for 20,000 cycles with more writes outstanding than write
    tags, while 1,000 reads complete."""
    env = Env(dut, peer_latency=40, max_cycles=90000)
    await env.start()
    await env.bring_up(names=("a",))
    axi = env.sides["a"].axi
    axi.bready_chance = 0.0
    start = env.cycle
    writes = [env.write("a", remote_of(1, 0x100 * k), k, 0, axi_id=k % 4, label=f"W{k}") for k in range(300)]
    reads = [env.read("a", remote_of(2, 0x100 * (k % 512)), 0, axi_id=k % 4, label=f"R{k}") for k in range(1000)]
    await env.cycles(20000)
    done = [t for t in reads if t.done]
    last_r = max((t.done_cycle for t in done), default=None)
    report(dut, f"{len(done)} of 1000 reads completed while BREADY was low for 20,000 cycles, "
                f"last R {None if last_r is None else last_r - start} cycles after the stall began")
    if len(done) != len(reads):
        env.errors.append(f"{len(reads) - len(done)} reads incomplete after 20,000 cycles of BREADY low")
    axi.bready_chance = 1.0
    await env.wait_done(reads + writes, limit=20000)
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 6 Reset in the middle of an abort
# ----------------------------------------------------------------------------
@abort_test()
async def reset_mid_abort(dut):
    """Reset of a while its tags wait for an abort deadline, an AXI read and
    write presented in the first cycle after that reset, no response from
    the old abort, and old responses dropped after the re-attach."""
    abort_bound = 4000
    env = Env(dut, peer_latency=40, max_cycles=60000)
    await env.start()
    timing = {D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_ABORT_BOUND: abort_bound}
    await env.bring_up(names=("a",), timing=timing)
    observer = Observer(env)
    holder = env.peers[PEER_NODES[1]]
    make_holding(holder)
    holder.holding = True
    txns = [observer.read(remote_of(2, 0x1000 * k), k % 2, axi_id=3, label=f"held {k}") for k in range(8)]
    txns += [observer.write(remote_of(2, 0x1000 * k + 0x800), k, 0, axi_id=4, label=f"held write {k}")
             for k in range(4)]
    await wait_requests(env, observer, observer.pieces)
    loss = await observer.disable_loss()
    await env.cycles(abort_bound // 2)

    # Reset, released at a falling edge so that cycle numbers are exact
    side = env.sides["a"]
    side.rst.value = 0
    side.in_reset = side.axi.in_reset = side.mem.in_reset = True
    side.axi.abandon()
    side.mem.abandon()
    node = env.system.nodes["a"]
    node.csr.reset()
    node.link_up = False
    await env.cycles(40)
    await FallingEdge(dut.clk)
    release_cycle = env.cycle
    read = env.read("a", remote_of(1, 0x40), 0, axi_id=7, label="read in the first cycle")
    write = env.write("a", remote_of(1, 0x80), 7, 0, axi_id=8, label="write in the first cycle")
    side.rst.value = 1
    side.in_reset = side.axi.in_reset = side.mem.in_reset = False
    side.monitor.reset()
    # Both are answered only once the reset quarantine has passed
    await env.wait_done([read, write], limit=D.RST_QUARANTINE + 2000)
    # rst_n is first sampled high at the edge that starts release_cycle + 1
    # (E0), and the first cycle after reset begins at the next edge (E1)
    first_cycle = release_cycle + 2
    report(dut, f"rst_n released in cycle {release_cycle}, AR accepted in {read.accepted}, "
                f"AW in {write.accepted}, first cycle after reset {first_cycle}, "
                f"BRESP {write.b_resp} RRESP {read.r_resp}")
    for txn in (read, write):
        if txn.accepted != first_cycle + 1:
            env.errors.append(f"{txn.label}: accepted in cycle {txn.accepted}, expected {first_cycle + 1}")

    # Nothing of the old abort may appear; the driver flags any R or B
    await env.cycles(max(0, loss.last + abort_bound + 400 - env.cycle))
    await env.configure("a", timing=timing)
    await env.link_enable("a")
    await env.wait_link_state("a", D.LST_UP, limit=40000)
    await env.wait_data_allowed(("a",))
    base = await stale_count(env, "a")
    released = release(holder)
    holder.holding = False
    await env.cycles(400)
    stale_seen = await stale_count(env, "a") - base
    if stale_seen != released:
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen} for {released} responses of the old life")
    fresh = [env.read("a", remote_of(2, 0x1000 * k), 1, axi_id=3, label=f"fresh {k}") for k in range(4)]
    await env.wait_done(fresh)
    if not all_okay(fresh):
        env.errors.append("reads after the reset did not complete OKAY")
    # Writes of the old life may or may not have landed
    env._effects_uncertain([t for t in txns if t.burst.write], None)
    await env.quiesce()
    await env.finish()
