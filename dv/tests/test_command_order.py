# =============================================================================
# test_command_order.py : QP commands queued behind another QP's recovery
# =============================================================================

import dataclasses

import cocotb
from cocotb.triggers import ClockCycles, Event, First, RisingEdge

from tb import layouts as L
from tb.env import Env
from tb.host import ReadTiming
from tb.layouts import QpConfig
from tb.model import packet_count, psn_add

POLL_GAP = 24
COMMAND_BUDGET = 40000
PROBE_AFTER = 200

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def statuses(env, qpn):
    return [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles if cqe.qpn == qpn]


def completion_cycles(env, qpns, status=None):
    return [cycle for cycle, cqe in env.completion_cycles
            if cqe.qpn in qpns and (status is None or cqe.status == status)]


def restart_cycles(env, qpn, psn):
    """Wire cycles of every request of the QP at psn, the first send included."""
    return [start for start, _, seen in env.requests(qpn) if seen == psn]


@dataclasses.dataclass
class CommandRun:
    issued: int = 0
    done: int = None
    polls: int = 0
    probed: bool = False

    @property
    def busy(self):
        return None if self.done is None else self.done - self.issued


async def run_command(env, qpn, command, state=0, probe=False, during=None):
    """Write QP_CMD and poll busy until CMD_DONE raises irq. Busy must read 1 until CMD_DONE is
    set and 0 from then on. With probe, a WRITE of the QP is tried once while busy, which must
    complete with PSLVERR."""
    dut = env.dut
    if env.baseline is not None:
        env.recovery_events += 2 if command == L.QP_CMD_MODIFY else 1
    await env.write(L.REG_INT_STATUS, L.INT_CMD_DONE)
    run = CommandRun()
    finished = Event()

    async def watch_irq():
        await RisingEdge(dut.irq)
        run.done = env.cycle()
        finished.set()

    # the edge is awaited from before the command write, which a short command can outrun
    watcher = cocotb.start_soon(watch_irq())
    await env.write(L.REG_QP_CMD, qpn | (command << 16) | (state << 24))
    run.issued = env.cycle()
    if during is not None:
        cocotb.start_soon(during())

    while not finished.is_set():
        if env.cycle() - run.issued > COMMAND_BUDGET:
            env.checker.fault(f"QP {qpn}: command {command} still busy after {COMMAND_BUDGET} cycles")
            watcher.cancel()
            return run
        value = await env.read(L.REG_QP_CMD_STATUS) & 1
        run.polls += 1
        if not value:
            await ClockCycles(dut.clk, 2)
            if not finished.is_set():
                env.checker.fault(f"QP {qpn}: busy reads 0 in cycle {env.cycle()} with CMD_DONE still clear")
                watcher.cancel()
                return run
        elif run.done is not None and env.cycle() - run.done > 2:
            env.checker.fault(f"QP {qpn}: busy reads 1 {env.cycle() - run.done} cycles after CMD_DONE")
        if probe and not run.probed and env.cycle() - run.issued > PROBE_AFTER and not finished.is_set():
            run.probed = True
            await env.write(L.REG_QP_CMD, qpn | (L.QP_CMD_WRITE << 16), expect_error=True)
        await First(finished.wait(), ClockCycles(dut.clk, POLL_GAP))

    if await env.read(L.REG_QP_CMD_STATUS) & 1:
        env.checker.fault(f"QP {qpn}: busy still reads 1 after CMD_DONE")
    return run


def old_wqes(env, count):
    wqes = []
    for _ in range(count):
        kind = env.rng.randrange(3)
        if kind == 0:
            wqes.append(env.write_wqe(env.rng.randrange(600, 2400), pieces=env.rng.randrange(1, 4),
                                      offset=env.rng.randrange(64)))
        elif kind == 1:
            wqes.append(env.send_wqe(env.rng.randrange(1, 1500), pieces=2))
        else:
            wqes.append(env.send_wqe(env.rng.randrange(1, 200), inline=True))
    return wqes


def new_wqes(env, count):
    wqes = []
    for _ in range(count):
        kind = env.rng.randrange(4)
        if kind == 0:
            wqes.append(env.write_wqe(env.rng.randrange(1, 5000), pieces=env.rng.randrange(1, 5),
                                      offset=env.rng.randrange(4096)))
        elif kind == 1:
            wqes.append(env.send_wqe(env.rng.randrange(0, 3000), pieces=env.rng.randrange(1, 4),
                                     offset=env.rng.randrange(64)))
        elif kind == 2:
            wqes.append(env.send_wqe(env.rng.randrange(0, 224), inline=True))
        else:
            wqes.append(env.read_wqe(env.rng.randrange(1, 3000)))
    return wqes


