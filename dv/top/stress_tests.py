# ============================================================================
# stress_tests.py : tag, context and loss-offset stress at the top level
# ============================================================================
from __future__ import annotations

import random

import cocotb

from top_env import (
    INBOUND_BASE,
    LOCAL,
    NODE,
    PEER_NODES,
    BenchError,
    Env,
    seeded_random,
)
from model import defs as D
from model import flit as F
from model.memory import atomic_returns_data, byte_allowed, byte_text, perform_atomic
from model.refmodel import (
    OKAY,
    PLAIN_READ_TAGS,
    SLVERR,
    QuarantineModel,
    abort_completion_bound,
    abort_deadline,
    quarantine_window,
    split_pieces,
)
from model.switch import PythonPeer
from abort_tests import (
    PEER_WINDOW,
    Observer,
    add_third_peer,
    make_holding,
    release,
    stale_count,
)
from mgmt_tests import IrqProbe, timed_firewall

TIMEOUT_US = 3000
TIMEOUT_NEVER = 20000

# exe_csr_fw_done follows csr_exe_fw_req by at most four cycles, under any
# inbound traffic
FW_ACCESS_LIMIT = 4

# A firewall change applies to requests whose last flit arrives this many
# cycles after the indirect write completed
FW_APPLY_CYCLES = 16

# Cycles between the two halves of a loss round, about one round trip to
# a peer
LEAD_CYCLES = 60

# The receiver discards the flits that arrive in the cycle of a loss and the
# two cycles before it
LOSS_DISCARD = 2

# Node whose manager-port write ID equals that of PEER_NODES[0]
# (src[6:0] ^ src[9:7] is 0x27 for both)
BUCKET_TWIN = 0x027
BUCKET_TWIN_PORT = 5

# Slots of 256 bytes from here to the end of a source's region are read
# but never written
UNTOUCHED_SLOT = 0x3C0


def stress_test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


def remote_of(window, offset):
    return LOCAL[window][0] + offset


def report(dut, text):
    dut._log.info("measured: %s", text)


def awid_bucket(node):
    return (node & 0x7F) ^ (node >> 7)


# ----------------------------------------------------------------------------
# Tag ledger
# ----------------------------------------------------------------------------
class TagLedger:
    """Request and response messages of one instance per tag, as seen at the
    switch and at pcs_rx. Counts the tags held at every cycle."""

    def __init__(self, env, observer):
        self.env = env
        self.observer = observer
        self.request_pos = 0
        self.response_pos = 0
        self.held = {"R": 0, "W": 0}
        self.peak = {"R": 0, "W": 0}
        self.peak_plain = 0
        self.plain = set()  # (tag, gen) of outstanding plain reads
        env.hooks.append(self.tick)

    def tick(self, cycle):
        requests, responses = self.observer.requests, self.observer.responses
        while self.request_pos < len(requests):
            _, msg = requests[self.request_pos]
            self.request_pos += 1
            kind = "R" if msg.read_tag else "W"
            self.held[kind] += 1
            if msg.opcode == D.OPC_RD:
                self.plain.add((msg.tag, msg.gen))
        while self.response_pos < len(responses):
            _, msg = responses[self.response_pos]
            self.response_pos += 1
            kind = "W" if msg.opcode == D.OPC_WR_RSP else "R"
            self.held[kind] -= 1
            self.plain.discard((msg.tag, msg.gen))
        for kind in ("R", "W"):
            self.peak[kind] = max(self.peak[kind], self.held[kind])
        self.peak_plain = max(self.peak_plain, len(self.plain))

    def sequence_problems(self, first_gen=True):
        """Each tag alternates request and response, the response carries
        the request's generation, and each use takes the next generation."""
        events = {}
        for cycle, msg in self.observer.requests:
            kind = "R" if msg.read_tag else "W"
            events.setdefault((kind, msg.tag), []).append((cycle, 0, "request", msg))
        for cycle, msg in self.observer.responses:
            kind = "W" if msg.opcode == D.OPC_WR_RSP else "R"
            events.setdefault((kind, msg.tag), []).append((cycle, 1, "response", msg))
        problems = []
        for (kind, tag), seen in sorted(events.items()):
            seen.sort(key=lambda e: e[:2])
            open_request = None
            last_gen = None
            for cycle, _, what, msg in seen:
                if what == "request":
                    if open_request is not None:
                        problems.append(f"{kind} tag {tag} gen {msg.gen} sent in cycle {cycle} while gen "
                                        f"{open_request.gen} is outstanding")
                    if last_gen is None and first_gen and msg.gen != 0:
                        problems.append(f"{kind} tag {tag}: first use with gen {msg.gen}")
                    if last_gen is not None and msg.gen != (last_gen + 1) % (1 << D.GEN_W):
                        problems.append(f"{kind} tag {tag}: gen {msg.gen} after gen {last_gen}")
                    open_request, last_gen = msg, msg.gen
                else:
                    if open_request is None or msg.gen != open_request.gen or msg.src != open_request.dst:
                        problems.append(f"{kind} tag {tag}: response gen {msg.gen} from {msg.src:#x} in cycle "
                                        f"{cycle} matches no outstanding request")
                    open_request = None
        return problems


