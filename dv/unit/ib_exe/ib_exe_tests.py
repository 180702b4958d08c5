# ============================================================================
# ib_exe_tests.py : cocotb tests of the inbound executor
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from ib_exe_bench import NODE_ID, SWEEP_CYCLES, Bench, watchdog
from ib_exe_model import (
    ATOP_COMPARE,
    ATOP_LOAD_ADD,
    ATOP_LOAD_UMAX,
    ATOP_STORE_ADD,
    ATOP_SWAP,
    DECERR,
    FW_ACCESS_LIMIT,
    OKAY,
    SLVERR,
    D,
    Request,
    bucket,
)

# ----------------------------------------------------------------------------
# Address map of the tests
# ----------------------------------------------------------------------------
WRITE_BASE = 0x0000_1000_0000  # window 0, 1 MB, one 4 KB page per source
READ_BASE = 0x0000_2000_0000  # window 1, 64 KB, only read
DISABLED_BASE = 0x0000_3000_0000  # window 2, disabled
UNMAPPED_BASE = 0x0000_4000_0000
ERROR_RANGES = [
    (READ_BASE + 0x8000, READ_BASE + 0x9000),
    (READ_BASE + 0xA040, READ_BASE + 0xA060),
    (WRITE_BASE + 0x8_0000, WRITE_BASE + 0x8_1000),
]


class Tags:
    def __init__(self):
        self.count = 0

    def next(self):
        value = self.count
        self.count += 1
        return value & 0xFF, (value >> 8) & 0xF


def configure(bench):
    model = bench.model
    model.set_window(0, True, WRITE_BASE, 20)
    model.set_window(1, True, READ_BASE, 16)
    model.set_window(2, False, DISABLED_BASE, 16)
    bench.apply_config()


async def grant_all(bench, sources):
    for src in sources:
        bench.model.grant(src, 1, True, False)
        bench.model.grant(src, 0, True, True)
        await bench.fw_access(src, True, bench.model.firewall[src])


def read_req(tags, src, addr, nbytes, size=7, dst=NODE_ID):
    tag, gen = tags.next()
    return Request(D.OPC_RD, src, dst, tag, gen, addr, nbytes, size=size)


def write_req(tags, rng, src, addr, nbytes, size=7, partial=False, dst=NODE_ID):
    tag, gen = tags.next()
    data = bytes(rng.getrandbits(8) for _ in range(nbytes))
    strobes = [rng.random() < 0.6 for _ in range(nbytes)] if partial else []
    opcode = D.OPC_WRP if partial else D.OPC_WR
    return Request(opcode, src, dst, tag, gen, addr, nbytes, size=size, data=data, strobes=strobes)


def atomic_req(tags, rng, src, addr, size, atop, dst=NODE_ID):
    tag, gen = tags.next()
    nbytes = 1 << size
    data = bytes(rng.getrandbits(8) for _ in range(nbytes))
    return Request(D.OPC_ATM, src, dst, tag, gen, addr, nbytes, size=size, atop=atop, data=data)


