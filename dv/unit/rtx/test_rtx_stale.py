# =============================================================================
# test_rtx_stale.py : NAKs past a Read that a rewind left unsent
# =============================================================================

import cocotb

from test_rtx import (
    CST_REMOTE_ACCESS,
    CST_RETRY_EXCEEDED,
    ISS_HOLD_ACK,
    ISS_MESSAGE,
    ISS_REPLAY,
    PSN_MOD,
    QPS_RTS,
    SYN_NAK_ACCESS,
    SYN_NAK_SEQ,
    SYN_RNR,
    WQE_READ,
    WQE_SEND,
    WQE_WRITE,
    Bench,
    Outcome,
    Requester,
    check_all_completed,
    psn_add,
    psn_diff,
    replay,
)
from test_rtx_empty import EmptyListModel, wait_rewind

# one NAK of each kind, as the responder sends them for a lost request packet
STALE_KINDS = (SYN_NAK_SEQ, SYN_RNR | 3, SYN_NAK_ACCESS)

# a Read of one response, a Send of three packets and an inline Write
PLAN = ((WQE_READ, 1), (WQE_SEND, 3), (WQE_WRITE, 1))

NAK_STATS = ("nak_seq", "nak_rnr", "nak_remote_access", "nak_invalid_req", "nak_remote_op",
             "drop_window", "drop_state", "timeout", "rnr_wait")


class UnsentReadModel(EmptyListModel):
    """Tracking model in which a Read that a rewind left unsent owes its response at the live PSN.

    A rewind whose head message is a Read marks the QP until its next tracked record. A NAK that
    passes its check and lies past the live PSN of a marked QP is out of order, so it is dropped
    and not counted.
    """

    def rewind(self, qp, live_psn, pmtu, start_replay=False, wqe_of_ctx=0):
        head = qp.messages[0] if qp.messages else None
        outcome = super().rewind(qp, live_psn, pmtu, start_replay, wqe_of_ctx)
        if head is not None:
            qp.unsent = head.op == WQE_READ
        return outcome

    def issue(self, kind, qpn, wqe_idx=0, slots=1, op=0, first=0, last=0, done=1):
        super().issue(kind, qpn, wqe_idx, slots, op, first, last, done)
        if kind != ISS_HOLD_ACK and (kind != ISS_REPLAY or op == WQE_READ):
            self.qps[qpn].unsent = False

    def stale(self, qp, psn, syndrome):
        if qp is None or qp.state != QPS_RTS or qp.rnr_wait or not self.in_window(qp, psn):
            return False
        if syndrome == SYN_NAK_SEQ and qp.nak_psn == psn:
            return False
        return getattr(qp, "unsent", False) and psn_diff(psn, qp.una) > psn_diff(qp.live, qp.una)

    def nak_check(self, qpn, psn, syndrome):
        if self.stale(self.qps.get(qpn), psn, syndrome):
            return True
        return super().nak_check(qpn, psn, syndrome)

    def recover(self, event, context, live_psn, wqe_of_ctx, pmtu, posted):
        qpn = event["qpn"]
        qp = self.qps.get(qpn)
        if event["kind"] == "nak" and self.stale(qp, event["psn"], event["syndrome"]):
            return Outcome("drop", qpn)
        outcome = super().recover(event, context, live_psn, wqe_of_ctx, pmtu, posted)
        if outcome.kind in ("error", "reset"):
            qp.unsent = False
        return outcome


