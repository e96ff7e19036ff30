# =============================================================================
# test_errors.py : QP error moves, flushes and QP resets
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge, with_timeout

from tb import layouts as L
from tb.env import CLOCK_PS, Env
from tb.model import STRAGGLER_CYCLES, psn_add

FATAL_NAKS = {
    L.SYN_NAK_INVALID: (L.CST_REMOTE_INVALID, "nak_invalid"),
    L.SYN_NAK_ACCESS:  (L.CST_REMOTE_ACCESS, "nak_access"),
    L.SYN_NAK_OP:      (L.CST_REMOTE_OP, "nak_op"),
}

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


async def quiet_records(env):
    """Hold the peer and let the record port drain, so no record races a QP command."""
    env.peer.hold()
    await env.wait_for(lambda: not env.records.queue, "record port drained", budget=20000)
    await ClockCycles(env.dut.clk, 200)
    for cq in env.cqs.values():
        await env._drain_cq(cq)


def check_statuses(env, qpn, wanted):
    """The QP's completions, as (WQE index, status), against wanted in order."""
    seen = [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles if cqe.qpn == qpn]
    if seen != wanted:
        env.checker.fault(f"QP {qpn}: completions {seen}, expected {wanted}")


async def check_state(env, qpn, wanted):
    state = L.qpc_field(await env.read_qp(qpn), "state")
    if state != wanted:
        env.checker.fault(f"QP {qpn}: READ returns state {state}, expected {wanted}")


async def wait_error(env, qpn, what):
    await env.wait_for(lambda: env.model.qps[qpn].state == L.QPS_ERROR, what)


async def wait_completed(env, qpn, budget=60000):
    state = env.qps[qpn]
    await env.wait_for(lambda: state.completed == state.posted, f"QP {qpn} completions", budget=budget, poll=50)


# -----------------------------------------------------------------------------
# Fatal NAKs
# -----------------------------------------------------------------------------


@cocotb.test()
@cocotb.parametrize(syndrome=list(FATAL_NAKS))
async def test_fatal_nak_mid_message(dut, syndrome):
    """A fatal NAK on the sixth packet of an eight-packet Write, with WQEs posted before and after."""
    status, counter = FATAL_NAKS[syndrome]
    env = Env(dut, seed=1100 + syndrome)
    await env.start()
    qpn = 20
    await env.add_qp(qpn, pmtu=1, ring_log_size=5)
    await env.add_qp(21, pmtu=2)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn

    done = await env.post(qpn, env.send_wqe(300, pieces=2))
    await env.wait_done(budget=20000)

    nak_psn = psn_add(base, 2 + 5)
    env.peer.faults.nak[(qpn, nak_psn)] = syndrome
    write = await env.post(qpn, env.write_wqe(8 * 256 - 10, pieces=3), ring=False)
    send = await env.post(qpn, env.send_wqe(100), ring=False)
    read = await env.post(qpn, env.read_wqe(600))
    for _ in range(6):
        await env.post(21, env.write_wqe(2000, pieces=2))
    await wait_error(env, qpn, "fatal NAK")
    later = [await env.post(qpn, env.send_wqe(64, inline=True)) for _ in range(2)]
    await env.wait_done(budget=60000)

    wanted = [(done, L.CST_SUCCESS), (write, status), (send, L.CST_FLUSHED), (read, L.CST_FLUSHED)]
    check_statuses(env, qpn, wanted + [(index, L.CST_FLUSHED) for index in later])
    cause = [cqe for _, cqe in env.completion_cycles if cqe.qpn == qpn and cqe.wqe_idx == write]
    if cause and cause[0].syndrome != syndrome:
        env.checker.fault(f"cause completion syndrome 0x{cause[0].syndrome:02x}, expected 0x{syndrome:02x}")
    await env.check_error_log()
    await env.check_counters([counter, "nak_seq"])
    await env.check_interrupts(L.INT_NAK | L.INT_QP_ERROR)
    await check_state(env, qpn, L.QPS_ERROR)
    await env.finish(f"fatal_nak_{syndrome:02x}")


@cocotb.test()
async def test_error_log_overrun(dut):
    """Two remote access NAKs on two QPs: the second replaces the entry and sets OVERRUN, and
    writing ones clears VALID and OVERRUN."""
    env = Env(dut, seed=1110)
    await env.start()
    for qpn in (22, 23):
        await env.add_qp(qpn, pmtu=2)
    await env.mark_setup_done()
    for qpn in (22, 23):
        env.peer.faults.nak[(qpn, psn_add(env.qps[qpn].config.psn, 1))] = L.SYN_NAK_ACCESS
        await env.post(qpn, env.send_wqe(900, pieces=2))
        await wait_error(env, qpn, f"NAK on QP {qpn}")
        await wait_completed(env, qpn)
    await env.check_error_log()
    await env.write(L.err_qp_register(L.CST_REMOTE_ACCESS), 0xC000_0000)
    word = await env.read(L.err_qp_register(L.CST_REMOTE_ACCESS))
    if word >> 30:
        env.checker.fault(f"ERR2_QP reads 0x{word:08x} after writing ones to VALID and OVERRUN")
    await env.finish("error_log_overrun")