def next_incarnation(env, config):
    """Fields of a new context for the same QP and ring, with a fresh PSN and ring index."""
    fields = {name: getattr(config, name) for name in
              ("pmtu", "dest_qpn", "dst_mac", "src_ip", "dst_ip", "udp_sport", "ring_base", "ring_log_size")}
    fields.update(psn=env.rng.randrange(1 << 24), wqe_idx=env.rng.randrange(1 << 16), weight=env.rng.randrange(1, 5))
    return fields


def message_packets(wqe, mtu):
    return 1 if wqe.opcode == L.WQE_READ else packet_count(wqe.message_length, mtu)


# -----------------------------------------------------------------------------
# Recoveries of other QPs
# -----------------------------------------------------------------------------


class FullCqNak:
    """A sequence error NAK of QP r whose retirement walk stops on r's full 16-entry CQ. The
    command goes out once the CQ is full, and software frees it free_after cycles later."""

    def __init__(self, env, index, free_after):
        self.env = env
        self.qpn = 60 + index
        self.cqn = 1 + index
        self.free_after = free_after
        self.freed = None
        self.lost = None

    def describe(self):
        return f"NAK of QP {self.qpn} stopped on its full CQ, freed {self.free_after} cycles later"

    async def prepare(self):
        env = self.env
        self.cq = await env.add_cq(self.cqn, log_size=4)
        self.cq.manual_ci = True
        await env.add_qp(self.qpn, pmtu=1, cqn=self.cqn)

    async def start(self):
        env = self.env
        qpn = self.qpn
        base = env.qps[qpn].config.psn
        for _ in range(10):
            await env.post(qpn, env.send_wqe(env.rng.randrange(1, 200)), ring=False)
        await env.doorbell(qpn)
        await env.wait_for(lambda: env.qps[qpn].completed == 10, "ten completions of the blocking QP", poll=50)

        # the NAK at the 19th new PSN acknowledges 18 messages, and six fit in the CQ
        self.lost = psn_add(base, 10 + 18)
        env.peer.faults.drop_requests.add((qpn, self.lost))
        for _ in range(24):
            await env.post(qpn, env.send_wqe(env.rng.randrange(1, 256)), ring=False)
        await env.doorbell(qpn)
        await env.wait_for(lambda: env.qps[qpn].completed == 16, "the blocking QP's CQ full", poll=20)
        await ClockCycles(env.dut.clk, env.rng.randrange(200))
        cocotb.start_soon(self._free_later())

    async def _free_later(self):
        env = self.env
        await ClockCycles(env.dut.clk, self.free_after)
        await env.write(L.cq_register(self.cqn, L.CQ_CI), self.cq.ci)
        self.cq.ci_written = self.cq.ci
        self.cq.manual_ci = False
        self.freed = env.cycle()

    def evidence(self, run):
        restarts = restart_cycles(self.env, self.qpn, self.lost)
        restart = restarts[1] if len(restarts) > 1 else None
        return (f"CQ freed in cycle {self.freed}, QP {self.qpn} resent PSN 0x{self.lost:06x} in cycle {restart}",
                self.freed is not None and run.done is not None and run.done > self.freed)


