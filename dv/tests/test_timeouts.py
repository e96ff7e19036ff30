# =============================================================================
# test_timeouts.py : ACK timeouts, retry counts, RNR waits and replays
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env
from tb.frames import parse_frame
from tb.model import (
    OP_READ_REQUEST,
    OP_READ_RSP_ONLY,
    STRAGGLER_CYCLES,
    ack_timeout_ticks,
    psn_add,
)

PRESCALE = 64

# The specification bounds a timer's lateness by one scan period without giving it a figure. One
# pass over the 1,024 QPs at one per cycle is assumed, plus two ticks and the pipeline.
SCAN_CYCLES = 1024
LATE_MARGIN = 2 * PRESCALE + 400

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def appearances(env, qpn, psn):
    """Wire start cycles of every request of the QP at psn."""
    return [cycle for cycle, _, seen in env.requests(qpn) if seen == psn]


def sent_times(env, qpn, psn):
    return len(appearances(env, qpn, psn))


async def wait_sent(env, qpn, psn, times=1, budget=50000):
    return await env.wait_for(lambda: sent_times(env, qpn, psn) >= times,
                              f"QP {qpn} PSN 0x{psn:06x} sent {times} times", budget=budget)


def check_statuses(env, qpn, wanted):
    seen = [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles if cqe.qpn == qpn]
    if seen != wanted:
        env.checker.fault(f"QP {qpn}: completions {seen}, expected {wanted}")


def read_requests(env, qpn):
    dest = env.qps[qpn].config.dest_qpn.to_bytes(3, "big")
    return [parse_frame(frame)[0] for frame in env.captured[env.frames_at_reset:]
            if bytes(frame[47:50]) == dest and frame[42] == OP_READ_REQUEST]


async def wait_sent_after(env, qpn, psn, cycle, budget=50000):
    await env.wait_for(lambda: any(seen > cycle for seen in appearances(env, qpn, psn)),
                       f"QP {qpn} PSN 0x{psn:06x} sent after cycle {cycle}", budget=budget)


def manual(env, qpn):
    """The test answers for the QP's responder itself."""
    env.peer.faults.dead.add(qpn)


async def timed_env(dut, seed, **options):
    env = Env(dut, seed=seed, **options)
    await env.start()
    await env.set_tick_prescale(PRESCALE)
    return env


def timeout_cycles(code):
    return ack_timeout_ticks(code) * PRESCALE


# -----------------------------------------------------------------------------
# Local ACK timeout and retry count
# -----------------------------------------------------------------------------


@cocotb.test()
@cocotb.parametrize(start=[0x100, (1 << 24) - 2])
async def test_ack_timeout(dut, start):
    """Every ACK of a three-packet Send is lost. The QP rewinds to its oldest unacknowledged PSN
    once the timeout has passed, and the duplicates' ACKs complete it. The second case wraps the
    PSN at 2^24 inside the retransmission."""
    env = await timed_env(dut, 1200)
    qpn = 90
    await env.add_qp(qpn, pmtu=1, timeout=1, retry_cnt=3, psn=start)
    await env.add_qp(91, pmtu=1)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    env.peer.faults.drop_acks[qpn] = -1

    rung = env.cycle()
    index = await env.post(qpn, env.send_wqe(3 * 256 - 20, pieces=2))
    await env.post(91, env.send_wqe(2000, pieces=2))
    await wait_sent(env, qpn, psn_add(base, 2))
    last_sent = appearances(env, qpn, psn_add(base, 2))[0]
    restart = await wait_sent(env, qpn, base, times=2, budget=20 * timeout_cycles(1))
    env.peer.faults.drop_acks.pop(qpn)
    restart = appearances(env, qpn, base)[1]
    await env.wait_done(budget=40000)

    deadline = timeout_cycles(1)
    env.log.info("restart %d cycles after the doorbell, %d after the last packet, timeout %d cycles",
                 restart - rung, restart - last_sent, deadline)
    if restart - rung < deadline:
        env.checker.fault(f"restart {restart - rung} cycles after the doorbell, before the {deadline}-cycle timeout")
    if restart - last_sent > deadline + SCAN_CYCLES + LATE_MARGIN:
        env.checker.fault(f"restart {restart - last_sent} cycles after the last packet, timeout {deadline}")
    check_statuses(env, qpn, [(index, L.CST_SUCCESS)])
    await env.check_counters(["timeout", "retx", "ack_drop_window"])
    await env.check_interrupts(L.INT_TIMEOUT)
    await env.finish(f"ack_timeout_{start:06x}")


