# ============================================================================
# link_bench.py : channel, drivers and link-rule model for the link bench
# ============================================================================
"""Two link-layer ends (A and B) joined through Python channels.

Every flit taken at a pcs_tx port is checked with zlib's crc32 and against
the link rules of the specification, then carried to the other end's pcs_rx
after a latency, unless a fault hook drops or corrupts it. Bodies offered at
each end are recorded, and every delivery at the other end must be the next
recorded body, exactly once and in order.
"""

import random
import zlib
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_NS = 2
SEQ_MOD = 1024
WINDOW = 256
MAGIC = 0xD51C
LST_DISABLED, LST_WAIT_PCS, LST_PARAM, LST_UP, LST_RETRAIN = 0, 1, 2, 3, 4
CTRL_IDLE, CTRL_PARAM, CTRL_RESUME = 1, 2, 3
BODY_MASK = (1 << 960) - 1


def watchdog(cycles):
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


# ----------------------------------------------------------------------------
# Flit codec, written from the flit layout of the specification
# ----------------------------------------------------------------------------
def crc_of(flit_int):
    data = flit_int.to_bytes(128, "little")
    return zlib.crc32(data[0:124])


def crc_ok(flit_int):
    data = flit_int.to_bytes(128, "little")
    return zlib.crc32(data[0:124]) == int.from_bytes(data[124:128], "little")


def make_flit(kind, seq, ack, nak, cvc, ccnt, body):
    hdr = kind | (seq << 1) | (ack << 11) | (nak << 21) | (cvc << 22) | (ccnt << 24)
    flit = hdr | ((body & BODY_MASK) << 32)
    return flit | (crc_of(flit) << 992)


class Flit:
    def __init__(self, value):
        self.value = value
        self.kind = value & 1
        self.seq = (value >> 1) & 0x3FF
        self.ack = (value >> 11) & 0x3FF
        self.nak = (value >> 21) & 1
        self.cvc = (value >> 22) & 3
        self.ccnt = (value >> 24) & 0xFF
        self.body = (value >> 32) & BODY_MASK
        q0 = self.body & ((1 << 64) - 1)
        self.ctype = q0 & 0xF
        self.state = (q0 >> 4) & 7
        self.epoch = (q0 >> 8) & 0xFF
        self.pepoch = (q0 >> 16) & 0xFF
        self.magic = (q0 >> 48) & 0xFFFF
        q1 = (self.body >> 64) & ((1 << 64) - 1)
        self.r_ack = q1 & 0x3FF
        self.r_round = (q1 >> 10) & 1
        self.r_echo = (q1 >> 11) & 1

    @property
    def is_data(self):
        return self.kind == 0


def ctrl_body(ctype, state, epoch, pepoch, q1=0):
    q0 = ctype | (state << 4) | (epoch << 8) | (pepoch << 16) | (MAGIC << 48)
    return q0 | (q1 << 64)


# ----------------------------------------------------------------------------
# Channel: latency and fault hooks, one flit per cycle
# ----------------------------------------------------------------------------
class Channel:
    def __init__(self, name, latency=6):
        self.name = name
        self.latency = latency
        self.queue = deque()
        self.hooks = []  # callables (flit, index) -> "pass" | "drop" | "corrupt" | "uncorr"
        self.hold = False  # deliver nothing while set, keep order
        self.count = 0
        self.faults = 0

    def push(self, now, value):
        flit = Flit(value)
        action = "pass"
        for hook in self.hooks:
            result = hook(flit, self.count)
            if result != "pass":
                action = result
                break
        self.count += 1
        if action == "drop":
            self.faults += 1
            return
        uncorr = 0
        if action == "corrupt":
            self.faults += 1
            value ^= 1 << random.randrange(0, 1024)
        elif action == "uncorr":
            self.faults += 1
            uncorr = 1
        self.queue.append((now + self.latency, value, uncorr))

    def pop(self, now):
        if self.hold or not self.queue or self.queue[0][0] > now:
            return None
        return self.queue.popleft()

    def empty(self):
        return not self.queue