# -----------------------------------------------------------------------------
# Software error moves
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_modify_error_mid_message(dut):
    """MODIFY to ERROR in the middle of a 40-packet Write, with WQEs posted before and after."""
    env = Env(dut, seed=1120)
    await env.start()
    qpn = 30
    await env.add_qp(qpn, pmtu=1, ring_log_size=5)
    await env.add_qp(31, pmtu=1)
    await env.mark_setup_done()

    done = await env.post(qpn, env.send_wqe(200))
    await env.wait_done(budget=20000)
    write = await env.post(qpn, env.write_wqe(40 * 256, pieces=4), ring=False)
    send = await env.post(qpn, env.send_wqe(1000, pieces=2), ring=False)
    read = await env.post(qpn, env.read_wqe(3000))
    for _ in range(4):
        await env.post(31, env.write_wqe(3000, pieces=2))
    await env.wait_for(lambda: env.model.qps[qpn].sent_packets >= 12, "twelve packets sent")

    await quiet_records(env)
    await env.modify_qp(qpn, L.QPS_ERROR)
    later = [await env.post(qpn, env.send_wqe(64, inline=True)) for _ in range(2)]
    env.peer.release()
    await env.wait_done(budget=80000)
    await env.wait_quiet()

    wanted = [(done, L.CST_SUCCESS), (write, L.CST_FLUSHED), (send, L.CST_FLUSHED), (read, L.CST_FLUSHED)]
    check_statuses(env, qpn, wanted + [(index, L.CST_FLUSHED) for index in later])
    await env.check_error_log()
    await env.check_counters(["ack_drop_state"])
    await check_state(env, qpn, L.QPS_ERROR)
    await env.finish("modify_error_mid_message")


@cocotb.test()
async def test_modify_error_during_rewind(dut):
    """MODIFY to ERROR issued in the cycle after a sequence error NAK is accepted, while the QP is
    held for its rewind. The QP must flush and never restart."""
    env = Env(dut, seed=1121)
    await env.start()
    qpn = 32
    await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn
    done = await env.post(qpn, env.send_wqe(100))
    await env.wait_done(budget=20000)

    nak_seen = Event()

    def on_record(pending):
        record = pending.record
        if record.qpn == qpn and record.rtype == L.REC_ACK and record.syndrome == L.SYN_NAK_SEQ:
            nak_seen.set()

    env.records.listeners.append(on_record)
    env.peer.faults.drop_requests.add((qpn, psn_add(base, 1 + 6)))
    write = await env.post(qpn, env.write_wqe(24 * 256, pieces=3))
    await with_timeout(nak_seen.wait(), 40000 * CLOCK_PS, "ps")
    await env.modify_qp(qpn, L.QPS_ERROR)
    later = await env.post(qpn, env.send_wqe(50))
    await env.wait_done(budget=40000)
    await ClockCycles(dut.clk, STRAGGLER_CYCLES)

    check_statuses(env, qpn, [(done, L.CST_SUCCESS), (write, L.CST_FLUSHED), (later, L.CST_FLUSHED)])
    restarts = [psn for _, _, psn in env.requests(qpn) if psn == psn_add(base, 7)]
    if len(restarts) > 1:
        env.checker.fault(f"QP {qpn} restarted at 0x{psn_add(base, 7):06x} after its error move")
    await env.check_error_log()
    await env.finish("modify_error_during_rewind")


