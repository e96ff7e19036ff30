# =============================================================================
# test_rtx_stale.py : NAKs past a Read that a rewind left unsent
# =============================================================================

from collections import deque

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
    TMR_RNR,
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
    """Tracking model in which a Read that a rewind left unsent owes its response at its own
    first PSN.

    A rewind whose head message is a Read marks the QP until its next tracked record. Every other
    Read entry that a rewind frees stays incomplete, untracked, until its request is sent again
    from its first PSN. A NAK that passes its check is out of order when it lies past the live
    PSN of a marked QP, or past the first PSN of the oldest untracked Read while no tracked Read
    is incomplete. Such a NAK is not counted and only acknowledges the PSNs before the live PSN.
    With nothing to acknowledge it is dropped at its check.
    """

    def rewind(self, qp, live_psn, pmtu, start_replay=False, wqe_of_ctx=0):
        head = qp.messages[0] if qp.messages else None
        freed = [m.first for m in qp.messages if m.op == WQE_READ]
        outcome = super().rewind(qp, live_psn, pmtu, start_replay, wqe_of_ctx)
        if head is not None:
            qp.unsent = head.op == WQE_READ
            if outcome.kept and head.op == WQE_READ:
                freed = freed[1:]
        # a split Read is sent again from the first PSN of its WQE, so it owes one response there
        untracked = []
        for psn in freed + list(getattr(qp, "untracked", ())):
            if psn not in untracked:
                untracked.append(psn)
        qp.untracked = deque(untracked)
        return outcome

    def issue(self, kind, qpn, wqe_idx=0, slots=1, op=0, first=0, last=0, done=1):
        super().issue(kind, qpn, wqe_idx, slots, op, first, last, done)
        if kind == ISS_HOLD_ACK:
            return
        qp = self.qps[qpn]
        if kind != ISS_REPLAY or op == WQE_READ:
            qp.unsent = False
        untracked = getattr(qp, "untracked", None)
        if op == WQE_READ and untracked and untracked[0] == first:
            untracked.popleft()

    @staticmethod
    def tracked_read(qp):
        """A tracked Read entry still owes a response."""
        return any(m.op == WQE_READ and psn_diff(m.last, qp.una) < PSN_MOD // 2
                   for m in qp.messages)

    def stale(self, qp, psn, syndrome):
        if qp is None or qp.state != QPS_RTS or qp.rnr_wait or not self.in_window(qp, psn):
            return False
        if syndrome == SYN_NAK_SEQ and qp.nak_psn == psn:
            return False
        offset = psn_diff(psn, qp.una)
        if getattr(qp, "unsent", False) and offset > psn_diff(qp.live, qp.una):
            return True
        untracked = getattr(qp, "untracked", None)
        if not untracked or self.tracked_read(qp):
            return False
        return offset > psn_diff(untracked[0], qp.una)

    def nak_check(self, qpn, psn, syndrome):
        qp = self.qps.get(qpn)
        if self.stale(qp, psn, syndrome):
            return qp.una == qp.live
        return super().nak_check(qpn, psn, syndrome)

    def recover(self, event, context, live_psn, wqe_of_ctx, pmtu, posted):
        qpn = event["qpn"]
        qp = self.qps.get(qpn)
        if event["kind"] == "nak" and self.stale(qp, event["psn"], event["syndrome"]):
            self.ack_before(qp, qp.live)
            return Outcome("drop", qpn)
        outcome = super().recover(event, context, live_psn, wqe_of_ctx, pmtu, posted)
        if outcome.kind in ("error", "reset"):
            qp.unsent = False
            qp.untracked = deque()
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


async def start_qp(bench, qpn, psn, plan=PLAN, retry_cnt=7, max_rd=0):
    """Configure a QP, post the planned WQEs and send every packet of them."""
    qp = Requester(bench, qpn, qpn % 32, psn)
    qp.retry_cnt = retry_cnt
    qp.max_rd = max_rd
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


