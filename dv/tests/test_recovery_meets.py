# =============================================================================
# test_recovery_meets.py : records past the live PSN and recoveries that meet
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.layouts import Record
from tb.env import Env
from tb.model import ack_timeout_ticks, psn_add, psn_diff
from tb.records import (
    acknowledge_all,
    check_counters,
    check_credits_idle,
    check_statuses,
    offer_together,
    request_psns,
    wait_completed,
    wait_sent,
    wait_until,
)

PRESCALE = 2
TIMEOUT_CODE = 5
FIRST_QP = 200

# Syndrome of an RNR NAK whose delay outlasts every test here
RNR_LONG = L.SYN_RNR | 0

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def timeout_cycles():
    return ack_timeout_ticks(TIMEOUT_CODE) * PRESCALE


async def timed_env(dut, seed):
    env = Env(dut, seed=seed)
    await env.start()
    await env.set_tick_prescale(PRESCALE)
    return env


async def manual_qp(env, qpn, **fields):
    """A QP whose responder the test plays itself."""
    config = await env.add_qp(qpn, pmtu=1, **fields)
    env.peer.faults.dead.add(qpn)
    return config.psn


def first_sent(env, qpn, psn):
    return next(cycle for cycle, _, seen in env.requests(qpn) if seen == psn)


async def post_send_and_write(env, qpn):
    """A 300-byte Send (PSNs 0 and 1) and a 600-byte Write (PSNs 2 to 4)."""
    send = await env.post(qpn, env.send_wqe(300, pieces=2), ring=False)
    write = await env.post(qpn, env.write_wqe(600, pieces=2), ring=False)
    await env.doorbell(qpn)
    return send, write


async def unseen_timeouts(env, allowed):
    """ACK timeouts whose rewind an error move overtook leave nothing on the wire. Each one counts
    in CNT_TIMEOUT and costs QP context accesses, so the model takes the counter's figure."""
    seen = await env.read(L.REG_CNT_TIMEOUT)
    extra = seen - env.model.counts["timeout"]
    if not 0 <= extra <= allowed:
        env.checker.fault(f"CNT_TIMEOUT reads {seen}, the model saw {env.model.counts['timeout']} "
                          f"timeouts and at most {allowed} more can be hidden")
        return 0
    env.model.counts["timeout"] = seen
    return extra


# -----------------------------------------------------------------------------
# Records past the live PSN
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_reordered_nak_pair(dut):
    """A 1,536-byte Write (PSNs 0 to 5) and a 100-byte inline Send (PSN 6) are on the wire. A
    sequence NAK at 2 is followed 1 to 100 cycles later by one at 3, as a reordering network
    delivers them. The second finds the live PSN at 2 and is cut back to it, or rewinds to 3 once
    the QP has sent 3 again, so every credit returns once."""
    env = Env(dut, seed=1400)
    await env.start()
    offsets = (1, 2, 3, 5, 8, 13, 20, 30, 45, 65, 100)
    qpns = [FIRST_QP + k for k in range(len(offsets))]
    for qpn in qpns:
        await manual_qp(env, qpn)
    await env.mark_setup_done()

    for qpn, offset in zip(qpns, offsets):
        base = env.qps[qpn].config.psn
        write = await env.post(qpn, env.write_wqe(6 * 256, pieces=2), ring=False)
        send = await env.post(qpn, env.send_wqe(100, inline=True))
        await wait_sent(env, qpn, psn_add(base, 6))
        await ClockCycles(dut.clk, 50)

        first = Record(L.REC_ACK, qpn=qpn, psn=psn_add(base, 2), syndrome=L.SYN_NAK_SEQ)
        second = Record(L.REC_ACK, qpn=qpn, psn=psn_add(base, 3), syndrome=L.SYN_NAK_SEQ)
        if offset == 1:
            pending = await offer_together(env, [first, second])
            gap = pending[1].accept_cycle - pending[0].accept_cycle
        else:
            accepted = await env.send_record(qpn, first.psn, L.SYN_NAK_SEQ)
            await wait_until(env, accepted + offset - 1)
            gap = await env.send_record(qpn, second.psn, L.SYN_NAK_SEQ) - accepted
        credits = await env.read(L.REG_CREDIT_FREE)
        if credits > L.PSN_CREDITS:
            env.checker.fault(f"QP {qpn}: CREDIT_FREE reads {credits} after the second NAK")

        await acknowledge_all(env, qpn)
        restarts = [psn_diff(psn, base) for psn, _ in env.model.qps[qpn].restarts]
        env.log.info("QP %d: second NAK %d cycles after the first, restarts at %s", qpn, gap, restarts)
        if restarts not in ([2], [2, 3]):
            env.checker.fault(f"QP {qpn}: restarts at offsets {restarts}, expected 2 and at most one at 3")
        check_statuses(env, qpn, [(write, L.CST_SUCCESS, 0), (send, L.CST_SUCCESS, 0)])
        await check_credits_idle(env, f"QP {qpn}")

    # A sequence NAK cut back to the PSN of the rewind before it may be taken as a copy, so it
    # counts either as a NAK or as a window drop.
    seen = await check_counters_sum(env)
    env.log.info("CNT_NAK_SEQ %d, CNT_ACK_DROP_WINDOW %d", seen["nak_seq"], seen["ack_drop_window"])
    await env.check_counters(["retx", "timeout"])
    await env.finish("reordered_nak_pair")