@cocotb.test()
async def test_lost_retransmission(dut):
    """A sequence error NAK whose retransmitted packet is lost again. The responder stays silent,
    so the ACK timeout recovers it."""
    env = await timed_env(dut, 1201)
    qpn = 92
    await env.add_qp(qpn, pmtu=1, timeout=2, retry_cnt=3)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    lost = psn_add(base, 4)
    losses = {lost: 2}
    deliver = env.peer.receive

    def receive(number, packet):
        peer_qp = env.peer.qps[number]
        if number == qpn and packet.psn == peer_qp.epsn and losses.get(packet.psn):
            losses[packet.psn] -= 1
            return
        deliver(number, packet)

    env.peer.receive = receive
    index = await env.post(qpn, env.write_wqe(10 * 256, pieces=3))
    await env.wait_done(budget=60000)

    if sent_times(env, qpn, lost) != 3:
        env.checker.fault(f"PSN 0x{lost:06x} sent {sent_times(env, qpn, lost)} times, expected 3")
    check_statuses(env, qpn, [(index, L.CST_SUCCESS)])
    await env.check_counters(["timeout", "nak_seq", "retx"])
    await env.finish("lost_retransmission")


@cocotb.test()
async def test_retry_exhausted_timeouts(dut):
    """Every ACK is lost and retry_cnt is 2: two timeout rewinds, then RETRY_EXCEEDED on the
    oldest uncompleted WQE, and the rest flushed."""
    env = await timed_env(dut, 1202)
    qpn = 93
    await env.add_qp(qpn, pmtu=1, timeout=1, retry_cnt=2)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    env.peer.faults.drop_acks[qpn] = -1

    first = await env.post(qpn, env.send_wqe(400, pieces=2))
    second = await env.post(qpn, env.send_wqe(40))
    await env.wait_done(budget=40 * timeout_cycles(1))
    later = await env.post(qpn, env.send_wqe(40))
    await env.wait_done(budget=20000)

    restarts = appearances(env, qpn, base)
    gaps = [b - a for a, b in zip(restarts, restarts[1:])]
    env.log.info("first PSN sent at %s, gaps %s", restarts, gaps)
    if len(restarts) != 3:
        env.checker.fault(f"first PSN sent {len(restarts)} times, expected 3 (two retries)")
    if any(gap < timeout_cycles(1) for gap in gaps):
        env.checker.fault(f"retransmissions {gaps} cycles apart, timeout {timeout_cycles(1)}")
    check_statuses(env, qpn, [(first, L.CST_RETRY_EXCEEDED), (second, L.CST_FLUSHED), (later, L.CST_FLUSHED)])
    await env.check_error_log()
    await env.check_counters(["timeout"])
    await env.check_interrupts(L.INT_TIMEOUT | L.INT_QP_ERROR)
    await env.finish("retry_exhausted_timeouts")


