# =============================================================================
# test_contention.py : recovery and build commands under full load
# =============================================================================

import math
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge

from tb import layouts as L
from tb.env import CLOCK_PS, Env, full_size
from tb.host import ReadTiming
from tb.model import NAK_STATUS, REQUEST_OPCODES, RESPONSE_OPCODES, psn_add, psn_diff, rnr_delay_ticks
from tb.records import check_counters, check_restarts, requests_between
from tb.system import REC_READY, LossyLink, PortProbe, high, wire_seconds

PRESCALE = 16

# Record port wait of an ACK or READ_RSP record in the specification's recovery details. It leaves
# out stall cycles that the ports do not show, so it is reported here and asserted at the top level.
RECORD_WAIT_BOUND = 999

# -----------------------------------------------------------------------------
# Port monitors
# -----------------------------------------------------------------------------


class CompletionProbe:
    """Completion writes as they are accepted on the W channel: (cycle, QP, WQE index, status)."""

    def __init__(self, env):
        self.env = env
        self.writes = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            if high(dut.m_axi_wvalid) and high(dut.m_axi_wready):
                data = int(dut.m_axi_wdata.value).to_bytes(32, "little")
                self.writes.append((self.env.cycle(), int.from_bytes(data[2:4], "little"),
                                    int.from_bytes(data[0:2], "little"), data[5]))

    def stop(self):
        self.task.cancel()

    def first(self, qpn, since, statuses):
        return next((cycle for cycle, number, _, status in self.writes
                     if number == qpn and cycle >= since and status in statuses), None)


class RecoveryLog:
    """Rewinds and error moves that accepted records started, as the model applied them, and the
    wait of every ACK and READ_RSP record at the port."""

    def __init__(self, env, qpns):
        self.env = env
        self.seen = {qpn: 0 for qpn in qpns}
        self.rewinds = []            # (QP, PSN, kind, record, accept cycle)
        self.errors = []             # (QP, PSN, syndrome, accept cycle)
        self.longest_wait = (0, None)
        env.records.listeners.append(self._accepted)

    def _accepted(self, pending):
        record = pending.record
        if record.rtype not in (L.REC_ACK, L.REC_READ_RSP):
            return
        wait = pending.accept_cycle - pending.offer_cycle
        if wait > self.longest_wait[0]:
            self.longest_wait = (wait, record)
        qp = self.env.model.qps.get(record.qpn)
        if qp is None or record.qpn not in self.seen:
            return
        if len(qp.rewinds) > self.seen[record.qpn]:
            self.seen[record.qpn] = len(qp.rewinds)
            psn, kind = qp.rewinds[-1]

            # the model notes a timeout rewind when its restart reaches the wire
            if kind != "timeout":
                self.rewinds.append((record.qpn, psn, kind, record, pending.accept_cycle))
        if record.syndrome in NAK_STATUS and qp.error_cycle == pending.accept_cycle:
            self.errors.append((record.qpn, record.psn, record.syndrome, pending.accept_cycle))


def first_request(env, qpn, psn, since):
    return next((start for start, _, number, opcode, seen, _ in env.frame_log
                 if number == qpn and seen == psn and start > since and opcode in REQUEST_OPCODES), None)


class SelectiveLoss(LossyLink):
    """Request loss on some QPs only."""

    def __init__(self, env, rate, rng, qpns):
        super().__init__(env, rate, rng)
        self.qpns = set(qpns)

    def receive(self, qpn, packet):
        if qpn in self.qpns:
            super().receive(qpn, packet)
        else:
            self.deliver(qpn, packet)


# -----------------------------------------------------------------------------
# Posting
# -----------------------------------------------------------------------------


async def feed(env, qpn, make_wqe, count, batch=16):
    """Post count WQEs as fast as the ring frees up, one doorbell per batch."""
    state = env.qps[qpn]
    size = state.config.ring_slots
    left = count
    while left:
        free = size - (state.posted_slots - state.completed_slots)
        posted = 0
        while left and posted < batch:
            wqe = make_wqe()
            if wqe.slots > free:
                break
            await env.post(qpn, wqe, ring=False)
            free -= wqe.slots
            posted += 1
            left -= 1
        if posted:
            await env.doorbell(qpn)
        else:
            await ClockCycles(env.dut.clk, 16)


