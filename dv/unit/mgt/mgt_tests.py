# ============================================================================
# mgt_tests.py : cocotb tests of dsl_mgt
# ============================================================================

from cocotb.triggers import FallingEdge

from mgt_bench import BenchError, MgtBench, watchdog
from mgt_model import (
    CWRITE,
    DEV_ID,
    DEV_VENDOR,
    DEV_VERSION,
    LINK_CTRL,
    OPC_MGT_NTF,
    OPC_MGT_NTF_ACK,
    OPC_MGT_REQ,
    OPC_MGT_RSP,
    PORT_OWNER,
    QUARANTINE,
    READ,
    REGISTERS,
    RESET,
    TMO_TICK,
    UNMAPPED,
    WRITE,
    Request,
    describe,
    ntf,
)

M1, M2, M3 = 0x11111111, 0x22222222, 0x3333


@watchdog(20000)
async def operations(dut):
    """Every operation on read-only, plain, unmapped and command-less
    registers, path and ID addressed, answered in order."""
    bench = MgtBench(dut, "operations")
    await bench.start()
    rng = bench.rng
    plan = [
        (READ, DEV_VENDOR, 0), (READ, DEV_VERSION, 0), (WRITE, DEV_VENDOR, 5),
        (CWRITE, DEV_VERSION, 5), (RESET, DEV_VENDOR, 0), (READ, 0x0050, 0),
        (WRITE, 0x0050, 1), (CWRITE, 0xF000, 1), (RESET, 0x0002, 0), (5, 0x0050, 0),
        (WRITE, TMO_TICK, 0x123456), (READ, TMO_TICK, 0), (CWRITE, TMO_TICK, 0x77),
        (RESET, TMO_TICK, 0), (CWRITE, TMO_TICK, 0x77), (4, TMO_TICK, 9), (7, DEV_VENDOR, 0),
        (WRITE, LINK_CTRL, 0xFFFFFFFF), (READ, LINK_CTRL, 0), (RESET, LINK_CTRL, 0),
        (WRITE, QUARANTINE, 0xABCDEF), (WRITE, ntf(2, 3), 0xDEADBEEF), (READ, ntf(2, 3), 0),
        (RESET, ntf(1, 5), 0), (WRITE, ntf(1, 5), 0x5), (READ, ntf(1, 5), 0),
    ]
    for index, (op, addr, wdata) in enumerate(plan):
        bench.queue(Request(rng, op, addr, wdata, mgr=M1, path=index & 1))
    await bench.wait_idle()
    bench.check()


@watchdog(20000)
async def claims(dut):
    """Port owner and notification registrant claims: a second manager reads
    back the first owner, a release by another manager is refused."""
    bench = MgtBench(dut, "claims")
    await bench.start()
    rng = bench.rng
    plan = [
        (CWRITE, PORT_OWNER, M1, M1), (CWRITE, PORT_OWNER, M2, M2), (RESET, PORT_OWNER, 0, M2),
        (WRITE, PORT_OWNER, M2, M2), (READ, PORT_OWNER, 0, M3), (RESET, PORT_OWNER, 0, M1),
        (RESET, PORT_OWNER, 0, M1), (CWRITE, PORT_OWNER, M2, M2), (READ, PORT_OWNER, 0, M1),
        (CWRITE, ntf(0, 0), M1, M1), (CWRITE, ntf(0, 0), M3, M3), (CWRITE, ntf(1, 0), M3, M3),
        (RESET, ntf(0, 0), 0, M3), (RESET, ntf(1, 0), 0, M3), (READ, ntf(1, 0), 0, M1),
        (CWRITE, DEV_ID, 0x2A5, M1), (CWRITE, DEV_ID, 0x111, M2), (READ, DEV_ID, 0, M2),
        (RESET, DEV_ID, 0, M3), (READ, DEV_ID, 0, M3),
    ]
    for op, addr, wdata, mgr in plan:
        bench.queue(Request(rng, op, addr, wdata, mgr=mgr))
    await bench.wait_idle()
    bench.check()