async def check_counters_sum(env):
    seen = {"nak_seq": await env.read(L.REG_CNT_NAK_SEQ),
            "ack_drop_window": await env.read(L.REG_CNT_ACK_DROP_WINDOW)}
    wanted = env.model.counts["nak_seq"] + env.model.counts["ack_drop_window"]
    if seen["nak_seq"] + seen["ack_drop_window"] != wanted:
        env.checker.fault(f"CNT_NAK_SEQ {seen['nak_seq']} and CNT_ACK_DROP_WINDOW {seen['ack_drop_window']}, "
                          f"expected {wanted} together")
    return seen


@cocotb.test()
async def test_ack_past_live_unsent(dut):
    """A 40-packet Write at MTU 256. After six packets are on the wire an ACK names PSN 30, and on
    a second QP PSN 39. Neither acknowledges a PSN the QP has not sent, so credits never exceed
    4,096 and the Write completes only after the ACK of its last PSN."""
    env = Env(dut, seed=1401)
    await env.start()
    qpns = (FIRST_QP, FIRST_QP + 1)
    for qpn in qpns:
        await manual_qp(env, qpn)
    await env.mark_setup_done()

    for qpn, named in zip(qpns, (30, 39)):
        base = env.qps[qpn].config.psn
        write = await env.post(qpn, env.write_wqe(40 * 256, pieces=4))
        await wait_sent(env, qpn, psn_add(base, 5))
        await env.send_record(qpn, psn_add(base, named))
        credits = await env.read(L.REG_CREDIT_FREE)
        if credits > L.PSN_CREDITS:
            env.checker.fault(f"QP {qpn}: CREDIT_FREE reads {credits} after the ACK at +{named}")
        await wait_sent(env, qpn, psn_add(base, 39))
        if env.qps[qpn].completed:
            env.checker.fault(f"QP {qpn}: the Write completed before its last PSN was acknowledged")
        await acknowledge_all(env, qpn)
        check_statuses(env, qpn, [(write, L.CST_SUCCESS, 0)])
        if request_psns(env, qpn) != [psn_add(base, k) for k in range(40)]:
            env.checker.fault(f"QP {qpn}: PSNs on the wire are not 0 to 39 once each")
        await check_credits_idle(env, f"QP {qpn}")

    await check_counters(env)
    await env.finish("ack_past_live_unsent")


# -----------------------------------------------------------------------------
# QP commands that meet a rewind
# -----------------------------------------------------------------------------


async def modify_sweep(env, state, offsets, reference, label):
    """One QP per offset: a Send and a Write on the wire, no acknowledgement, then a MODIFY written
    offset cycles after the cycle that reference(qpn, base) returns."""
    qpns = [FIRST_QP + k for k in range(len(offsets))]
    for qpn in qpns:
        await manual_qp(env, qpn, timeout=TIMEOUT_CODE)
    await env.mark_setup_done()

    for qpn, offset in zip(qpns, offsets):
        base = env.qps[qpn].config.psn
        send, write = await post_send_and_write(env, qpn)
        start = await reference(qpn, base)
        await wait_until(env, start + offset)
        await env.modify_qp(qpn, state)
        if state == L.QPS_ERROR:
            await wait_completed(env, qpn)
            check_statuses(env, qpn, [(send, L.CST_FLUSHED, 0), (write, L.CST_FLUSHED, 0)])
        else:
            await ClockCycles(env.dut.clk, 300)
            state_now = env.qps[qpn]
            state_now.completed, state_now.completed_slots = state_now.posted, state_now.posted_slots
        hidden = await unseen_timeouts(env, 1)
        env.log.info("%s: QP %d, MODIFY %d cycles after the reference, %d timeout without a restart",
                     label, qpn, offset, hidden)
        await check_credits_idle(env, f"{label} QP {qpn}")

    await env.check_error_log()
    await env.finish(label)