@cocotb.test()
async def test_retry_exhausted_naks(dut):
    """Three sequence error NAKs at rising PSNs with retry_cnt 2 and no ACK between them. A NAK's
    implied acknowledgement does not reload the count, so the third moves the QP to error."""
    env = await timed_env(dut, 1203)
    qpn = 94
    await env.add_qp(qpn, pmtu=1, retry_cnt=2)
    await env.mark_setup_done()
    manual(env, qpn)
    base = env.qps[qpn].config.psn
    write = await env.post(qpn, env.write_wqe(6 * 256))
    send = await env.post(qpn, env.send_wqe(30))
    await wait_sent(env, qpn, psn_add(base, 6))

    await env.send_record(qpn, psn_add(base, 1), L.SYN_NAK_SEQ)
    await wait_sent(env, qpn, psn_add(base, 6), times=2)
    await env.send_record(qpn, psn_add(base, 3), L.SYN_NAK_SEQ)
    await wait_sent(env, qpn, psn_add(base, 6), times=3)
    await env.send_record(qpn, psn_add(base, 4), L.SYN_NAK_SEQ)
    later = await env.post(qpn, env.send_wqe(30))
    await env.wait_done(budget=20000)

    check_statuses(env, qpn, [(write, L.CST_RETRY_EXCEEDED), (send, L.CST_FLUSHED), (later, L.CST_FLUSHED)])
    await env.check_error_log()
    await env.check_counters(["nak_seq", "retx"])
    await env.finish("retry_exhausted_naks")


@cocotb.test()
async def test_retry_reload(dut):
    """retry_cnt 1: a NAK, then an ACK of new PSNs that reloads the count, then a second NAK that
    must rewind instead of exhausting the retries (protocol models, retry count reload)."""
    env = await timed_env(dut, 1204)
    qpn = 95
    await env.add_qp(qpn, pmtu=1, retry_cnt=1)
    await env.mark_setup_done()
    manual(env, qpn)
    base = env.qps[qpn].config.psn
    write = await env.post(qpn, env.write_wqe(6 * 256))
    await wait_sent(env, qpn, psn_add(base, 5))

    await env.send_record(qpn, psn_add(base, 1), L.SYN_NAK_SEQ)
    await wait_sent(env, qpn, psn_add(base, 5), times=2)
    await env.send_record(qpn, psn_add(base, 2))
    await env.send_record(qpn, psn_add(base, 4), L.SYN_NAK_SEQ)
    await wait_sent(env, qpn, psn_add(base, 5), times=3)
    await env.send_record(qpn, psn_add(base, 5))
    await env.wait_done(budget=20000)

    restarts = [psn for psn, _ in env.model.qps[qpn].restarts]
    if restarts != [psn_add(base, 1), psn_add(base, 4)]:
        env.checker.fault(f"restarts at {[hex(p) for p in restarts]}, expected base+1 and base+4")
    check_statuses(env, qpn, [(write, L.CST_SUCCESS)])
    await env.check_counters(["nak_seq", "retx"])
    await env.finish("retry_reload")


@cocotb.test()
async def test_nak_copy_dropped(dut):
    """A copy of a sequence error NAK that arrives after the retransmission it caused, with no
    acknowledgement since, is dropped and does not rewind again (protocol models, NAK copies)."""
    env = await timed_env(dut, 1205)
    qpn = 96
    await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    manual(env, qpn)
    base = env.qps[qpn].config.psn
    write = await env.post(qpn, env.write_wqe(6 * 256))
    await wait_sent(env, qpn, psn_add(base, 5))

    await env.send_record(qpn, psn_add(base, 2), L.SYN_NAK_SEQ)
    await wait_sent(env, qpn, psn_add(base, 5), times=2)
    await env.send_record(qpn, psn_add(base, 2), L.SYN_NAK_SEQ)
    await ClockCycles(dut.clk, 1500)
    if sent_times(env, qpn, psn_add(base, 2)) != 2:
        env.checker.fault(f"PSN base+2 sent {sent_times(env, qpn, psn_add(base, 2))} times, the copy rewound")
    await env.send_record(qpn, psn_add(base, 5))
    await env.wait_done(budget=20000)

    check_statuses(env, qpn, [(write, L.CST_SUCCESS)])
    await env.check_counters(["nak_seq", "retx"])
    await env.finish("nak_copy_dropped")


