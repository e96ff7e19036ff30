# =============================================================================
# test_rtx_window.py : records cut back to the live PSN
# =============================================================================

import cocotb

from test_rtx import (
    ISS_MESSAGE,
    ISS_REPLAY,
    CST_REMOTE_ACCESS,
    SYN_NAK_ACCESS,
    SYN_NAK_SEQ,
    WQE_SEND,
    WQE_WRITE,
    Bench,
    Requester,
    TrackingModel,
    check_all_completed,
    psn_add,
    replay,
    set_live_psn,
)

QPN = 7
CQN = 2

# cycles from the remote access NAK to the ACK timer fire, tried in turn
FIRE_DELAYS = range(0, 24, 3)


async def restart(bench, plan):
    """Reset the unit and its model, then track the planned messages of one QP."""
    for channel in bench.channels:
        channel.queue.clear()
    bench.model = TrackingModel()
    bench.requesters = {}
    bench.contexts = {}
    bench.got = {}
    bench.credits = 0
    bench.rewinds = []
    bench.outcomes = []
    bench.holds = []
    bench.err_events = []
    bench.stats = dict.fromkeys(bench.stats, 0)
    qp = Requester(bench, QPN, CQN, 0)
    qp.configure()
    await bench.reset(3)
    await bench.run(5)
    wqes = qp.messages(plan)
    await bench.drain(400)
    set_live_psn(bench, QPN, qp.psn)
    return qp, wqes


async def wait_rewinds(bench, count, limit=1500):
    done = await bench.run(limit, stop=lambda: len(bench.rewinds) >= count)
    assert done, f"{len(bench.rewinds)} of {count} recoveries ended: {bench.rewinds}"


async def finish(bench, qp, wqes):
    """The segmenter sends the rewound messages again, and the peer acknowledges all."""
    replay(qp, wqes, bench.rewinds[-1][1])
    await bench.run(30)
    set_live_psn(bench, QPN, qp.psn)
    bench.ack.queue.append({"qpn": QPN, "psn": psn_add(qp.psn, -1)})
    await bench.drain(2000)
    check_all_completed(bench, [qp])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_naks_back_to_back(dut):
    """Sequence NAKs at 2 and 3 in consecutive cycles, inside a Write of PSNs 0 to 5 with a
    Send at 6. The second is cut back to the live PSN 2 that the first left, so it acknowledges
    nothing and leaves the send state at 2."""
    bench = Bench(dut, 71)
    await bench.start()
    qp, wqes = await restart(bench, [(WQE_WRITE, 6), (WQE_SEND, 1)])

    bench.ack.queue.append({"qpn": QPN, "psn": 2, "syndrome": SYN_NAK_SEQ})
    bench.ack.queue.append({"qpn": QPN, "psn": 3, "syndrome": SYN_NAK_SEQ})
    await wait_rewinds(bench, 2)
    await bench.run(40)
    assert bench.rewinds == [(QPN, (2, 0, 512, 5)), (QPN, (2, 0, 512, 0))], bench.rewinds
    assert bench.credits == 7, f"{bench.credits} credits back for 7 taken"
    assert bench.stats["nak_seq"] == 2
    await finish(bench, qp, wqes)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_ack_past_live(dut):
    """After a sequence NAK rewinds to 2 inside the Write, an ACK of PSN 4, which has not been
    sent again, acknowledges nothing and returns no credit."""
    bench = Bench(dut, 72)
    await bench.start()
    qp, wqes = await restart(bench, [(WQE_WRITE, 6), (WQE_SEND, 1)])

    bench.ack.queue.append({"qpn": QPN, "psn": 2, "syndrome": SYN_NAK_SEQ})
    await wait_rewinds(bench, 1)
    bench.ack.queue.append({"qpn": QPN, "psn": 4})
    await bench.drain(400)
    assert bench.credits == 7, f"{bench.credits} credits back for 7 taken"
    assert bench.got.get(QPN, 0) == 0
    assert bench.stats["drop_window"] == 0
    await finish(bench, qp, wqes)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_access_nak_meets_timeout(dut):
    """A remote access NAK at PSN 1 of a Send (PSNs 0 and 1, a Write at 2 to 4) and an ACK
    timeout of the QP, in either order. The Send completes with REMOTE_ACCESS_ERROR and the
    error is logged, also when the timeout has emptied the list first."""
    bench = Bench(dut, 73)
    await bench.start()
    orders = set()
    for delay in FIRE_DELAYS:
        qp, wqes = await restart(bench, [(WQE_SEND, 2), (WQE_WRITE, 3)])
        bench.ack.queue.append({"qpn": QPN, "psn": 1, "syndrome": SYN_NAK_ACCESS})
        await bench.run(delay)
        bench.fire(QPN)
        await bench.drain(3000)
        kinds = [outcome.kind for outcome in bench.outcomes]
        orders.add(tuple(kinds))
        assert kinds.count("error") == 1, f"fire after {delay} cycles: outcomes {kinds}"
        assert bench.err_events == [(QPN, CST_REMOTE_ACCESS, 1)], bench.err_events
        assert bench.got.get(QPN, 0) == 2
        assert bench.credits == 5, f"{bench.credits} credits back for 5 taken"
        check_all_completed(bench, [qp])
    assert ("rewind", "error") in orders, f"the timeout never acted first: {orders}"
    assert ("error", "drop") in orders, f"the NAK never acted first: {orders}"



@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_cut_nak_follows_live(dut):
    """A timeout rewinds a Send (PSNs 0 and 1) and a Write (2 to 4) and starts a replay to 5.
    A sequence NAK at 2 is checked while the live PSN is 1, and PSN 1 is sent again before its
    recovery runs. The recovery is cut against the live PSN as it then stands, so it retires the
    Send and leaves the send state at 2, with nothing resent."""
    bench = Bench(dut, 74)
    await bench.start()
    qp, wqes = await restart(bench, [(WQE_SEND, 2), (WQE_WRITE, 3)])
    bench.fire(QPN)
    await wait_rewinds(bench, 1)
    assert bench.rewinds[-1] == (QPN, (0, 0, 0, 5)), bench.rewinds

    send = {"qpn": QPN, "wqe_idx": 0, "slots": wqes[0][3], "wqe_op": WQE_SEND, "done": 1}
    bench.iss.queue.append(dict(send, kind=ISS_MESSAGE, first_psn=0, last_psn=1))
    await bench.run(20)
    bench.hold_delay = (30, 30)
    holds = len(bench.holds)
    bench.ack.queue.append({"qpn": QPN, "psn": 2, "syndrome": SYN_NAK_SEQ})
    done = await bench.run(200, stop=lambda: len(bench.holds) > holds)
    assert done, "NAK took no hold"
    bench.iss.queue.append(dict(send, kind=ISS_REPLAY, first_psn=1, last_psn=1))
    await wait_rewinds(bench, 2)
    assert bench.rewinds[-1] == (QPN, (2, 1, 0, 0)), bench.rewinds
    assert bench.got.get(QPN, 0) == 1

    bench.hold_delay = (0, 12)
    replay(qp, wqes, bench.rewinds[-1][1], horizon=5)
    await bench.run(30)
    set_live_psn(bench, QPN, qp.psn)
    bench.ack.queue.append({"qpn": QPN, "psn": psn_add(qp.psn, -1)})
    await bench.drain(2000)
    check_all_completed(bench, [qp])
