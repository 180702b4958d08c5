# ============================================================================
# switch.py : switch, Python peer nodes and direct link
# ============================================================================
"""One switch with numbered ports. A port holds either the link end toward an
RTL instance or a Python peer node. Messages route by destination ID, and
path-addressed management packets by their route bytes.
"""

from __future__ import annotations

import heapq
import random
from collections import defaultdict, deque
from typing import Callable, Optional

from . import defs as D
from . import flit as F
from .linkend import Channel, LinkConfig, LinkEnd, PcsLink
from .memory import SparseMemory, atomic_returns_data, perform_atomic


class SwitchError(Exception):
    """A message the switch cannot handle in a way the tests allow."""


# ----------------------------------------------------------------------------
# Python peer node
# ----------------------------------------------------------------------------
class PythonPeer:
    """A node with no RTL instance: a memory target, a requester and a manager.

    As a target it answers every request after `latency` cycles, at most
    `rate` responses per cycle. As a requester it keeps its own tags.
    """

    def __init__(self, node_id, latency=64, rng=None):
        self.node_id = node_id
        self.latency = latency
        self.memory = SparseMemory(node_id)
        self.error_ranges = []  # (lo, hi, status)
        self.rng = rng or random.Random(node_id)
        self.outbox = deque()
        self.pending = []  # heap of (due cycle, order, message)
        self.order = 0
        self.requests_seen = []
        self.responses = {}  # tag -> response
        self.mgt_responses = {}  # tid -> Mgt
        self.notifications = []
        self.ack_notifications = True
        self.next_tag = 0
        self.port = None
        self.stale = 0

    def status_for(self, addr, nbytes):
        for lo, hi, status in self.error_ranges:
            if addr < hi and addr + nbytes > lo:
                return status
        return 0

    def receive(self, msg, cycle):
        if isinstance(msg, F.Request):
            self.requests_seen.append((cycle, msg))
            self.order += 1
            heapq.heappush(self.pending, (cycle + self.latency, self.order, self._execute(msg)))
        elif isinstance(msg, F.Response):
            self.responses[msg.tag] = (cycle, msg)
        elif isinstance(msg, F.Mgt):
            if msg.opcode == D.OPC_MGT_RSP:
                self.mgt_responses[msg.tid] = (cycle, msg)
            elif msg.opcode == D.OPC_MGT_NTF:
                self.notifications.append((cycle, msg))
                if self.ack_notifications:
                    ack = F.Mgt(
                        opcode=D.OPC_MGT_NTF_ACK,
                        dst=msg.src,
                        src=self.node_id,
                        path=msg.path,
                        tid=msg.tid,
                        manager=msg.manager,
                        route=list(msg.route),
                    )
                    self.outbox.append(ack)

    def _execute(self, req: F.Request) -> F.Response:
        """Perform a request on the memory when it arrives. The response
        leaves after the latency, so the peer's order is arrival order."""
        problem = F.request_problem(req, req.length)
        status = 2 if problem else self.status_for(req.data_start, req.nbytes)
        offset = req.data_start & 0xFF
        data = b""
        if req.opcode == D.OPC_RD:
            opcode = D.OPC_RD_RSP
            if status == 0:
                nq = F.data_quanta(req.addr, req.nbytes)
                data = self.memory.read(req.addr & ~7, 8 * nq)
        elif req.opcode == D.OPC_ATM:
            opcode = D.OPC_ATM_RSP if atomic_returns_data(req.atop) else D.OPC_WR_RSP
            if status == 0:
                original = perform_atomic(self.memory, req.addr, req.size, req.atop, req.data)
                if opcode == D.OPC_ATM_RSP:
                    nq = F.data_quanta(req.data_start, req.nbytes)
                    pad = req.data_start & 7
                    raw = bytes(pad) + original
                    data = raw + bytes(8 * nq - len(raw))
        else:
            opcode = D.OPC_WR_RSP
            if status == 0:
                if req.opcode == D.OPC_WR:
                    self.memory.write(req.addr, req.data)
                else:
                    base = req.addr & ~0xFF
                    for k in range(req.nbytes):
                        a = req.addr + k
                        if req.mask >> (a - base) & 1:
                            self.memory.write(a, req.data[k : k + 1])
        return F.Response(
            opcode=opcode,
            dst=req.src,
            src=self.node_id,
            tag=req.tag,
            gen=req.gen,
            status=status,
            offset=offset,
            data=data,
        )

    def tick(self, cycle):
        while self.pending and self.pending[0][0] <= cycle:
            self.outbox.append(heapq.heappop(self.pending)[2])

    def send(self, msg):
        self.outbox.append(msg)

    def idle(self):
        return not self.pending and not self.outbox