# -----------------------------------------------------------------------------
# RNR NAK
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_rnr_delay(dut):
    """RNR NAKs with timer codes 1, 4 and 6, each delay measured against the RNR timer table
    while another QP keeps sending."""
    env = await timed_env(dut, 1210)
    qpn = 100
    await env.add_qp(qpn, pmtu=2)
    await env.add_qp(101, pmtu=1, ring_log_size=8)
    await env.mark_setup_done()

    for code in (1, 4, 6):
        psn = env.model.qps[qpn].next_psn
        waits = len(env.model.qps[qpn].rnr_waits)
        env.peer.faults.nak[(qpn, psn)] = L.SYN_RNR | code
        index = await env.post(qpn, env.send_wqe(300))
        await env.wait_for(lambda: len(env.model.qps[qpn].rnr_waits) > waits, f"RNR NAK with code {code}")
        for _ in range(12):
            await env.post(101, env.send_wqe(700, pieces=2), ring=False)
        await env.doorbell(101)
        await env.wait_done(budget=200000)

        accepted = env.model.qps[qpn].rnr_waits[-1][0] if env.model.qps[qpn].rnr_waits else None
        copies = appearances(env, qpn, psn)
        if accepted is None or len(copies) != 2:
            env.checker.fault(f"code {code}: RNR accepted in cycle {accepted}, PSN sent {len(copies)} times")
            continue
        delay = copies[1] - accepted
        wanted = env.model.rnr_cycles(code)
        others = [cycle for cycle, _, _ in env.requests(101) if accepted < cycle < copies[1]]
        env.log.info("code %d: restart %d cycles after the RNR NAK, table %d, %d frames of QP 101 meanwhile",
                     code, delay, wanted, len(others))
        if delay < wanted:
            env.checker.fault(f"code {code}: restart {delay} cycles after the RNR NAK, table delay {wanted}")
        if delay > wanted + SCAN_CYCLES + LATE_MARGIN:
            env.checker.fault(f"code {code}: restart {delay} cycles after the RNR NAK, table delay {wanted}")
        if not others:
            env.checker.fault(f"code {code}: QP 101 sent nothing during the RNR wait")
        statuses = [cqe.status for _, cqe in env.completion_cycles if cqe.qpn == qpn and cqe.wqe_idx == index]
        if statuses != [L.CST_SUCCESS]:
            env.checker.fault(f"code {code}: WQE {index} completed with {statuses}")
    await env.check_counters(["nak_rnr", "rnr_wait", "retx"])
    await env.finish("rnr_delay")


@cocotb.test()
async def test_rnr_many_waits(dut):
    """Eight QPs wait out RNR delays while a ninth rings its doorbell. The waiting QPs hold no WQE
    slots, so the ninth sends and completes while they wait (Design review results, C5)."""
    env = await timed_env(dut, 1213)
    waiting = list(range(130, 138))
    for qpn in waiting:
        await env.add_qp(qpn, pmtu=1)
    await env.add_qp(140, pmtu=1, ring_log_size=7)
    await env.mark_setup_done()
    for qpn in waiting:
        env.peer.faults.nak[(qpn, env.qps[qpn].config.psn)] = L.SYN_RNR | 9
        for _ in range(6):
            await env.post(qpn, env.send_wqe(64, inline=True), ring=False)
        await env.doorbell(qpn)
    await env.wait_for(lambda: all(env.model.qps[qpn].rnr_waits for qpn in waiting), "eight RNR NAKs")
    started = env.cycle()
    for _ in range(40):
        await env.post(140, env.send_wqe(300, pieces=2), ring=False)
    await env.doorbell(140)
    await env.wait_for(lambda: env.qps[140].completed == 40, "the ninth QP's completions", budget=100000)
    took = env.cycle() - started
    delay = env.model.rnr_cycles(9)
    env.log.info("the ninth QP finished 40 Sends in %d cycles, RNR delay %d cycles", took, delay)
    if took >= delay:
        env.checker.fault(f"the ninth QP took {took} cycles, longer than the {delay}-cycle RNR delay")
    await env.wait_done(budget=200000)
    await env.check_counters(["nak_rnr", "rnr_wait"])
    await env.finish("rnr_many_waits")