# ----------------------------------------------------------------------------
# One end: its ports, its offered bodies and its link-rule state
# ----------------------------------------------------------------------------
class End:
    def __init__(self, dut, prefix, rng):
        self.dut = dut
        self.p = prefix
        self.rng = rng
        self.offer = deque()  # (body, cvc, ccnt) waiting to be offered
        self.sent = []  # bodies taken by tx_rply, index = absolute sequence
        self.delivered = 0  # deliveries of the peer's flits at this end
        self.session_base = 0
        self.valid_rate = 1.0
        self.ready_rate = 1.0
        self.cur = None
        self.wire = []  # (cycle, Flit) taken at pcs_tx
        self.last_data_abs = None
        self.nak_acks = []
        self.discarding = False  # receive error episode of the spec's rule
        self.naks_due = 0  # episodes whose NAK has not been seen yet
        self.acks_seen = []
        self.dup = 0
        self.crc_evt = 0
        self.seq_evt = 0
        self.replays = 0
        self.retrains = 0
        self.ctrl_rx = []  # (cycle, Flit body) CTRL flits delivered to dsl_lnk
        self.lnk = {}
        self.loss_cycle = -100
        self.old_flits = 0  # flits of the session before a loss still to leave
        self.sessions = 0

    def sig(self, name):
        return getattr(self.dut, f"{self.p}_{name}")

    def set(self, name, value):
        self.sig(name).value = value

    def get(self, name):
        return int(self.sig(name).value)

    def queue_bodies(self, count, credit=True):
        for _ in range(count):
            body = self.rng.getrandbits(960)
            cvc = self.rng.randrange(4) if credit else 0
            ccnt = self.rng.randrange(256) if cvc else 0
            self.offer.append((body, cvc, ccnt))