def response_order_problems(observer, okay_only=False):
    """Every R beat and B of a piece appears after the piece's response
    reached pcs_rx, which catches a response given to the wrong burst of
    its ID. okay_only leaves out pieces that completed with an error."""
    problems = []
    for txn in observer.txns:
        pieces = txn.pieces
        if txn.burst.write:
            arrivals = [p.response_cycle for p in pieces]
            if okay_only and txn.b_resp != OKAY:
                continue
            if txn.b_cycle is not None and (None in arrivals or txn.b_cycle <= max(arrivals)):
                problems.append(f"{txn.label}: B in cycle {txn.b_cycle}, piece responses at {arrivals}")
            continue
        for piece, split in zip(pieces, split_pieces(txn.burst)):
            beats = [txn.r_cycles[i] for i, _ in split.beats if i < len(txn.r_cycles)]
            if okay_only and any(txn.r_resp[i] != OKAY for i, _ in split.beats if i < len(txn.r_resp)):
                continue
            if beats and (piece.response_cycle is None or beats[0] <= piece.response_cycle):
                problems.append(f"{piece}: R in cycle {beats[0]}, response at pcs_rx in {piece.response_cycle}")
    return problems


async def counters(env, name, indexes):
    return {index: await env.reg_read(name, D.counter_reg(index), check=False) for index in indexes}


async def release_in_bursts(env, peers, txns, rng, limit):
    """Release held responses in random bursts until every burst is done."""
    start = env.cycle
    bursts = 0
    while not all(t.done for t in txns):
        if env.cycle - start > limit:
            missing = [t.label for t in txns if not t.done]
            raise BenchError(f"{len(missing)} bursts incomplete after {limit} cycles, first {missing[:4]}")
        share = rng.choice((0.05, 0.15, 0.3, 0.6, 1.0))
        sent = sum(release(peer, lambda msg: rng.random() < share) for peer in peers)
        bursts += int(sent > 0)
        await env.cycles(rng.randrange(40, 240))
    return bursts


# ----------------------------------------------------------------------------
# 1 Tag exhaustion and refill
# ----------------------------------------------------------------------------
@stress_test()
async def tag_exhaustion_refill(dut):
    """More reads than read tags and more writes than write tags to three
    peers that hold their responses. The tags run out, the responses are
    released in random bursts, and every burst returns its own data in
    per-ID order, with each tag reused only after its response and with the
    next generation."""
    reads, writes = 400, 400
    env = Env(dut, peer_latency=24, max_cycles=120000)
    third = add_third_peer(env, 24)
    await env.start()
    await env.bring_up(names=("a",), timing={D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_QUARANTINE: 400})
    observer = Observer(env)
    ledger = TagLedger(env, observer)
    peers = [env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]], third]
    for peer in peers:
        make_holding(peer)
        peer.holding = True
    before = await counters(env, "a", (D.CNT_TRK_STALE, D.CNT_TIMEOUT))
    rng = seeded_random(31)

    # Reads of one to two pieces and writes of one piece, IDs across peers
    txns = []
    for k in range(max(reads, writes)):
        if k < reads:
            peer = rng.choice(peers)
            length = rng.choice((0, 0, 1, 3))
            txn = observer.read(remote_of(PEER_WINDOW[peer.node_id], 0x400 * k), length, axi_id=rng.randrange(6),
                                label=f"R{k}")
            txn.uncertain = False
            txns.append(txn)
        if k < writes:
            peer = rng.choice(peers)
            length = rng.choice((0, 1))
            txn = observer.write(remote_of(PEER_WINDOW[peer.node_id], 0x80000 + 0x400 * k), 500 + k, length,
                                 axi_id=rng.randrange(6), label=f"W{k}")
            txn.uncertain = False
            txns.append(txn)

    # Every tag is taken and nothing has come back
    for _ in range(8000):
        if ledger.held["W"] >= D.NUM_WTAGS and len(ledger.plain) >= PLAIN_READ_TAGS:
            break
        await env.cycles(1)
    await env.cycles(300)
    report(dut, f"held before the first release: {ledger.held['R']} read tags, {ledger.held['W']} write tags")
    if ledger.held["R"] != PLAIN_READ_TAGS or ledger.held["W"] != D.NUM_WTAGS:
        env.errors.append(f"tags held with every response withheld: {ledger.held}, expected "
                          f"{PLAIN_READ_TAGS} read and {D.NUM_WTAGS} write tags")

    bursts = await release_in_bursts(env, peers, txns, rng, 90000)
    for peer in peers:
        peer.holding = False
    await env.cycles(400)
    after = await counters(env, "a", (D.CNT_TRK_STALE, D.CNT_TIMEOUT))
    report(dut, f"{len(observer.requests)} requests, released in {bursts} bursts, peak held {ledger.peak}, "
                f"done in cycle {env.cycle}")

    # Tag limits, reuse and order
    if ledger.peak_plain > PLAIN_READ_TAGS or ledger.peak["W"] > D.NUM_WTAGS:
        env.errors.append(f"tags held at the peak: {ledger.peak_plain} plain read, {ledger.peak['W']} write")
    env.errors.extend(ledger.sequence_problems()[:10])
    env.errors.extend(response_order_problems(observer)[:10])
    for index in (D.CNT_TRK_STALE, D.CNT_TIMEOUT):
        if after[index] != before[index]:
            env.errors.append(f"counter {index} rose from {before[index]} to {after[index]}")
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 2 Link loss at a sweep of cycle offsets
# ----------------------------------------------------------------------------
def loss_expectation(piece, loss):
    """OKAY, SLVERR or None (either) for a piece outstanding at a loss. A
    response that reached pcs_rx before the discard window commits, and a
    piece without one completes with SLVERR."""
    arrival = piece.response_cycle
    if arrival is not None and arrival < loss.first - LOSS_DISCARD - 1:
        return piece.predicted
    if arrival is not None and arrival <= loss.last:
        return None
    return SLVERR