@cocotb.test()
async def test_rnr_exhausted(dut):
    """rnr_retry 1: the second RNR NAK at the same PSN ends in RNR_RETRY_EXCEEDED. A second QP
    with rnr_retry 7 takes nine RNR NAKs and completes."""
    env = await timed_env(dut, 1211)
    await env.add_qp(102, pmtu=2, rnr_retry=1)
    await env.add_qp(103, pmtu=2, rnr_retry=7)
    await env.mark_setup_done()
    for qpn in (102, 103):
        manual(env, qpn)
    syndrome = L.SYN_RNR | 1

    base = env.qps[102].config.psn
    first = await env.post(102, env.send_wqe(800, pieces=2))
    second = await env.post(102, env.send_wqe(10))
    await wait_sent(env, 102, psn_add(base, 2))
    await env.send_record(102, base, syndrome)
    await wait_sent(env, 102, base, times=2)
    await env.send_record(102, base, syndrome)
    later = await env.post(102, env.send_wqe(10))
    await env.wait_done(budget=20000)
    check_statuses(env, 102, [(first, L.CST_RNR_EXCEEDED), (second, L.CST_FLUSHED), (later, L.CST_FLUSHED)])
    cause = [cqe for _, cqe in env.completion_cycles if cqe.qpn == 102 and cqe.wqe_idx == first]
    if cause and cause[0].syndrome != syndrome:
        env.checker.fault(f"RNR_RETRY_EXCEEDED completion syndrome 0x{cause[0].syndrome:02x}, expected "
                          f"0x{syndrome:02x}")

    base = env.qps[103].config.psn
    index = await env.post(103, env.send_wqe(100))
    for attempt in range(9):
        await wait_sent(env, 103, base, times=attempt + 1)
        await env.send_record(103, base, syndrome)
    await wait_sent(env, 103, base, times=10)
    await env.send_record(103, base)
    await env.wait_done(budget=20000)
    check_statuses(env, 103, [(index, L.CST_SUCCESS)])

    await env.check_error_log()
    await env.check_counters(["nak_rnr", "rnr_wait"])
    await env.finish("rnr_exhausted")


@cocotb.test()
async def test_rnr_then_modify_error(dut):
    """MODIFY to ERROR while the QP waits out an RNR delay. The WQEs are flushed and the expiry
    of the delay must not restart the QP."""
    env = await timed_env(dut, 1212)
    qpn = 104
    await env.add_qp(qpn, pmtu=2)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    env.peer.faults.nak[(qpn, psn_add(base, 1))] = L.SYN_RNR | 8
    first = await env.post(qpn, env.send_wqe(100))
    second = await env.post(qpn, env.send_wqe(700, pieces=2))
    third = await env.post(qpn, env.send_wqe(100))
    await env.wait_for(lambda: env.model.qps[qpn].rnr_waits, "RNR NAK accepted")
    await env.wait_for(lambda: env.qps[qpn].completed >= 1, "first completion")
    env.peer.hold()
    await env.modify_qp(qpn, L.QPS_ERROR)
    later = await env.post(qpn, env.send_wqe(20))
    await env.wait_done(budget=20000)
    await ClockCycles(dut.clk, env.model.rnr_cycles(8) + SCAN_CYCLES)

    if sent_times(env, qpn, psn_add(base, 1)) != 1:
        env.checker.fault("the QP restarted after its error move")
    check_statuses(env, qpn, [(first, L.CST_SUCCESS), (second, L.CST_FLUSHED), (third, L.CST_FLUSHED),
                              (later, L.CST_FLUSHED)])
    env.peer.release()
    await env.finish("rnr_then_modify_error")