class LinkBench:
    def __init__(self, dut, salt, with_lnk=False):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{salt}")
        random.seed(self.rng.random())
        self.with_lnk = with_lnk
        self.a = End(dut, "a", self.rng)
        self.b = End(dut, "b", self.rng)
        self.a.peer, self.b.peer = self.b, self.a
        self.ch = {"a": Channel("a->b"), "b": Channel("b->a")}
        self.cycle = 0
        self.errors = []
        self.resumes = {"a": [], "b": []}
        self.pending_resume = {"a": None, "b": None}
        self.auto_resume = False
        self.data_enable = {"a": True, "b": True}

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        assert False, f"cycle {self.cycle}: {text}"

    # ------------------------------------------------------------------
    # Start-up
    # ------------------------------------------------------------------
    async def start(self, replay_tmo=200, retrain_limit=8, ack_count=32, ack_timer=64,
                    param_interval=64, retrain_tmo=20000, state=LST_UP, lock=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.a_rst_n.value = 0
        dut.b_rst_n.value = 0
        for end in (self.a, self.b):
            end.set("cfg_replay_tmo", replay_tmo)
            end.set("cfg_retrain_limit", retrain_limit)
            end.set("cfg_ack_count", ack_count)
            end.set("cfg_ack_timer", ack_timer)
            end.set("cfg_link_en", 1 if self.with_lnk else 0)
            end.set("cfg_param_interval", param_interval)
            end.set("cfg_retrain_tmo", retrain_tmo)
            end.set("pcs_locked", 1 if lock else 0)
            end.set("pcs_tx_ready", 0)
            end.set("pcs_rx_valid", 0)
            end.set("pcs_rx_flit", 0)
            end.set("pcs_rx_uncorr", 0)
            end.set("pack_rply_valid", 0)
            end.set("pack_rply_body", 0)
            end.set("pack_rply_cvc", 0)
            end.set("pack_rply_ccnt", 0)
            end.set("tb_lnk_up", 1 if state in (LST_UP, LST_RETRAIN) else 0)
            end.set("tb_lnk_loss", 0)
            end.set("tb_lnk_resume", 0)
            end.set("tb_lnk_state", state)
            end.set("tb_ctrl_valid", 0)
            end.set("tb_ctrl_body", 0)
            end.set("exe_lnk_ready", 1)
            end.set("pack_lnk_ready", 1)
            end.set("ovr_en", 0)
            end.set("ovr_ack_valid", 0)
            end.set("ovr_ack_seq", 0)
            end.set("ovr_nak", 0)
        self.a.set("tb_lnk_epoch", 5)
        self.a.set("tb_lnk_peer_epoch", 9)
        self.b.set("tb_lnk_epoch", 9)
        self.b.set("tb_lnk_peer_epoch", 5)
        self.a.set("crd_adv", 100)
        self.b.set("crd_adv", 37)
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.a_rst_n.value = 1
        dut.b_rst_n.value = 1
        cocotb.start_soon(self._run())

    # ------------------------------------------------------------------
    # Cycle loop: sample at the falling edge, drive for the next edge
    # ------------------------------------------------------------------
    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            for end in (self.a, self.b):
                self._sample(end)
            for end in (self.a, self.b):
                self._drive(end)

    def new_session(self, end):
        """The end restarts its sequence numbers, so the model does too."""
        if end.cur is not None:
            end.cur = None
            end.set("pack_rply_valid", 0)
        end.offer.clear()
        end.session_base = len(end.sent)
        end.peer.delivered = len(end.sent)
        end.delivered = max(end.delivered, len(end.peer.sent))
        end.acks_seen.clear()
        end.peer.acks_seen.clear()
        end.loss_cycle = self.cycle
        end.sessions += 1
        end.discarding = False
        end.naks_due = 0

    def _sample(self, end):
        p = end.p
        # A flit accepted in the cycle before a loss is delivered in the loss
        # cycle, so it belongs to the old session
        if end.get("chk_unpk_valid"):
            self._check_delivery(end, end.get("chk_unpk_flit"))
            end.discarding = False
        # An error outside an episode starts one, which owes one NAK
        if end.get("chk_evt_crc") or end.get("chk_evt_seq"):
            if not end.discarding:
                end.naks_due += 1
            end.discarding = True
        if self.with_lnk:
            for name in ("lnk_loss", "lnk_attach", "lnk_detach", "lnk_resume"):
                if end.get(name):
                    end.lnk[name] = end.lnk.get(name, 0) + 1
            if end.get("lnk_resume"):
                end.discarding = False
            if end.get("lnk_loss"):
                self.new_session(end)
                # The flit presented now leaves at this edge or is kept
                end.old_flits = end.get("pcs_tx_valid")
        # Event pulses
        end.dup += end.get("chk_evt_dup")
        end.crc_evt += end.get("chk_evt_crc")
        end.seq_evt += end.get("chk_evt_seq")
        end.replays += end.get("rply_evt_replay")
        end.retrains += end.get("rply_evt_retrain")

        # Emulated dsl_lnk resume, one cycle after the RESUME reaches it
        pend = self.pending_resume[p]
        if pend == "arm":
            if end.get("chk_ctrl_valid") and end.get("chk_ctrl_type") == CTRL_RESUME:
                self.pending_resume[p] = "fire"
        elif pend == "fire":
            end.set("tb_lnk_resume", 1)
            end.set("tb_lnk_state", LST_UP)
            self.resumes[p].append(self.cycle)
            end.discarding = False
            self.pending_resume[p] = "clear"
        elif pend == "clear":
            end.set("tb_lnk_resume", 0)
            self.pending_resume[p] = None

    def _drive(self, end):
        p = end.p
        # Receive side, one flit for the next edge
        item = self.ch[end.peer.p].pop(self.cycle)
        if item is None:
            end.set("pcs_rx_valid", 0)
        else:
            _, value, uncorr = item
            end.set("pcs_rx_valid", 1)
            end.set("pcs_rx_flit", value)
            end.set("pcs_rx_uncorr", uncorr)

        # Transmit side: valid is registered, so the transfer at the next
        # edge is decided by the ready driven now
        ready = 1 if self.rng.random() < end.ready_rate else 0
        end.set("pcs_tx_ready", ready)
        if ready and end.get("pcs_tx_valid"):
            value = end.get("pcs_tx_flit")
            flit = Flit(value)
            if not crc_ok(value):
                self.fail(f"{p}: flit with a bad CRC at pcs_tx")
            end.wire.append((self.cycle, flit))
            self._check_tx_flit(end, flit)
            self.ch[p].push(self.cycle, value)

        # Bodies: pack_rply_ready comes from registers only
        if end.cur is None:
            if end.offer and self.data_enable[p] and self.rng.random() < end.valid_rate:
                end.cur = end.offer.popleft()
                body, cvc, ccnt = end.cur
                end.set("pack_rply_valid", 1)
                end.set("pack_rply_body", body)
                end.set("pack_rply_cvc", cvc)
                end.set("pack_rply_ccnt", ccnt)
            else:
                end.set("pack_rply_valid", 0)
        if end.cur is not None and end.get("pack_rply_ready"):
            end.sent.append(end.cur)
            end.cur = None

    # ------------------------------------------------------------------
    # Link-rule model
    # ------------------------------------------------------------------
    def _check_tx_flit(self, end, flit):
        p = end.p
        peer = end.peer
        # Quantum 1 of a RESUME flit holds the current ack, as the header does
        if not flit.is_data and flit.ctype == CTRL_RESUME and flit.r_ack != flit.ack:
            self.fail(f"{p}: RESUME flit with ack {flit.r_ack} in quantum 1 and {flit.ack} "
                      f"in its header")
        # Until both ends have left the old session their numbering differs
        if end.old_flits:
            end.old_flits -= 1
            return
        if end.sessions != peer.sessions:
            return
        # The ack never runs ahead of what this end delivered, and never goes back
        delivered_ack = (end.delivered - peer.session_base - 1) % SEQ_MOD
        if end.acks_seen:
            back = (end.acks_seen[-1] - flit.ack) % SEQ_MOD
            if 0 < back < WINDOW:
                self.fail(f"{p}: ack went back from {end.acks_seen[-1]} to {flit.ack}")
        ahead = (flit.ack - delivered_ack) % SEQ_MOD
        if 0 < ahead < WINDOW * 2:
            self.fail(f"{p}: ack {flit.ack} ahead of the deliveries ({delivered_ack})")
        end.acks_seen.append(flit.ack)

        if not flit.is_data:
            if flit.magic != MAGIC or flit.seq != 0 or flit.cvc != 0 or flit.ccnt != 0:
                self.fail(f"{p}: malformed CTRL flit")
            if flit.nak:
                if flit.ctype != CTRL_IDLE:
                    self.fail(f"{p}: NAK in a CTRL flit of type {flit.ctype}")
                # One NAK per error episode. An episode starts at a receive
                # error outside one and ends at a delivery, a resume or a
                # loss, so it can end before its NAK leaves.
                if end.naks_due == 0:
                    self.fail(f"{p}: second NAK with ack {flit.ack} in one episode")
                else:
                    end.naks_due -= 1
                end.nak_acks.append((self.cycle, flit.ack))
            return

        if flit.nak:
            self.fail(f"{p}: DATA flit with the nak bit")
        if self.cycle - end.loss_cycle < 12:
            return  # left over from the session before a loss
        # DATA: new flit or a go-back-N replay of a flit still in the window
        sent = len(end.sent)
        index = None
        for cand in range(max(end.session_base, sent - WINDOW), sent):
            if (cand - end.session_base) % SEQ_MOD == flit.seq:
                index = cand
        if index is None:
            self.fail(f"{p}: DATA seq {flit.seq} is neither new nor in the window")
            return
        body, cvc, ccnt = end.sent[index]
        if flit.body != body or flit.cvc != cvc or flit.ccnt != ccnt:
            self.fail(f"{p}: DATA seq {flit.seq} carries the wrong body or credit")
        if index - peer.delivered >= WINDOW:
            self.fail(f"{p}: DATA seq {flit.seq} beyond the window of 256")
        end.last_data_abs = index

    def _last_resume(self, p):
        return self.resumes[p][-1] if self.resumes[p] else -1

    def _check_delivery(self, end, value):
        peer = end.peer
        index = end.delivered
        if index >= len(peer.sent):
            self.fail(f"{end.p}: delivery {index} of a flit never sent")
            return
        body, cvc, ccnt = peer.sent[index]
        flit = Flit(value)
        if not flit.is_data or flit.seq != (index - peer.session_base) % SEQ_MOD:
            self.fail(f"{end.p}: delivery {index} with seq {flit.seq}")
        if flit.body != body or flit.cvc != cvc or flit.ccnt != ccnt:
            self.fail(f"{end.p}: delivery {index} out of order or twice")
        end.delivered += 1

    # ------------------------------------------------------------------
    # Helpers for tests
    # ------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await FallingEdge(self.dut.clk)
        self.fail(f"timed out waiting for {what}")

    def drained(self, end):
        return (end.peer.delivered == len(end.sent) and not end.offer and end.cur is None
                and end.get("dbg_ack_seq") == end.get("dbg_next_seq"))

    async def drain(self, limit=20000):
        await self.wait_for(lambda: self.drained(self.a) and self.drained(self.b), limit,
                            "both directions delivered and acknowledged")

    def new_data_after(self, end, cycle):
        return [f for c, f in end.wire if c > cycle and f.is_data]

    def set_state(self, state, up=None):
        for end in (self.a, self.b):
            end.set("tb_lnk_state", state)
            if up is not None:
                end.set("tb_lnk_up", up)

    def send_ctrl(self, end, body):
        end.set("tb_ctrl_valid", 1)
        end.set("tb_ctrl_body", body)

    async def ctrl_handshake(self, end, body):
        self.send_ctrl(end, body)
        await self.wait_for(lambda: end.get("lnk_ctrl_ready") == 1, 200, "CTRL ready")
        await RisingEdge(self.dut.clk)
        end.set("tb_ctrl_valid", 0)