class LongWalkNak:
    """A sequence error NAK of QP r that acknowledges 120 one-packet messages, whose completion
    writes are slowed by AW and W backpressure."""

    def __init__(self, env, index, backpressure):
        self.env = env
        self.qpn = 60 + index
        self.backpressure = backpressure
        self.accepted = Event()
        self.nak_cycle = None
        self.lost = None

    def describe(self):
        return f"NAK of QP {self.qpn} retiring 120 messages, write backpressure {self.backpressure}"

    async def prepare(self):
        env = self.env
        await env.add_qp(self.qpn, pmtu=1, ring_log_size=8)

        def on_record(pending):
            record = pending.record
            if record.qpn == self.qpn and record.rtype == L.REC_ACK and record.syndrome == L.SYN_NAK_SEQ:
                if self.nak_cycle is None:
                    self.nak_cycle = pending.accept_cycle
                self.accepted.set()

        env.records.listeners.append(on_record)

    async def start(self):
        env = self.env
        qpn = self.qpn
        env.host.apply_timing(ReadTiming(write_backpressure=self.backpressure))
        self.lost = psn_add(env.qps[qpn].config.psn, 120)
        env.peer.faults.drop_requests.add((qpn, self.lost))
        for _ in range(128):
            await env.post(qpn, env.send_wqe(env.rng.randrange(1, 200)), ring=False)
        await env.doorbell(qpn)
        await self.accepted.wait()
        await ClockCycles(env.dut.clk, env.rng.randrange(1, 24))

    def evidence(self, run):
        restarts = restart_cycles(self.env, self.qpn, self.lost)
        restart = restarts[1] if len(restarts) > 1 else None
        overlap = restart is not None and run.done is not None and run.issued < restart
        return (f"NAK accepted in cycle {self.nak_cycle}, QP {self.qpn} resent PSN 0x{self.lost:06x} "
                f"in cycle {restart}", overlap)


class ReadErrors:
    """Payload read errors of several QPs numbered below the commanded QP, failing together."""

    def __init__(self, env, index, count, latency):
        self.env = env
        self.qpns = list(range(10 * index + 1, 10 * index + 1 + count))
        self.latency = latency
        self.failed = Event()
        self.first_error = None

    def describe(self):
        return f"payload read errors of QPs {self.qpns[0]} to {self.qpns[-1]}, host read latency {self.latency}"

    async def prepare(self):
        env = self.env
        for qpn in self.qpns:
            await env.add_qp(qpn, pmtu=5)

        def on_error(arid, addr):
            if self.first_error is None:
                self.first_error = env.cycle()
            self.failed.set()

        env.host.error_observers.append(on_error)

    async def start(self):
        env = self.env
        env.host.apply_timing(ReadTiming(latency=self.latency))
        for qpn in self.qpns:
            bad = env.buffer(4096)
            index = await env.post(qpn, env.write_wqe(4096, sges=[bad]), ring=False)
            env.fail_payload(qpn, index, bad, env.qps[qpn].config.psn)
            await env.post(qpn, env.write_wqe(4096), ring=False)
        for qpn in self.qpns:
            await env.doorbell(qpn)
        await self.failed.wait()
        await ClockCycles(env.dut.clk, env.rng.randrange(1, 40))

    def evidence(self, run):
        moves = completion_cycles(self.env, self.qpns, L.CST_LOCAL_ACCESS)
        before = [cycle for cycle in moves if run.done is not None and cycle <= run.done]
        return (f"first read error in cycle {self.first_error}, {len(before)} of {len(moves)} error "
                f"move completions seen before the command ended", run.issued >= self.first_error)


# -----------------------------------------------------------------------------
# One command behind a recovery
# -----------------------------------------------------------------------------