@cocotb.test()
@cocotb.parametrize(state=[L.QPS_ERROR, L.QPS_RESET])
async def test_modify_meets_timeout(dut, state):
    """MODIFY to ERROR or RESET written from 216 to 252 cycles after the first packet, while the
    first ACK timeout (256 cycles) rewinds the QP. The move sees the rewound send state and every
    credit returns once."""
    env = await timed_env(dut, 1410 + state)

    async def first_packet(qpn, base):
        await wait_sent(env, qpn, base)
        return first_sent(env, qpn, base)

    await modify_sweep(env, state, range(216, 253, 3), first_packet, f"modify_{state}_meets_timeout")


@cocotb.test()
@cocotb.parametrize(state=[L.QPS_ERROR, L.QPS_RESET])
async def test_modify_after_rnr(dut, state):
    """An RNR NAK at the Send's first PSN rewinds the QP at once, and a MODIFY to ERROR or RESET
    follows 0 to 58 cycles after it. Every credit returns once."""
    env = Env(dut, seed=1420 + state)
    await env.start()

    async def rnr_nak(qpn, base):
        await wait_sent(env, qpn, psn_add(base, 4))
        return await env.send_record(qpn, base, RNR_LONG)

    await modify_sweep(env, state, range(0, 59, 4), rnr_nak, f"modify_{state}_after_rnr")


@cocotb.test()
async def test_modify_rts_meets_timeout(dut):
    """MODIFY to RTS of a QP in RTS, written while the first ACK timeout rewinds it. The QP keeps
    the rewound send state, so it sends PSN 0 again after that timeout and completes."""
    env = await timed_env(dut, 1430)
    offsets = range(216, 253, 3)
    qpns = [FIRST_QP + k for k in range(len(offsets))]
    for qpn in qpns:
        await manual_qp(env, qpn, timeout=TIMEOUT_CODE)
    await env.mark_setup_done()

    for qpn, offset in zip(qpns, offsets):
        base = env.qps[qpn].config.psn
        send, write = await post_send_and_write(env, qpn)
        await wait_sent(env, qpn, base)
        start = first_sent(env, qpn, base)
        await wait_until(env, start + offset)
        await env.modify_qp(qpn, L.QPS_RTS)
        await wait_sent(env, qpn, base, times=2, budget=4 * timeout_cycles())
        restart = [cycle for cycle, _, psn in env.requests(qpn) if psn == base][1]
        env.log.info("QP %d: MODIFY %d cycles after the first packet, restart %d cycles after it",
                     qpn, offset, restart - start)
        if restart - start > 2 * timeout_cycles():
            env.checker.fault(f"QP {qpn}: restart {restart - start} cycles after the first packet, "
                              f"the first timeout is due at {timeout_cycles()}")
        await acknowledge_all(env, qpn)
        check_statuses(env, qpn, [(send, L.CST_SUCCESS, 0), (write, L.CST_SUCCESS, 0)])
        await check_credits_idle(env, f"QP {qpn}")

    await env.check_counters(["timeout", "retx", "nak_seq", "ack_drop_window"])
    await env.finish("modify_rts_meets_timeout")