# -----------------------------------------------------------------------------
# Read limit and credits
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_max_rd(dut):
    """Five 4 KB Reads against max_rd 2, and 17 Reads of 64 KB against the limit of 16, with a
    slow responder. Never more Read requests outstanding on the wire than the limit."""
    env = Env(dut, seed=1220, peer_delay=600)
    await env.start()
    env.model.check_read_limit = True
    await env.add_qp(110, pmtu=3, max_rd=2)
    await env.add_qp(111, pmtu=5, max_rd=0, ring_log_size=6)
    await env.mark_setup_done()
    for _ in range(5):
        await env.post(110, env.read_wqe(4096), ring=False)
    for _ in range(17):
        await env.post(111, env.read_wqe(65536), ring=False)
    await env.doorbell(110)
    await env.doorbell(111)
    await env.wait_done(budget=200000)

    for qpn, limit in ((110, 2), (111, 16)):
        most = env.model.qps[qpn].most_reads
        env.log.info("QP %d: at most %d Read requests outstanding, limit %d", qpn, most, limit)
        if most != limit:
            env.checker.fault(f"QP {qpn}: at most {most} Read requests outstanding, the test needs {limit}")
    await env.finish("max_rd")


@cocotb.test()
async def test_credit_exhaustion_reads_nak(dut):
    """Long Reads at MTU 256 spend every PSN credit while another QP's Write loses a packet. The
    NAK rewind must go through and every credit must come back."""
    env = Env(dut, seed=1221, peer_delay=200)
    await env.start()
    env.model.strict_reads = False
    await env.add_qp(120, pmtu=1)
    await env.add_qp(121, pmtu=1)
    await env.mark_setup_done()
    lost = psn_add(env.qps[121].config.psn, 37)
    env.peer.faults.drop_requests.add((121, lost))
    for length in (256 * 1024, 256 * 1024, 1024 * 1024):
        await env.post(120, env.read_wqe(length), ring=False)
    for _ in range(16):
        await env.post(121, env.write_wqe(2048, pieces=2), ring=False)
    await env.doorbell(120)
    await env.doorbell(121)
    await env.wait_for(lambda: env.model.qps[121].rewinds, "NAK on QP 121", budget=200000, poll=100)
    credits = await env.read(L.REG_CREDIT_FREE)
    env.log.info("CREDIT_FREE %d when the NAK was accepted", credits)
    await env.wait_done(budget=400000)

    restarts = [psn for psn, _ in env.model.qps[121].restarts]
    if restarts != [lost]:
        env.checker.fault(f"QP 121 restarts at {[hex(p) for p in restarts]}, expected one at 0x{lost:06x}")
    await env.finish("credit_exhaustion_reads_nak")


# -----------------------------------------------------------------------------
# Replay rules
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_replay_clamp(dut):
    """After a timeout rewind of a 40-packet Send, a coalesced ACK names its last PSN while the
    replay has sent only a few packets again. It acknowledges nothing at or past the live PSN,
    so credits never exceed 4,096 and the Send completes only after its replay (protocol models,
    clamp at the live PSN and window to the horizon)."""
    env = await timed_env(dut, 1230)
    qpn = 105
    await env.add_qp(qpn, pmtu=1, timeout=3, retry_cnt=3)
    await env.mark_setup_done()
    manual(env, qpn)
    base = env.qps[qpn].config.psn
    last = psn_add(base, 39)
    index = await env.post(qpn, env.send_wqe(40 * 256, pieces=4))
    await wait_sent(env, qpn, last)
    await wait_sent(env, qpn, base, times=2, budget=20 * timeout_cycles(3))

    await env.send_record(qpn, last)
    credits = await env.read(L.REG_CREDIT_FREE)
    if credits > L.PSN_CREDITS:
        env.checker.fault(f"CREDIT_FREE reads {credits} after the early ACK")
    await wait_sent(env, qpn, last, times=2)
    resent = appearances(env, qpn, last)[1]
    await ClockCycles(dut.clk, 200)
    await env.send_record(qpn, last)
    await env.wait_done(budget=20000)

    done = [cycle for cycle, cqe in env.completion_cycles if cqe.qpn == qpn]
    if done and done[0] < resent:
        env.checker.fault(f"Send completed in cycle {done[0]}, before its replay ended in cycle {resent}")
    check_statuses(env, qpn, [(index, L.CST_SUCCESS)])
    await env.check_counters(["timeout", "ack_drop_window"])
    await env.finish("replay_clamp")