async def command_round(env, index, blocker, target, seed):
    """QP q has unacknowledged messages when it is moved to target while the blocker's recovery
    holds the retransmit unit. After a reset, q is written again at once and sends new WQEs.
    Returns the busy cycles of the MODIFY."""
    env.rng.seed(seed)
    env.host.apply_timing(ReadTiming())
    qpn = 100 + index
    await blocker.prepare()
    config = await env.add_qp(qpn, pmtu=env.rng.randrange(1, 4), ring_log_size=5)

    # q sends but is never acknowledged, so every message is still tracked
    env.peer.faults.dead.add(qpn)
    old = [await env.post(qpn, wqe, ring=False) for wqe in old_wqes(env, 4)]
    await env.doorbell(qpn)
    sent = sum(message_packets(posted.wqe, config.mtu) for posted in env.model.qps[qpn].posted)
    await env.wait_for(lambda: env.model.qps[qpn].sent_packets >= sent, f"QP {qpn} sent", poll=20)

    # the image of the next incarnation is loaded now, because QP_DATA is not written while busy
    fields = next_incarnation(env, config)
    if target == L.QPS_RESET:
        await env.write_qp(QpConfig(qpn=qpn, **fields), command=False)

    await blocker.start()
    env.cover.modify(qpn, target)
    env.model.modify(qpn, target, env.cycle())
    later = []

    async def post_while_busy():
        later.append(await env.post(qpn, env.send_wqe(env.rng.randrange(1, 300))))

    # a doorbell during the reset names an empty slot, which must never be sent
    async def doorbell_while_busy():
        await ClockCycles(env.dut.clk, env.rng.randrange(1, 60))
        await env.write(L.REG_DOORBELL, (qpn << 16) | ((env.qps[qpn].pi + 1) & 0xFFFF))

    if target == L.QPS_RESET:
        env.peer.forget(qpn)
        env.records.forget(qpn)
        run = await run_command(env, qpn, L.QP_CMD_MODIFY, target, probe=True, during=doorbell_while_busy)
    else:
        run = await run_command(env, qpn, L.QP_CMD_MODIFY, target, during=post_while_busy)

    # packets granted before the hold may leave until the move has ended
    env.model.qps[qpn].error_cycle = run.done or env.cycle()
    env.log.info("round %d: MODIFY to %s of QP %d behind %s, busy %s cycles", index,
                 "RESET" if target == L.QPS_RESET else "ERROR", qpn, blocker.describe(), run.busy)

    wanted = []
    if target == L.QPS_ERROR:
        later.append(await env.post(qpn, env.send_wqe(env.rng.randrange(1, 300))))
        state = env.qps[qpn]
        await env.wait_for(lambda: state.completed == state.posted, f"QP {qpn} flushed", budget=60000, poll=50)
        wanted = [(position, L.CST_FLUSHED) for position in old + later]
        await env.write_qp(QpConfig(qpn=qpn, **fields), command=False)
        env.model.modify(qpn, L.QPS_RESET, env.cycle())
        env.peer.forget(qpn)
        env.records.forget(qpn)
        reset = await run_command(env, qpn, L.QP_CMD_MODIFY, L.QPS_RESET)
        env.model.qps[qpn].error_cycle = reset.done or env.cycle()
    else:
        state = env.qps[qpn]
        state.completed = state.posted
        state.completed_slots = state.posted_slots

    # WRITE at CMD_DONE, then new WQEs
    write = await run_command(env, qpn, L.QP_CMD_WRITE)
    await env.new_qp(qpn, **fields)
    fresh = [await env.post(qpn, wqe, ring=False) for wqe in new_wqes(env, 6)]
    await env.doorbell(qpn)
    env.log.info("round %d: WRITE busy %s cycles", index, write.busy)
    return run, qpn, wanted + [(position, L.CST_SUCCESS) for position in fresh]


async def command_rounds(dut, seed, target, blockers):
    env = Env(dut, seed=seed, coalesce=1000, stall_cycles=30000)
    await env.start()
    await env.mark_setup_done()
    await env.write(L.REG_INT_ENABLE, L.INT_CMD_DONE)

    longest = 0
    expected = {}
    for index, make in enumerate(blockers):
        blocker = make(env, index)
        run, qpn, wanted = await command_round(env, index, blocker, target, seed * 100 + index)
        longest = max(longest, run.busy or 0)
        expected[qpn] = wanted
        await env.wait_done(budget=200000)
        detail, overlapped = blocker.evidence(run)
        env.log.info("round %d evidence: command issued in cycle %d, CMD_DONE in cycle %s, %d polls; %s",
                     index, run.issued, run.done, run.polls, detail)
        if not overlapped:
            env.log.warning("round %d: the command did not overlap the other recovery", index)

    for qpn, wanted in expected.items():
        seen = statuses(env, qpn)
        if seen != wanted:
            env.checker.fault(f"QP {qpn}: completions {seen}, expected {wanted}")
    env.log.info("longest MODIFY busy behind another recovery: %d cycles", longest)
    await env.wait_quiet()
    return env


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_reset_behind_recovery(dut):
    """MODIFY to RESET of QP q while another QP's recovery holds the retransmit unit, then a WRITE
    of q at once and new WQEs. Nothing of q starts before the reset has ended, the reset writes no
    completion, and every new WQE completes once, in order, with its payload on the wire."""
    blockers = [
        lambda env, index: FullCqNak(env, index, free_after=800),
        lambda env, index: FullCqNak(env, index, free_after=5000),
        lambda env, index: LongWalkNak(env, index, backpressure=0.0),
        lambda env, index: LongWalkNak(env, index, backpressure=0.8),
        lambda env, index: ReadErrors(env, index, count=6, latency=300),
    ]
    env = await command_rounds(dut, 1700, L.QPS_RESET, blockers)
    await env.finish("reset_behind_recovery")