@watchdog(20000)
async def back_to_back_cwrite(dut):
    """Two conditional writes of one claim register arrive in consecutive
    cycles: the first wins, the second fails and reads back the first."""
    bench = MgtBench(dut, "b2b")
    await bench.start()
    rng = bench.rng
    pairs = [(PORT_OWNER, M1, M2), (ntf(3, 0), M2, M1), (DEV_ID, 0x0AA, 0x0BB)]
    for addr, first, second in pairs:
        bench.queue(Request(rng, CWRITE, addr, first, mgr=first))
        bench.queue(Request(rng, CWRITE, addr, second, mgr=second))
        await bench.wait_idle()
    edges = bench.sent_edges
    if len(edges) != 6 or any(edges[i + 1] - edges[i] != 1 for i in (0, 2, 4)):
        raise BenchError(f"claims did not arrive back to back: cycles {edges}")
    bench.check()
    owner = bench.expected[1][1] >> 256
    if owner != M1:
        raise BenchError(f"second claim read back {owner:#x}, not the first owner")


@watchdog(20000)
async def four_with_backpressure(dut):
    """Four requests arrive back to back while tx_pack holds ready low; all
    four execute, are answered in order, and each slot is freed only when
    its response is taken."""
    bench = MgtBench(dut, "four")
    await bench.start()
    rng = bench.rng
    bench.csr_delay = (0, 3)
    bench.csr_latency = (1, 6)
    for round_index in range(6):
        bench.stall = 80
        for index in range(4):
            op = rng.choice([READ, WRITE, CWRITE])
            addr = rng.choice([TMO_TICK, ntf(index, 1), PORT_OWNER])
            bench.queue(Request(rng, op, addr, rng.getrandbits(24), mgr=M1))
        before = len(bench.responses)
        await FallingEdge(dut.clk)
        for _ in range(70):
            await FallingEdge(dut.clk)
        if len(bench.responses) != before or bench.frees != 4 * round_index:
            raise BenchError("a response was taken or a slot freed while tx_pack stalled")
        # Every operation finished during the stall, so the four responses
        # leave in consecutive cycles once tx_pack takes them
        bench.ready_chance = 1.0
        await bench.wait_idle()
        edges = [edge for edge, _ in bench.responses[before:]]
        if len(edges) != 4 or edges[-1] - edges[0] != 3:
            raise BenchError(f"responses after the stall left at cycles {edges}")
    bench.check()


@watchdog(20000)
async def other_opcodes(dut):
    """Notification acks are accepted silently, other opcodes are dropped and
    counted, packets the unpacker marked malformed are dropped uncounted."""
    bench = MgtBench(dut, "opcodes")
    await bench.start()
    rng = bench.rng
    bad = 0
    for index in range(40):
        choice = rng.choice([OPC_MGT_REQ, OPC_MGT_NTF_ACK, OPC_MGT_RSP, OPC_MGT_NTF, 0x00])
        request = Request(rng, READ, rng.choice([DEV_VENDOR, TMO_TICK]), mgr=M2, opcode=choice)
        if choice in (OPC_MGT_RSP, OPC_MGT_NTF):
            bad += 1
        bench.queue(request)
    bench.ready_chance = 0.5
    await bench.wait_idle()
    bench.check(bad=bad)


@watchdog(200000)
async def random_ops(dut):
    """Random operations of three managers on every test register and on
    unmapped addresses, random arrival gaps and random backpressure."""
    bench = MgtBench(dut, "random")
    await bench.start()
    rng = bench.rng
    bench.ready_chance = 0.6
    bench.gap_chance = 0.3
    bench.csr_delay = (0, 4)
    bench.csr_latency = (1, 8)
    addresses = sorted(REGISTERS) + UNMAPPED
    for _ in range(400):
        op = rng.choices([READ, WRITE, CWRITE, RESET, 4, 6], weights=[4, 3, 3, 3, 1, 1])[0]
        addr = rng.choice(addresses)
        mgr = rng.choice([M1, M2, M3])
        wdata = mgr if rng.random() < 0.5 else rng.getrandbits(32)
        if addr == DEV_ID and rng.random() < 0.5:
            wdata = rng.getrandbits(10)
        bench.queue(Request(rng, op, addr, wdata, mgr=mgr))
        if rng.random() < 0.05:
            bench.stall = rng.randint(10, 60)
    await bench.wait_idle(limit=40000)
    bench.check()
    dut._log.info(f"{len(bench.responses)} responses checked")