def random_range(rng, base, span):
    """(addr, nbytes, size) inside one 256-byte block of [base, base+span)."""
    block = base + rng.randrange(span // 256) * 256
    start = rng.randrange(256) if rng.random() < 0.5 else 0
    nbytes = rng.randint(1, 256 - start) if rng.random() < 0.7 else 256 - start
    size = 7 if rng.random() < 0.6 else rng.randint(0, 7)
    return block + start, nbytes, size


def random_atomic(tags, rng, src, page):
    atop = rng.choice([ATOP_STORE_ADD, ATOP_LOAD_ADD, ATOP_LOAD_UMAX, ATOP_SWAP, ATOP_COMPARE])
    size = rng.randint(1, 5) if atop == ATOP_COMPARE else rng.randint(0, 5)
    nbytes = 1 << size
    addr = page + rng.randrange(4096 // nbytes) * nbytes
    if atop == ATOP_COMPARE and rng.random() < 0.5:
        addr += nbytes // 2
    return atomic_req(tags, rng, src, addr, size, atop)


# ============================================================================
# Tests
# ============================================================================
@watchdog(6000)
async def idle_latency(dut):
    """One read on an idle unit: arrival to AR valid, and its response."""
    bench = Bench(dut, "idle")
    configure(bench)
    await bench.reset()
    await grant_all(bench, [5])
    bench.mem.ar_ready_p = 1.0
    bench.rsp_ready_p = 1.0
    tags = Tags()
    for _ in range(10):
        await FallingEdge(dut.clk)
    bench.submit(read_req(tags, 5, READ_BASE + 0x40, 64))
    for _ in range(40):
        await FallingEdge(dut.clk)
    sent = bench.last_send_cycle
    seen = bench.first_arvalid_cycle
    assert sent is not None and seen is not None, "no AR issued"
    # Valid driven at falling edge k is taken at rising edge k+1
    latency = seen - sent - 1
    dut._log.info("idle latency from unpk_exe_valid to m_axi_arvalid: %d cycles", latency)
    assert latency <= 5, f"idle latency {latency} exceeds 5 cycles"
    await bench.drain()
    bench.finish()


@watchdog(20000)
async def checks_and_errors(dut):
    """Every check of the specified order, local SLVERR, and the events."""
    bench = Bench(dut, "checks", ERROR_RANGES)
    configure(bench)
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    reader, writer, both, nobody = 10, 11, 12, 13
    for src, read, write in ((reader, True, False), (writer, False, True), (both, True, True)):
        bench.model.grant(src, 0, read, write)
        bench.model.grant(src, 1, read, False)
        await bench.fw_access(src, True, bench.model.firewall[src])
    page = WRITE_BASE + 0x3000
    cases = [
        read_req(tags, both, READ_BASE + 0x100, 256),
        read_req(tags, both, READ_BASE + 0x100, 16, dst=NODE_ID ^ 1),
        write_req(tags, rng, both, page, 32, dst=NODE_ID ^ 0x200),
        read_req(tags, both, UNMAPPED_BASE, 8),
        write_req(tags, rng, both, DISABLED_BASE + 0x10, 8),
        read_req(tags, nobody, READ_BASE, 8),
        read_req(tags, writer, page, 8),
        write_req(tags, rng, reader, page, 8),
        atomic_req(tags, rng, reader, page, 3, ATOP_LOAD_ADD),
        atomic_req(tags, rng, writer, page, 3, ATOP_SWAP),
        atomic_req(tags, rng, writer, page, 2, ATOP_STORE_ADD),
        atomic_req(tags, rng, both, page + 8, 3, ATOP_LOAD_ADD),
        atomic_req(tags, rng, both, page + 16, 2, ATOP_STORE_ADD),
        read_req(tags, both, READ_BASE + 0x8100, 64),
        write_req(tags, rng, both, WRITE_BASE + 0x8_0040, 64),
        atomic_req(tags, rng, both, WRITE_BASE + 0x8_0080, 3, ATOP_SWAP),
        write_req(tags, rng, both, page + 0x100, 256),
        read_req(tags, both, READ_BASE + 0x200, 1, size=0),
        read_req(tags, both, READ_BASE + 0xA000, 256, size=5),
        read_req(tags, both, READ_BASE + 0x8FF0, 16, size=3),
    ]
    malformed = read_req(tags, both, READ_BASE + 0x300, 8)
    malformed.err = True
    cases.append(malformed)
    malformed_write = write_req(tags, rng, both, page + 0x200, 8)
    malformed_write.err = True
    cases.append(malformed_write)
    for req in cases:
        bench.submit(req)
    await bench.drain()
    statuses = [req.status for req in cases]
    dut._log.info("statuses %s", statuses)
    assert statuses[1] == DECERR and statuses[2] == DECERR
    assert statuses[3] == DECERR and statuses[4] == DECERR
    assert statuses[5:11] == [SLVERR] * 6
    assert statuses[11] == OKAY and statuses[12] == OKAY
    assert statuses[13:16] == [SLVERR] * 3
    assert statuses[-4:] == [SLVERR, SLVERR, SLVERR, SLVERR]
    bench.finish()

    # An unset identifier misroutes everything
    bench.model.id_set = False
    bench.apply_config()
    for _ in range(4):
        await FallingEdge(dut.clk)
    req = read_req(tags, both, READ_BASE, 8)
    bench.submit(req)
    await bench.drain()
    assert req.status == DECERR
    bench.finish()


@watchdog(12000)
async def reset_sweep(dut):
    """After reset every firewall row is zero, so a source is denied even in
    an enabled window, and software waits for the sweep."""
    bench = Bench(dut, "sweep")
    configure(bench)
    await bench.reset(wait_sweep=False)
    _, waited = await bench.fw_access(77, False)
    dut._log.info("software read issued at reset completed after %d cycles", waited)
    assert waited >= SWEEP_CYCLES - 8, f"software access completed during the sweep ({waited})"
    await bench.wait_ready()
    for row in (0, 1, 77, 512, 1023, bench.rng.randrange(1024)):
        value, _ = await bench.fw_access(row, False)
        assert value == 0, f"row {row} reads {value:#x} after the sweep"
    tags = Tags()
    for src in (0, 3, 1023):
        bench.submit(read_req(tags, src, READ_BASE + 0x20, 32))
        bench.submit(write_req(tags, bench.rng, src, WRITE_BASE + 0x20, 32))
        bench.submit(atomic_req(tags, bench.rng, src, WRITE_BASE + 0x40, 3, ATOP_SWAP))
    await bench.drain()
    assert all(req.status == SLVERR for req in bench.sent)
    bench.finish()

    # A written row takes effect, read back through the software port
    await grant_all(bench, [3])
    value, _ = await bench.fw_access(3, False)
    assert value == bench.model.firewall[3]
    req = read_req(tags, 3, READ_BASE + 0x20, 32)
    bench.submit(req)
    await bench.drain()
    assert req.status == OKAY
    bench.finish()


async def run_random(dut, salt, count, sources, knobs):
    bench = Bench(dut, salt, ERROR_RANGES)
    configure(bench)
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    granted = sources[:-1]
    await grant_all(bench, granted)
    for name, value in knobs.items():
        if hasattr(bench.mem, name):
            setattr(bench.mem, name, value)
        else:
            setattr(bench, name, value)
    for _ in range(count):
        src = rng.choice(sources)
        page = WRITE_BASE + (src % 64) * 0x1000
        kind = rng.random()
        if kind < 0.35:
            addr, nbytes, size = random_range(rng, READ_BASE, 0x10000)
            req = read_req(tags, src, addr, nbytes, size)
        elif kind < 0.6:
            addr, nbytes, size = random_range(rng, page, 0x1000)
            req = write_req(tags, rng, src, addr, nbytes, size)
        elif kind < 0.72:
            addr, nbytes, size = random_range(rng, page, 0x1000)
            req = write_req(tags, rng, src, addr, nbytes, size, partial=True)
        elif kind < 0.87:
            req = random_atomic(tags, rng, src, page)
        elif kind < 0.9:
            addr, nbytes, size = random_range(rng, WRITE_BASE + 0x8_0000, 0x1000)
            req = write_req(tags, rng, src, addr, nbytes, size)
        elif kind < 0.93:
            addr, nbytes, size = random_range(rng, UNMAPPED_BASE, 0x1000)
            req = read_req(tags, src, addr, nbytes, size)
        elif kind < 0.96:
            addr, nbytes, size = random_range(rng, READ_BASE, 0x1000)
            req = read_req(tags, src, addr, nbytes, size, dst=rng.randrange(1024))
            if req.dst == NODE_ID:
                req.dst ^= 1
        else:
            addr, nbytes, size = random_range(rng, page, 0x1000)
            req = write_req(tags, rng, src, addr, nbytes, size)
            req.err = rng.random() < 0.5
        req.prot = rng.randrange(8)
        req.cache = rng.randrange(16)
        req.qos = rng.randrange(16)
        bench.submit(req)
    await bench.drain(limit=count * 60 + 5000)
    bench.finish()
    return bench


@watchdog(200000)
async def random_traffic(dut):
    """Mixed reads, writes, partial writes and atomics of several sources
    with errors, random backpressure and latency."""
    bench = await run_random(dut, "random", 1500, [4, 9, 130, 700, 1023, 66], {})
    dut._log.info(
        "%d responses, max outstanding at the manager port %d",
        len(bench.responses),
        bench.mem.max_outstanding,
    )


@watchdog(200000)
async def random_heavy_backpressure(dut):
    """Random traffic with slow channels, long latency and R gaps."""
    await run_random(
        dut,
        "heavy",
        800,
        [1, 2, 3, 200],
        {
            "aw_ready_p": 0.3,
            "w_ready_p": 0.4,
            "ar_ready_p": 0.3,
            "r_valid_p": 0.3,
            "b_valid_p": 0.3,
            "latency": (1, 200),
            "rsp_ready_p": 0.3,
        },
    )


@watchdog(150000)
async def same_source_write_order(dut):
    """Writes and atomics of one source to overlapping bytes land in arrival
    order, also for two sources that share an AWID bucket."""
    bench = Bench(dut, "order")
    configure(bench)
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    first, second = 5, 132
    assert bucket(first) == bucket(second)
    await grant_all(bench, [first, second])
    bench.mem.latency = (1, 120)
    for _ in range(400):
        src = rng.choice([first, second])
        page = WRITE_BASE + (src % 64) * 0x1000
        if rng.random() < 0.15:
            req = random_atomic(tags, rng, src, page)
            req.addr = page + (req.addr & 0x3F & ~(req.nbytes - 1))
            if req.atop == ATOP_COMPARE and rng.random() < 0.5:
                req.addr += req.nbytes // 2
        else:
            addr, nbytes, size = random_range(rng, page, 0x200)
            req = write_req(tags, rng, src, addr, nbytes, size, partial=rng.random() < 0.3)
        bench.submit(req)
    await bench.drain(limit=60000)
    bench.finish()


@watchdog(60000)
async def outstanding_128(dut):
    """The memory holds every response until 128 requests are outstanding."""
    bench = Bench(dut, "outstanding")
    configure(bench)
    await bench.reset()
    await grant_all(bench, [8, 9])
    rng = bench.rng
    tags = Tags()
    bench.mem.hold = True
    bench.mem.ar_ready_p = 1.0
    bench.mem.aw_ready_p = 1.0
    bench.mem.w_ready_p = 1.0
    for i in range(200):
        if i % 3 == 0:
            bench.submit(write_req(tags, rng, 9, WRITE_BASE + 0x9000 + (i % 16) * 256, 256))
        else:
            bench.submit(read_req(tags, 8, READ_BASE + (i % 200) * 256, 256))
    for _ in range(3000):
        await FallingEdge(dut.clk)
        if bench.mem.max_outstanding >= 128:
            break
    reached = bench.mem.max_outstanding
    dut._log.info("outstanding at the manager port: %d", reached)
    for _ in range(50):
        await FallingEdge(dut.clk)
    assert bench.mem.max_outstanding == 128, f"{bench.mem.max_outstanding} outstanding, not 128"
    bench.mem.hold = False
    await bench.drain()
    bench.finish()


@watchdog(60000)
async def firewall_under_reads(dut):
    """Software firewall accesses during a stream of small reads complete in
    a few cycles, and a revoked permission applies as specified."""
    bench = Bench(dut, "fwstream")
    configure(bench)
    await bench.reset()
    src = 21
    await grant_all(bench, [src])
    rng = bench.rng
    tags = Tags()
    bench.mem.ar_ready_p = 1.0
    bench.mem.latency = (1, 3)
    bench.rsp_ready_p = 1.0
    reads = []
    for i in range(900):
        req = read_req(tags, src, READ_BASE + (i % 64) * 8, 8, size=3)
        reads.append(req)
        bench.submit(req)
    for _ in range(60):
        await FallingEdge(dut.clk)

    # Software accesses to other rows while the stream runs
    waits = []
    for _ in range(24):
        row = rng.choice([100, 200, 300, 400])
        if rng.random() < 0.5:
            _, waited = await bench.fw_access(row, True, rng.getrandbits(64))
        else:
            _, waited = await bench.fw_access(row, False)
        waits.append(waited)
    dut._log.info("software access waits under reads: %s", waits)
    assert max(waits) <= FW_ACCESS_LIMIT, f"software firewall access waited {max(waits)} cycles"

    # Revoke the reads mid-stream: later requests must be denied. The software
    # accesses end before the first reads are answered, so wait for some.
    while len(bench.response_cycles) < 32:
        await FallingEdge(dut.clk)
    bench.begin_firewall_change(src)
    bench.model.grant(src, 1, False, False)
    await bench.fw_access(src, True, bench.model.firewall[src])
    bench.end_firewall_change()
    await bench.drain()
    late = [req for req in reads if bench.arrival_cycle[req.key] >= bench.flex["end"]]
    early = [req for req in reads if bench.response_cycles[req.key] < bench.flex["start"]]
    dut._log.info("%d reads before the change, %d after it settled", len(early), len(late))
    assert late and early, "the change did not fall inside the stream"
    wrong_late = [req.key for req in late if req.observed_status != SLVERR]
    wrong_early = [req.key for req in early if req.observed_status != OKAY]
    assert not wrong_late, f"allowed after the change settled: {wrong_late[:8]}"
    assert not wrong_early, f"denied before the change: {wrong_early[:8]}"

    bench.finish(check_events=False)


@watchdog(80000)
async def firewall_bound_saturating(dut):
    """Under a saturating stream of small reads from several sources, every
    software access completes within the bound of its request, reads
    return the row last written, and every lookup still finds its own row."""
    bench = Bench(dut, "fwbound")
    configure(bench)
    await bench.reset()
    sources = [21, 22, 23, 24, 150]
    await grant_all(bench, sources[:4])
    rng = bench.rng
    tags = Tags()
    bench.mem.ar_ready_p = 1.0
    bench.mem.r_valid_p = 1.0
    bench.mem.latency = (1, 2)
    bench.rsp_ready_p = 1.0
    for i in range(1500):
        src = rng.choice(sources)
        bench.submit(read_req(tags, src, READ_BASE + rng.randrange(0, 0x1000, 8), 8, size=3))
    for _ in range(30):
        await FallingEdge(dut.clk)

    # Rows of other sources get random contents and are read back, and the
    # rows of the streaming sources are read as granted
    written = {}
    waits = []
    lookups_waited = 0
    for _ in range(120):
        row = rng.choice([400, 401, 402, 403] + sources)
        if row in (400, 401, 402, 403) and rng.random() < 0.5:
            written[row] = rng.getrandbits(64)
            _, waited = await bench.fw_access(row, True, written[row])
        else:
            data, waited = await bench.fw_access(row, False)
            expected = written.get(row, bench.model.firewall.get(row, 0))
            assert data == expected, f"row {row} read {data:#x}, expected {expected:#x}"
        waits.append(waited)
        if int(dut.u_fw.lk_count.value):
            lookups_waited += 1
        for _ in range(rng.randrange(0, 4)):
            await FallingEdge(dut.clk)
    dut._log.info(
        "software waits %s, lookups queued behind %d accesses",
        sorted(set(waits)),
        lookups_waited,
    )
    assert max(waits) <= FW_ACCESS_LIMIT, f"software firewall access waited {max(waits)} cycles"
    assert lookups_waited > 10, "the stream never made lookups wait behind software"
    await bench.drain()
    bench.finish()


@watchdog(60000)
async def link_loss(dut):
    """Responses of an earlier link session are dropped and counted, slots
    still come back, and later requests are answered normally."""
    bench = Bench(dut, "loss")
    configure(bench)
    await bench.reset()
    await grant_all(bench, [30])
    rng = bench.rng
    tags = Tags()
    bench.mem.hold = True
    old = []
    for i in range(40):
        if i % 4 == 0:
            req = write_req(tags, rng, 30, WRITE_BASE + 0x1E000 + i * 16, 16)
        elif i % 4 == 1:
            req = atomic_req(tags, rng, 30, WRITE_BASE + 0x1E800 + i * 8, 3, ATOP_LOAD_ADD)
        else:
            req = read_req(tags, 30, READ_BASE + i * 256, 256)
        old.append(req)
        bench.submit(req)
    denied = read_req(tags, 31, READ_BASE, 8)
    old.append(denied)
    bench.submit(denied)
    for _ in range(300):
        await FallingEdge(dut.clk)
    # Let a few complete but keep them staged, then lose the link
    bench.rsp_ready_p = 0.0
    bench.mem.hold = False
    for _ in range(30):
        await FallingEdge(dut.clk)
    bench.mem.hold = True
    answered = {req.key for _, req in bench.responses}
    stale = [req for req in old if req.key not in answered]
    await bench.pulse_loss(stale)
    bench.mem.hold = False
    bench.rsp_ready_p = 0.8
    await bench.wait_ready(limit=400)
    # Writes behind an atomic of their bucket are issued after the loss, so
    # wait for the memory to finish all of them
    for _ in range(8000):
        await FallingEdge(dut.clk)
        if bench.events["stale"] >= len(stale):
            break
    for _ in range(100):
        await FallingEdge(dut.clk)
    await bench.drain()
    dut._log.info("%d responses of the old session dropped", bench.events["stale"])
    assert bench.events["stale"] == len(stale), (
        f"{bench.events['stale']} stale events for {len(stale)} old requests"
    )

    # A new session works normally
    for i in range(20):
        bench.submit(read_req(tags, 30, READ_BASE + i * 64, 64))
    await bench.drain()
    bench.finish()


@watchdog(80000)
async def staging_full(dut):
    """tx_pack stalls with R gaps inside bursts: RREADY falls only with both
    lines full, and every response arrives whole."""
    bench = Bench(dut, "staging")
    configure(bench)
    await bench.reset()
    await grant_all(bench, [40, 41])
    tags = Tags()
    rng = bench.rng
    bench.mem.r_valid_p = 0.4
    bench.mem.latency = (1, 10)
    for i in range(300):
        src = 40 + (i % 2)
        addr, nbytes, size = random_range(rng, READ_BASE, 0x10000)
        bench.submit(read_req(tags, src, addr, nbytes, size))
    for phase in range(12):
        bench.rsp_ready_p = 0.0 if phase % 2 == 0 else 0.9
        for _ in range(150):
            await FallingEdge(dut.clk)
    bench.rsp_ready_p = 0.8
    await bench.drain()
    bench.finish()


@watchdog(60000)
async def reset_mid_traffic(dut):
    """Reset under traffic: the manager port and the response port go quiet,
    the firewall is swept again, and a new session runs cleanly."""
    bench = Bench(dut, "reset_a", ERROR_RANGES)
    configure(bench)
    await bench.reset()
    await grant_all(bench, [50, 51])
    rng = bench.rng
    tags = Tags()
    for i in range(300):
        src = 50 + (i % 2)
        if i % 3:
            addr, nbytes, size = random_range(rng, READ_BASE, 0x10000)
            bench.submit(read_req(tags, src, addr, nbytes, size))
        else:
            addr, nbytes, size = random_range(rng, WRITE_BASE + 0x5000, 0x1000)
            bench.submit(write_req(tags, rng, src, addr, nbytes, size))
    for _ in range(250):
        await FallingEdge(dut.clk)
    assert bench.responses, "no traffic before the reset"
    bench.loop_task.cancel()
    dut.unpk_exe_valid.value = 0
    dut.rst_n.value = 0
    quiet = (
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_arvalid",
        "m_axi_bready",
        "m_axi_rready",
        "exe_pack_rsp_valid",
        "exe_crd_free",
        "exe_lnk_ready",
        "exe_csr_fw_done",
    )
    for _ in range(6):
        await FallingEdge(dut.clk)
        for name in quiet:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"

    # A new session: the rows are clear again, then granted and used
    fresh = Bench(dut, "reset_b", ERROR_RANGES)
    configure(fresh)
    await fresh.reset(start_clock=False)
    tags = Tags()
    fresh.submit(read_req(tags, 50, READ_BASE, 64))
    await fresh.drain()
    assert fresh.sent[0].status == SLVERR, "firewall row survived the reset"
    await grant_all(fresh, [50, 51])
    for i in range(200):
        src = 50 + (i % 2)
        addr, nbytes, size = random_range(fresh.rng, READ_BASE, 0x10000)
        fresh.submit(read_req(tags, src, addr, nbytes, size))
        page = WRITE_BASE + 0x6000 + (src - 50) * 0x1000
        addr, nbytes, size = random_range(fresh.rng, page, 0x1000)
        fresh.submit(write_req(tags, fresh.rng, src, addr, nbytes, size))
    await fresh.drain()
    fresh.finish()


@watchdog(30000)
async def events_low_in_reset(dut):
    """The event outputs are low while rst_n is asserted and in the first
    cycle after it, at the first reset and at a reset in mid-traffic, so no
    counter of the register block moves at a reset."""
    names = ("denied", "nowin", "dstmis", "stale", "stray")
    raised = []
    checked = [0]

    async def watch():
        # A sample in mid-cycle is what the counters take at the next edge
        previous = 0
        while True:
            await FallingEdge(dut.clk)
            now = int(dut.rst_n.value)
            if not now or not previous:
                checked[0] += 1
                for name in names:
                    if int(getattr(dut, f"exe_evt_{name}").value):
                        raised.append((name, "in reset" if not now else "first cycle after reset"))
            previous = now

    watcher = cocotb.start_soon(watch())
    bench = Bench(dut, "evt_reset_a", ERROR_RANGES)
    configure(bench)
    await bench.reset()
    await grant_all(bench, [5])
    tags = Tags()
    for i in range(120):
        src = 5 if i % 4 else 9
        addr, nbytes, size = random_range(bench.rng, READ_BASE, 0x10000)
        bench.submit(read_req(tags, src, addr, nbytes, size))
    for _ in range(200):
        await FallingEdge(dut.clk)
    assert bench.responses, "no traffic before the reset"
    bench.loop_task.cancel()
    dut.unpk_exe_valid.value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)

    # After the second reset a denied read raises exactly one event
    fresh = Bench(dut, "evt_reset_b", ERROR_RANGES)
    configure(fresh)
    await fresh.reset(start_clock=False)
    for _ in range(4):
        await FallingEdge(dut.clk)
    watcher.cancel()
    fresh.submit(read_req(Tags(), 9, READ_BASE + 0x40, 64))
    await fresh.drain()
    assert fresh.sent[0].status == SLVERR, "read of a source without a grant was not refused"
    fresh.finish()
    assert checked[0] >= 10, f"only {checked[0]} samples in or right after reset"
    assert not raised, f"event outputs high at reset: {raised}"


@watchdog(30000)
async def orphan_responses(dut):
    """B and R with no outstanding transaction are taken and dropped."""
    bench = Bench(dut, "orphan")
    configure(bench)
    await bench.reset()
    await grant_all(bench, [60])
    rng = bench.rng
    tags = Tags()
    for i in range(20):
        bench.submit(read_req(tags, 60, READ_BASE + i * 256, 256))
        bench.submit(write_req(tags, rng, 60, WRITE_BASE + 0x7000 + i * 64, 64))
    await bench.drain()
    mem = bench.mem
    now = bench.cycle
    mem.pending_b.append([now, 0x33, OKAY, -1])
    mem.pending_b.append([now, 0x85, SLVERR, -2])
    beats = [(rng.getrandbits(1024), OKAY) for _ in range(3)]
    mem.pending_r.append([now, 0x44, beats, -3])
    mem.pending_r.append([now, 0x91, beats[:1], -4])
    bench.expected_events["stray"] += 4
    for _ in range(60):
        await FallingEdge(dut.clk)
    assert not mem.pending_b and not mem.pending_r, "orphan responses were not taken"
    assert int(dut.m_axi_rready.value) and int(dut.m_axi_bready.value)
    for i in range(20):
        bench.submit(read_req(tags, 60, READ_BASE + i * 128, 128))
        bench.submit(atomic_req(tags, rng, 60, WRITE_BASE + 0x7800 + i * 8, 3, ATOP_LOAD_ADD))
    await bench.drain()
    bench.finish()


@watchdog(80000)
async def stray_responses(dut):
    """Every B and every R burst with no outstanding transaction raises one
    stray pulse, also when a stray B and a stray R burst meet in one cycle,
    while the lists of the same source keep serving real traffic."""
    bench = Bench(dut, "stray")
    configure(bench)
    await bench.reset()
    src = 61
    await grant_all(bench, [src])
    rng = bench.rng
    tags = Tags()
    mem = bench.mem
    ids = [0x12, 0x5A, 0x7F, 0x80 | 9, 0x80 | 100]
    both = [0]

    async def count_meetings():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_ctx.b1_stray.value) and int(dut.u_ctx.r1_stray.value):
                both[0] += 1

    cocotb.start_soon(count_meetings())
    for round_no in range(6):
        for i in range(24):
            nbytes = rng.choice([8, 64, 256])
            offset = rng.randrange(0, 256 - nbytes + 1, 8)
            addr = READ_BASE + i * 256 + offset
            bench.submit(read_req(tags, src, addr, nbytes, size=rng.choice([3, 7])))
            bench.submit(write_req(tags, rng, src, WRITE_BASE + 0x6000 + i * 64, 64))
        for _ in range(40):
            await FallingEdge(dut.clk)
        now = bench.cycle
        strays = 0
        for k in range(rng.randrange(2, 6)):
            mem.pending_b.append([now + k, rng.choice(ids), rng.choice([OKAY, SLVERR]), -10 - k])
            beats = [(rng.getrandbits(1024), OKAY) for _ in range(rng.randint(1, 3))]
            mem.pending_r.append([now + k, rng.choice(ids), beats, -20 - k])
            strays += 2
        bench.expected_events["stray"] += strays
        await bench.drain()
        assert not mem.pending_b and not mem.pending_r, "stray responses were not taken"
        assert bench.events["stray"] == bench.expected_events["stray"], (
            f"round {round_no}: {bench.events['stray']} stray pulses, "
            f"expected {bench.expected_events['stray']}"
        )
    dut._log.info("%d cycles with a stray B and a stray R burst together", both[0])
    assert both[0] > 0, "no stray B met a stray R burst in one cycle"
    bench.finish()