# ----------------------------------------------------------------------------
# Fabric manager
# ----------------------------------------------------------------------------
class Manager(PythonPeer):
    """A fabric manager on its own switch port.

    It sends path-addressed management requests and sinks every response and
    notification. ack_after decides when a notification is acknowledged: 0 at
    its first copy, k at its (k + 1)-th copy (after the k-th resend), None
    never. Every copy from then on is acknowledged too.
    """

    def __init__(self, node_id, manager_id, ack_after=0):
        super().__init__(node_id, latency=1)
        self.manager_id = manager_id
        self.ack_after = ack_after
        self.ack_notifications = False
        self.copies = defaultdict(int)  # tid -> copies received
        self.acks = []  # (cycle, tid)
        self.next_tid = 1

    def receive(self, msg, cycle):
        super().receive(msg, cycle)
        if not isinstance(msg, F.Mgt) or msg.opcode != D.OPC_MGT_NTF:
            return
        self.copies[msg.tid] += 1
        if self.ack_after is None or self.copies[msg.tid] <= self.ack_after:
            return
        self.acks.append((cycle, msg.tid))
        self.outbox.append(
            F.Mgt(
                opcode=D.OPC_MGT_NTF_ACK,
                dst=msg.src,
                src=self.node_id,
                path=msg.path,
                tid=msg.tid,
                manager=msg.manager,
                route=list(msg.route),
            )
        )

    def request(self, op, paddr, value, route):
        """Queue one path-addressed MGT_REQ and return its tid."""
        tid = self.next_tid
        self.next_tid = self.next_tid % 0xFFFF + 1
        self.mgt_responses.pop(tid, None)
        self.outbox.append(
            F.Mgt(
                opcode=D.OPC_MGT_REQ,
                dst=0,
                src=self.node_id,
                path=1,
                op=op,
                tid=tid,
                manager=self.manager_id,
                paddr=paddr,
                route=list(route),
                value=value,
            )
        )
        return tid

    def notices(self, since=0):
        """Notifications received from cycle since on, as (cycle, tid, value)."""
        return [(cycle, msg.tid, msg.value) for cycle, msg in self.notifications if cycle >= since]