@watchdog(40000)
async def link_loss(dut):
    """A loss drops the requests still held without an answer and frees
    their slots. A response already offered to tx_pack is kept. Requests
    after the loss are answered normally."""
    bench = MgtBench(dut, "loss")
    await bench.start()
    rng = bench.rng
    offered = 0
    for round_index in range(8):
        # tx_pack stalls across the loss, so at most the offered response
        # survives it
        bench.stall = 100
        before_sent = len(bench.sent)
        before_responses = len(bench.responses)
        reads = [Request(rng, READ, rng.choice([DEV_VENDOR, TMO_TICK, ntf(0, 5)]), mgr=M1)
                 for _ in range(4)]
        expected_reads = []
        for request in reads:
            status, value = bench.expect_model.apply(request.op, request.addr, 0, request.mgr)
            expected_reads.append(request.response(status, value, bench.node_id()))
            bench.to_send.append(request)
        for _ in range(rng.randint(5, 25)):
            await FallingEdge(dut.clk)
        dut.lnk_loss.value = 1
        await FallingEdge(dut.clk)
        dut.lnk_loss.value = 0
        await bench.wait_idle()
        got = [msg for _, msg in bench.responses[before_responses:]]
        offered += len(got)
        if len(got) > 1 or got != expected_reads[: len(got)]:
            raise BenchError("responses across a loss are not an in-order prefix:\n" +
                             "\n".join(describe(msg) for msg in got))
        if bench.frees != len(bench.sent) or len(bench.sent) - before_sent != 4:
            raise BenchError("slots not freed across a loss")
        # The same reads after the loss
        base = len(bench.responses)
        for request in reads:
            again = Request(rng, READ, request.addr, mgr=M2)
            status, value = bench.expect_model.apply(READ, again.addr, 0, M2)
            bench.to_send.append(again)
            expected_reads.append(again.response(status, value, bench.node_id()))
        await bench.wait_idle()
        got = [msg for _, msg in bench.responses[base:]]
        if got != expected_reads[4:]:
            raise BenchError("requests after a loss were not answered")
    if offered == 0:
        raise BenchError("no response was on offer at any loss")


@watchdog(40000)
async def reset_mid_traffic(dut):
    """rst_n of the agent and the registers in the middle of requests, with
    a request in the first cycle after reset. Responses before the reset are
    an in-order prefix, and after it every request is answered against the
    reset register values."""
    bench = MgtBench(dut, "reset")
    await bench.start()
    rng = bench.rng
    bench.ready_chance = 0.5
    addresses = [TMO_TICK, PORT_OWNER, DEV_ID, ntf(1, 0), ntf(2, 2), DEV_VENDOR]
    for round_index in range(6):
        for _ in range(6):
            op = rng.choice([READ, WRITE, CWRITE, RESET])
            bench.queue(Request(rng, op, rng.choice(addresses), rng.getrandbits(20),
                                mgr=rng.choice([M1, M2])))
        for _ in range(rng.randint(5, 40)):
            await FallingEdge(dut.clk)
        bench.hold = True
        dut.unpk_mgt_valid.value = 0
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        got = [msg for _, msg in bench.responses]
        want = [response for _, response in bench.expected]
        if got != want[: len(got)]:
            raise BenchError("responses before the reset are not an in-order prefix")
        bench.new_session()
        dut.rst_n.value = 1
        bench.send_now(Request(rng, rng.choice([READ, CWRITE]), rng.choice(addresses),
                               rng.getrandbits(20), mgr=M3))
        await FallingEdge(dut.clk)
        dut.unpk_mgt_valid.value = 0
        bench.hold = False
        for _ in range(5):
            op = rng.choice([READ, WRITE, CWRITE, RESET])
            bench.queue(Request(rng, op, rng.choice(addresses), rng.getrandbits(20), mgr=M3))
        await bench.wait_idle()
        bench.check()