async def run_stream(dut, salt, make_request, count):
    bench = Bench(dut, salt)
    configure(bench)
    await bench.reset()
    await grant_all(bench, [70])
    tags = Tags()
    bench.mem.ar_ready_p = 1.0
    bench.mem.aw_ready_p = 1.0
    bench.mem.w_ready_p = 1.0
    bench.mem.r_valid_p = 1.0
    bench.mem.b_valid_p = 1.0
    bench.mem.latency = (8, 8)
    bench.rsp_ready_p = 1.0
    bench.pace = 34 / 15
    for i in range(count):
        bench.submit(make_request(bench, tags, i))
    await bench.drain()
    span = bench.last_send_cycle - bench.first_send_cycle
    nominal = (count - 1) * bench.pace
    dut._log.info(
        "%s: %d requests sent in %d cycles (nominal %.0f), at most %d REQ slots held",
        salt,
        count,
        span,
        nominal,
        bench.max_credits,
    )
    bench.finish()
    return bench, span, nominal


@watchdog(60000)
async def write_stream_rate(dut):
    """256-byte writes arriving at the full link rate, one per 34/15 cycles,
    are taken without running out of REQ slots."""
    def make(bench, tags, i):
        return write_req(tags, bench.rng, 70, WRITE_BASE + 0x10000 + (i % 256) * 256, 256)

    bench, span, nominal = await run_stream(dut, "wstream", make, 600)
    assert span <= nominal * 1.02 + 4, f"writes throttled: {span} cycles for {nominal:.0f}"
    assert bench.max_credits < 128