@cocotb.test()
async def test_error_behind_recovery(dut):
    """MODIFY to ERROR of QP q while another QP's recovery holds the retransmit unit, with a WQE
    posted while the command is busy and one after. Every WQE of q completes once as FLUSHED,
    then q is reset, written and sends again."""
    blockers = [
        lambda env, index: FullCqNak(env, index, free_after=2000),
        lambda env, index: LongWalkNak(env, index, backpressure=0.6),
        lambda env, index: ReadErrors(env, index, count=4, latency=300),
    ]
    env = await command_rounds(dut, 1710, L.QPS_ERROR, blockers)
    await env.finish("error_behind_recovery")


@cocotb.test()
async def test_reset_discards_pending_report(dut):
    """QP 20 fails a payload read together with twelve lower QPs, so its report waits behind their
    error moves. A MODIFY to RESET and a WRITE of QP 20 discard the report, and a new failed packet
    of QP 20 is then reported afresh, with its own WQE as the cause."""
    env = Env(dut, seed=1720, timing=ReadTiming(latency=300), stall_cycles=30000)
    await env.start()
    lower = list(range(1, 13))
    qpn = 20
    for number in lower + [qpn]:
        await env.add_qp(number, pmtu=5)
    await env.mark_setup_done()
    await env.write(L.REG_INT_ENABLE, L.INT_CMD_DONE)
    fields = next_incarnation(env, env.qps[qpn].config)
    await env.write_qp(QpConfig(qpn=qpn, **fields), command=False)

    # failing Writes, QP 20 rung last
    errors = {}
    regions = {}

    def on_error(arid, addr):
        for name, (low, high) in regions.items():
            if low <= addr < high and name not in errors:
                errors[name] = env.cycle()

    env.host.error_observers.append(on_error)
    wanted = {}
    for number in lower + [qpn]:
        bad = env.buffer(4096)
        index = await env.post(number, env.write_wqe(4096, sges=[bad]), ring=False)
        env.fail_payload(number, index, bad, env.qps[number].config.psn)
        after = await env.post(number, env.write_wqe(4096), ring=False)
        regions[("old", number)] = (bad.addr, bad.addr + bad.length)
        wanted[number] = [(index, L.CST_LOCAL_ACCESS), (after, L.CST_FLUSHED)]
    for number in lower + [qpn]:
        await env.doorbell(number)
    await env.wait_for(lambda: ("old", qpn) in errors, f"QP {qpn} read error", poll=5)
    await ClockCycles(dut.clk, env.rng.randrange(1, 30))

    # reset and rewrite
    env.cover.modify(qpn, L.QPS_RESET)
    env.model.modify(qpn, L.QPS_RESET, env.cycle())
    env.peer.forget(qpn)
    env.records.forget(qpn)
    reset = await run_command(env, qpn, L.QP_CMD_MODIFY, L.QPS_RESET)
    env.model.qps[qpn].error_cycle = reset.done or env.cycle()
    state = env.qps[qpn]
    state.completed = state.posted
    state.completed_slots = state.posted_slots
    write = await run_command(env, qpn, L.QP_CMD_WRITE)

    # new failed packet on the second PSN
    await env.new_qp(qpn, **fields)
    good = env.buffer(4096, offset=env.rng.randrange(64))
    bad = env.buffer(3000, offset=env.rng.randrange(64))
    failed = await env.post(qpn, env.send_wqe(7096, sges=[good, bad]), ring=False)
    env.fail_payload(qpn, failed, bad, fields["psn"])
    regions[("new", qpn)] = (bad.addr, bad.addr + bad.length)
    after = await env.post(qpn, env.send_wqe(100, inline=True), ring=False)
    await env.doorbell(qpn)
    wanted[qpn] = [(failed, L.CST_LOCAL_ACCESS), (after, L.CST_FLUSHED)]

    # completions and evidence
    await env.wait_done(budget=300000)
    for number, statuses_wanted in wanted.items():
        seen = statuses(env, number)
        if seen != statuses_wanted:
            env.checker.fault(f"QP {number}: completions {seen}, expected {statuses_wanted}")
    moved_later = [number for number in lower
                   if any(cycle > errors.get(("new", qpn), 0) for cycle in completion_cycles(env, [number]))]
    env.log.info("reset busy %s cycles, WRITE busy %s cycles; old report in cycle %d, new report in cycle %s, "
                 "%d lower QPs completed their error move after it", reset.busy, write.busy, errors[("old", qpn)],
                 errors.get(("new", qpn)), len(moved_later))
    if not moved_later:
        env.log.warning("every lower QP had moved before the new report, so the old one was no longer pending")
    if L.qpc_field(await env.read_qp(qpn), "state") != L.QPS_ERROR:
        env.checker.fault(f"QP {qpn} is not in ERROR after its new failed packet")
    await env.finish("reset_discards_pending_report")