# -----------------------------------------------------------------------------
# Payload read errors
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_payload_read_error(dut):
    """A payload read error on the second of three WQEs in flight, then on the second packet of a
    three-packet Send. The failed packet and every later packet of the QP stay off the wire."""
    env = Env(dut, seed=1130)
    await env.start()
    await env.add_qp(40, pmtu=3)
    await env.add_qp(41, pmtu=3)
    await env.mark_setup_done()

    # second of three WQEs, a one-packet Send whose only read fails
    env.peer.hold()
    base = env.qps[40].config.psn
    first = await env.post(40, env.send_wqe(3000, pieces=2), ring=False)
    bad = env.buffer(500, offset=17)
    failed = await env.post(40, env.send_wqe(500, sges=[bad]), ring=False)
    third = await env.post(40, env.write_wqe(2000, pieces=2), ring=False)
    env.fail_payload(40, failed, bad, psn_add(base, 3))
    await env.doorbell(40)
    await wait_error(env, 40, "payload read error")
    later = await env.post(40, env.send_wqe(30, inline=True))
    await wait_completed(env, 40)
    check_statuses(env, 40, [(first, L.CST_FLUSHED), (failed, L.CST_LOCAL_ACCESS), (third, L.CST_FLUSHED),
                             (later, L.CST_FLUSHED)])
    sent = sorted({psn for _, _, psn in env.requests(40)})
    if sent != [psn_add(base, k) for k in range(3)]:
        env.checker.fault(f"QP 40 sent PSNs {[hex(p) for p in sent]}, expected the first WQE's three only")
    await env.check_error_log()

    # second packet of a three-packet Send fails
    base = env.qps[41].config.psn
    first = await env.post(41, env.write_wqe(700), ring=False)
    good = env.buffer(1024, offset=5)
    bad = env.buffer(2048, offset=40)
    failed = await env.post(41, env.send_wqe(3072, sges=[good, bad]), ring=False)
    third = await env.post(41, env.send_wqe(20), ring=False)
    env.fail_payload(41, failed, bad, psn_add(base, 1))
    await env.doorbell(41)
    await wait_error(env, 41, "payload read error")
    await wait_completed(env, 41)
    check_statuses(env, 41, [(first, L.CST_FLUSHED), (failed, L.CST_LOCAL_ACCESS), (third, L.CST_FLUSHED)])
    sent = sorted({psn for _, _, psn in env.requests(41)})
    if sent != [base, psn_add(base, 1)]:
        env.checker.fault(f"QP 41 sent PSNs {[hex(p) for p in sent]}, expected 0x{base:06x} and the next")
    await env.check_error_log()
    await env.check_interrupts(L.INT_QP_ERROR)

    env.peer.release()
    await env.wait_quiet()
    await env.check_counters(["ack_drop_state"])
    await env.finish("payload_read_error")


# -----------------------------------------------------------------------------
# Completion queue full
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_cq_full_during_recovery(dut):
    """A sequence error NAK that arrives while the QP's 16-entry CQ is full waits behind the stalled
    completion, and the rewind runs once software frees the CQ."""
    env = Env(dut, seed=1140)
    await env.start()
    cq = await env.add_cq(3, log_size=4)
    cq.manual_ci = True
    qpn = 60
    await env.add_qp(qpn, pmtu=1, cqn=3)
    await env.mark_setup_done()
    base = env.qps[qpn].config.psn

    # seventeen Sends fill the CQ and leave one completion waiting
    for _ in range(17):
        await env.post(qpn, env.send_wqe(env.rng.randrange(1, 200)), ring=False)
    await env.doorbell(qpn)
    await env.wait_for(lambda: env.completions >= 16, "sixteen completions", poll=50)
    await env.wait_quiet(cycles=400)
    status = await env.read(L.REG_STATUS)
    if not status & L.STATUS_CQ_STALL:
        env.checker.fault(f"STATUS reads 0x{status:x} with the CQ full, CQ_STALL expected")

    # the NAK for PSN 18 must wait until the CQ has room
    lost = psn_add(base, 18)
    env.peer.faults.drop_requests.add((qpn, lost))
    for _ in range(7):
        await env.post(qpn, env.send_wqe(env.rng.randrange(1, 200)), ring=False)
    await env.doorbell(qpn)
    await ClockCycles(dut.clk, 3000)
    sent = env.model.qps[qpn].sent_packets
    env.log.info("%d packets sent with the CQ full, NAK %s", sent,
                 "accepted" if env.model.qps[qpn].rewinds else "not accepted")
    if env.completions != 16:
        env.checker.fault(f"{env.completions} completions with a 16-entry CQ and no CI written")
    if env.model.qps[qpn].restarts:
        env.checker.fault("the QP rewound while a completion waited on its full CQ")

    await env.write(L.cq_register(3, L.CQ_CI), cq.ci)
    cq.ci_written = cq.ci
    await env.wait_done(budget=40000)

    restarts = [psn for psn, _ in env.model.qps[qpn].restarts]
    if restarts != [lost]:
        env.checker.fault(f"restarts at {[hex(p) for p in restarts]}, expected one at 0x{lost:06x}")
    await env.check_counters(["nak_seq", "retx"])
    await env.finish("cq_full_during_recovery")