@watchdog(60000)
async def read_stream_rate(dut):
    """256-byte reads arriving at the rate of their responses, one per 34/15
    cycles, are issued and answered without running out of REQ slots."""
    def make(bench, tags, i):
        return read_req(tags, 70, READ_BASE + (i % 256) * 256, 256)

    bench, span, nominal = await run_stream(dut, "rstream", make, 600)
    assert span <= nominal * 1.02 + 4, f"reads throttled: {span} cycles for {nominal:.0f}"
    assert bench.max_credits < 128


@watchdog(20000)
async def atomic_waits_for_b(dut):
    """Data-returning atomics with their B held back: the R beats arrive and
    are staged, but no ATM_RSP leaves before the B of its atomic."""
    bench = Bench(dut, "atomic_b")
    configure(bench)
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    sources = [4, 9]
    assert bucket(sources[0]) != bucket(sources[1])
    await grant_all(bench, sources)
    mem = bench.mem
    mem.b_valid_p = 0.0
    atomics = []
    for src, atop in zip(sources, [ATOP_LOAD_ADD, ATOP_SWAP]):
        page = WRITE_BASE + (src % 64) * 0x1000
        req = atomic_req(tags, rng, src, page + 0x40, 3, atop)
        atomics.append(req)
        bench.submit(req)

    # Both atomics performed and their R beats taken, every B still held
    for _ in range(2000):
        await FallingEdge(dut.clk)
        performed = not (bench.queue or mem.aw or mem.pending_ops or mem.pending_r)
        if performed and len(mem.pending_b) == len(atomics):
            break
    else:
        raise AssertionError("the atomics were not performed while B was held")
    for _ in range(100):
        await FallingEdge(dut.clk)
    early = [req.key for req in atomics if req.key in bench.response_cycles]
    assert not early, f"ATM_RSP sent before the B of its atomic: {early}"

    release = bench.cycle
    mem.b_valid_p = 1.0
    await bench.drain()
    waits = [bench.response_cycles[req.key] - release for req in atomics]
    dut._log.info("responses %s cycles after B was released", waits)
    bench.finish()



