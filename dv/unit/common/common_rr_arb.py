# ============================================================================
# common_rr_arb.py : dsl_rr_arb against a round-robin pointer model
# ============================================================================

from cocotb.triggers import FallingEdge, ReadOnly

from common_util import make_rng, reset, start_clock, watchdog


def model_grant(req, pointer, requesters):
    for step in range(requesters):
        index = (pointer + step) % requesters
        if (req >> index) & 1:
            return index
    return None


@watchdog(25000)
async def random_requests(dut):
    requesters = len(dut.req)
    rng = make_rng("random")
    dut.req.value = 0
    dut.accept.value = 0
    await start_clock(dut)
    await reset(dut)

    pointer = 0
    grants = [0] * requesters
    for phase_prob, accept_prob in [(0.5, 0.8), (0.9, 0.5), (0.2, 1.0), (1.0, 1.0)]:
        for _ in range(4000):
            await FallingEdge(dut.clk)
            req = 0
            for index in range(requesters):
                req |= int(rng.random() < phase_prob) << index
            accept = rng.random() < accept_prob
            dut.req.value = req
            dut.accept.value = int(accept)

            await ReadOnly()
            winner = model_grant(req, pointer, requesters)
            expected = 0 if winner is None else 1 << winner
            got = int(dut.grant.value)
            assert got == expected, f"req {req:#x} pointer {pointer}: grant {got:#x}, expected {expected:#x}"
            if accept and winner is not None:
                pointer = (winner + 1) % requesters
                grants[winner] += 1
    assert min(grants) > 0, f"some requester never won: {grants}"