# ----------------------------------------------------------------------------
# Switch
# ----------------------------------------------------------------------------
class Switch:
    """Ports 0.. hold link ends (RTL instances) or Python peers."""

    def __init__(self, rng=None):
        self.rng = rng or random.Random(1)
        self.ports = {}  # port -> LinkEnd or PythonPeer
        self.node_port = {}  # node id -> port
        self.cycle = 0
        self.dropped = []
        self.malformed = []
        self.free_delay = 0
        self.frees = []  # heap of (cycle, order, port, vc)
        self.order = 0
        self.hold_vc = set()
        self.held_frees = []
        self.log = []
        self.on_route: Optional[Callable] = None

    def add_link_port(self, port, name, config=None, strict=True):
        end = LinkEnd(name=name, config=config or LinkConfig(), rng=random.Random(port + 11))
        end.deliver = lambda msg, port=port: self._from_port(port, msg)
        end.strict = strict
        self.ports[port] = end
        return end

    def add_peer(self, port, peer: PythonPeer):
        self.ports[port] = peer
        peer.port = port
        self.node_port[peer.node_id] = port
        return peer

    def map_node(self, node_id, port):
        self.node_port[node_id] = port

    # ------------------------------------------------------------------
    # Routing
    # ------------------------------------------------------------------
    def _from_port(self, port, msg):
        self.order += 1
        vc = msg.vc
        heapq.heappush(self.frees, (self.cycle + self.free_delay, self.order, port, vc))
        if isinstance(msg, F.MalformedMessage):
            self.malformed.append((self.cycle, port, msg))
            return
        self.route(port, msg)

    def route(self, in_port, msg):
        """Forward one message that entered at in_port."""
        if isinstance(msg, F.Mgt) and msg.path:
            if not msg.route:
                self.dropped.append((self.cycle, in_port, msg, "empty route"))
                return
            out_port = msg.route[0]
            msg.route = list(msg.route[1:]) + [in_port]
        else:
            out_port = self.node_port.get(msg.dst)
        if out_port is None or out_port not in self.ports:
            self.dropped.append((self.cycle, in_port, msg, "no port"))
            return
        self.deliver_to(out_port, msg)

    def deliver_to(self, port, msg):
        target = self.ports[port]
        self.log.append((self.cycle, port, msg))
        if self.on_route:
            self.on_route(port, msg)
        if isinstance(target, LinkEnd):
            target.send(msg)
        else:
            target.receive(msg, self.cycle)

    # ------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------
    def tick(self, cycle):
        self.cycle = cycle
        while self.frees and self.frees[0][0] <= cycle:
            _, _, port, vc = heapq.heappop(self.frees)
            if vc in self.hold_vc:
                self.held_frees.append((port, vc))
            else:
                self.ports[port].free(vc)
        if self.held_frees and not self.hold_vc:
            for port, vc in self.held_frees:
                self.ports[port].free(vc)
            self.held_frees = []
        for port, target in self.ports.items():
            if isinstance(target, PythonPeer):
                target.tick(cycle)
                while target.outbox:
                    self.route(port, target.outbox.popleft())

    def link_ends(self):
        return {p: t for p, t in self.ports.items() if isinstance(t, LinkEnd)}

    def peers(self):
        return {p: t for p, t in self.ports.items() if isinstance(t, PythonPeer)}


# ----------------------------------------------------------------------------
# Wiring of one switch port to one far end
# ----------------------------------------------------------------------------
class PortWire:
    """Channels and lock between a link end and the far end (RTL or another
    LinkEnd). to_far carries the switch's flits, from_far the far end's."""

    def __init__(self, latency=8, rng=None, train_time=40, retrain_time=200):
        rng = rng or random.Random(3)
        self.to_far = Channel("to_far", latency, random.Random(rng.random()))
        self.from_far = Channel("from_far", latency, random.Random(rng.random()))
        self.pcs = PcsLink((self.to_far, self.from_far), train_time, retrain_time)


def connect_ends(cycle, end_a: LinkEnd, end_b: LinkEnd, wire: PortWire, ready_a=True, ready_b=True):
    """Run two Python link ends against each other for one cycle."""
    locked = wire.pcs.tick(
        cycle, end_a.enabled, end_b.enabled, end_a.retrain_request, end_b.retrain_request
    )
    rx_a = wire.from_far.pop(cycle) if locked else None
    rx_b = wire.to_far.pop(cycle) if locked else None
    flit_a = end_a.tick(cycle, locked, rx_a, ready_a)
    flit_b = end_b.tick(cycle, locked, rx_b, ready_b)
    if flit_a is not None:
        wire.to_far.push(cycle, flit_a)
    if flit_b is not None:
        wire.from_far.push(cycle, flit_b)
    return locked


def wire_fault_notes(wire: PortWire, near: LinkEnd, far: Optional[LinkEnd] = None):
    """Tell each receiving end when its incoming channel lost or damaged a flit."""
    wire.from_far.on_fault = near.note_rx_fault
    if far is not None:
        wire.to_far.on_fault = far.note_rx_fault


def responses_by_vc(messages):
    out = defaultdict(list)
    for msg in messages:
        out[msg.vc].append(msg)
    return out