@watchdog(60000)
async def same_bucket_consecutive_fills(dut):
    """Bursts of reads, writes and atomics of two sources that share a
    bucket, issued in consecutive cycles and answered at once. A fill then
    finds the tail word written by each of the two fills before it, whose
    writes came after its own tail read."""
    bench = Bench(dut, "fills")
    configure(bench)
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    first, second = 12, 141
    assert bucket(first) == bucket(second)
    await grant_all(bench, [first, second])
    for name in ["aw_ready_p", "w_ready_p", "ar_ready_p", "r_valid_p", "b_valid_p"]:
        setattr(bench.mem, name, 1.0)
    bench.mem.latency = (1, 1)
    bench.rsp_ready_p = 1.0

    # Fills of one bucket two cycles apart, the second fill with no fill of
    # the bucket in between it and the first
    history = []
    hazards = {"two_back": 0, "one_back": 0}

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            ctx = dut.u_ctx
            fill = None
            if int(ctx.fill_valid.value) and (int(ctx.fill_read.value) or int(ctx.fill_write.value)):
                fill = int(ctx.fill_bucket.value)
            if fill is not None and len(history) >= 2:
                if history[-1] == fill:
                    hazards["one_back"] += 1
                elif history[-2] == fill:
                    hazards["two_back"] += 1
            history.append(fill)

    watcher = cocotb.start_soon(watch())
    for _ in range(12):
        for _ in range(rng.randint(12, 30)):
            src = rng.choice([first, second])
            page = WRITE_BASE + (src % 64) * 0x1000
            kind = rng.random()
            if kind < 0.45:
                addr, nbytes, size = random_range(rng, READ_BASE, 0x4000)
                req = read_req(tags, src, addr, nbytes, size)
            elif kind < 0.9:
                addr, nbytes, size = random_range(rng, page, 0x400)
                req = write_req(tags, rng, src, addr, nbytes, size, partial=rng.random() < 0.3)
            else:
                req = random_atomic(tags, rng, src, page)
            bench.submit(req)
        await bench.drain()
    watcher.kill()
    dut._log.info(
        "fills of one bucket one cycle apart %d, two cycles apart %d",
        hazards["one_back"],
        hazards["two_back"],
    )
    assert hazards["one_back"] > 20 and hazards["two_back"] > 0, "consecutive fills not reached"
    bench.finish()


