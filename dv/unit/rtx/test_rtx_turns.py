# =============================================================================
# test_rtx_turns.py : job turns and read errors across context writes
# =============================================================================

import cocotb

from test_rtx import (
    CST_LOCAL_ACCESS,
    FLUSH_ERROR,
    QPS_RESET,
    SYN_NAK_SEQ,
    WQE_SEND,
    Bench,
    Requester,
    check_all_completed,
    psn_add,
    set_live_psn,
)

# longest wait of a job that runs alone, in cycles, with an issue record
# offered in every cycle, and the issue records that may pass it
JOB_WAIT_LIMIT = 16
TURN_PICKS = 4


class JobWatch:
    """Cycles from the first cycle a job waits to run alone until it is taken."""

    def __init__(self, dut):
        self.select = dut.u_pick.u_select
        self.since = None
        self.waits = []
        self.passed = 0
        self.most_passed = 0

    def sample(self):
        select = self.select
        waiting = any(int(getattr(select, name).value) for name in ("rec_wait", "fire_wait", "flush_wait"))
        taken = any(int(getattr(select, name).value) for name in ("take_rec", "take_fire", "take_flush"))
        # a held job stays waiting until its release, with the pick stage shut
        if waiting and self.since is None and int(select.pick.value):
            self.since = 0
            self.passed = 0
        if self.since is not None:
            if int(select.take_other.value) or int(select.take_append.value) or int(
                    select.take_extend.value) or int(select.take_live.value):
                self.passed += 1
            if taken:
                self.waits.append(self.since)
                self.most_passed = max(self.most_passed, self.passed)
                self.since = None
            else:
                self.since += 1

    def longest(self):
        pending = [self.since] if self.since is not None else []
        return max(self.waits + pending, default=0)


def stream_feeder(bench, requesters, depth=2):
    """Single-packet Sends on the QPs in turn, so an issue record waits in every cycle."""
    turn = [0]

    def feed():
        while len(bench.iss.queue) < depth:
            requesters[turn[0] % len(requesters)].message(WQE_SEND, 1)
            turn[0] += 1

    return feed


async def run_watched(bench, watch, cycles, stop=None):
    for _ in range(cycles):
        await bench.run(1)
        watch.sample()
        if stop and stop():
            return True
    return False


async def ack_all(bench, requesters):
    for requester in requesters:
        if requester.psn != requester.start:
            bench.ack.queue.append({"qpn": requester.qpn, "psn": psn_add(requester.psn, -1)})
    await bench.drain(6000)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rewind_under_issue_stream(dut):
    """A sequence NAK's rewind while issue records of eight other QPs arrive in every cycle.
    The recovery job takes its turn after a few issue records, and the stream goes on."""
    bench = Bench(dut, 71)
    await bench.start()
    stream = [Requester(bench, qpn, qpn % 4, 300 * qpn) for qpn in range(1, 9)]
    target = Requester(bench, 20, 5, 5000)
    for requester in stream + [target]:
        requester.configure()
    await bench.run(5)
    for _ in range(3):
        target.message(WQE_SEND, 1)
    await bench.drain(400)
    set_live_psn(bench, 20, target.psn)
    bench.hold_delay = (4, 4)

    watch = JobWatch(dut)
    bench.on_cycle = stream_feeder(bench, stream)
    await run_watched(bench, watch, 40)
    bench.ack.queue.append({"qpn": 20, "psn": psn_add(target.start, 1), "syndrome": SYN_NAK_SEQ})
    done = await run_watched(bench, watch, 1500, stop=lambda: bench.rewinds)
    assert done, (f"NAK rewind not taken under the issue stream: job waited {watch.longest()} cycles, "
                  f"hold {bench.holds}")
    await run_watched(bench, watch, 200)
    bench.on_cycle = None
    appended = sum(r.wqe_idx for r in stream)
    dut._log.info("job waits %s cycles, at most %d issue records passed a job, %d Sends streamed",
                  watch.waits, watch.most_passed, appended)
    assert bench.rewinds[0][1] is not None and bench.rewinds[0][1][0] == psn_add(target.start, 1)
    assert watch.longest() <= JOB_WAIT_LIMIT, f"job waited {watch.longest()} cycles"
    assert watch.most_passed <= TURN_PICKS

    await ack_all(bench, stream)
    check_all_completed(bench, stream)
    assert bench.got.get(20, 0) == 1


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_timeout_under_issue_stream(dut):
    """ACK timeouts of three QPs in turn under a continuous issue stream, each rewinding its QP."""
    bench = Bench(dut, 72)
    await bench.start()
    stream = [Requester(bench, qpn, qpn % 4, 300 * qpn) for qpn in range(1, 7)]
    targets = [Requester(bench, qpn, 6, 700 * qpn) for qpn in (30, 31, 32)]
    for requester in stream + targets:
        requester.configure()
    await bench.run(5)
    for target in targets:
        target.message(WQE_SEND, 2)
    await bench.drain(400)
    for target in targets:
        set_live_psn(bench, target.qpn, target.psn)
    bench.hold_delay = (2, 6)

    watch = JobWatch(dut)
    bench.on_cycle = stream_feeder(bench, stream)
    await run_watched(bench, watch, 30)
    for target in targets:
        bench.fire(target.qpn)
    done = await run_watched(bench, watch, 3000, stop=lambda: len(bench.rewinds) == len(targets))
    assert done, f"timeouts not taken under the issue stream: rewinds {bench.rewinds}"
    await run_watched(bench, watch, 100)
    bench.on_cycle = None
    dut._log.info("job waits %s cycles, at most %d issue records passed a job", watch.waits,
                  watch.most_passed)
    assert watch.longest() <= JOB_WAIT_LIMIT, f"job waited {watch.longest()} cycles"
    assert sorted(q for q, _ in bench.rewinds) == [30, 31, 32]

    # the rewinds left nothing tracked, so only the stream completes
    await ack_all(bench, stream)
    check_all_completed(bench, stream)
    assert all(bench.got.get(target.qpn, 0) == 0 for target in targets)