# -----------------------------------------------------------------------------
# NAKs that meet a timeout rewind
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_access_nak_meets_timeout(dut):
    """A remote access error NAK at PSN 1 is accepted from 150 to 255 cycles after the first
    packet, around the first ACK timeout. Whichever acts first, the Send completes with
    REMOTE_ACCESS_ERROR and syndrome 0x62, the Write is flushed and error log 2 names the QP. The
    PSN logged is 1, or 0 when the timeout came first and the NAK was cut back to the live PSN."""
    env = await timed_env(dut, 1440)
    offsets = range(150, 256, 7)
    qpns = [FIRST_QP + k for k in range(len(offsets))]
    for qpn in qpns:
        await manual_qp(env, qpn, timeout=TIMEOUT_CODE)
    await env.mark_setup_done()
    error_qp = L.err_qp_register(L.CST_REMOTE_ACCESS)
    error_psn = L.err_psn_register(L.CST_REMOTE_ACCESS)

    for qpn, offset in zip(qpns, offsets):
        base = env.qps[qpn].config.psn
        send, write = await post_send_and_write(env, qpn)
        await wait_sent(env, qpn, psn_add(base, 4))
        start = first_sent(env, qpn, base)
        await wait_until(env, start + offset)
        await env.send_record(qpn, psn_add(base, 1), L.SYN_NAK_ACCESS)
        await wait_completed(env, qpn)
        check_statuses(env, qpn, [(send, L.CST_REMOTE_ACCESS, L.SYN_NAK_ACCESS), (write, L.CST_FLUSHED, 0)])

        word = await env.read(error_qp)
        logged = psn_diff(await env.read(error_psn), base)
        hidden = await unseen_timeouts(env, 1)
        env.log.info("QP %d: NAK %d cycles after the first packet, PSN +%d logged, %d timeout before it",
                     qpn, offset, logged, hidden)
        if word != (1 << 31) | qpn:
            env.checker.fault(f"QP {qpn}: ERR2_QP reads 0x{word:08x}, expected 0x{(1 << 31) | qpn:08x}")
        if logged not in ((1,) if not hidden else (0, 1)):
            env.checker.fault(f"QP {qpn}: ERR2_PSN reads +{logged} with {hidden} timeouts before the NAK")
        await env.write(error_qp, 3 << 30)
        del env.model.errors[L.CST_REMOTE_ACCESS]
        await ClockCycles(dut.clk, 200)
        await check_credits_idle(env, f"QP {qpn}")

    await env.check_counters(["nak_access"])
    await env.finish("access_nak_meets_timeout")


class SlowFetch:
    """Holds back host reads of one ring slot by a fixed delay while armed."""

    def __init__(self, env, delay):
        self.env = env
        self.delay = delay
        self.address = None
        self.check_ar = env.host._check_ar
        env.host._check_ar = self._check_ar

    def _check_ar(self, ar):
        burst = self.check_ar(ar)
        if burst is not None and self.address is not None and burst.arid >= 32:
            if burst.addr <= self.address < burst.addr + 32 * burst.beats:
                burst.ready_cycle += self.delay
        return burst


@cocotb.test()
async def test_sequence_nak_during_replay(dut):
    """The first ACK timeout replays a Send (PSNs 0 and 1) and a Write (PSNs 2 to 4). The Write's
    WQE is fetched again only after a delay, so the live PSN stays at 2 once the Send has been
    sent again. A sequence NAK at 2 then acknowledges the Send and leaves the send state where it
    is. The NAK is offered from 0 to 30 cycles after the replay's first packet."""
    env = await timed_env(dut, 1450)
    slow = SlowFetch(env, 150)
    offsets = (0, 4, 8, 12, 16, 20, 25, 30)
    qpns = [FIRST_QP + k for k in range(len(offsets))]
    for qpn in qpns:
        # the Send takes the last slot of a 256-byte fetch block and the Write the first of the next
        await manual_qp(env, qpn, timeout=TIMEOUT_CODE, wqe_idx=3)
    await env.mark_setup_done()

    for qpn, offset in zip(qpns, offsets):
        base = env.qps[qpn].config.psn
        send, write = await post_send_and_write(env, qpn)
        await wait_sent(env, qpn, psn_add(base, 4))
        slow.address = env.qps[qpn].ring_base + 64 * (write % env.qps[qpn].config.ring_slots)
        await wait_sent(env, qpn, base, times=2, budget=4 * timeout_cycles())
        replayed = [cycle for cycle, _, psn in env.requests(qpn) if psn == base][1]
        await wait_until(env, replayed + offset)
        await env.send_record(qpn, psn_add(base, 2), L.SYN_NAK_SEQ)
        slow.address = None
        await wait_sent(env, qpn, psn_add(base, 4), times=2)
        await acknowledge_all(env, qpn)

        psns = [psn_diff(psn, base) for psn in request_psns(env, qpn)]
        env.log.info("QP %d: NAK %d cycles after the replay's first packet, PSNs %s", qpn, offset, psns)
        check_statuses(env, qpn, [(send, L.CST_SUCCESS, 0), (write, L.CST_SUCCESS, 0)])
        await check_credits_idle(env, f"QP {qpn}")

    await env.check_counters(["timeout", "retx", "nak_seq"])
    await env.finish("sequence_nak_during_replay")