async def nak_behind_timeout(bench, qp, psn, syndrome=SYN_NAK_SEQ):
    """An ACK timeout of the QP waits 30 cycles for its hold while a NAK at psn passes its check.
    The timeout rewinds, and the NAK's recovery job is then released with no context access, no
    flush and no count. Returns the snapshot from before the timeout."""
    marks = []
    bench.on_outcome = lambda o: marks.append((o.kind, bench.requests, len(bench.flushes)))

    before = bench.snapshot()
    outcomes = len(bench.outcomes)
    bench.hold_delay = (30, 30)
    bench.fire(qp.qpn)
    held = await bench.run(100, stop=lambda: qp.qpn in bench.held)
    assert held, "the timeout took no hold"
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "syndrome": syndrome})
    select = bench.dut.u_pick.u_select
    passed = await bench.run(25, stop=lambda: int(select.nak_passed.value))
    assert passed and len(bench.outcomes) == outcomes, (
        "the NAK did not pass its check ahead of the timeout")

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


def respond(bench, qp, responses):
    """The responder answers the Read requests at these PSNs, one response each."""
    for psn in responses:
        bench.ack.queue.append({"qpn": qp.qpn, "psn": psn, "is_rd_rsp": 1, "bth_opcode": 0x0D})


def send_again(qp, wqes, start, stop, horizon, ring=0):
    """The segmenter sends WQEs start to stop - 1 of the plan again, from the first PSN of start.
    The plan's first WQE sits at ring index ring."""
    replay(qp, wqes[start:stop], (wqes[start][1], ring + start, 0, 0), horizon=horizon)


async def answer_again(bench, qp, wqes, start, stop, horizon, responses, ring=0, cycles=400):
    """Send WQEs start to stop - 1 again and answer the Read requests at these PSNs."""
    send_again(qp, wqes, start, stop, horizon, ring)
    await bench.drain(cycles)
    respond(bench, qp, responses)
    await bench.drain(cycles)