async def pending_error_then(bench, struck, command, acknowledged=False):
    """A read error of the struck QP waits behind another QP's held rewind while the command runs."""
    blocker = Requester(bench, 40, 1, 7000)
    blocker.configure()
    struck.configure()
    await bench.run(5)
    blocker.message(WQE_SEND, 1)
    blocker.message(WQE_SEND, 1)
    struck.message(WQE_SEND, 1)
    await bench.run(30)
    if acknowledged:
        bench.ack.queue.append({"qpn": struck.qpn, "psn": psn_add(struck.psn, -1)})
        await bench.run(40)
    set_live_psn(bench, blocker.qpn, blocker.psn)
    set_live_psn(bench, struck.qpn, struck.psn)

    # the blocker's hold keeps the unit busy while the report waits
    bench.hold_delay = (300, 300)
    bench.ack.queue.append({"qpn": blocker.qpn, "psn": psn_add(blocker.start, 1),
                            "syndrome": SYN_NAK_SEQ})
    await bench.run(20)
    assert int(bench.dut.u_pick.u_select.hold_busy.value), "blocker not held"
    first_idx = struck.wqe_idx - 1
    bench.rd_err.queue.append({"qpn": struck.qpn, "wqe_idx": first_idx})
    await bench.run(10)

    await command()
    settled = await bench.run(3000, stop=lambda: not bench.cfg.busy() and not bench.accepted["cfg"])
    assert settled, "QP commands not applied"
    bench.hold_delay = (4, 8)
    await bench.run(300, stop=lambda: not bench.held)
    moved = [e for e in bench.err_events if e[0] == struck.qpn]
    assert not moved, f"QP {struck.qpn} moved to error for the report its command discarded: {moved}"

    # the QP sends again and a packet of its new WQE fails
    struck.message(WQE_SEND, 1)
    second_idx = struck.wqe_idx - 1
    second_psn = psn_add(struck.psn, -1)
    await bench.run(30)
    set_live_psn(bench, struck.qpn, struck.psn)
    bench.rd_err.queue.append({"qpn": struck.qpn, "wqe_idx": second_idx})
    await bench.drain(3000)
    moved = [e for e in bench.err_events if e[0] == struck.qpn]
    assert moved == [(struck.qpn, CST_LOCAL_ACCESS, second_psn)], f"error moves {moved}"
    flushes = [f for f in bench.flushes if f[0] == struck.qpn and f[2] == FLUSH_ERROR]
    assert flushes == [(struck.qpn, second_idx, FLUSH_ERROR)], f"error flushes {flushes}"
    assert bench.err_events == bench.model.errors
    return first_idx, second_idx


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_error_after_reset_and_write(dut):
    """A read error waits while its QP is reset and written again, then a new WQE fails.
    The reset drops the first report, so the error move names the new WQE."""
    bench = Bench(dut, 73)
    await bench.start()
    struck = Requester(bench, 41, 2, 8000)

    async def reset_and_write():
        struck.modify(QPS_RESET)
        await bench.run(40, stop=lambda: not bench.cfg.busy())
        struck.psn = 9000
        struck.start = 9000
        struck.ring_start = struck.wqe_idx
        struck.configure()

    await pending_error_then(bench, struck, reset_and_write)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_error_after_write(dut):
    """A read error of a QP with nothing tracked waits while the QP is written again, then a
    new WQE fails. The write drops the first report, so the error move names the new WQE."""
    bench = Bench(dut, 74)
    await bench.start()
    struck = Requester(bench, 42, 3, 8100)

    async def write():
        struck.psn = 9100
        struck.start = 9100
        struck.ring_start = struck.wqe_idx
        struck.configure()

    await pending_error_then(bench, struck, write, acknowledged=True)
    assert bench.got.get(struck.qpn, 0) == 2


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_error_write_after_move_started(dut):
    """A context write that arrives after the read error's move has asked for its hold keeps the
    report, so the QP ends in error with that report's WQE as the cause."""
    bench = Bench(dut, 75)
    await bench.start()
    struck = Requester(bench, 43, 4, 8200)
    struck.configure()
    await bench.run(5)
    struck.message(WQE_SEND, 1)
    await bench.run(30)
    set_live_psn(bench, struck.qpn, struck.psn)
    first_idx = struck.wqe_idx - 1
    first_psn = psn_add(struck.psn, -1)

    bench.hold_delay = (200, 200)
    bench.rd_err.queue.append({"qpn": struck.qpn, "wqe_idx": first_idx})
    started = await bench.run(40, stop=lambda: struck.qpn in bench.held)
    assert started, "error move did not ask for its hold"
    struck.configure()
    await bench.drain(3000)
    moved = [e for e in bench.err_events if e[0] == struck.qpn]
    assert moved == [(struck.qpn, CST_LOCAL_ACCESS, first_psn)], f"error moves {moved}"
    assert bench.err_events == bench.model.errors