def summary(values):
    if not values:
        return "none"
    return f"{len(values)} cases, mean {sum(values) / len(values):.0f}, max {max(values)} cycles"


# -----------------------------------------------------------------------------
# Recovery under small-packet load
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_recovery_under_small_packets(dut):
    """Zero-length Sends on 32 QPs at the MAC's packet rate, every packet acknowledged, while other
    QPs take sequence error NAKs, RNR NAKs, ACK timeouts and remote error NAKs."""
    full = full_size()
    env = Env(dut, seed=1701, mac="100g", peer_delay=100, coalesce=1, stall_cycles=40000)
    await env.start()
    await env.set_tick_prescale(PRESCALE)

    # QPs
    streamers = list(range(32))
    naked = [100, 101, 102, 103]
    rnr = [110, 111]
    timed = [120, 121]
    failing = [130, 131]
    recovering = naked + rnr + timed + failing
    for qpn in streamers:
        await env.add_qp(qpn, pmtu=5, ring_log_size=6, cqn=qpn % 4)
    for qpn in naked + rnr:
        await env.add_qp(qpn, pmtu=1, ring_log_size=6, cqn=4 + qpn % 4)
    timeout_code = 6
    for qpn in timed:
        await env.add_qp(qpn, pmtu=1, ring_log_size=5, cqn=6, timeout=timeout_code, retry_cnt=7)
    for qpn in failing:
        await env.add_qp(qpn, pmtu=1, ring_log_size=6, cqn=7)
    await env.mark_setup_done()

    log = RecoveryLog(env, recovering)
    probe = CompletionProbe(env)
    SelectiveLoss(env, 0.04, random.Random(1702), naked)

    # RNR NAKs every 24 PSNs, a remote error on the error QPs' twelfth and twentieth PSNs
    rnr_code = 2
    for qpn in rnr:
        for step in range(1, 12):
            env.peer.faults.nak[(qpn, psn_add(env.qps[qpn].config.psn, 24 * step))] = L.SYN_RNR | rnr_code
    fatal = {failing[0]: (12, L.SYN_NAK_ACCESS), failing[1]: (20, L.SYN_NAK_INVALID)}
    for qpn, (offset, syndrome) in fatal.items():
        env.peer.faults.nak[(qpn, psn_add(env.qps[qpn].config.psn, offset))] = syndrome

    def small_send():
        return env.send_wqe(env.rng.randrange(0, 700), pieces=env.rng.randrange(1, 3))

    # ACK timeouts: every ACK of a batch is lost until the batch has restarted
    timeouts = []

    async def time_out(qpn, rounds):
        model = env.model.qps[qpn]
        for _ in range(rounds):
            env.peer.faults.drop_acks[qpn] = -1
            first = model.next_psn
            since = len(env.frame_log)
            for _ in range(2):
                await env.post(qpn, env.send_wqe(0), ring=False)
            await env.doorbell(qpn)
            await env.wait_for(lambda: first_request(env, qpn, first, 0) is not None, f"QP {qpn} batch sent",
                               budget=40000)
            armed = first_request(env, qpn, first, 0)
            last = psn_add(first, 1)
            await env.wait_for(lambda: [e[4] for e in env.frame_log[since:] if e[2] == qpn].count(last) >= 2,
                               f"QP {qpn} timeout restart", budget=200000)
            restart = first_request(env, qpn, first, armed)
            timeouts.append((qpn, restart - armed - env.model.timeout_cycles(model)))

            # The test answers the replay itself once it is on the wire, because an ACK of a replayed
            # packet may complete packets that are past check-in and not yet on the wire
            env.peer.faults.drop_acks.pop(qpn, None)
            await env.send_record(qpn, last)
            state = env.qps[qpn]
            await env.wait_for(lambda: state.completed == state.posted, f"QP {qpn} batch completed",
                               budget=200000, poll=50)

    # the error QPs keep posting after their error move, and those WQEs are flushed too
    async def fail(qpn, count):
        await feed(env, qpn, lambda: env.send_wqe(0), count)
        await env.wait_for(lambda: env.model.qps[qpn].state == L.QPS_ERROR, f"QP {qpn} error move",
                           budget=200000)
        for _ in range(4):
            await env.post(qpn, env.send_wqe(0))

    per_streamer = 192 if full else 96
    tasks = [cocotb.start_soon(feed(env, qpn, lambda: env.send_wqe(0), per_streamer)) for qpn in streamers]
    tasks += [cocotb.start_soon(feed(env, qpn, small_send, per_streamer // 2)) for qpn in naked]
    tasks += [cocotb.start_soon(feed(env, qpn, lambda: env.send_wqe(0), per_streamer * 2)) for qpn in rnr]
    tasks += [cocotb.start_soon(time_out(qpn, 6 if full else 3)) for qpn in timed]
    tasks += [cocotb.start_soon(fail(qpn, 40)) for qpn in failing]
    for task in tasks:
        await task
    await env.wait_done(budget=1_500_000)
    probe.stop()

    # ports: restart after each NAK, RNR wait and timeout, and the flush after a remote error
    sequence_waits = []
    rnr_waits = []
    for qpn, psn, kind, record, accepted in log.rewinds:
        restart = first_request(env, qpn, psn, accepted)
        if restart is None:
            env.checker.fault(f"QP {qpn}: rewind to 0x{psn:06x} accepted in cycle {accepted}, never restarted")
            continue
        if kind == "rnr":
            delay = math.ceil(rnr_delay_ticks(record.syndrome & 0x1F)) * PRESCALE
            rnr_waits.append(restart - accepted - delay)
        else:
            sequence_waits.append(restart - accepted)
    flush_waits = []
    cause_waits = []
    for qpn, psn, syndrome, accepted in log.errors:
        flushed = probe.first(qpn, accepted, (L.CST_FLUSHED,))
        cause = probe.first(qpn, accepted, (NAK_STATUS[syndrome],))
        if flushed is None or cause is None:
            env.checker.fault(f"QP {qpn}: remote error NAK at 0x{psn:06x}, no FLUSHED or cause completion after it")
            continue
        flush_waits.append(flushed - accepted)
        cause_waits.append(cause - accepted)
    if len(log.errors) != len(failing):
        env.checker.fault(f"{len(log.errors)} remote error moves, expected {len(failing)}")

    frames = [entry for entry in env.frame_log if entry[2] in streamers]
    start, end = frames[0][0], frames[-1][0]
    window = [entry for entry in env.frame_log if start <= entry[0] < end]
    busy = wire_seconds(entry[5] for entry in window) / ((end - start) * CLOCK_PS * 1e-12)
    env.log.info("streamers: %d zero-length Sends in %d cycles, %d frames of every QP in that time, "
                 "wire %.1f%% busy", len(frames), end - start, len(window), 100 * busy)
    env.log.info("sequence error NAK to the first frame at its PSN: %s", summary(sequence_waits))
    env.log.info("RNR NAK to the restart, less the RNR delay: %s", summary(rnr_waits))
    env.log.info("ACK timeout, counted from the batch's first frame, to the restart: %s",
                 summary([wait for _, wait in timeouts]))
    env.log.info("remote error NAK to the cause completion: %s, to the first FLUSHED completion: %s",
                 summary(cause_waits), summary(flush_waits))
    wait, record = log.longest_wait
    env.log.info("longest wait of an ACK or READ_RSP record at the record port: %d cycles (%s), against a bound "
                 "of %d counted cycles that the top level asserts", wait, record, RECORD_WAIT_BOUND)
    if not sequence_waits or not rnr_waits or not timeouts:
        env.checker.fault(f"{len(sequence_waits)} sequence error rewinds, {len(rnr_waits)} RNR rewinds and "
                          f"{len(timeouts)} timeouts seen, every kind expected")

    check_restarts(env)
    await check_counters(env)
    await env.check_error_log()
    await env.finish("recovery_under_small_packets")


# -----------------------------------------------------------------------------
# Second payload read error after a context rewrite
# -----------------------------------------------------------------------------

# Cycles between the end of a MODIFY to RESET and the WRITE that follows it
RESET_SETTLE = 64


def statuses(env, qpn, since=0):
    return [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles[since:] if cqe.qpn == qpn]


@cocotb.test()
async def test_read_error_after_rewrite(dut):
    """QP 40 fails a payload read while 24 QPs numbered below it fail theirs, so its report waits
    behind their error moves. Software resets and writes QP 40 before its turn, and a later
    WQE of the new context fails a read too. Only the second failure moves QP 40 to error."""
    env = Env(dut, seed=1710, mac="ready")
    await env.start()
    target = 40
    others = list(range(1, 25))
    for qpn in others + [target]:
        await env.add_qp(qpn, pmtu=3, ring_log_size=4)
    await env.mark_setup_done()
    probe = CompletionProbe(env)

    # every QP's first WQE fails its payload read
    wanted = {}
    for qpn in others:
        bad = env.buffer(500, offset=env.rng.randrange(64))
        failed = await env.post(qpn, env.send_wqe(500, sges=[bad]), ring=False)
        env.fail_payload(qpn, failed, bad, env.qps[qpn].config.psn)
        after = await env.post(qpn, env.send_wqe(100), ring=False)
        wanted[qpn] = [(failed, L.CST_LOCAL_ACCESS), (after, L.CST_FLUSHED)]
    first_bad = env.buffer(500, offset=9)
    first_failed = await env.post(target, env.send_wqe(500, sges=[first_bad]), ring=False)
    env.fail_payload(target, first_failed, first_bad, env.qps[target].config.psn)

    # the new context waits in QP_DATA, so that the commands can follow the failure at once
    old = env.qps[target].config
    fresh = dict(vars(old))
    del fresh["qpn"]
    fresh.update(psn=env.rng.randrange(1 << 24), wqe_idx=0,
                 ring_base=env.host.allocator.take(64 * old.ring_slots, align=4096))
    await env.write_qp(L.QpConfig(qpn=target, **fresh), command=False)

    reported = Event()

    def on_error(arid, addr):
        if first_bad.addr <= addr < first_bad.addr + first_bad.length:
            reported.set()

    env.host.error_observers.append(on_error)
    for qpn in others + [target]:
        await env.doorbell(qpn)
    await reported.wait()
    report_cycle = env.cycle()

    # The report must reach the retransmit unit before QP_CMD is written, because a report that
    # arrives while the command is busy may be kept. It follows the failed packet's last read beat.
    def reading():
        return any(first_bad.addr - 32 < burst.addr < first_bad.addr + first_bad.length
                   for burst in env.host.pending)

    await env.wait_for(lambda: not reading(), "the failed packet's reads returned", budget=2000, poll=1)
    await ClockCycles(dut.clk, 32)

    # evidence that the report is still pending when QP_CMD is written
    def moved_others():
        return sum(1 for _, qpn, _, status in probe.writes if qpn in others and status == L.CST_LOCAL_ACCESS)

    target_writes = [entry for entry in probe.writes if entry[1] == target]
    env.log.info("QP %d: read error in cycle %d, MODIFY to RESET written from cycle %d with %d completions of "
                 "QP %d written and %d of the %d other QPs' error completions written", target, report_cycle,
                 env.cycle(), len(target_writes), target, moved_others(), len(others))
    if target_writes or moved_others() == len(others):
        env.checker.fault(f"the other QPs' error moves were done or QP {target} completed before the "
                          "commands, so the case was not reached")
    await env.modify_qp(target, L.QPS_RESET)
    env.log.info("QP %d: MODIFY to RESET done in cycle %d", target, env.cycle())

    # a WRITE at once after the reset meets another fault, which its own test covers
    await ClockCycles(dut.clk, RESET_SETTLE)
    env.log.info("QP %d: WRITE written in cycle %d with PSN 0x%06x (was 0x%06x), %d of the other QPs' error "
                 "completions written", target, env.cycle(), fresh["psn"], old.psn, moved_others())
    await env.qp_command(target, L.QP_CMD_WRITE)
    target_writes = [entry for entry in probe.writes if entry[1] == target]
    env.log.info("QP %d: WRITE done in cycle %d with %d completions of QP %d written and %d of the other QPs' "
                 "error completions written", target, env.cycle(), len(target_writes), target, moved_others())
    if target_writes:
        env.checker.fault(f"QP {target} wrote completions {target_writes} for the report that its reset discards")

    # the new context: two Sends that the silent peer leaves unacknowledged, a failing Send and one more
    await env.new_qp(target, **fresh)
    env.peer.faults.dead.add(target)
    since = len(env.completion_cycles)
    base = fresh["psn"]
    indices = [await env.post(target, env.send_wqe(300, pieces=2), ring=False) for _ in range(2)]
    second_bad = env.buffer(700, offset=3)
    second_failed = await env.post(target, env.send_wqe(700, sges=[second_bad]), ring=False)
    env.fail_payload(target, second_failed, second_bad, psn_add(base, 2))
    indices += [second_failed, await env.post(target, env.send_wqe(60, inline=True), ring=False)]
    await env.doorbell(target)
    await env.wait_done(budget=100000)
    probe.stop()

    for qpn, entries in wanted.items():
        if statuses(env, qpn) != entries:
            env.checker.fault(f"QP {qpn}: completions {statuses(env, qpn)}, expected {entries}")
    expected = [(indices[0], L.CST_FLUSHED), (indices[1], L.CST_FLUSHED), (second_failed, L.CST_LOCAL_ACCESS),
                (indices[3], L.CST_FLUSHED)]
    seen = statuses(env, target, since)
    env.log.info("QP %d after the WRITE: completions %s, expected %s", target, seen, expected)
    if seen != expected:
        env.checker.fault(f"QP {target}: completions {seen} after the WRITE, expected {expected}")
    sent = [psn for _, _, psn in env.requests(target)]
    if sent != [base, psn_add(base, 1)]:
        env.checker.fault(f"QP {target} sent PSNs {[hex(p) for p in sent]} after the WRITE, expected the two Sends")

    # packets checked in after a failed one never reach the wire, and still cost their accesses
    for qpn in others + [target]:
        sent_psn = L.qpc_field(await env.read_qp(qpn), "psn")
        env.unsent_packets += psn_diff(sent_psn, env.model.qps[qpn].next_psn)
    word = await env.read(L.err_qp_register(L.CST_LOCAL_ACCESS))
    psn = await env.read(L.err_psn_register(L.CST_LOCAL_ACCESS))
    env.log.info("ERR1_QP 0x%08x, ERR1_PSN 0x%06x", word, psn)
    await env.check_error_log()
    for qpn in others + [target]:
        state = L.qpc_field(await env.read_qp(qpn), "state")
        if state != L.QPS_ERROR:
            env.checker.fault(f"QP {qpn}: READ returns state {state}, expected ERROR")
    await env.finish("read_error_after_rewrite")


@cocotb.test()
@cocotb.parametrize(step=[100, 5000])
async def test_write_at_reset_end(dut, step):
    """A QP with an unacknowledged Send is reset, and its context is written with a PSN step further
    on as soon as QP_CMD_STATUS.busy clears. The reset returns the Send's credit alone, and the QP
    sends afresh from the new PSN."""
    env = Env(dut, seed=1730 + step, mac="ready")
    await env.start()
    qpn = 40
    await env.add_qp(qpn, pmtu=3, ring_log_size=4)
    await env.mark_setup_done()
    env.peer.faults.dead.add(qpn)
    await env.post(qpn, env.send_wqe(500))
    await env.wait_for(lambda: env.model.qps[qpn].sent_packets == 1, "the Send on the wire")
    await ClockCycles(dut.clk, 100)
    credits = await env.read(L.REG_CREDIT_FREE)

    # the new context waits in QP_DATA, so that the WRITE follows the reset at once
    old = env.qps[qpn].config
    fresh = dict(vars(old))
    del fresh["qpn"]
    fresh.update(psn=psn_add(old.psn, step), wqe_idx=0,
                 ring_base=env.host.allocator.take(64 * old.ring_slots, align=4096))
    await env.write_qp(L.QpConfig(qpn=qpn, **fresh), command=False)
    await env.modify_qp(qpn, L.QPS_RESET)
    reset_cycle = env.cycle()
    await env.qp_command(qpn, L.QP_CMD_WRITE)
    env.log.info("CREDIT_FREE %d with the Send unacknowledged, MODIFY to RESET done in cycle %d, WRITE with PSN "
                 "0x%06x (was 0x%06x) done in cycle %d", credits, reset_cycle, fresh["psn"], old.psn, env.cycle())

    await env.new_qp(qpn, **fresh)
    index = await env.post(qpn, env.send_wqe(100))
    await env.wait_done(budget=20000)
    if statuses(env, qpn) != [(index, L.CST_SUCCESS)]:
        env.checker.fault(f"QP {qpn}: completions {statuses(env, qpn)}, expected WQE {index} SUCCESS alone")
    sent = [psn for _, _, psn in env.requests(qpn)]
    if sent != [old.psn, fresh["psn"]]:
        env.checker.fault(f"QP {qpn} sent PSNs {[hex(p) for p in sent]}, expected 0x{old.psn:06x} and "
                          f"0x{fresh['psn']:06x}")
    await env.finish(f"write_at_reset_end_{step}")


# -----------------------------------------------------------------------------
# Build commands under full request load
# -----------------------------------------------------------------------------

# Request packets that may leave between a build command's acceptance and its first response
# packet, less the terms that depend on earlier commands and the record input
AHEAD_BASE = 46
AHEAD_PER_LONG_READ = 7
SHORT_READ = 256


def response_starts(env, commands):
    """First-beat cycles of each command's response packets, given in the order they left."""
    frames = [entry[0] for entry in env.frame_log if entry[3] in RESPONSE_OPCODES]
    starts = []
    position = 0
    for command in commands:
        starts.append(frames[position:position + len(command.packets)])
        position += len(command.packets)
    return starts


@cocotb.test()
@cocotb.parametrize(load=["mixed", "zero"])
async def test_builds_under_request_load(dut, load):
    """ACK and Read response build commands, alone and in bursts, while 16 QPs keep Writes and
    Sends waiting for grants, MAC at 100 Gb/s. Every command's response leaves in order and within
    the stated count of request packets after its acceptance. The zero-length load fills every place
    of the pipeline with request packets."""
    full = full_size()
    timing = ReadTiming(latency=40, jitter=40, reorder="random")
    env = Env(dut, seed=1720 if load == "mixed" else 1721, mac="100g", peer_delay=60, timing=timing)
    await env.start()
    qpns = list(range(200, 216))
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=env.rng.choice([1, 2, 3]), ring_log_size=6, cqn=qpn % 4)
    await env.mark_setup_done()
    probe = PortProbe(dut, env.cycle)
    probe.start()

    # records in the order accepted, for the W term
    accepted = []
    env.records.listeners.append(lambda pending: accepted.append(pending))

    def request_wqe(qpn):
        if load == "zero":
            return env.send_wqe(0)
        mtu = env.qps[qpn].config.mtu
        length = env.rng.choice([0, env.rng.randrange(1, 64), env.rng.randrange(1, 3 * mtu)])
        if env.rng.random() < 0.5:
            return env.write_wqe(length, pieces=env.rng.randrange(1, 3), offset=env.rng.randrange(64))
        return env.send_wqe(length, pieces=env.rng.randrange(1, 3), offset=env.rng.randrange(64))

    commands = []

    async def build():
        rounds = 80 if full else 40
        for _ in range(rounds):
            await ClockCycles(dut.clk, env.rng.randrange(0, 400))
            for _ in range(env.rng.choice([1, 1, 2, 4, 8])):
                qpn = env.rng.choice(qpns)
                psn = env.rng.randrange(1 << 24)
                if env.rng.random() < 0.5:
                    commands.append(await env.responder.build_ack(qpn, psn, env.rng.randrange(1 << 24)))
                    continue
                mtu = env.qps[qpn].config.mtu
                length = env.rng.choice([0, env.rng.randrange(1, SHORT_READ + 1),
                                         env.rng.randrange(SHORT_READ + 1, 3 * mtu + 1)])
                source = env.buffer(length, offset=env.rng.randrange(64))
                commands.append(await env.responder.build_read(qpn, psn, env.rng.randrange(1 << 24), source.addr,
                                                               length, source.lkey))

    per_qp = (96 if full else 48) * (4 if load == "zero" else 1)
    builder = cocotb.start_soon(build())
    feeders = [cocotb.start_soon(feed(env, qpn, lambda qpn=qpn: request_wqe(qpn), per_qp, batch=8))
               for qpn in qpns]
    await builder
    for feeder in feeders:
        await feeder
    await env.wait_done(budget=2_000_000)
    probe.stop()

    # requests ahead of each response against the bound's terms at the acceptance
    order = {id(pending): position for position, pending in enumerate(accepted)}
    starts = response_starts(env, commands)
    worst = (0, None)
    most = 0
    long_reads = 0
    for index, command in enumerate(commands):
        taken = command.pending.accept_cycle
        if not starts[index]:
            env.checker.fault(f"build command {index} left no response packet")
            continue
        ahead = requests_between(env, taken, starts[index][0])
        earlier = list(zip(commands[:index], starts[:index]))
        unsent = [sum(1 for cycle in cycles if cycle >= taken) for _, cycles in earlier]
        r_term = sum(unsent)
        c_term = sum(1 for count in unsent if count)
        m_term = sum(1 for other, cycles in earlier if other.is_read and cycles and cycles[0] >= taken
                     and sum(len(packet.payload) for packet in other.packets) > SHORT_READ)
        w_term = 0
        position = order[id(command.pending)]
        if position and accepted[position - 1].record.rtype in (L.REC_ACK, L.REC_READ_RSP):
            flags = probe.flags
            offset = taken - probe.first
            w_term = next((step for step in range(1, len(flags) - offset)
                           if flags[offset + step] & REC_READY), len(flags) - offset)
        bound = AHEAD_BASE + r_term + c_term + AHEAD_PER_LONG_READ * m_term + w_term
        most = max(most, ahead)
        if command.is_read and sum(len(packet.payload) for packet in command.packets) > SHORT_READ:
            long_reads = max(long_reads, ahead - (bound - AHEAD_BASE))
        if ahead - (bound - AHEAD_BASE) > worst[0] or worst[1] is None:
            worst = (ahead - (bound - AHEAD_BASE), (index, ahead, r_term, c_term, m_term, w_term))
        if ahead > bound:
            env.checker.fault(f"build command {index} (QP {command.qpn}): {ahead} request packets between its "
                              f"acceptance in cycle {taken} and its first response in cycle {starts[index][0]}, "
                              f"bound {bound} (R {r_term}, C {c_term}, M {m_term}, W {w_term})")

    reads = sum(1 for command in commands if command.is_read)
    last_request = max(entry[0] for entry in env.frame_log if entry[3] in REQUEST_OPCODES)
    loaded = sum(1 for command in commands if command.pending.accept_cycle < last_request)
    env.log.info("%d build commands (%d Read responses, %d response packets) beside %d request packets, %d of the "
                 "commands accepted before the last request left", len(commands), reads, env.responder.frames,
                 env.request_frames, loaded)
    if loaded < len(commands) * 3 // 4:
        env.checker.fault(f"only {loaded} of {len(commands)} build commands met request load")
    index, ahead, r_term, c_term, m_term, w_term = worst[1]
    env.log.info("most request packets ahead of a response: %d; largest count less the R, C, 7M and W terms: %d "
                 "against %d (command %d: %d ahead, R %d, C %d, M %d, W %d), %d for a Read response over %d "
                 "bytes", most, worst[0], AHEAD_BASE, index, ahead, r_term, c_term, m_term, w_term, long_reads,
                 SHORT_READ)
    await env.finish(f"builds_under_request_load_{load}")