@watchdog(60000)
async def write_jobs_full_from_stage2(dut):
    """W held off while 256-byte writes keep arriving. Jobs enter the W job
    queue from issue stage 2, so issue counts the jobs of stages 1 and 2 and
    stops before the queue is full. No more AWs are taken than there are
    job entries and line buffers, and every write lands once W resumes."""
    bench = Bench(dut, "wjobs")
    configure(bench)
    await bench.reset()
    await grant_all(bench, [71])
    rng = bench.rng
    tags = Tags()
    bench.mem.aw_ready_p = 1.0
    bench.mem.w_ready_p = 0.0
    bench.mem.b_valid_p = 1.0
    bench.rsp_ready_p = 1.0
    for i in range(40):
        bench.submit(write_req(tags, rng, 71, WRITE_BASE + 0x20000 + i * 256, 256))
    for _ in range(400):
        await FallingEdge(dut.clk)
    held = len(bench.mem.aw_log)
    dut._log.info("AWs taken while W is held off: %d", held)
    # Five queued jobs and two lines read for W
    assert 0 < held <= 7, f"{held} AWs taken with W held off"
    # A W burst resumed in the cycle the issue stages fill the last entry
    for phase in range(8):
        bench.mem.w_ready_p = 1.0 if phase % 2 == 0 else 0.0
        for _ in range(rng.randint(3, 12)):
            await FallingEdge(dut.clk)
    bench.mem.w_ready_p = 0.7
    await bench.drain()
    bench.finish()


@watchdog(60000)
async def response_stall_context_reuse(dut):
    """Reads answered at once while the response port toggles between
    stalled and open, with more requests than contexts. A taken context
    returns to the free ring one cycle after the take, and a line is
    released in the cycle its response leaves while the next candidate is
    loaded into the output register."""
    bench = Bench(dut, "ctxreuse")
    configure(bench)
    await bench.reset()
    await grant_all(bench, [72, 73])
    rng = bench.rng
    tags = Tags()
    for name in ["aw_ready_p", "w_ready_p", "ar_ready_p", "r_valid_p", "b_valid_p"]:
        setattr(bench.mem, name, 1.0)
    bench.mem.latency = (1, 3)
    for i in range(400):
        src = 72 + (i % 2)
        if rng.random() < 0.7:
            addr, nbytes, size = random_range(rng, READ_BASE, 0x10000)
            bench.submit(read_req(tags, src, addr, nbytes, size))
        else:
            page = WRITE_BASE + (src % 64) * 0x1000
            addr, nbytes, size = random_range(rng, page, 0x1000)
            bench.submit(write_req(tags, rng, src, addr, nbytes, size))
    for phase in range(40):
        bench.rsp_ready_p = [0.0, 1.0, 0.5][phase % 3]
        for _ in range(rng.randint(2, 40)):
            await FallingEdge(dut.clk)
    bench.rsp_ready_p = 0.8
    await bench.drain()
    bench.finish()


@watchdog(80000)
async def list_append_next_to_pop(dut):
    """Single-beat reads and writes of two sources that share a bucket,
    answered one cycle after the address. The list append, one cycle behind
    the fill, then meets pops of its own bucket in the same and in adjacent
    cycles, and the first R of a read arrives in the cycle of its own append.
    Every response must still find its context."""
    bench = Bench(dut, "appendpop")
    configure(bench)
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    first, second = 40, 169
    assert bucket(first) == bucket(second)
    shared = bucket(first)
    await grant_all(bench, [first, second])
    for name in ["aw_ready_p", "w_ready_p", "ar_ready_p", "r_valid_p", "b_valid_p"]:
        setattr(bench.mem, name, 1.0)
    bench.mem.latency = (1, 1)
    bench.rsp_ready_p = 1.0

    seen = {"same": 0, "pop_then_append": 0, "append_then_pop": 0, "r_in_append": 0}

    # Only flops are sampled, so every value belongs to the cycle that ends
    # at the next rising edge. A first R beat shows as a stage-1 lookup one
    # cycle after its handshake.
    async def watch():
        last = {"ar": (False, False), "aw": (False, False)}
        fresh_head = False
        while True:
            await FallingEdge(dut.clk)
            for name, lst in (("ar", dut.u_ctx.u_ar_list), ("aw", dut.u_ctx.u_aw_list)):
                append = int(lst.app_valid.value) and int(lst.app_id.value) == shared
                pop = int(lst.s2_valid_q.value) and int(lst.s2_id_q.value) == shared
                if append and pop:
                    seen["same"] += 1
                if append and last[name][1]:
                    seen["pop_then_append"] += 1
                if pop and last[name][0]:
                    seen["append_then_pop"] += 1
                last[name] = (append, pop)
            ar_list = dut.u_ctx.u_ar_list
            look = (
                int(ar_list.s1_valid_q.value)
                and int(ar_list.s1_first_q.value)
                and int(ar_list.s1_id_q.value) == shared
            )
            if look and fresh_head:
                seen["r_in_append"] += 1
            fresh_head = last["ar"][0] and not (int(ar_list.valid_q.value) >> shared) & 1

    watcher = cocotb.start_soon(watch())
    for _ in range(30):
        for _ in range(rng.randint(1, 12)):
            src = rng.choice([first, second])
            page = WRITE_BASE + (src % 64) * 0x1000
            if rng.random() < 0.6:
                req = read_req(tags, src, READ_BASE + rng.randrange(0, 0x4000, 8), 8, size=3)
            else:
                req = write_req(tags, rng, src, page + rng.randrange(0, 0x1000, 8), 8, size=3)
            bench.submit(req)
        await bench.drain()
    watcher.kill()
    dut._log.info("append and pop of one bucket: %s", seen)
    assert seen["same"] > 5, "no append in the cycle of a pop of its bucket"
    assert seen["pop_then_append"] > 5, "no append in the cycle after a pop of its bucket"
    assert seen["append_then_pop"] > 5, "no pop in the cycle after an append to its bucket"
    assert seen["r_in_append"] > 5, "no first R beat in the cycle of its own append"
    bench.finish()