class ContextBench(Bench):
    """Bench that also counts the QP context requests."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.model = UnsentReadModel()
        self.requests = 0

    def sample(self):
        dut = self.dut
        if int(dut.qpc_req_valid.value) and int(dut.qpc_req_ready.value):
            self.requests += 1
        return super().sample()

    def snapshot(self):
        stats = {name: self.stats[name] for name in NAK_STATS}
        return len(self.holds), self.requests, len(self.flushes), stats, self.counters()


# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------


async def start_qp(bench, qpn, psn, plan=PLAN, retry_cnt=7):
    """Configure a QP, post the planned WQEs and send every packet of them."""
    qp = Requester(bench, qpn, qpn % 32, psn)
    qp.retry_cnt = retry_cnt
    qp.configure()
    await bench.run(5)
    wqes = qp.messages(plan)
    await bench.drain(400)
    return qp, wqes


async def expect_rewind(bench, record=None, fire=None):
    """Offer an ACK or NAK record, or an ACK timeout, and wait for the rewind it makes."""
    count = len(bench.rewinds)
    if record:
        bench.ack.queue.append(record)
    if fire is not None:
        bench.fire(fire)
    rewind = await wait_rewind(bench, count + 1)
    outcome = bench.outcomes[-1]
    assert outcome.kind == "rewind", f"expected a rewind, got {outcome}"
    await bench.drain(400)
    return rewind, outcome


async def expect_dropped_at_check(bench, qpn, psn, syndrome):
    """The NAK is dropped at its check: no hold, no context access, no flush and no count."""
    before = bench.snapshot()
    outcomes = len(bench.outcomes)
    bench.ack.queue.append({"qpn": qpn, "psn": psn, "syndrome": syndrome})
    held = await bench.run(300, stop=lambda: len(bench.holds) > before[0])
    assert not held, f"NAK {syndrome:#x} of QP {qpn} at PSN {psn} took a hold"
    await bench.drain(400)
    kinds = [outcome.kind for outcome in bench.outcomes[outcomes:]]
    assert kinds == ["drop"], f"NAK {syndrome:#x} of QP {qpn} at PSN {psn}: outcomes {kinds}"
    after = bench.snapshot()
    assert after == before, f"NAK {syndrome:#x} of QP {qpn} at PSN {psn}: {before} became {after}"


async def nak_behind_timeout(bench, qp, psn):
    """An ACK timeout of the QP waits 30 cycles for its hold while a sequence NAK at psn passes its
    check. The timeout rewinds, and the NAK's recovery job is then released with no context
    access, no flush and no count. Returns the snapshot from before the timeout."""
    marks = []
    bench.on_outcome = lambda o: marks.append((o.kind, bench.requests, len(bench.flushes)))

    before = bench.snapshot()
    bench.hold_delay = (30, 30)
    bench.fire(qp.qpn)
    held = await bench.run(100, stop=lambda: qp.qpn in bench.held)
    assert held, "the timeout took no hold"
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "syndrome": SYN_NAK_SEQ})
    select = bench.dut.u_pick.u_select
    passed = await bench.run(25, stop=lambda: int(select.nak_passed.value))
    assert passed and not bench.outcomes, "the NAK did not pass its check ahead of the timeout"

    done = await bench.run(1000, stop=lambda: len(marks) == 2)
    assert done, f"recoveries ended: {marks}"
    bench.hold_delay = (0, 12)
    await bench.drain(400)
    requests, flushes = before[1], before[2]
    assert marks == [("rewind", requests + 2, flushes + 1), ("drop", requests + 2, flushes + 1)]
    stats = dict(before[3], timeout=before[3]["timeout"] + 1)
    assert bench.snapshot()[3] == stats, f"counts {bench.snapshot()[3]}, expected {stats}"
    assert bench.counters() == before[4], f"counters {before[4]} became {bench.counters()}"
    bench.on_outcome = None
    return before


def send_read(bench, qp, wqes, index=0):
    """The segmenter sends the Read request again from its first PSN."""
    op, first, last, slots = wqes[index]
    assert op == WQE_READ
    bench.iss.queue.append({"kind": ISS_MESSAGE, "qpn": qp.qpn, "wqe_idx": index, "slots": slots,
                            "wqe_op": WQE_READ, "first_psn": first, "last_psn": last, "done": 1})


async def finish(bench, qp, wqes, rewind, horizon, responses):
    """Send everything again from the rewind, answer the Read and acknowledge the rest."""
    replay(qp, wqes, rewind, horizon=horizon)
    await bench.drain(400)
    for psn in responses:
        bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "is_rd_rsp": 1, "bth_opcode": 0x0D})
    await bench.drain(400)
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(qp.psn, -1)})
    await bench.drain(2000)
    check_all_completed(bench, [qp])


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_after_implied(dut):
    """A Read at p, a Send at p + 1 to p + 3 and a Write at p + 4 with one retry. The Read's
    response and the Send packet p + 2 are lost, so the ACK of p + 1 raises an implied sequence
    error that rewinds to the Read and leaves nothing tracked. The responder's NAK at p + 2,
    of each kind in turn, is then past the Read's expected response and is dropped at its check
    with no count. Every WQE completes with SUCCESS once the Read is answered."""
    bench = ContextBench(dut, 91)
    await bench.start()
    for index, syndrome in enumerate(STALE_KINDS):
        base = (PSN_MOD - 2, 1002, 70)[index]
        qp, wqes = await start_qp(bench, 30 + index, base, retry_cnt=1)

        rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 1)})
        assert outcome.implied and outcome.psn == base and not outcome.kept
        assert outcome.replay and outcome.horizon == psn_add(base, 5)

        await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 2), syndrome)
        await finish(bench, qp, wqes, rewind, outcome.horizon, [base])
    assert bench.stats["nak_seq"] == 3 and not bench.model.errors


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_naks_after_timeout(dut):
    """A timeout rewinds the same messages to the Read across the PSN wrap. A sequence, an RNR
    and a remote access NAK past the live PSN follow one another and are dropped at their checks.
    The retry count is left alone, so with two retries the Read, sent again and timed out again,
    still rewinds rather than moving the QP to error."""
    bench = ContextBench(dut, 92)
    await bench.start()
    base = PSN_MOD - 2
    qp, wqes = await start_qp(bench, 40, base, retry_cnt=2)

    rewind, outcome = await expect_rewind(bench, fire=qp.qpn)
    assert outcome.timeout and outcome.psn == base and not outcome.kept
    assert outcome.horizon == psn_add(base, 5)

    before = bench.snapshot()
    outcomes = len(bench.outcomes)
    for offset, syndrome in zip((2, 3, 4), STALE_KINDS):
        bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(base, offset),
                                "syndrome": syndrome})
    held = await bench.run(300, stop=lambda: len(bench.holds) > before[0])
    assert not held, f"a NAK past the unsent Read took a hold: {bench.holds[before[0]:]}"
    await bench.drain(400)
    assert [o.kind for o in bench.outcomes[outcomes:]] == ["drop"] * 3
    assert bench.snapshot() == before, f"{before} became {bench.snapshot()}"

    send_read(bench, qp, wqes)
    await bench.drain(400)
    rewind, outcome = await expect_rewind(bench, fire=qp.qpn)
    assert outcome.timeout and outcome.psn == base and outcome.discarded == 1
    assert not bench.model.errors
    await finish(bench, qp, wqes, rewind, outcome.horizon, [base])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_checked_before_timeout(dut):
    """A sequence NAK at p + 2 passes its check while the Read is still tracked, behind an ACK
    timeout of its QP that waits for its hold. The timeout rewinds to the Read and leaves
    nothing tracked, so the NAK's recovery job finds it past the unsent Read and releases the
    QP with no context access, no flush and no count."""
    bench = ContextBench(dut, 93)
    await bench.start()
    base = 3002
    qp, wqes = await start_qp(bench, 50, base, retry_cnt=1)
    before = await nak_behind_timeout(bench, qp, psn_add(base, 2))
    assert len(bench.holds) == before[0] + 4

    await finish(bench, qp, wqes, bench.rewinds[0][1], bench.outcomes[0].horizon, [base])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_nak_at_live_of_unsent_read(dut):
    """After an implied sequence error has rewound to the Read, a sequence NAK at the live PSN,
    which is the Read's expected response, still rewinds the empty list and spends a retry. The
    Read stays unsent, so a NAK past it is still dropped, and a timeout once the Read has been
    sent again finds no retry left."""
    bench = ContextBench(dut, 94)
    await bench.start()
    base = 5002
    qp, wqes = await start_qp(bench, 60, base, retry_cnt=2)
    await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 1)})

    holds = len(bench.holds)
    requests = bench.requests
    stats = dict(bench.stats)
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": base,
                                                  "syndrome": SYN_NAK_SEQ})
    assert rewind == (base, 0, 0, 0) and not outcome.implied and outcome.replay
    assert len(bench.holds) == holds + 2 and bench.requests == requests + 2
    assert bench.stats["nak_seq"] == stats["nak_seq"] + 1

    await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 3), SYN_NAK_SEQ)

    send_read(bench, qp, wqes)
    await bench.drain(400)
    bench.fire(qp.qpn)
    await bench.drain(2000)
    assert bench.model.errors == [(qp.qpn, CST_RETRY_EXCEEDED, base)]
    assert bench.err_events == bench.model.errors
    check_all_completed(bench, [qp])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_nak_past_read_behind_send(dut):
    """A timeout rewinds a Send at p and p + 1, a Read at p + 2 and a Write at p + 3 to the Send,
    which leaves the Read unsent behind it. A remote access NAK at p + 3 is acted on as before:
    the QP moves to error with the send state's WQE, the Send, as the cause."""
    bench = ContextBench(dut, 95)
    await bench.start()
    base = 7000
    plan = ((WQE_SEND, 2), (WQE_READ, 1), (WQE_WRITE, 1))
    qp, _ = await start_qp(bench, 70, base, plan)

    _, outcome = await expect_rewind(bench, fire=qp.qpn)
    assert outcome.psn == base and outcome.horizon == psn_add(base, 4)
    stats = dict(bench.stats)
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(base, 3), "syndrome": SYN_NAK_ACCESS})
    await bench.drain(2000)
    assert bench.outcomes[-1].kind == "error" and bench.outcomes[-1].idx == 0
    assert bench.model.errors == [(qp.qpn, CST_REMOTE_ACCESS, psn_add(base, 3))]
    assert bench.err_events == bench.model.errors
    assert bench.stats["nak_remote_access"] == stats["nak_remote_access"] + 1
    check_all_completed(bench, [qp])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_read_sent_again_clears_unsent(dut):
    """Once the Read's request is sent again it is tracked, and a NAK past its expected response
    is found by the walk. While records are ignored after an implied sequence error, the NAK
    takes its hold and is released with no effect. After a sequence NAK rewind to the Read,
    which ignores nothing, the NAK raises an implied sequence error, counted once."""
    bench = ContextBench(dut, 96)
    await bench.start()

    # ignored after an implied sequence error
    base = 9002
    qp, wqes = await start_qp(bench, 80, base)
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 1)})
    assert outcome.implied
    send_read(bench, qp, wqes)
    await bench.drain(400)
    before = bench.snapshot()
    outcomes = len(bench.outcomes)
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(base, 2), "syndrome": SYN_NAK_SEQ})
    await bench.drain(2000)
    assert [o.kind for o in bench.outcomes[outcomes:]] == ["drop"]
    holds, requests, flushes, stats, _ = bench.snapshot()
    assert (holds, requests, flushes, stats) == (before[0] + 2, before[1], before[2], before[3])
    await finish(bench, qp, wqes, (psn_add(base, 1), 1, 0, 0), outcome.horizon, [base])

    # an implied sequence error where nothing is ignored
    base = 11002
    qp, wqes = await start_qp(bench, 90, base, plan=((WQE_READ, 1), (WQE_SEND, 2)))
    seq = bench.stats["nak_seq"]
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": base,
                                                  "syndrome": SYN_NAK_SEQ})
    assert outcome.psn == base and not outcome.replay and not outcome.kept
    replay(qp, wqes, rewind)
    await bench.drain(400)
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 2),
                                                  "syndrome": SYN_NAK_SEQ})
    assert outcome.implied and outcome.psn == base and outcome.horizon == psn_add(base, 3)
    assert bench.stats["nak_seq"] == seq + 2

    # the rewind left the Read unsent again
    await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 1), SYN_RNR | 3)
    await finish(bench, qp, wqes, rewind, outcome.horizon, [base])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_rewind_into_read_range(dut):
    """A Read of PSNs p to p + 3 whose response p + 2 is lost is rewound into its response range
    by an implied sequence error, and its entry is kept. A sequence NAK at the expected response
    p + 2 still rewinds and spends a retry. Once the rest of the Read is requested again, a NAK
    past its expected response is found by the walk and ignored, and every WQE completes."""
    bench = ContextBench(dut, 97)
    await bench.start()
    base = 13002
    plan = ((WQE_READ, 4), (WQE_SEND, 2), (WQE_WRITE, 1))
    qp, wqes = await start_qp(bench, 100, base, plan, retry_cnt=3)
    for psn in (base, psn_add(base, 1)):
        bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "is_rd_rsp": 1, "bth_opcode": 0x0D})
    await bench.drain(400)

    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 4)})
    assert outcome.implied and outcome.kept and rewind == (psn_add(base, 2), 0, 512, 5)
    horizon = outcome.horizon
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 2),
                                                  "syndrome": SYN_NAK_SEQ})
    assert outcome.kept and not outcome.implied and rewind == (psn_add(base, 2), 0, 512, 0)

    replay(qp, wqes, rewind, horizon=horizon)
    await bench.drain(400)
    before = bench.snapshot()
    outcomes = len(bench.outcomes)
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(base, 5), "syndrome": SYN_NAK_SEQ})
    await bench.drain(2000)
    assert [o.kind for o in bench.outcomes[outcomes:]] == ["drop"]
    assert bench.snapshot()[:4] == (before[0] + 2,) + before[1:4]

    for psn in (psn_add(base, 2), psn_add(base, 3)):
        bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "is_rd_rsp": 1, "bth_opcode": 0x0D})
    await bench.drain(400)
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(qp.psn, -1)})
    await bench.drain(2000)
    check_all_completed(bench, [qp])
    assert not bench.model.errors


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_after_rewind_into_read_range(dut):
    """The case of the first test with a Read of PSNs p to p + 3 whose response p + 2 is lost.
    The ACK of p + 4 raises an implied sequence error that rewinds into the Read's response
    range, which keeps its entry, and the QP has no retry left. The responder's NAK at p + 5,
    sent for a lost Send packet, is past the Read's expected response p + 2, so it is ignored
    with no hold and no count, and the QP stays in RTS until the Read is answered."""
    bench = ContextBench(dut, 98)
    await bench.start()
    base = 15002
    plan = ((WQE_READ, 4), (WQE_SEND, 2), (WQE_WRITE, 1))
    for index, syndrome in enumerate(STALE_KINDS):
        qp, wqes = await start_qp(bench, 110 + index, base, plan, retry_cnt=1)
        for psn in (base, psn_add(base, 1)):
            bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "is_rd_rsp": 1,
                                    "bth_opcode": 0x0D})
        await bench.drain(400)
        rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 4)})
        assert outcome.implied and outcome.kept and outcome.psn == psn_add(base, 2)

        await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 5), syndrome)
        await finish(bench, qp, wqes, rewind, outcome.horizon,
                     [psn_add(base, 2), psn_add(base, 3)])
    assert not bench.model.errors


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_checked_before_timeout_into_read_range(dut):
    """The case of the third test with a Read of PSNs p to p + 3 whose responses p and p + 1 have
    arrived. A sequence NAK at p + 5 passes its check behind an ACK timeout that rewinds into the
    Read's response range and keeps its entry. The NAK's recovery job finds it past the Read's
    expected response p + 2 and releases the QP with no context access, no flush and no count."""
    bench = ContextBench(dut, 99)
    await bench.start()
    base = 17002
    plan = ((WQE_READ, 4), (WQE_SEND, 2), (WQE_WRITE, 1))
    qp, wqes = await start_qp(bench, 120, base, plan, retry_cnt=1)
    for psn in (base, psn_add(base, 1)):
        bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "is_rd_rsp": 1, "bth_opcode": 0x0D})
    await bench.drain(400)
    await nak_behind_timeout(bench, qp, psn_add(base, 5))
    assert bench.outcomes[0].kept and bench.outcomes[0].psn == psn_add(base, 2)

    await finish(bench, qp, wqes, bench.rewinds[0][1], bench.outcomes[0].horizon,
                 [psn_add(base, 2), psn_add(base, 3)])
    assert not bench.model.errors