# -----------------------------------------------------------------------------
# QP reset
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_error_reset_busy_qps(dut):
    """Three rounds of MODIFY to ERROR, flush, MODIFY to RESET and WRITE on two busy QPs while six
    others stream, then full-rate traffic on all of them. CREDIT_FREE returns to 4,096."""
    env = Env(dut, seed=1150, peer_delay=60)
    await env.start()
    victims = (70, 71)
    streamers = range(72, 78)
    for qpn in victims:
        await env.add_qp(qpn, pmtu=1, ring_log_size=5)
    for qpn in streamers:
        await env.add_qp(qpn, pmtu=3, ring_log_size=6)
    await env.mark_setup_done()

    for round_index in range(3):
        for qpn in victims:
            for _ in range(3):
                await env.post(qpn, env.write_wqe(6000, pieces=3, offset=env.rng.randrange(64)), ring=False)
            await env.doorbell(qpn)
        for qpn in streamers:
            for _ in range(2):
                await env.post(qpn, env.write_wqe(4096, pieces=2), ring=False)
            await env.doorbell(qpn)
        await env.wait_for(lambda: all(env.model.qps[q].sent_packets >= 10 for q in victims), "victims busy")

        await quiet_records(env)
        for qpn in victims:
            await env.modify_qp(qpn, L.QPS_ERROR)
        env.peer.release()
        for qpn in victims:
            await wait_completed(env, qpn)
            await env.reset_qp(qpn)
        credits = await env.read(L.REG_CREDIT_FREE)
        env.log.info("round %d: CREDIT_FREE %d after the resets", round_index, credits)
        for qpn in victims:
            await env.add_qp(qpn, pmtu=1, ring_log_size=5)

    for qpn in list(victims) + list(streamers):
        for _ in range(8):
            await env.post(qpn, env.write_wqe(4096, pieces=2, offset=env.rng.randrange(64)), ring=False)
        await env.doorbell(qpn)
    await env.wait_done(budget=400000)
    await env.wait_quiet()
    await env.finish("error_reset_busy_qps")


@cocotb.test()
async def test_reset_doorbell_first_cycle(dut):
    """A busy QP is reset, and a doorbell is written in the first cycle after the MODIFY to RESET
    completes and again after the WRITE that brings the QP back. Only the second one sends."""
    env = Env(dut, seed=1160)
    await env.start()
    qpn = 80
    await env.add_qp(qpn, pmtu=2)
    await env.add_qp(81, pmtu=2)
    await env.mark_setup_done()
    await env.write(L.REG_INT_ENABLE, L.INT_CMD_DONE)

    async def command_then_doorbell(command, state, pi):
        env.recovery_events += 1
        await env.write(L.REG_INT_STATUS, L.INT_ALL)

        # the edge is awaited from before the command write, which a short command can outrun
        done = cocotb.start_soon(with_timeout(RisingEdge(dut.irq), 5000 * CLOCK_PS, "ps"))
        await env.write(L.REG_QP_CMD, qpn | (command << 16) | (state << 24))
        await done
        await env.write(L.REG_DOORBELL, (qpn << 16) | pi)

    for _ in range(4):
        await env.post(qpn, env.write_wqe(3000, pieces=2))
        await env.post(81, env.send_wqe(1500, pieces=2))
    await env.wait_for(lambda: env.model.qps[qpn].sent_packets >= 3, "QP busy")
    await quiet_records(env)
    env.model.modify(qpn, L.QPS_RESET, env.cycle())
    env.peer.forget(qpn)
    env.records.forget(qpn)
    await command_then_doorbell(L.QP_CMD_MODIFY, L.QPS_RESET, (env.qps[qpn].pi + 1) & 0xFFFF)
    env.peer.release()
    await ClockCycles(dut.clk, STRAGGLER_CYCLES + 2000)
    state = env.qps[qpn]
    state.completed = state.posted
    if any(cqe.qpn == qpn and cqe.status != L.CST_SUCCESS for _, cqe in env.completion_cycles):
        env.checker.fault(f"QP {qpn} wrote a completion for its reset")

    before = len([cqe for _, cqe in env.completion_cycles if cqe.qpn == qpn])
    config = await env.new_qp(qpn, pmtu=2)
    indices = [await env.post(qpn, env.send_wqe(700, pieces=2), ring=False) for _ in range(3)]
    await env.write_qp(config, command=False)
    await command_then_doorbell(L.QP_CMD_WRITE, 0, env.qps[qpn].pi)
    await env.wait_done(budget=40000)
    after = [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles if cqe.qpn == qpn][before:]
    if after != [(index, L.CST_SUCCESS) for index in indices]:
        env.checker.fault(f"QP {qpn} after the WRITE: completions {after}, expected {indices} with SUCCESS")
    await env.finish("reset_doorbell_first_cycle")