def piece_results(txn):
    """(status, cycle of its last R beat or of B) per piece."""
    if txn.burst.write:
        return [(txn.b_resp, txn.b_cycle) for _ in txn.pieces]
    out = []
    for split in split_pieces(txn.burst):
        beats = [i for i, _ in split.beats]
        statuses = {txn.r_resp[i] for i in beats if i < len(txn.r_resp)}
        cycles = [txn.r_cycles[i] for i in beats if i < len(txn.r_cycles)]
        status = statuses.pop() if len(statuses) == 1 else statuses or None
        out.append((status, cycles[-1] if len(cycles) == len(beats) else None))
    return out


def burst_state(txn):
    pieces = ", ".join(f"request {p.request_cycle} response {p.response_cycle}" for p in txn.pieces)
    beats = f" W beats left {len(txn.w_beats)}" if txn.burst.write else ""
    return (f"{txn.label} accepted {txn.accepted}{beats} R {txn.r_resp} B {txn.b_resp} "
            f"pieces [{pieces}]")


def check_loss_group(env, observer, txns, loss, abort_bound):
    """Exact status of every piece, R data of the OKAY ones, nothing sent
    after the loss, and every SLVERR inside the abort completion bound and,
    for a message that reached the switch whole, not before its deadline."""
    errors = env.errors
    owed_r, owed_b = observer.owed(loss)
    bound = {"R": abort_completion_bound(loss.last, abort_bound, "R", owed_r),
             "B": abort_completion_bound(loss.last, abort_bound, "B", owed_b)}
    deadline = abort_deadline(loss.first, abort_bound)
    outcome = {"OKAY": 0, "SLVERR": 0, "either": 0}
    for txn in txns:
        results = piece_results(txn)
        for piece, (status, cycle) in zip(txn.pieces, results):
            want = loss_expectation(piece, loss)
            outcome["either" if want is None else ("OKAY" if want == OKAY else "SLVERR")] += 1
            if status is None or not isinstance(status, int):
                errors.append(f"{piece}: statuses {status} within one piece")
                continue
            if want is not None and status != want and not txn.burst.write:
                errors.append(f"{piece}: status {status}, expected {want} (response at pcs_rx in "
                              f"{piece.response_cycle}, loss {loss.first}..{loss.last})")
            if piece.request_cycle is not None and piece.request_cycle > loss.last + 16:
                errors.append(f"{piece}: request reached the switch in {piece.request_cycle}, after the loss")
            if status == SLVERR:
                channel = "B" if txn.burst.write else "R"
                if cycle is None or cycle > bound[channel]:
                    errors.append(f"{piece}: SLVERR {channel} in cycle {cycle}, bound {bound[channel]}")
                if piece.request_cycle is not None and piece.response_cycle is None and cycle < deadline:
                    errors.append(f"{piece}: request reached the switch whole but SLVERR came in cycle {cycle}, "
                                  f"before the abort deadline {deadline}")
        if txn.burst.write:
            wants = [loss_expectation(p, loss) for p in txn.pieces]
            if None not in wants:
                worst = SLVERR if SLVERR in wants else OKAY
                if txn.b_resp != worst:
                    errors.append(f"{txn.label}: BRESP {txn.b_resp}, expected {worst}")
            if txn.b_resp != OKAY:
                env._effects_uncertain([txn], None)
        elif txn.r_resp:
            for beat, expected in enumerate(txn.outcome.rdata):
                if beat >= len(txn.r_resp) or txn.r_resp[beat] != OKAY:
                    continue
                data = txn.r_data[beat]
                wrong = [lane for lane, byte in expected.items() if not byte_allowed(data[lane], byte)]
                if wrong:
                    errors.append(f"{txn.label}: R beat {beat} lane {wrong[0]} is {data[wrong[0]]:#04x}, "
                                  f"expected {byte_text(expected[wrong[0]])}")
    return outcome


