# =============================================================================
# test_rtx_behind_nak.py : ACK records picked behind a passing NAK
# =============================================================================

import cocotb

from test_rtx import (
    SYN_NAK_SEQ,
    WQE_SEND,
    Bench,
    Requester,
    TrackingModel,
    check_all_completed,
    replay,
    set_live_psn,
)

# cycles between the NAK and the ACK record of another QP, tried in turn
DELAYS = range(40)
WALK_MESSAGES = 4


async def restart(bench):
    """Reset the unit and its model, and post Sends on three QPs."""
    for channel in bench.channels:
        channel.queue.clear()
    bench.model = TrackingModel()
    bench.got = {}
    bench.credits = 0
    bench.rewinds = []
    bench.holds = []
    bench.stats = dict.fromkeys(bench.stats, 0)
    walker = Requester(bench, 20, 0, 3000)
    naked = Requester(bench, 6, 1, 500)
    other = Requester(bench, 10, 2, 900)
    requesters = [walker, naked, other]
    for requester in requesters:
        requester.configure()
    await bench.reset(3)
    await bench.run(5)
    wqes = []
    for requester in requesters:
        for _ in range(WALK_MESSAGES):
            first = requester.psn
            requester.message(WQE_SEND, 1)
            if requester is naked:
                wqes.append((WQE_SEND, first, first, bench.iss.queue[-1]["slots"]))
    await bench.drain(2000)
    set_live_psn(bench, 6, naked.psn)
    return requesters, wqes


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_ack_in_row_stage_at_nak(dut):
    """A sequence error NAK waits behind an ACK record's walk, and an ACK record of another QP
    is offered a little later each time until it is in the row stage when the NAK passes.
    That record is cancelled there, and applies only once, after the NAK's recovery."""
    bench = Bench(dut, 58)
    await bench.start()
    for delay in DELAYS:
        (walker, naked, other), wqes = await restart(bench)
        bench.ack.queue.append({"qpn": 20, "psn": walker.psn - 1})
        bench.ack.queue.append({"qpn": 6, "psn": 502, "syndrome": SYN_NAK_SEQ})
        met = False
        for cycle in range(200):
            if cycle == delay:
                bench.ack.queue.append({"qpn": 10, "psn": 900})
            await bench.run(1)
            met = met or bool(int(dut.ack_cancel.value) and int(dut.c_bound.value))
            if bench.rewinds:
                break
        assert bench.rewinds == [(6, (502, 2, 0, 2))], f"rewinds {bench.rewinds}"
        if met:
            break
    assert met, "no ACK record was in the row stage when the NAK passed"
    dut._log.info("ACK record offered %d cycles after the NAK met its cancel in the row stage", delay)

    await bench.drain(2000)
    assert bench.got == {20: WALK_MESSAGES, 6: 2, 10: 1}, f"completions {bench.got}"
    replay(naked, wqes, bench.rewinds[-1][1])
    await bench.run(30)
    bench.ack.queue.append({"qpn": 6, "psn": naked.psn - 1})
    bench.ack.queue.append({"qpn": 10, "psn": other.psn - 1})
    await bench.drain(2000)
    check_all_completed(bench, [walker, naked, other])
    assert bench.stats["nak_seq"] == 1 and len(bench.holds) == 2