async def finish(bench, qp, wqes, rewind, horizon, responses):
    """Send everything again from the rewind, answer the Read and acknowledge the rest."""
    replay(qp, wqes, rewind, horizon=horizon)
    await bench.drain(400)
    respond(bench, qp, responses)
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
    which leaves the Read unsent behind it. The Read owes its response at p + 2, so a remote
    access NAK at p + 3 is dropped at its check with no hold and no count, and the QP stays in
    RTS. Every WQE completes with SUCCESS once everything is sent again and answered."""
    bench = ContextBench(dut, 95)
    await bench.start()
    base = 7000
    plan = ((WQE_SEND, 2), (WQE_READ, 1), (WQE_WRITE, 1))
    qp, wqes = await start_qp(bench, 70, base, plan)

    rewind, outcome = await expect_rewind(bench, fire=qp.qpn)
    assert outcome.timeout and outcome.psn == base and not outcome.kept
    assert outcome.horizon == psn_add(base, 4)

    await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 3), SYN_NAK_ACCESS)
    assert bench.model.qps[qp.qpn].state == QPS_RTS
    await finish(bench, qp, wqes, rewind, outcome.horizon, [psn_add(base, 2)])
    assert not bench.model.errors and not bench.err_events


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


# Send, Read and Write, the Read at p + 2
SEND_READ_WRITE = ((WQE_SEND, 2), (WQE_READ, 1), (WQE_WRITE, 1))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_naks_past_read_behind_send(dut):
    """The reported case on three QPs with one retry: a timeout rewinds a Send at p and p + 1, a
    Read at p + 2 and a Write at p + 3 to the Send. A sequence, an RNR and a remote access NAK at
    p + 3, one per QP, is past the unsent Read's expected response, so it is dropped at its check
    with no hold and no count. Every WQE completes once the Read is sent again and answered."""
    bench = ContextBench(dut, 101)
    await bench.start()
    for index, syndrome in enumerate(STALE_KINDS):
        base = (PSN_MOD - 3, 21000, 90)[index]
        qp, wqes = await start_qp(bench, 130 + index, base, SEND_READ_WRITE, retry_cnt=1)

        rewind, outcome = await expect_rewind(bench, fire=qp.qpn)
        assert outcome.timeout and outcome.psn == base and not outcome.kept
        assert outcome.horizon == psn_add(base, 4)

        await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 3), syndrome)
        await finish(bench, qp, wqes, rewind, outcome.horizon, [psn_add(base, 2)])
    assert bench.stats["timeout"] == 3 and not bench.model.errors


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_naks_past_read_behind_send_checked_before_timeout(dut):
    """The reported case with the NAK at p + 3 checked while the Read is still tracked, behind an
    ACK timeout of its QP that waits for its hold. The timeout rewinds to the Send and frees the
    Read's entry, so the NAK's recovery job finds it past the unsent Read and releases the QP with
    no context access, no flush and no count. One QP takes each kind of NAK."""
    bench = ContextBench(dut, 102)
    await bench.start()
    for index, syndrome in enumerate(STALE_KINDS):
        base = (PSN_MOD - 1, 23000, 400)[index]
        qp, wqes = await start_qp(bench, 140 + index, base, SEND_READ_WRITE, retry_cnt=1)
        before = await nak_behind_timeout(bench, qp, psn_add(base, 3), syndrome)
        assert len(bench.holds) == before[0] + 4
        outcome = bench.outcomes[-2]
        assert outcome.timeout and outcome.psn == base and not outcome.kept
        await finish(bench, qp, wqes, bench.rewinds[-2][1], outcome.horizon, [psn_add(base, 2)])
    assert not bench.model.errors


TWO_READS = ((WQE_SEND, 2), (WQE_READ, 1), (WQE_SEND, 2), (WQE_READ, 1), (WQE_WRITE, 1))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_past_second_read(dut):
    """A Send at p and p + 1, Read A at p + 2, a Send at p + 3 and p + 4, Read B at p + 5 and a
    Write at p + 6 are rewound to the first Send by a timeout. NAKs past A are dropped. Once A
    is sent again and answered, B is the oldest incomplete Read and NAKs past p + 5 are dropped,
    while a sequence NAK at p + 5 is not past it and rewinds to the live PSN, which leaves B
    unsent. Once B is sent again, an RNR NAK past it is found by the walk and raises an implied
    sequence error at p + 5, counted once as a sequence error."""
    bench = ContextBench(dut, 103)
    await bench.start()
    base = 25002
    qp, wqes = await start_qp(bench, 150, base, TWO_READS, retry_cnt=3)
    read_a, read_b = psn_add(base, 2), psn_add(base, 5)

    # both Reads unsent
    _, outcome = await expect_rewind(bench, fire=qp.qpn)
    assert outcome.timeout and outcome.psn == base and outcome.horizon == psn_add(base, 7)
    horizon = outcome.horizon
    await expect_dropped_at_check(bench, qp.qpn, psn_add(read_a, 1), SYN_NAK_SEQ)
    await expect_dropped_at_check(bench, qp.qpn, psn_add(read_b, 1), SYN_RNR | 3)

    # A sent again and answered
    await answer_again(bench, qp, wqes, 0, 2, horizon, [read_a])
    assert bench.got.get(qp.qpn, 0) == 2
    for syndrome in STALE_KINDS:
        await expect_dropped_at_check(bench, qp.qpn, psn_add(read_b, 1), syndrome)

    # at B's first PSN, cut back to the live PSN
    seq = bench.stats["nak_seq"]
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": read_b,
                                                  "syndrome": SYN_NAK_SEQ})
    assert rewind == (psn_add(base, 3), 2, 0, 0) and not outcome.implied
    assert bench.stats["nak_seq"] == seq + 1
    await expect_dropped_at_check(bench, qp.qpn, psn_add(read_b, 1), SYN_NAK_ACCESS)

    # B sent again, so the walk finds it
    send_again(qp, wqes, 2, 4, horizon)
    await bench.drain(400)
    stats = dict(bench.stats)
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(read_b, 1),
                                                  "syndrome": SYN_RNR | 3})
    assert outcome.implied and rewind == (read_b, 3, 0, 1)
    assert bench.got.get(qp.qpn, 0) == 3
    assert bench.stats["nak_seq"] == stats["nak_seq"] + 1
    assert bench.stats["nak_rnr"] == stats["nak_rnr"]
    assert bench.stats["rnr_wait"] == stats["rnr_wait"]

    await finish(bench, qp, wqes, rewind, outcome.horizon, [read_b])
    assert not bench.model.errors


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_past_second_read_checked_before_timeout(dut):
    """The plan of the previous test. After the first timeout, A is sent again and answered, and
    the second Send and B are sent again. A sequence NAK at p + 6 passes its check while B is
    tracked, behind a second timeout that waits for its hold and rewinds to the second Send,
    which frees B's entry. The NAK's recovery job finds it past the unsent B and releases the QP
    with no context access, no flush and no count."""
    bench = ContextBench(dut, 108)
    await bench.start()
    base = 39002
    qp, wqes = await start_qp(bench, 155, base, TWO_READS, retry_cnt=3)
    read_a, read_b = psn_add(base, 2), psn_add(base, 5)

    _, outcome = await expect_rewind(bench, fire=qp.qpn)
    horizon = outcome.horizon
    await answer_again(bench, qp, wqes, 0, 2, horizon, [read_a])
    send_again(qp, wqes, 2, 4, horizon)
    await bench.drain(400)

    before = await nak_behind_timeout(bench, qp, psn_add(read_b, 1))
    assert len(bench.holds) == before[0] + 4
    outcome = bench.outcomes[-2]
    assert outcome.timeout and outcome.psn == psn_add(base, 3) and not outcome.kept
    assert bench.got.get(qp.qpn, 0) == 2
    await finish(bench, qp, wqes, bench.rewinds[-2][1], outcome.horizon, [read_b])
    assert not bench.model.errors


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_past_third_read(dut):
    """Three Reads, at p + 1, p + 3 and p + 5, each behind a one-packet Send, and a Write at p + 6
    are rewound to the first Send by a timeout. The first Read is sent again and answered, so
    NAKs past the second are dropped. The second is sent again and a sequence NAK past the third
    is found by the walk at the second, whose implied sequence error rewinds to it. Once the
    second is sent again and answered, NAKs of each kind past the third are dropped."""
    bench = ContextBench(dut, 104)
    await bench.start()
    base = PSN_MOD - 4
    plan = ((WQE_SEND, 1), (WQE_READ, 1), (WQE_SEND, 1), (WQE_READ, 1), (WQE_SEND, 1),
            (WQE_READ, 1), (WQE_WRITE, 1))
    qp, wqes = await start_qp(bench, 160, base, plan, retry_cnt=3)
    reads = [psn_add(base, offset) for offset in (1, 3, 5)]

    _, outcome = await expect_rewind(bench, fire=qp.qpn)
    assert outcome.timeout and outcome.psn == base and outcome.horizon == psn_add(base, 7)
    horizon = outcome.horizon
    await expect_dropped_at_check(bench, qp.qpn, psn_add(reads[0], 1), SYN_NAK_SEQ)

    # first Read sent again and answered
    await answer_again(bench, qp, wqes, 0, 2, horizon, reads[:1])
    assert bench.got.get(qp.qpn, 0) == 2
    await expect_dropped_at_check(bench, qp.qpn, psn_add(reads[1], 1), SYN_NAK_ACCESS)
    await expect_dropped_at_check(bench, qp.qpn, psn_add(reads[2], 1), SYN_NAK_SEQ)

    # second Read sent again, unanswered
    send_again(qp, wqes, 2, 4, horizon)
    await bench.drain(400)
    seq = bench.stats["nak_seq"]
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(reads[2], 1),
                                                  "syndrome": SYN_NAK_SEQ})
    assert outcome.implied and rewind == (reads[1], 3, 0, 1)
    assert bench.stats["nak_seq"] == seq + 1
    await expect_dropped_at_check(bench, qp.qpn, psn_add(reads[1], 1), SYN_RNR | 3)

    # second Read sent again and answered
    await answer_again(bench, qp, wqes, 3, 4, horizon, reads[1:2])
    assert bench.got.get(qp.qpn, 0) == 4
    for syndrome in STALE_KINDS:
        await expect_dropped_at_check(bench, qp.qpn, psn_add(reads[2], 1), syndrome)

    await finish(bench, qp, wqes, (psn_add(base, 4), 4, 0, 0), horizon, reads[2:])
    assert not bench.model.errors


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_acknowledges_before_live(dut):
    """The reported case on three QPs, with the Send at p and p + 1 sent again and not yet
    acknowledged when the NAK at p + 3 arrives, one kind per QP. The NAK is past the unsent Read
    at p + 2, so it only acknowledges the Send, which completes, with no count, no context write
    and no flush. A second NAK past the Read then has nothing to acknowledge and is dropped at
    its check."""
    bench = ContextBench(dut, 109)
    await bench.start()
    for index, syndrome in enumerate(STALE_KINDS):
        base = (PSN_MOD - 2, 41000, 700)[index]
        qp, wqes = await start_qp(bench, 200 + index, base, SEND_READ_WRITE, retry_cnt=1)
        _, outcome = await expect_rewind(bench, fire=qp.qpn)
        horizon = outcome.horizon
        send_again(qp, wqes, 0, 1, horizon)
        await bench.drain(400)

        before = bench.snapshot()
        outcomes = len(bench.outcomes)
        credits = bench.credits
        bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(base, 3), "syndrome": syndrome})
        await bench.drain(2000)
        assert [o.kind for o in bench.outcomes[outcomes:]] == ["drop"]
        assert bench.got.get(qp.qpn, 0) == 1 and bench.credits == credits + 2
        holds, _, flushes, stats, counters = bench.snapshot()
        assert (holds, flushes, stats, counters) == (before[0] + 2,) + before[2:], (
            f"NAK {syndrome:#x} of QP {qp.qpn}: {before} became {bench.snapshot()}")

        await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 3), SYN_NAK_SEQ)
        await finish(bench, qp, wqes, (psn_add(base, 2), 1, 0, 0), horizon, [psn_add(base, 2)])
    assert not bench.model.errors and not bench.err_events


# a Send, 16 one-response Reads and a Write
SIXTEEN_READS = ((WQE_SEND, 1),) + ((WQE_READ, 1),) * 16 + ((WQE_WRITE, 1),)


async def sixteen_reads_round(bench, qp, wqes, answered, ring=0):
    """A timeout rewinds the Send and 16 unanswered Reads (p + 1 to p + 16) to the Send. The Send
    and the first answered Reads are sent again and answered. NAKs of each kind past the next
    Read, and one at the Write, are then dropped at their checks."""
    base = wqes[0][1]
    _, outcome = await expect_rewind(bench, fire=qp.qpn)
    assert outcome.timeout and outcome.psn == base and outcome.wqe_idx == ring
    assert outcome.horizon == psn_add(base, 18)
    horizon = outcome.horizon
    await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 2), SYN_NAK_SEQ)

    got = bench.got.get(qp.qpn, 0)
    await answer_again(bench, qp, wqes, 0, answered + 1, horizon,
                       [psn_add(base, 1 + index) for index in range(answered)], ring, 1000)
    assert bench.got.get(qp.qpn, 0) == got + answered + 1

    after = psn_add(base, answered + 2)
    for syndrome in STALE_KINDS:
        await expect_dropped_at_check(bench, qp.qpn, after, syndrome)
    await expect_dropped_at_check(bench, qp.qpn, psn_add(base, 17), SYN_NAK_ACCESS)
    return horizon


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_stale_naks_with_sixteen_reads(dut):
    """A QP with max_rd 0 (16) has a Send and 16 one-response Reads outstanding when a timeout
    rewinds it to the Send. With eight Reads sent again and answered, NAKs past the ninth are
    dropped, and a sequence NAK at the ninth, which is the live PSN, rewinds the empty list and
    spends a retry. The ninth is still unsent after it, so NAKs past it are dropped. A second
    round on the same QP answers twelve. A QP with max_rd 16 answers fifteen and drops NAKs past
    the sixteenth. Every WQE completes once the rest is sent again and answered."""
    bench = ContextBench(dut, 105)
    # the test sends every Read request itself, within max_rd, and times the replays by hand
    bench.iss.read_gate = False
    await bench.start()
    base = 27002
    qp, wqes = await start_qp(bench, 170, base, SIXTEEN_READS, retry_cnt=3)

    horizon = await sixteen_reads_round(bench, qp, wqes, 8)
    ninth = psn_add(base, 9)
    seq = bench.stats["nak_seq"]
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": ninth,
                                                  "syndrome": SYN_NAK_SEQ})
    assert rewind == (ninth, 9, 0, 0) and not outcome.implied
    assert bench.stats["nak_seq"] == seq + 1
    await expect_dropped_at_check(bench, qp.qpn, psn_add(ninth, 1), SYN_RNR | 3)
    await finish(bench, qp, wqes, rewind, horizon,
                 [psn_add(base, offset) for offset in range(9, 17)])

    # second round, so the Read queue runs past its end
    ring = len(wqes)
    wqes = qp.messages(SIXTEEN_READS)
    await bench.drain(1000)
    horizon = await sixteen_reads_round(bench, qp, wqes, 12, ring)
    rest = psn_add(wqes[0][1], 13)
    await finish(bench, qp, wqes, (rest, ring + 13, 0, 0), horizon,
                 [psn_add(rest, offset) for offset in range(4)])

    base = 29002
    other, wqes = await start_qp(bench, 171, base, SIXTEEN_READS, retry_cnt=3, max_rd=16)
    horizon = await sixteen_reads_round(bench, other, wqes, 15)
    await finish(bench, other, wqes, (psn_add(base, 16), 16, 0, 0), horizon, [psn_add(base, 16)])
    check_all_completed(bench, [qp, other])
    assert not bench.model.errors


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_nak_before_unsent_read_acts(dut):
    """A timeout rewinds a Send at p and p + 1, a Read at p + 2 and a Write at p + 3 and p + 4
    to the Send. NAKs that are not past the unsent Read's expected response but are past the live
    PSN act as before, cut back to the live PSN: a sequence NAK at p + 1 rewinds the empty list and
    spends a retry, an RNR NAK at p + 2 rewinds and waits, and a remote access NAK at p + 2 moves
    the QP to error with the Send as the cause. Once the Read is sent again and answered, a
    sequence NAK at p + 4 is past no incomplete Read and rewinds to the live PSN p + 3."""
    bench = ContextBench(dut, 106)
    await bench.start()
    plan = ((WQE_SEND, 2), (WQE_READ, 1), (WQE_WRITE, 2))

    # sequence NAK inside the Send, then past an answered Read
    base = 31002
    qp, wqes = await start_qp(bench, 180, base, plan, retry_cnt=3)
    _, outcome = await expect_rewind(bench, fire=qp.qpn)
    horizon = outcome.horizon
    stats = dict(bench.stats)
    holds = len(bench.holds)
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 1),
                                                  "syndrome": SYN_NAK_SEQ})
    assert rewind == (base, 0, 0, 0) and not outcome.implied
    assert bench.stats["nak_seq"] == stats["nak_seq"] + 1 and len(bench.holds) == holds + 2
    await answer_again(bench, qp, wqes, 0, 2, horizon, [psn_add(base, 2)])
    assert bench.got.get(qp.qpn, 0) == 2
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 4),
                                                  "syndrome": SYN_NAK_SEQ})
    assert rewind == (psn_add(base, 3), 2, 0, 0) and not outcome.implied
    assert bench.stats["nak_seq"] == stats["nak_seq"] + 2
    await finish(bench, qp, wqes, rewind, horizon, [])

    # RNR NAK at the Read's first PSN
    base = 33002
    qp, wqes = await start_qp(bench, 181, base, plan, retry_cnt=3)
    _, outcome = await expect_rewind(bench, fire=qp.qpn)
    horizon = outcome.horizon
    stats = dict(bench.stats)
    rewind, outcome = await expect_rewind(bench, {"qpn": qp.qpn, "psn": psn_add(base, 2),
                                                  "syndrome": SYN_RNR | 3})
    assert rewind == (base, 0, 0, 0) and outcome.rnr_code == 3
    assert bench.stats["nak_rnr"] == stats["nak_rnr"] + 1
    assert bench.stats["nak_seq"] == stats["nak_seq"]
    bench.fire(qp.qpn, TMR_RNR)
    await bench.drain(400)
    await finish(bench, qp, wqes, rewind, horizon, [psn_add(base, 2)])

    # remote access NAK at the Read's first PSN
    base = 35002
    qp, _ = await start_qp(bench, 182, base, plan, retry_cnt=3)
    await expect_rewind(bench, fire=qp.qpn)
    stats = dict(bench.stats)
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(base, 2), "syndrome": SYN_NAK_ACCESS})
    await bench.drain(2000)
    assert bench.outcomes[-1].kind == "error" and bench.outcomes[-1].idx == 0
    assert bench.model.errors == [(qp.qpn, CST_REMOTE_ACCESS, psn_add(base, 2))]
    assert bench.err_events == bench.model.errors
    assert bench.stats["nak_remote_access"] == stats["nak_remote_access"] + 1
    check_all_completed(bench, [qp])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stale_nak_past_read_behind_kept_read(dut):
    """Read A of PSNs p to p + 3, Read B at p + 4 and a Write at p + 5. Responses p and p + 1
    arrive, and a timeout rewinds into A's response range, which keeps A's entry and frees B's.
    A NAK past B is dropped while A's rest is unsent, and is ignored after its hold once A's rest
    is sent again and unanswered. Once A is answered, B is the oldest incomplete Read, still
    unsent, so NAKs of each kind past p + 4 are dropped at their checks."""
    bench = ContextBench(dut, 107)
    await bench.start()
    base = PSN_MOD - 3
    plan = ((WQE_READ, 4), (WQE_READ, 1), (WQE_WRITE, 1))
    qp, wqes = await start_qp(bench, 190, base, plan, retry_cnt=3)
    read_b = psn_add(base, 4)
    respond(bench, qp, [base, psn_add(base, 1)])
    await bench.drain(400)

    rewind, outcome = await expect_rewind(bench, fire=qp.qpn)
    assert outcome.timeout and outcome.kept and rewind == (psn_add(base, 2), 0, 512, 4)
    horizon = outcome.horizon
    await expect_dropped_at_check(bench, qp.qpn, psn_add(read_b, 1), SYN_NAK_SEQ)

    # rest of A sent again, unanswered
    replay(qp, wqes[:1], rewind, horizon=horizon)
    await bench.drain(400)
    before = bench.snapshot()
    outcomes = len(bench.outcomes)
    bench.ack.queue.append({"qpn": qp.qpn, "psn": psn_add(read_b, 1), "syndrome": SYN_NAK_SEQ})
    await bench.drain(2000)
    assert [o.kind for o in bench.outcomes[outcomes:]] == ["drop"]
    assert bench.snapshot()[:4] == (before[0] + 2,) + before[1:4]

    # A answered
    respond(bench, qp, [psn_add(base, 2), psn_add(base, 3)])
    await bench.drain(400)
    assert bench.got.get(qp.qpn, 0) == 1
    for syndrome in STALE_KINDS:
        await expect_dropped_at_check(bench, qp.qpn, psn_add(read_b, 1), syndrome)

    await finish(bench, qp, wqes, (read_b, 1, 0, 0), horizon, [read_b])
    assert not bench.model.errors