@cocotb.test()
async def test_reset_after_started_move(dut):
    """MODIFY to RESET of a QP a few cycles after its own payload read error, so that its error
    move may already have started, then a WRITE at CMD_DONE and new WQEs. The old WQEs complete
    either not at all or as the error move's cause and flush, in a CQ of their own, and the new
    WQEs complete as those of a new QP."""
    env = Env(dut, seed=1730, timing=ReadTiming(latency=120))
    await env.start()
    await env.mark_setup_done()
    await env.write(L.REG_INT_ENABLE, L.INT_CMD_DONE)

    for index, delay in enumerate((0, 3, 8, 20, 60, 150, 400, 1000)):
        qpn = 30 + index
        old_cqn = 5 + index

        # the old incarnation completes into a CQ that the poller leaves alone
        old_cq = await env.add_cq(old_cqn, log_size=4)
        config = await env.add_qp(qpn, pmtu=3, cqn=old_cqn)
        del env.cqs[old_cqn]
        fields = next_incarnation(env, config)
        await env.write_qp(QpConfig(qpn=qpn, **fields), command=False)

        seen = Event()
        bad = env.buffer(2048, offset=env.rng.randrange(64))

        def on_error(arid, addr, low=bad.addr, high=bad.addr + bad.length, event=seen):
            if low <= addr < high:
                event.set()

        env.host.error_observers.append(on_error)
        failed = await env.post(qpn, env.write_wqe(2048, sges=[bad]), ring=False)
        env.fail_payload(qpn, failed, bad, config.psn)
        after = await env.post(qpn, env.send_wqe(300, pieces=2), ring=False)
        await env.doorbell(qpn)
        await seen.wait()
        await ClockCycles(dut.clk, delay)

        # reset, WRITE at CMD_DONE and new WQEs
        env.cover.modify(qpn, L.QPS_RESET)
        env.model.modify(qpn, L.QPS_RESET, env.cycle())
        env.peer.forget(qpn)
        env.records.forget(qpn)
        reset = await run_command(env, qpn, L.QP_CMD_MODIFY, L.QPS_RESET)
        env.model.qps[qpn].error_cycle = reset.done or env.cycle()
        state = env.qps[qpn]
        state.completed = state.posted
        state.completed_slots = state.posted_slots
        write = await run_command(env, qpn, L.QP_CMD_WRITE)
        await env.new_qp(qpn, **fields)
        fresh = [await env.post(qpn, wqe, ring=False) for wqe in new_wqes(env, 4)]
        await env.doorbell(qpn)
        await env.wait_done(budget=100000)

        new = statuses(env, qpn)
        if new != [(position, L.CST_SUCCESS) for position in fresh]:
            env.checker.fault(f"QP {qpn}: completions {new} after the WRITE, expected {fresh} with SUCCESS")
        qp_state = L.qpc_field(await env.read_qp(qpn), "state")
        if qp_state != L.QPS_RTS:
            env.checker.fault(f"QP {qpn}: READ returns state {qp_state} after the WRITE, expected RTS")

        # old CQ, read directly
        await ClockCycles(dut.clk, 200)
        old = []
        for slot in range(old_cq.size):
            cqe, phase, _ = L.decode_cqe(env.host.read(old_cq.base + 32 * slot, 32))
            if phase != 1:
                break
            old.append((cqe.qpn, cqe.wqe_idx, cqe.status))
        env.completions += len(old)
        allowed = ([], [(qpn, failed, L.CST_LOCAL_ACCESS), (qpn, after, L.CST_FLUSHED)])
        if old not in allowed:
            env.checker.fault(f"QP {qpn}: old incarnation wrote {old}, expected nothing or its cause and flush")
        env.log.info("delay %d: reset busy %s cycles, WRITE busy %s cycles, old incarnation completions %s",
                     delay, reset.busy, write.busy, old or "none")

    await env.finish("reset_after_started_move")