@cocotb.test()
async def test_replay_window(dut):
    """One lost ACK and retry_cnt 1. The duplicates' ACKs name PSNs past the live PSN but before
    the horizon, lie in the window, and finish the replay with one retry (protocol models, window
    to the horizon)."""
    env = await timed_env(dut, 1231)
    qpn = 106
    await env.add_qp(qpn, pmtu=1, timeout=1, retry_cnt=1, psn=0x200)
    await env.mark_setup_done()
    env.peer.faults.drop_acks[qpn] = 1
    index = await env.post(qpn, env.send_wqe(3 * 256 - 5, pieces=2))
    await env.wait_done(budget=40000)
    check_statuses(env, qpn, [(index, L.CST_SUCCESS)])
    await env.check_counters(["timeout", "ack_drop_window"])
    await env.finish("replay_window")


@cocotb.test()
async def test_replay_read_one_response(dut):
    """A timeout replays a Send, a four-response Read and a Send. Below the horizon each Read
    request asks for one response, and a sequence error NAK during the replay keeps the horizon
    (protocol models, one-response Read requests and horizon carried by a rewind)."""
    env = await timed_env(dut, 1232)
    qpn = 107
    await env.add_qp(qpn, pmtu=1, timeout=3, retry_cnt=3)
    await env.mark_setup_done()
    manual(env, qpn)
    base = env.qps[qpn].config.psn
    first = await env.post(qpn, env.send_wqe(100))
    read = await env.post(qpn, env.read_wqe(4 * 256))
    last = await env.post(qpn, env.send_wqe(100))
    await wait_sent(env, qpn, psn_add(base, 5))
    await wait_sent(env, qpn, base, times=2, budget=20 * timeout_cycles(3))
    await wait_sent(env, qpn, psn_add(base, 1), times=2)
    accepted = await env.send_record(qpn, psn_add(base, 1), L.SYN_NAK_SEQ)
    await wait_sent_after(env, qpn, psn_add(base, 5), accepted)

    for offset in range(1, 5):
        await env.send_record(qpn, psn_add(base, offset), L.SYN_ACK, L.REC_READ_RSP, OP_READ_RSP_ONLY)
    await env.send_record(qpn, psn_add(base, 5))
    await env.wait_done(budget=20000)

    reissued = [p.reth[2] for p in read_requests(env, qpn)[1:]]
    if any(length != 256 for length in reissued):
        env.checker.fault(f"Read requests below the horizon ask for {reissued} bytes, expected one response each")
    check_statuses(env, qpn, [(first, L.CST_SUCCESS), (read, L.CST_SUCCESS), (last, L.CST_SUCCESS)])
    await env.finish("replay_read_one_response")


@cocotb.test()
async def test_implied_on_ack(dut):
    """Read PSNs 0 to 3 and a Write at 4. Response 3 is lost and the Write's ACK passes it: an
    implied sequence error reissues the Read at 3 for one response (Design review results, R5)."""
    env = await timed_env(dut, 1233)
    qpn = 108
    await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    env.peer.faults.drop_read_rsp.add((qpn, psn_add(base, 3)))
    read_wqe = env.read_wqe(4 * 256)
    read = await env.post(qpn, read_wqe)
    write = await env.post(qpn, env.write_wqe(100))
    await env.wait_done(budget=40000)

    reissued = [p for p in read_requests(env, qpn) if p.psn == psn_add(base, 3)]
    wanted = (read_wqe.remote_addr + 3 * 256, read_wqe.rkey, 256)
    if len(reissued) != 1 or reissued[0].reth != wanted:
        env.checker.fault(f"Read reissued as {[p.describe() for p in reissued]}, expected one at base+3 with "
                          f"RETH {wanted}")
    check_statuses(env, qpn, [(read, L.CST_SUCCESS), (write, L.CST_SUCCESS)])
    await env.check_counters(["nak_seq"])
    await env.check_interrupts(L.INT_NAK)
    await env.finish("implied_on_ack")