@stress_test()
async def loss_offset_sweep(dut):
    """Back-to-back same-ID reads and writes of 256 bytes to three peers in
    two halves, with LINK_CTRL.EN cleared at one more cycle after the first
    AW of the second half in each round. Every burst gets exactly one response: OKAY with its data when
    its response arrived before the loss, SLVERR otherwise, inside the
    abort completion bound."""
    abort_bound = 1000
    offsets = range(0, 28)
    env = Env(dut, peer_latency=16, max_cycles=150000)
    third = add_third_peer(env, 16)
    await env.start()
    timing = {D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_ABORT_BOUND: abort_bound, D.REG_QUARANTINE: 400}
    await env.bring_up(names=("a",), timing=timing)
    observer = Observer(env)
    peers = [env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]], third]
    base = await stale_count(env, "a")
    totals = {"OKAY": 0, "SLVERR": 0, "either": 0}
    placed = []
    hung = []
    stuck = []

    for round_index, offset in enumerate(offsets):
        # Same-ID bursts alternate over the three peers. Each round has IDs
        # of its own, so a round left without responses holds no other.
        # The first half is answered around the loss, which meets the
        # messages of the second half at the offset.
        txns = []
        for half in range(2):
            if half:
                await env.cycles(LEAD_CYCLES)
            for k in range(6):
                window = PEER_WINDOW[peers[k % 3].node_id]
                region = 0x8000 * round_index + 0x1000 * half + 0x200 * k
                txns.append(observer.write(remote_of(window, region + 0x4000), 700 + 16 * round_index + 8 * half + k,
                                           1, 7, axi_id=0x40 + round_index, label=f"W{offset}.{half}.{k}"))
                txns.append(observer.read(remote_of(window, region), 1, 7, axi_id=0x10 + round_index,
                                          label=f"R{offset}.{half}.{k}"))
        flits_before = len(env.sides["a"].monitor.data_flit_cycles)
        for _ in range(200):
            if txns[12].accepted is not None:
                break
            await env.cycles(1)
        first_accept = txns[12].accepted
        await env.cycles(offset)
        loss = await observer.disable_loss()
        data_flits = env.sides["a"].monitor.data_flit_cycles[flits_before:]
        placed.append((offset, loss.first - first_accept, len(data_flits)))

        # Link down until every tag of the round has completed
        for _ in range(abort_bound + 1500):
            if all(t.done for t in txns):
                break
            await env.cycles(1)
        else:
            hung.append(offset)
            stuck += [t for t in txns if not t.done]
            env.errors.append(f"offset {offset}, loss {loss.first}..{loss.last}, first AW in {first_accept}: "
                              + "; ".join(burst_state(t) for t in txns if not t.done))
        if offset not in hung:
            outcome = check_loss_group(env, observer, txns, loss, abort_bound)
            for key in totals:
                totals[key] += outcome[key]
        await env.cycles(max(0, loss.last + abort_bound + 100 - env.cycle))
        await observer.reattach()

    await env.cycles(600)
    late = [p for p in observer.pieces if p.response_cycle is not None
            and any(p.response_cycle > loss.last for loss in observer.losses
                    if p.request_cycle is not None and p.request_cycle <= loss.last)]
    stale_seen = await stale_count(env, "a") - base
    report(dut, f"{len(offsets)} losses, piece outcomes {totals}, {len(late)} late responses, "
                f"(offset, loss after AW, DATA flits before the loss) {placed}")
    if not totals["OKAY"] or not totals["SLVERR"]:
        env.errors.append(f"the sweep did not give both completed and aborted pieces ({totals})")
    if stale_seen != len(late) + len(observer.unmatched):
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen}, {len(late)} responses came after their loss")
    if hung:
        never = [t.label for t in stuck if not t.done]
        later = [f"{burst_state(t)} done {t.done_cycle}" for t in stuck[:6]]
        raise BenchError(f"rounds at offsets {hung} left bursts without a response inside the bound, "
                         f"{len(never)} of {len(stuck)} still without one at the end:\n"
                         + "\n".join(env.errors[:8] + ["at the end:"] + later + ["other checks:"]
                                     + [e for e in env.errors if not e.startswith("offset ")][:10]))
    await env.wait_done([env.read("a", remote_of(1, 0xF0000), 1, axi_id=3, label="after the sweep")])
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 3 Inbound stress with firewall changes
# ----------------------------------------------------------------------------
class InboundArrivals:
    """Cycle in which the last flit of each request to one instance reached
    its pcs_rx, keyed by source and tag."""

    def __init__(self, env, name="a"):
        self.node = NODE[name]
        self.arrival = {}
        self.epoch = None
        self.expected = 0
        self.unpacker = F.Unpacker()
        side = env.sides[name]
        pre = side.pre

        def wrapped_pre(cycle):
            rx = side.rx_next if side.locked else None
            pre(cycle)
            if rx is not None:
                self._on_rx(cycle, *rx)

        side.pre = wrapped_pre

    def _on_rx(self, cycle, flit, uncorr):
        if uncorr or not F.crc_ok(flit):
            return
        header, quanta = F.split_flit(flit)
        if header.kind == D.KIND_CTRL:
            ctrl = F.Ctrl.decode(quanta)
            if ctrl is not None and ctrl.type == D.CTRL_PARAM and ctrl.epoch != self.epoch:
                self.epoch = ctrl.epoch
                self.expected = 0
                self.unpacker.reset()
            return
        if header.seq != self.expected:
            return
        self.expected = D.seq_add(header.seq, 1)
        for msg in self.unpacker.feed(quanta):
            if isinstance(msg, F.Request) and msg.dst == self.node:
                self.arrival[(msg.src, msg.tag)] = cycle


class Sent:
    def __init__(self, msg, kind, cycle, slot):
        self.msg = msg
        self.kind = kind  # "R", "W" or "A", the firewall permission it needs
        self.cycle = cycle
        self.slot = slot
        self.arrival = None
        self.answered = None
        self.expected_data = None  # bytes of the range, for a steady source