@watchdog(80000)
async def firewall_read_racing_lookups(dut):
    """Software reads of rows with known contents while lookups take the
    firewall memory in the cycles right behind each grant. The read data
    leave a register loaded from the software access, so each must return
    its own row and not the row of the lookup behind it."""
    bench = Bench(dut, "fwrace")
    configure(bench)
    await bench.reset()
    sources = [50, 51, 52, 53]
    await grant_all(bench, sources)
    rng = bench.rng
    tags = Tags()
    bench.mem.ar_ready_p = 1.0
    bench.mem.r_valid_p = 1.0
    bench.mem.latency = (1, 2)
    bench.rsp_ready_p = 1.0
    rows = {row: rng.getrandbits(64) for row in (600, 601, 602, 603)}
    for row, value in rows.items():
        await bench.fw_access(row, True, value)
    for _ in range(1200):
        src = rng.choice(sources)
        bench.submit(read_req(tags, src, READ_BASE + rng.randrange(0, 0x1000, 8), 8, size=3))
    for _ in range(20):
        await FallingEdge(dut.clk)

    racing = {"count": 0}

    async def watch():
        fw = dut.u_fw
        while True:
            await FallingEdge(dut.clk)
            # A lookup chosen in the cycle behind a grant is read while the
            # software row is captured
            if int(fw.sw_busy_q.value) and int(fw.fw_en.value):
                racing["count"] += 1

    watcher = cocotb.start_soon(watch())
    waits = []
    for _ in range(80):
        row = rng.choice(list(rows) + sources)
        data, waited = await bench.fw_access(row, False)
        expected = rows.get(row, bench.model.firewall.get(row, 0))
        assert data == expected, f"row {row} read {data:#x}, expected {expected:#x}"
        waits.append(waited)
        for _ in range(rng.randrange(0, 3)):
            await FallingEdge(dut.clk)
    watcher.kill()
    dut._log.info("software waits %s, lookups behind a grant %d", sorted(set(waits)), racing["count"])
    assert max(waits) <= FW_ACCESS_LIMIT, f"software firewall access waited {max(waits)} cycles"
    assert racing["count"] > 20, "lookups never took the memory right behind a software grant"
    await bench.drain()
    bench.finish()


@watchdog(30000)
async def lowest_window_index(dut):
    """Nested inbound windows 3, 17 and 31 with different rights for one
    source. Each request is checked against the lowest window that holds
    its address, including the highest window index."""
    bench = Bench(dut, "lowwin")
    model = bench.model
    region = 0x0000_5000_0000
    model.set_window(31, True, region, 20)
    model.set_window(17, True, region, 16)
    model.set_window(3, True, region, 13)
    model.set_window(1, True, READ_BASE, 16)
    bench.apply_config()
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    src = 77
    model.grant(src, 31, True, True)
    model.grant(src, 17, True, False)
    model.grant(src, 3, False, False)
    await bench.fw_access(src, True, model.firewall[src])
    # Reads and writes use separate blocks, so the AR and AW order does not
    # matter to the read data
    cases = []
    for offset in (0x0, 0x1F00, 0x2000, 0xFF00, 0x10000, 0xFFF00):
        cases.append(read_req(tags, src, region + offset, 64))
        cases.append(write_req(tags, rng, src, region + offset + 0x80, 64))
    for req in cases:
        bench.submit(req)
    await bench.drain()
    statuses = [req.status for req in cases]
    dut._log.info("statuses %s", statuses)
    # Window 3 denies, window 17 reads only, window 31 allows both
    assert statuses[0:4] == [SLVERR] * 4
    assert statuses[4:8] == [OKAY, SLVERR, OKAY, SLVERR]
    assert statuses[8:12] == [OKAY] * 4
    bench.finish()