@cocotb.test()
async def test_implied_on_nak(dut):
    """A Read's last response is lost, then a NAK arrives past it: an RNR NAK on one QP and a
    sequence error NAK on another. Each is an implied sequence error at the missing response
    and has no other effect (protocol models, implied sequence error on a NAK)."""
    env = await timed_env(dut, 1234)
    for qpn in (112, 113):
        await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    indices = {}
    for qpn in (112, 113):
        base = env.qps[qpn].config.psn
        env.peer.faults.drop_read_rsp.add((qpn, psn_add(base, 3)))
        if qpn == 112:
            env.peer.faults.nak[(qpn, psn_add(base, 4))] = L.SYN_RNR | 14
        else:
            env.peer.faults.drop_requests.add((qpn, psn_add(base, 4)))
        indices[qpn] = [await env.post(qpn, env.read_wqe(4 * 256)), await env.post(qpn, env.send_wqe(50)),
                        await env.post(qpn, env.send_wqe(60))]
    await env.wait_done(budget=40000)

    for qpn in (112, 113):
        check_statuses(env, qpn, [(index, L.CST_SUCCESS) for index in indices[qpn]])
    await env.check_counters(["nak_seq", "rnr_wait"])
    await env.finish("implied_on_nak")


@cocotb.test()
async def test_stale_responses_one_retry(dut):
    """retry_cnt 1 and one lost response inside an eight-response Read, with the later responses
    still arriving. They are ignored after the implied sequence error, so exactly one retry is
    spent (Design review results, C3)."""
    env = await timed_env(dut, 1235)
    qpn = 114
    await env.add_qp(qpn, pmtu=1, retry_cnt=1)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    env.peer.faults.drop_read_rsp.add((qpn, psn_add(base, 2)))
    read = await env.post(qpn, env.read_wqe(8 * 256 - 30))
    send = await env.post(qpn, env.send_wqe(70))
    await env.wait_done(budget=40000)
    check_statuses(env, qpn, [(read, L.CST_SUCCESS), (send, L.CST_SUCCESS)])
    await env.check_counters(["nak_seq"])
    await env.finish("stale_responses_one_retry")



@cocotb.test()
async def test_stale_after_timeout(dut):
    """retry_cnt 1. After a timeout replays a Read, a stale response from the first transmission
    passes the expected one and must be ignored, so the single retry is enough (protocol models,
    ignoring after a timeout rewind)."""
    env = await timed_env(dut, 1236)
    qpn = 115
    await env.add_qp(qpn, pmtu=1, timeout=2, retry_cnt=1)
    await env.mark_setup_done()
    manual(env, qpn)
    base = env.qps[qpn].config.psn
    read = await env.post(qpn, env.read_wqe(4 * 256))
    send = await env.post(qpn, env.send_wqe(50))
    await wait_sent(env, qpn, psn_add(base, 4))
    await wait_sent(env, qpn, base, times=2, budget=20 * timeout_cycles(2))

    await env.send_record(qpn, psn_add(base, 2), L.SYN_ACK, L.REC_READ_RSP, OP_READ_RSP_ONLY)
    await wait_sent(env, qpn, psn_add(base, 4), times=2)
    for offset in range(4):
        await env.send_record(qpn, psn_add(base, offset), L.SYN_ACK, L.REC_READ_RSP, OP_READ_RSP_ONLY)
    await env.send_record(qpn, psn_add(base, 4))
    await env.wait_done(budget=20000)

    check_statuses(env, qpn, [(read, L.CST_SUCCESS), (send, L.CST_SUCCESS)])
    await env.check_counters(["timeout", "nak_seq"])
    await env.finish("stale_after_timeout")