class InboundSource:
    """One peer that keeps up to `depth` mixed requests to node a in flight.
    A steady source is always granted, so its requests update the reference
    memory in send order. Other sources resolve each write when its
    response shows whether it was performed."""

    def __init__(self, env, peer, region, rng, steady, arrivals, depth=40):
        self.env = env
        self.peer = peer
        self.region = region
        self.rng = rng
        self.steady = steady
        self.arrivals = arrivals
        self.depth = depth
        self.running = True
        self.issued = 0
        self.sent = {}  # tag -> Sent
        self.done = []
        self.pending_slots = {}  # slot -> writes in flight
        self.written_slots = []
        self.fresh = 0
        self.memory = env.system.nodes["a"].memory
        env.hooks.append(self.tick)

    def finished(self):
        return not self.running and not self.sent

    def _slot_addr(self, slot):
        return self.region + 0x100 * slot

    def _new_slot(self):
        if self.fresh >= UNTOUCHED_SLOT:
            raise BenchError(f"source {self.peer.node_id:#x} ran out of fresh slots")
        slot = self.fresh
        self.fresh += 1
        return slot

    def _quiet_slot(self):
        """A slot with no write in flight, so a read of it is ordered."""
        choices = [s for s in self.written_slots[-24:] if not self.pending_slots.get(s)]
        if choices and self.rng.random() < 0.7:
            return self.rng.choice(choices)
        return UNTOUCHED_SLOT + self.rng.randrange(0x40)

    def _build(self):
        rng = self.rng
        kind = rng.choices(("RD", "WR", "WRP", "ATM", "CHAIN"), (4, 3, 2, 2, 1 if self.steady else 0))[0]
        if kind == "RD":
            slot = self._quiet_slot()
            start = rng.randrange(0, 0xF8)
            nbytes = rng.randrange(1, 0x100 - start + 1)
            return [(F.Request(D.OPC_RD, NODE["a"], 0, 0, 0, self._slot_addr(slot) + start, nbytes, size=7),
                     "R", slot)]
        if kind in ("WR", "WRP"):
            slot = self._new_slot()
            return [self._write(slot, kind)]
        if kind == "ATM":
            return [self._atomic(self._new_slot())]
        # A write, an atomic and a write on one slot back to back
        slot = self._new_slot()
        return [self._write(slot, "WR"), self._atomic(slot, offset=0), self._write(slot, "WR")]

    def _write(self, slot, kind):
        rng = self.rng
        start = rng.randrange(0, 0x40)
        nbytes = rng.randrange(1, 0x100 - start + 1)
        data = bytes(rng.randrange(256) for _ in range(nbytes))
        addr = self._slot_addr(slot) + start
        if kind == "WR":
            return F.Request(D.OPC_WR, NODE["a"], 0, 0, 0, addr, nbytes, size=7, data=data), "W", slot
        mask = 0
        for k in range(nbytes):
            if rng.random() < 0.6:
                mask |= 1 << (start + k)
        return F.Request(D.OPC_WRP, NODE["a"], 0, 0, 0, addr, nbytes, size=7, data=data, mask=mask), "W", slot

    def _atomic(self, slot, offset=None):
        rng = self.rng
        size = rng.randrange(0, 4) if offset is None else 3
        atop = rng.choice((0x10 | rng.randrange(8), 0x20 | rng.randrange(8), D.ATOP_SWAP, D.ATOP_COMPARE))
        if atop == D.ATOP_COMPARE:
            size = max(size, 1)
        nbytes = 1 << size
        container = self._slot_addr(slot) + (offset if offset is not None else nbytes * rng.randrange(0x40 // nbytes))
        addr = container
        if atop == D.ATOP_COMPARE and rng.random() < 0.5:
            addr += nbytes // 2
        data = bytes(rng.randrange(256) for _ in range(nbytes))
        if atop == D.ATOP_COMPARE and rng.random() < 0.6:
            # Compare value taken from the reference, so the swap happens
            half = nbytes // 2
            current = self.memory.read(container + (addr - container), half)
            data = (data[:half] + current) if addr != container else (current + data[half:])
        msg = F.Request(D.OPC_ATM, NODE["a"], 0, 0, 0, addr, nbytes, size=size, atop=atop, data=data)
        return msg, "A", slot

    def _apply(self, sent):
        """Perform a write or atomic on the reference memory. Returns the
        original container bytes of an atomic."""
        msg = sent.msg
        if msg.opcode == D.OPC_WR:
            self.memory.write(msg.addr, msg.data)
        elif msg.opcode == D.OPC_WRP:
            block = msg.addr & ~0xFF
            for k in range(msg.nbytes):
                if msg.mask >> (msg.addr + k - block) & 1:
                    self.memory.write(msg.addr + k, msg.data[k : k + 1])
        elif msg.opcode == D.OPC_ATM:
            return perform_atomic(self.memory, msg.addr, msg.size, msg.atop, msg.data)
        return None

    def tick(self, cycle):
        env, peer = self.env, self.peer
        for tag in [t for t in self.sent if t in peer.responses]:
            answered, rsp = peer.responses.pop(tag)
            sent = self.sent.pop(tag)
            sent.answered = answered
            sent.arrival = self.arrivals.arrival.get((peer.node_id, tag))
            sent.response = rsp
            if sent.kind != "R":
                self.pending_slots[sent.slot] -= 1
            self.done.append(sent)
        while self.running and len(self.sent) < self.depth:
            for msg, kind, slot in self._build():
                msg.gen = self.issued % (1 << D.GEN_W)
                tag = env.peer_request(peer, msg)
                sent = Sent(msg, kind, cycle, slot)
                self.sent[tag] = sent
                self.issued += 1
                if kind != "R":
                    self.pending_slots[slot] = self.pending_slots.get(slot, 0) + 1
                    if slot not in self.written_slots:
                        self.written_slots.append(slot)
                if self.steady:
                    if kind == "R":
                        sent.expected_data = self.memory.read(msg.addr, msg.nbytes)
                    else:
                        sent.expected_data = self._apply(sent)


def expected_opcode(msg):
    if msg.opcode == D.OPC_RD:
        return D.OPC_RD_RSP
    if msg.opcode == D.OPC_ATM and atomic_returns_data(msg.atop):
        return D.OPC_ATM_RSP
    return D.OPC_WR_RSP


def row_allows(bits, kind, window=0):
    read = bool(bits >> (2 * window) & 1)
    write = bool(bits >> (2 * window + 1) & 1)
    return {"R": read, "W": write, "A": read and write}[kind]


def allowed_statuses(sent, changes):
    """Statuses a request of the changed source may get. changes holds
    (began, done, bits), the first entry the row before the test."""
    if sent.arrival is None:
        return set()
    first = max(k for k, (_, done, _) in enumerate(changes) if k == 0 or sent.arrival >= done + FW_APPLY_CYCLES)
    last = max(k for k, (began, _, _) in enumerate(changes) if k == 0 or began <= sent.answered)
    return {OKAY if row_allows(changes[k][2], sent.kind) else SLVERR for k in range(first, last + 1)}


def check_inbound_response(env, source, sent, allowed):
    rsp = sent.response
    msg = sent.msg
    label = f"source {source.peer.node_id:#x} {D.OPCODES.get(msg.opcode, msg.opcode)} {msg.addr:#x}"
    problems = []
    if rsp.opcode != expected_opcode(msg):
        problems.append(f"opcode {rsp.opcode:#x}")
    if rsp.src != NODE["a"] or rsp.dst != source.peer.node_id or rsp.gen != msg.gen:
        problems.append(f"src {rsp.src:#x} dst {rsp.dst:#x} gen {rsp.gen}")
    if rsp.status not in allowed:
        problems.append(f"status {rsp.status}, allowed {sorted(allowed)} (last flit in {sent.arrival}, "
                        f"answered in {sent.answered})")
    if rsp.status != OKAY and rsp.length != 1:
        problems.append(f"error response of len {rsp.length}")
    if rsp.status == OKAY:
        expected = sent.expected_data
        if not source.steady:
            if sent.kind == "R":
                expected = source.memory.read(msg.addr, msg.nbytes)
            else:
                expected = source._apply(sent)
        if msg.opcode == D.OPC_RD:
            seen = rsp.range_bytes(msg.addr, msg.nbytes)
        elif rsp.opcode == D.OPC_ATM_RSP:
            seen = rsp.range_bytes(msg.data_start, msg.nbytes)
        else:
            seen = expected = None
        if seen != expected:
            problems.append("data differs from the reference memory")
    if problems:
        env.errors.append(f"{label}: " + ", ".join(problems))


@stress_test()
async def inbound_firewall_stress(dut):
    """Four peers, two of them on one manager-port write ID, send mixed
    reads, writes, partial writes and atomics to node a at full rate while
    software rewrites the firewall row of one of them and other rows. The
    network-on-chip answers after random delays. Each access completes
    within the specification's bound, each response carries the status of
    a row in force at the request's lookup, and data follow the reference
    memory."""
    env = Env(dut, peer_latency=20, max_cycles=120000)
    twin = PythonPeer(BUCKET_TWIN, latency=20, rng=random.Random(BUCKET_TWIN))
    env.switch.add_peer(BUCKET_TWIN_PORT, twin)
    env.peers[BUCKET_TWIN] = twin
    env.system.add_peer(f"peer{BUCKET_TWIN:#x}", BUCKET_TWIN)
    third = add_third_peer(env, 20)
    probe = IrqProbe(env)
    await env.start()
    await env.bring_up(names=("a",))
    await env.reg_write("a", D.REG_IRQ_ENABLE, 1 << D.IRQ_FW_DONE)
    if awid_bucket(BUCKET_TWIN) != awid_bucket(PEER_NODES[0]):
        raise BenchError("the twin source does not share the write ID of the first peer")
    watched = (D.CNT_DENIED, D.CNT_NOWIN, D.CNT_DSTMIS, D.CNT_MALFORMED, D.CNT_EXE_STALE, D.CNT_STRAY)
    before = await counters(env, "a", watched)

    # Random network-on-chip delays and backpressure
    memory = env.sides["a"].mem
    memory.ready_chance = 0.7
    delays = seeded_random(41)

    def vary(cycle):
        memory.latency = delays.randrange(1, 48)

    env.hooks.append(vary)

    rng = seeded_random(37)
    arrivals = InboundArrivals(env)
    changed = env.peers[PEER_NODES[1]]
    sources = [
        InboundSource(env, env.peers[PEER_NODES[0]], INBOUND_BASE + 0x00000, seeded_random(1), True, arrivals),
        InboundSource(env, twin, INBOUND_BASE + 0x40000, seeded_random(2), True, arrivals),
        InboundSource(env, third, INBOUND_BASE + 0x80000, seeded_random(3), True, arrivals),
        InboundSource(env, changed, INBOUND_BASE + 0xC0000, seeded_random(4), False, arrivals),
    ]

    # Row changes of one source between other rows' accesses
    await env.cycles(200)
    changes = [(0, 0, 0b11)]
    taken = []
    for bits in (0b01, 0b00, 0b11, 0b10, 0b11, 0b00, 0b01, 0b11, 0b10, 0b00, 0b11, 0b01):
        for _ in range(2):
            row = 0x300 + rng.randrange(0x80)
            taken.append((await timed_firewall(env, probe, row, rng.getrandbits(64)))[2])
        taken.append((await timed_firewall(env, probe, 0x300 + rng.randrange(0x80)))[2])
        begin, done, cycles = await timed_firewall(env, probe, changed.node_id, bits)
        taken.append(cycles)
        changes.append((begin, done, bits))

        # Read back at once, so the read data path follows the write
        taken.append((await timed_firewall(env, probe, changed.node_id))[2])
        await env.cycles(rng.randrange(100, 400))
    await env.cycles(200)
    for source in sources:
        source.running = False

    for _ in range(40000):
        if all(s.finished() for s in sources):
            break
        await env.cycles(1)
    else:
        left = {hex(s.peer.node_id): len(s.sent) for s in sources}
        raise BenchError(f"inbound requests without a response: {left}")
    after = await counters(env, "a", watched)

    # Statuses, data and counters
    errors = 0
    denied = 0
    statuses = {}
    for source in sources:
        for sent in sorted(source.done, key=lambda s: s.answered):
            if source.steady:
                allowed = {OKAY}
            else:
                allowed = allowed_statuses(sent, changes)
            before_errors = len(env.errors)
            check_inbound_response(env, source, sent, allowed)
            errors += len(env.errors) - before_errors
            denied += int(sent.response.status == SLVERR)
            key = f"{sent.kind}{sent.response.status}"
            statuses[key] = statuses.get(key, 0) + 1
    report(dut, f"{sum(len(s.done) for s in sources)} inbound requests, statuses {statuses}, "
                f"firewall accesses took {min(taken)} to {max(taken)} cycles, finished in cycle {env.cycle}")
    if max(taken) > FW_ACCESS_LIMIT:
        env.errors.append(f"a firewall access took {max(taken)} cycles, the limit is {FW_ACCESS_LIMIT}")
    if not denied or statuses.get(f"R{OKAY}", 0) == 0:
        env.errors.append(f"the row changes gave no denied and allowed mix ({statuses})")
    if after[D.CNT_DENIED] - before[D.CNT_DENIED] != denied:
        env.errors.append(f"CNT_DENIED rose by {after[D.CNT_DENIED] - before[D.CNT_DENIED]} for {denied} denials")
    for index in watched[1:]:
        if after[index] != before[index]:
            env.errors.append(f"counter {index} rose from {before[index]} to {after[index]}")
    env.hooks.remove(vary)
    await env.quiesce()
    await env.finish()


# ----------------------------------------------------------------------------
# 4 Quarantine ending under waiting requests
# ----------------------------------------------------------------------------
def check_read_data(env, txn):
    for beat, expected in enumerate(txn.outcome.rdata):
        if beat >= len(txn.r_resp) or txn.r_resp[beat] != OKAY:
            continue
        data = txn.r_data[beat]
        wrong = [lane for lane, byte in expected.items() if not byte_allowed(data[lane], byte)]
        if wrong:
            env.errors.append(f"{txn.label}: R beat {beat} lane {wrong[0]} is {data[wrong[0]]:#04x}, "
                              f"expected {byte_text(expected[wrong[0]])}")


@stress_test()
async def quarantine_refill(dut):
    """Every read and write tag is held by peers that withhold their
    responses when the link is lost, so all of them are aborted and
    quarantined while further bursts wait for tags. The link returns inside
    the quarantine, the withheld responses arrive stale, and when the
    quarantine ends the waiting pieces take the returning tags back to back.
    No tag is reused early or with a wrong generation, the waiting pieces
    return their own data, and the aborted ones end with SLVERR."""
    abort_bound = 600
    quarantine = 6000
    env = Env(dut, peer_latency=24, max_cycles=120000)
    third = add_third_peer(env, 24)
    await env.start()
    timing = {D.REG_TMO_TICK: TIMEOUT_NEVER, D.REG_ABORT_BOUND: abort_bound, D.REG_QUARANTINE: 400}
    await env.bring_up(names=("a",), timing=timing)
    await env.reg_write("a", D.REG_QUARANTINE, quarantine)
    observer = Observer(env)
    ledger = TagLedger(env, observer)
    peers = [env.peers[PEER_NODES[0]], env.peers[PEER_NODES[1]], third]
    for peer in peers:
        make_holding(peer)
        peer.holding = True
    rng = seeded_random(53)

    def wave(count, base, label):
        out = []
        for k in range(count):
            peer = rng.choice(peers)
            window = PEER_WINDOW[peer.node_id]
            out.append(observer.read(remote_of(window, base + 0x400 * k), rng.choice((0, 1)),
                                     axi_id=rng.randrange(4), label=f"{label}R{k}"))
            peer = rng.choice(peers)
            window = PEER_WINDOW[peer.node_id]
            out.append(observer.write(remote_of(window, base + 0x400 * k + 0x200), 900 + k, rng.choice((0, 1)),
                                      axi_id=rng.randrange(4), label=f"{label}W{k}"))
        return out

    # First wave fills every tag and leaves bursts waiting
    first = wave(PLAIN_READ_TAGS + 24, 0x00000, "A")
    for _ in range(8000):
        if ledger.held["W"] >= D.NUM_WTAGS and len(ledger.plain) >= PLAIN_READ_TAGS:
            break
        await env.cycles(1)
    await env.cycles(300)
    held = dict(ledger.held)
    if held["R"] != PLAIN_READ_TAGS or held["W"] != D.NUM_WTAGS:
        env.errors.append(f"tags held before the loss: {held}")

    # Loss, re-attach inside the quarantine, stale responses
    loss = await observer.disable_loss()
    await env.cycles(50)
    await observer.reattach()
    attach = env.cycle
    deadline = abort_deadline(loss.first, abort_bound)
    first_free, _ = quarantine_window(deadline, quarantine)
    if attach > first_free - 1000:
        env.errors.append(f"re-attach in cycle {attach} leaves too little of the quarantine ({first_free})")
    # The withheld responses arrive once the sweep has completed every tag
    await env.cycles(max(0, loss.last + abort_bound + 100 - env.cycle))
    base = await stale_count(env, "a")
    delivered = len(observer.responses)
    released = sum(release(peer) for peer in peers)
    for peer in peers:
        peer.holding = False
    for _ in range(20000):
        if len(observer.responses) >= delivered + released:
            break
        await env.cycles(1)
    await env.cycles(100)
    stale_seen = await stale_count(env, "a") - base
    second = wave(160, 0x80000, "B")

    # Everything completes once the tags leave quarantine
    limit = 2 * quarantine + 20000
    for _ in range(limit):
        if all(t.done for t in first + second):
            break
        await env.cycles(1)
    else:
        missing = [t.label for t in first + second if not t.done]
        raise BenchError(f"{len(missing)} bursts without a response, first {missing[:4]}")

    # Outcome of each piece: held at the loss, never sent, or sent after it
    aborted = []
    latest_error = loss.last
    outcome = {"held": 0, "unsent": 0, "after": 0}
    for txn in first + second:
        results = piece_results(txn)
        for piece, (status, cycle) in zip(txn.pieces, results):
            if piece.request_cycle is not None and piece.request_cycle <= loss.last:
                want, key = SLVERR, "held"
                aborted.append(piece)
                if cycle is None or cycle < deadline:
                    env.errors.append(f"{piece}: SLVERR in cycle {cycle}, before the abort deadline {deadline}")
            elif piece.request_cycle is None:
                want, key = SLVERR, "unsent"
            else:
                want, key = piece.predicted, "after"
            outcome[key] += 1
            if status != want and not txn.burst.write:
                env.errors.append(f"{piece}: status {status}, expected {want} ({key})")
            if key == "held" and cycle is not None:
                latest_error = max(latest_error, cycle)
        if txn.burst.write:
            wants = [SLVERR if p.request_cycle is None or p.request_cycle <= loss.last else p.predicted
                     for p in txn.pieces]
            worst = SLVERR if SLVERR in wants else OKAY
            if txn.b_resp != worst:
                env.errors.append(f"{txn.label}: BRESP {txn.b_resp}, expected {worst}")
            if txn.b_resp != OKAY:
                env._effects_uncertain([txn], None)
        else:
            check_read_data(env, txn)

    # Tag reuse: generation order and no reuse inside QUARANTINE
    rules = QuarantineModel(quarantine)
    marked = False
    for cycle, msg in sorted(observer.requests, key=lambda item: item[0]):
        if cycle > loss.last and not marked:
            for piece in aborted:
                rules.completed_by_timer(piece.kind, piece.tag, deadline)
            marked = True
        env.errors.extend(rules.use("R" if msg.read_tag else "W", msg.tag, msg.gen, cycle)[:4])
    after = [(cycle, msg) for cycle, msg in observer.requests if cycle > loss.last]
    _, last_free = quarantine_window(deadline, quarantine, latest_error)
    for kind in ("R", "W"):
        sent = [cycle for cycle, msg in after if (msg.read_tag) == (kind == "R")]
        if not sent:
            env.errors.append(f"no {kind} request after the loss")
            continue
        if sent[0] < first_free:
            env.errors.append(f"first {kind} request after the loss in cycle {sent[0]}, before {first_free}")
        if sent[0] > last_free + 64:
            env.errors.append(f"first {kind} request after the loss in cycle {sent[0]}, tags free by {last_free}")
    env.errors.extend(response_order_problems(observer, okay_only=True)[:10])
    report(dut, f"loss {loss.first}..{loss.last}, re-attach {attach}, tags free from {first_free} to "
                f"{last_free}, piece outcomes {outcome}, {released} withheld responses, stale {stale_seen}, "
                f"first requests after the loss {[c for c, _ in after[:1]]}")
    if stale_seen != released:
        env.errors.append(f"CNT_TRK_STALE rose by {stale_seen} for {released} responses after the abort")
    if not outcome["after"] or not outcome["held"]:
        env.errors.append(f"the stimulus did not give aborted and refilled pieces ({outcome})")
    await env.quiesce()
    await env.finish()