@watchdog(120000)
async def write_head_bucket_lookahead(dut):
    """Writes and atomics of two sources that share a bucket, with B answered
    one cycle after the write. An atomic and a write of the bucket meet at
    the write queue head in adjacent cycles, and the bucket state of a
    waiting head clears at the edge before it is issued. At the AW port every
    atomic follows the B of each earlier write of its bucket, and every write
    follows the B of the atomic before it."""
    bench = Bench(dut, "lookahead")
    configure(bench)
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    first, second, other = 40, 169, 77
    assert bucket(first) == bucket(second) != bucket(other)
    await grant_all(bench, [first, second, other])
    for name in ["aw_ready_p", "w_ready_p", "ar_ready_p", "r_valid_p", "b_valid_p"]:
        setattr(bench.mem, name, 1.0)
    bench.mem.latency = (1, 1)
    bench.rsp_ready_p = 1.0

    writes = []
    aw_cycles = []
    b_cycles = {}
    seen = {"atomic_then_write": 0, "write_then_atomic": 0, "cleared": 0, "emptied": 0}

    # Sampled after the bench has driven the inputs, so a handshake seen
    # here happens at the next rising edge
    async def watch():
        cycle = 0
        by_id = {}
        popped = None
        last_atm = 0
        last_busy = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                by_id.setdefault(int(dut.m_axi_awid.value), []).append(len(aw_cycles))
                aw_cycles.append(cycle)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                b_cycles[by_id[int(dut.m_axi_bid.value)].pop(0)] = cycle
            atm = int(dut.atm_pending.value)
            busy = int(dut.aw_busy.value)
            if int(dut.wq_valid.value):
                head = int(dut.wq_head.value)
                head_bucket = (head >> 7) & 0x7F
                head_atomic = (head >> 14) & 1
                if popped is not None and popped[0] == head_bucket:
                    if popped[1] and not head_atomic:
                        seen["atomic_then_write"] += 1
                    elif head_atomic and not popped[1]:
                        seen["write_then_atomic"] += 1
                if (last_atm >> head_bucket) & 1 and not (atm >> head_bucket) & 1:
                    seen["cleared"] += 1
                if head_atomic and (last_busy >> head_bucket) & 1 and not (busy >> head_bucket) & 1:
                    seen["emptied"] += 1
                popped = (head_bucket, head_atomic) if int(dut.wq_pop.value) else None
            else:
                popped = None
            last_atm = atm
            last_busy = busy

    watcher = cocotb.start_soon(watch())
    for _ in range(60):
        for _ in range(rng.randint(2, 10)):
            src = rng.choice([first, second, first, second, other])
            page = WRITE_BASE + (src % 64) * 0x1000
            if rng.random() < 0.45:
                req = random_atomic(tags, rng, src, page)
            else:
                req = write_req(tags, rng, src, page + rng.randrange(0, 0x1000, 8), 8, size=3)
            writes.append(req)
            bench.submit(req)
        await bench.drain()
    watcher.kill()
    dut._log.info("write queue head hazards: %s", seen)

    assert len(aw_cycles) == len(writes), f"{len(aw_cycles)} AW for {len(writes)} writes"
    assert len(b_cycles) == len(writes), f"{len(b_cycles)} B for {len(writes)} writes"
    late = []
    for index, req in enumerate(writes):
        earlier = [j for j in range(index) if bucket(writes[j].src) == bucket(req.src)]
        if req.opcode == D.OPC_ATM:
            blocking = earlier
        else:
            blocking = [j for j in earlier if writes[j].opcode == D.OPC_ATM][-1:]
        late += [(j, index) for j in blocking if b_cycles[j] >= aw_cycles[index]]
    assert not late, f"AW issued before the B it waits for (earlier, later): {late[:8]}"
    assert seen["atomic_then_write"] > 10, "no write behind an atomic of its bucket at the head"
    assert seen["write_then_atomic"] > 10, "no atomic behind a write of its bucket at the head"
    assert seen["cleared"] > 10, "no atomic B clearing the bucket of a waiting head"
    assert seen["emptied"] > 10, "no last write B clearing the bucket of a waiting atomic"
    bench.finish()


@watchdog(80000)
async def atm_atop_zero(dut):
    """ATMs with atop 0 of every size from sources granted read and write.
    Each one leaves as a single AW beat with an ID of the atomic range,
    AWATOP 0 and the strobes of its whole container, and is answered by
    WR_RSP after its B. A mixed stream with writes, reads and other atomics
    of the same sources then lands in arrival order."""
    bench = Bench(dut, "atop_zero")
    configure(bench)
    await bench.reset()
    rng = bench.rng
    tags = Tags()
    first, second, other = 6, 135, 20
    assert bucket(first) == bucket(second) != bucket(other)
    await grant_all(bench, [first, second, other])
    mem = bench.mem

    # One at a time, with the container at the end of a block and inside one
    page = WRITE_BASE + (first % 64) * 0x1000
    containers = []
    for size in range(6):
        nbytes = 1 << size
        for container in (page + 0x100 - nbytes, page + 0x240 + nbytes * rng.randrange(64 // nbytes)):
            req = atomic_req(tags, rng, first, container, size, 0)
            containers.append((first, container, nbytes))
            aw_mark, w_mark, b_mark = len(mem.aw_log), len(mem.w_log), len(mem.b_log)
            bench.submit(req)
            await bench.drain()
            label = f"atop 0 size {size} at {container:#x}"
            assert req.status == OKAY, f"{label}: status {req.status}"
            assert req.expect["opcode"] == D.OPC_WR_RSP and req.expect["len"] == 1
            assert req.key in bench.response_cycles, f"{label}: no response"

            aws = mem.aw_log[aw_mark:]
            beats = mem.w_log[w_mark:]
            bs = mem.b_log[b_mark:]
            assert len(aws) == 1 and len(beats) == 1 and len(bs) == 1, (
                f"{label}: {len(aws)} AW, {len(beats)} W beats and {len(bs)} B"
            )
            aw = aws[0][1]
            assert aw["id"] >> 7 == 1, f"{label}: AWID {aw['id']:#x} outside the atomic range"
            assert (aw["addr"], aw["len"], aw["size"], aw["atop"]) == (container, 0, size, 0), (
                f"{label}: AW {aw}"
            )
            data, strb, last = beats[0]
            lane = container & 0x7F
            assert last, f"{label}: W beat without WLAST"
            assert strb == ((1 << nbytes) - 1) << lane, f"{label}: WSTRB {strb:#x}"
            lanes = data.to_bytes(128, "little")[lane : lane + nbytes]
            assert lanes == req.data, f"{label}: W data {lanes.hex()} != {req.data.hex()}"
            b_cycle, bid, _ = bs[0]
            assert bid == aw["id"], f"{label}: B on ID {bid:#x} for AWID {aw['id']:#x}"
            assert bench.response_cycles[req.key] > b_cycle, f"{label}: WR_RSP before the B"

    # Mixed stream, then every container read back
    for _ in range(240):
        src = rng.choice([first, second, other])
        page = WRITE_BASE + (src % 64) * 0x1000
        kind = rng.random()
        if kind < 0.4:
            size = rng.randint(0, 5)
            nbytes = 1 << size
            if rng.random() < 0.3:
                addr = page + 0x100 * rng.randrange(4) + 0x100 - nbytes
            else:
                addr = page + nbytes * rng.randrange(0x400 // nbytes)
            req = atomic_req(tags, rng, src, addr, size, 0)
            containers.append((src, addr, nbytes))
        elif kind < 0.55:
            req = random_atomic(tags, rng, src, page)
            req.addr = page + (req.addr & 0x3FF)
        elif kind < 0.85:
            addr, nbytes, size = random_range(rng, page, 0x400)
            req = write_req(tags, rng, src, addr, nbytes, size, partial=rng.random() < 0.3)
        else:
            addr, nbytes, size = random_range(rng, READ_BASE, 0x1000)
            req = read_req(tags, src, addr, nbytes, size)
        bench.submit(req)
    await bench.drain(limit=40000)

    # Reads and writes of one source are not ordered, so the read-back
    # follows the drain
    for src, addr, nbytes in containers:
        bench.submit(read_req(tags, src, addr, nbytes, size=3))
    await bench.drain()
    zero_atop = sum(1 for _, fields in mem.aw_log if fields["atop"] == 0 and fields["id"] >> 7)
    dut._log.info("%d ATMs with atop 0 at the manager port", zero_atop)
    assert zero_atop == len(containers), f"{zero_atop} AW for {len(containers)} ATMs with atop 0"
    bench.finish()
