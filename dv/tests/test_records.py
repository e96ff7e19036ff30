# =============================================================================
# test_records.py : back-to-back ACK, NAK and READ_RSP record streams
# =============================================================================

import math
import random

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env, full_size
from tb.host import ReadTiming
from tb.layouts import Record
from tb.model import (
    OP_READ_REQUEST,
    OP_READ_RSP_FIRST,
    OP_READ_RSP_MIDDLE,
    OP_READ_RSP_ONLY,
    REQUEST_OPCODES,
    RESPONSE_OPCODES,
    psn_add,
    psn_diff,
    rnr_delay_ticks,
)
from tb.records import (
    Bursts,
    alternate,
    check_counters,
    check_restarts,
    gather,
    grouped,
    interleave,
    mangle,
    offer_gaps,
    offer_together,
    psn_offsets,
    requests_between,
    wait_sent,
)
from tb.system import LossyLink, wait_requests

PRESCALE = 16

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


async def burst_env(dut, seed, **options):
    env = Env(dut, seed=seed, **options)
    await env.start()
    await env.set_tick_prescale(PRESCALE)
    return env


def small_wqe(env):
    if env.rng.random() < 0.5:
        return env.send_wqe(env.rng.randrange(0, 25), inline=True)
    return env.write_wqe(env.rng.randrange(1, 200), pieces=env.rng.randrange(1, 3), offset=env.rng.randrange(64))


async def post_all(env, work):
    """Post (QP, WQE) pairs without doorbells, then ring each QP once."""
    for qpn, wqe in work:
        await env.post(qpn, wqe, ring=False)
    for qpn in dict.fromkeys(qpn for qpn, _ in work):
        await env.doorbell(qpn)


async def held_burst(env, work, arrange=None, budget=60000):
    """Post the work with the record port held, wait until every request has left and every answer
    waits at the port, then offer the answers back to back."""
    port = env.records
    port.hold()
    await post_all(env, work)
    for qpn in dict.fromkeys(qpn for qpn, _ in work):
        await env.wait_for(lambda: not env.model.pending(qpn), f"QP {qpn} sent everything", budget=budget)
    gathered = await gather(env, 1)
    await check_credits(env, L.PSN_CREDITS - unacknowledged(env), "before the burst")
    port.release(arrange)
    released = list(port.queue)
    for entry in released:
        await env.accepted(entry, budget)
    return released, gathered


def unacknowledged(env):
    return sum(psn_diff(qp.next_psn, qp.una) for qp in env.model.qps.values())


async def settle(env, budget=60000):
    """Wait for every completion, then every credit must be back."""
    await env.wait_done(budget=budget)
    await check_credits(env, L.PSN_CREDITS, "after the burst")


def log_rate(env, label, released):
    if len(released) < 2:
        return
    span = released[-1].accept_cycle - released[0].offer_cycle + 1
    env.log.info("%s: %d records accepted in %d cycles (%.1f cycles each), %d cycles without an offer",
                 label, len(released), span, span / len(released), offer_gaps(released))
    if offer_gaps(released):
        env.checker.fault(f"{label}: the record port left {offer_gaps(released)} cycles without an offer")


async def one_qp(dut, seed, count=8):
    """A QP of count one-packet Sends whose peer stays silent, so the test answers every request."""
    env = await burst_env(dut, seed)
    qpn = 60 + seed % 64
    await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    env.peer.faults.dead.add(qpn)
    base = env.qps[qpn].config.psn
    indices = [await env.post(qpn, env.send_wqe(env.rng.randrange(1, 200)), ring=False) for _ in range(count)]
    await env.doorbell(qpn)
    await wait_requests(env, qpn, count)
    return env, qpn, base, indices


def ack(qpn, psn, syndrome=L.SYN_ACK):
    return Record(L.REC_ACK, qpn=qpn, psn=psn, syndrome=syndrome)


def statuses(env, qpn):
    return [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles if cqe.qpn == qpn]


def check_wire(env, qpn, wanted):
    seen = psn_offsets(env, qpn)
    if seen != wanted:
        env.checker.fault(f"QP {qpn}: request PSN offsets {seen}, expected {wanted}")


def check_all_success(env, qpn, indices):
    wanted = [(index, L.CST_SUCCESS) for index in indices]
    if statuses(env, qpn) != wanted:
        env.checker.fault(f"QP {qpn}: completions {statuses(env, qpn)}, expected {wanted}")


async def check_credits(env, wanted, label):
    free = await env.read(L.REG_CREDIT_FREE)
    if free != wanted:
        env.checker.fault(f"{label}: CREDIT_FREE reads {free}, expected {wanted}")


# -----------------------------------------------------------------------------
# ACK bursts of one QP
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_same_qp_ack_burst(dut):
    """One QP holds many one-packet messages unacknowledged, then takes one ACK per message on
    consecutive cycles. A second burst of multi-packet Writes has ACKs that retire none, one or
    several messages."""
    env = await burst_env(dut, 1101)
    qpn = 7
    await env.add_qp(qpn, pmtu=1, ring_log_size=8)
    await env.mark_setup_done()
    count = 200 if full_size() else 96

    work = [(qpn, env.send_wqe(env.rng.randrange(0, 25), inline=True)) for _ in range(count)]
    port = env.records
    port.hold()
    await post_all(env, work)
    await env.wait_for(lambda: not env.model.pending(qpn), "every Send sent")
    gathered = await gather(env, count)
    if gathered != count:
        env.checker.fault(f"{gathered} ACK records gathered for {count} Sends")
    await check_credits(env, L.PSN_CREDITS - count, "every Send unacknowledged")
    if env.qps[qpn].completed:
        env.checker.fault(f"{env.qps[qpn].completed} completions before any ACK was offered")
    released = list(port.queue)
    port.release()
    for entry in released:
        await env.accepted(entry)
    log_rate(env, "one-packet Sends", released)
    await settle(env)

    work = [(qpn, env.write_wqe(env.rng.randrange(1, 5 * 256), pieces=2)) for _ in range(count // 4)]
    released, _ = await held_burst(env, work)
    log_rate(env, "Writes of one to five packets", released)
    await settle(env)

    await check_counters(env, {"ack_drop_window": 0, "nak_seq": 0, "retx": 0})
    await env.finish("same_qp_ack_burst")


# -----------------------------------------------------------------------------
# ACK bursts across QPs
# -----------------------------------------------------------------------------


@cocotb.test()
@cocotb.parametrize(qp_count=[2, 3, 16])
async def test_qp_order_bursts(dut, qp_count):
    """ACK records of several QPs back to back, in strict alternation, grouped by QP, in a random
    order that keeps each QP's own order, and edited as a network would."""
    env = await burst_env(dut, 1110 + qp_count)
    qpns = [(5 + 67 * k) % L.NUM_QP for k in range(qp_count)]
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=env.rng.randrange(1, 4), ring_log_size=7)
    await env.mark_setup_done()
    per_qp = max(6, 96 // qp_count) * (2 if full_size() else 1)

    # The edited burst coalesces, swaps and repeats ACKs, and every swap or repeat leaves
    # exactly one stale ACK.
    edits = {}
    arrangements = (
        ("alternating", alternate),
        ("grouped", grouped),
        ("random", lambda records: interleave(records, env.rng)),
        ("edited", lambda records: mangle(records, env.rng, 0.4, 0.4, 0.3, edits)),
    )
    for label, arrange in arrangements:
        work = [(qpn, small_wqe(env)) for _ in range(per_qp) for qpn in qpns]
        released, _ = await held_burst(env, work, arrange)
        log_rate(env, f"{qp_count} QPs {label}", released)
        await settle(env)

    stale = edits.get("repeated", 0) + edits.get("swapped", 0)
    env.log.info("edited burst: %s", edits)
    await check_counters(env, {"ack_drop_window": stale, "nak_seq": 0, "retx": 0})
    await env.finish(f"qp_order_bursts_{qp_count}")


# -----------------------------------------------------------------------------
# Record pairs on one QP
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_ack_then_nak(dut):
    """ACK at +2 then a sequence error NAK at +5: five messages retire and the QP restarts at +5."""
    env, qpn, base, indices = await one_qp(dut, 1121)
    await offer_together(env, [ack(qpn, psn_add(base, 2)), ack(qpn, psn_add(base, 5), L.SYN_NAK_SEQ)])
    await wait_sent(env, qpn, psn_add(base, 7), times=2)
    await env.wait_for(lambda: env.qps[qpn].completed == 5, "five completions")
    await env.send_record(qpn, psn_add(base, 7))
    await env.wait_done(budget=20000)

    check_wire(env, qpn, list(range(8)) + [5, 6, 7])
    check_all_success(env, qpn, indices)
    await check_counters(env, {"nak_seq": 1, "retx": 3, "ack_drop_window": 0})
    await env.finish("ack_then_nak")


@cocotb.test()
async def test_nak_then_copy(dut):
    """A sequence error NAK at +3 and its copy on the next cycle: one rewind, and the copy is
    dropped and counted as a window drop."""
    env, qpn, base, indices = await one_qp(dut, 1122)
    nak = ack(qpn, psn_add(base, 3), L.SYN_NAK_SEQ)
    await offer_together(env, [nak, ack(qpn, psn_add(base, 3), L.SYN_NAK_SEQ)])
    await wait_sent(env, qpn, psn_add(base, 7), times=2)
    await ClockCycles(dut.clk, 500)
    await env.send_record(qpn, psn_add(base, 7))
    await env.wait_done(budget=20000)

    check_wire(env, qpn, list(range(8)) + [3, 4, 5, 6, 7])
    check_all_success(env, qpn, indices)
    await check_counters(env, {"nak_seq": 1, "retx": 5, "ack_drop_window": 1})
    await env.finish("nak_then_copy")


@cocotb.test()
async def test_stale_acks(dut):
    """ACK at +4, then ACKs at +1, +4 and +0, all below the oldest unacknowledged PSN, then an ACK
    at +6 right behind them."""
    env, qpn, base, indices = await one_qp(dut, 1123)
    await offer_together(env, [ack(qpn, psn_add(base, offset)) for offset in (4, 1, 4, 0, 6)])
    await env.wait_for(lambda: env.qps[qpn].completed == 7, "seven completions")
    await ClockCycles(dut.clk, 300)
    if env.qps[qpn].completed != 7:
        env.checker.fault(f"{env.qps[qpn].completed} completions after the ACK at +6, expected 7")
    await env.send_record(qpn, psn_add(base, 7))
    await env.wait_done(budget=20000)

    check_wire(env, qpn, list(range(8)))
    check_all_success(env, qpn, indices)
    await check_counters(env, {"ack_drop_window": 3, "nak_seq": 0, "retx": 0})
    if not await env.read(L.REG_INT_STATUS) & L.INT_ACK_DROP:
        env.checker.fault("INT_STATUS.ACK_DROP clear after three dropped ACKs")
    await env.finish("stale_acks")


@cocotb.test()
async def test_ack_beyond_window(dut):
    """ACKs at +8, +3, +0x400000 and +7 with PSNs +0 to +7 sent: the first and third lie past
    the newest tracked PSN and are dropped."""
    env, qpn, base, indices = await one_qp(dut, 1124)
    await offer_together(env, [ack(qpn, psn_add(base, offset)) for offset in (8, 3, 0x400000, 7)])
    await env.wait_done(budget=20000)

    check_wire(env, qpn, list(range(8)))
    check_all_success(env, qpn, indices)
    await check_counters(env, {"ack_drop_window": 2, "nak_seq": 0, "retx": 0})
    await env.finish("ack_beyond_window")


@cocotb.test()
async def test_coalesced_then_smaller(dut):
    """A coalesced ACK at +6 retires seven messages, and the smaller ACK at +2 behind it is stale."""
    env, qpn, base, indices = await one_qp(dut, 1125)
    await offer_together(env, [ack(qpn, psn_add(base, offset)) for offset in (6, 2)])
    await env.wait_for(lambda: env.qps[qpn].completed == 7, "seven completions")
    await env.send_record(qpn, psn_add(base, 7))
    await env.wait_done(budget=20000)

    check_wire(env, qpn, list(range(8)))
    check_all_success(env, qpn, indices)
    await check_counters(env, {"ack_drop_window": 1, "nak_seq": 0, "retx": 0})
    await env.finish("coalesced_then_smaller")


@cocotb.test()
async def test_rnr_after_ack(dut):
    """ACK at +2, then an RNR NAK at +4 with timer code 1 on the next cycle: four messages
    retire, and the QP restarts at +4 no earlier than the RNR delay."""
    env, qpn, base, indices = await one_qp(dut, 1126)
    code = 1
    pending = await offer_together(env, [ack(qpn, psn_add(base, 2)), ack(qpn, psn_add(base, 4), L.SYN_RNR | code)])
    accepted = pending[-1].accept_cycle
    await wait_sent(env, qpn, psn_add(base, 7), times=2)
    await env.send_record(qpn, psn_add(base, 7))
    await env.wait_done(budget=20000)

    check_wire(env, qpn, list(range(8)) + [4, 5, 6, 7])
    check_all_success(env, qpn, indices)
    restart = [cycle for cycle, _, psn in env.requests(qpn) if psn == psn_add(base, 4)][-1]
    ticks = math.ceil(rnr_delay_ticks(code))
    if restart - accepted < ticks * PRESCALE:
        env.checker.fault(f"restart {restart - accepted} cycles after the RNR NAK, the delay is "
                          f"{ticks} ticks of {PRESCALE} cycles")
    await check_counters(env, {"nak_rnr": 1, "rnr_wait": 1, "retx": 4, "ack_drop_window": 0})
    await env.finish("rnr_after_ack")


@cocotb.test()
async def test_nak_among_acks(dut):
    """Eleven QPs each stream a 40-packet Write. Inside a back-to-back run of ACKs that land in the
    middle of the Writes comes a sequence error NAK of one of them, followed by a second ACK of
    another QP and a copy of that ACK."""
    env = await burst_env(dut, 1128)
    qpns = list(range(80, 91))
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    for qpn in qpns:
        env.peer.faults.dead.add(qpn)
        await env.post(qpn, env.write_wqe(40 * 256 - env.rng.randrange(200), pieces=3), ring=False)
    for qpn in qpns:
        await env.doorbell(qpn)
    for qpn in qpns:
        await wait_requests(env, qpn, 6)
    base = {qpn: env.qps[qpn].config.psn for qpn in qpns}

    def at(index, offset, syndrome=L.SYN_ACK):
        return ack(qpns[index], psn_add(base[qpns[index]], offset), syndrome)

    naked = qpns[4]
    await offer_together(env, [
        at(0, 0), at(1, 0), at(2, 1), at(3, 0), at(4, 2, L.SYN_NAK_SEQ), at(5, 4), at(6, 1),
        at(1, 2), at(7, 3), at(1, 2), at(8, 3), at(9, 3), at(10, 3),
    ])
    for qpn in qpns:
        await env.wait_for(lambda: not env.model.pending(qpn), f"QP {qpn} sent its Write")
    await offer_together(env, [at(index, 39) for index in range(len(qpns))])
    await env.wait_done(budget=40000)

    check_restarts(env)
    restarts = [psn for psn, _ in env.model.qps[naked].restarts]
    if restarts != [psn_add(base[naked], 2)]:
        env.checker.fault(f"QP {naked}: restarts at {[hex(p) for p in restarts]}, expected one at +2")
    await check_counters(env, {"nak_seq": 1, "ack_drop_window": 1})
    await env.finish("nak_among_acks")


@cocotb.test()
async def test_nak_before_same_qp_runs(dut):
    """A sequence error NAK near the head of a back-to-back run, behind which two other QPs each
    have several ACKs, some of them on consecutive cycles."""
    env = await burst_env(dut, 1129)
    qpns = list(range(100, 107))
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    for qpn in qpns:
        env.peer.faults.dead.add(qpn)
        for _ in range(6):
            await env.post(qpn, env.send_wqe(env.rng.randrange(1, 200)), ring=False)
        await env.doorbell(qpn)
    for qpn in qpns:
        await wait_requests(env, qpn, 6)
    base = {qpn: env.qps[qpn].config.psn for qpn in qpns}

    def at(index, offset, syndrome=L.SYN_ACK):
        return ack(qpns[index], psn_add(base[qpns[index]], offset), syndrome)

    naked = qpns[4]
    await offer_together(env, [
        at(0, 0), at(4, 2, L.SYN_NAK_SEQ), at(1, 0), at(2, 0), at(2, 1), at(2, 2), at(3, 0), at(1, 1),
        at(5, 0), at(2, 3), at(6, 0), at(1, 3),
    ])
    await wait_sent(env, naked, psn_add(base[naked], 5), times=2)
    await offer_together(env, [at(index, 5) for index in range(len(qpns))])
    await env.wait_done(budget=20000)

    check_wire(env, naked, [0, 1, 2, 3, 4, 5, 2, 3, 4, 5])
    check_restarts(env)
    await check_counters(env, {"nak_seq": 1, "retx": 4, "ack_drop_window": 0})
    await env.finish("nak_before_same_qp_runs")


@cocotb.test()
async def test_swapped_responses(dut):
    """A Send at +0, a Read of three responses at +1 and three Sends. The second response arrives
    just before the first, an implied sequence error at +1 that starts a replay, and the first is
    then past the live PSN. An ACK at +6 during the replay, before the reissued Read is answered,
    is ignored without a count."""
    env = await burst_env(dut, 1127)
    qpn = 67
    await env.add_qp(qpn, pmtu=1)
    await env.mark_setup_done()
    env.peer.faults.dead.add(qpn)
    base = env.qps[qpn].config.psn
    indices = [await env.post(qpn, env.send_wqe(100), ring=False)]
    indices.append(await env.post(qpn, env.read_wqe(3 * 256), ring=False))
    indices += [await env.post(qpn, env.send_wqe(env.rng.randrange(1, 200)), ring=False) for _ in range(3)]
    await env.doorbell(qpn)
    await wait_requests(env, qpn, 5)

    def response(offset, opcode, syndrome=L.SYN_ACK):
        return Record(L.REC_READ_RSP, qpn=qpn, psn=psn_add(base, offset), syndrome=syndrome, bth_opcode=opcode)

    await offer_together(env, [ack(qpn, base), response(2, OP_READ_RSP_MIDDLE, 0), response(1, OP_READ_RSP_FIRST)])
    await wait_sent(env, qpn, psn_add(base, 1), times=2)
    await ClockCycles(dut.clk, 100)
    await env.send_record(qpn, psn_add(base, 6))
    await ClockCycles(dut.clk, 100)
    seen = await env.read(L.REG_CNT_ACK_DROP_WINDOW)
    if seen != 1:
        env.checker.fault(f"CNT_ACK_DROP_WINDOW reads {seen} after the ACK during the replay, expected 1")

    # the replay reissues the Read one response at a time
    for offset in (1, 2, 3):
        await wait_sent(env, qpn, psn_add(base, offset), times=2 if offset == 1 else 1)
        await env.send_record(qpn, psn_add(base, offset), rtype=L.REC_READ_RSP, bth_opcode=OP_READ_RSP_ONLY)
    await wait_sent(env, qpn, psn_add(base, 6), times=2)
    await env.send_record(qpn, psn_add(base, 6))
    await env.wait_done(budget=20000)

    check_wire(env, qpn, [0, 1, 4, 5, 6, 1, 2, 3, 4, 5, 6])
    check_all_success(env, qpn, indices)
    await check_counters(env, {"nak_seq": 1, "ack_drop_window": 1, "retx": 6})
    await env.finish("swapped_responses")


# -----------------------------------------------------------------------------
# Read responses
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_read_response_bursts(dut):
    """READ_RSP records of multi-packet Reads back to back with ACKs of the same QPs and of QPs
    sending Sends and Writes, in alternation, grouped by QP and in random order."""
    env = await burst_env(dut, 1131, timing=ReadTiming(latency=40, jitter=40, reorder="random"))
    readers = [20, 21]
    senders = [22, 23, 24]
    for qpn in readers:
        await env.add_qp(qpn, pmtu=1, ring_log_size=7)
    for qpn in senders:
        await env.add_qp(qpn, pmtu=2, ring_log_size=7)
    await env.mark_setup_done()
    rounds = 4 if full_size() else 2

    arrangements = (("alternating", alternate), ("grouped", grouped), ("random", lambda r: interleave(r, env.rng)))
    for label, arrange in arrangements:
        for _ in range(rounds):
            work = []
            for _ in range(3):
                work.append((20, env.read_wqe(env.rng.randrange(2 * 256, 9 * 256))))
                work.append((21, small_wqe(env)))
                work.append((21, env.read_wqe(env.rng.randrange(1, 6 * 256))))
                work.append((21, small_wqe(env)))
                for qpn in senders:
                    work.append((qpn, small_wqe(env)))
            released, _ = await held_burst(env, work, arrange)
            log_rate(env, f"Read responses {label}", released)
            await settle(env)

    await check_counters(env, {"ack_drop_window": 0, "nak_seq": 0, "retx": 0})
    await env.finish("read_response_bursts")


@cocotb.test()
async def test_nak_inside_read_burst(dut):
    """Inside a burst of other QPs' ACKs, a sequence error NAK lands at the fourth response of an
    eight-response Read, and another Read loses its third response, which the fourth reports as an
    implied sequence error."""
    env = await burst_env(dut, 1132)
    naked, implied = 30, 31
    senders = [32, 33, 34, 35]
    await env.add_qp(naked, pmtu=1)
    await env.add_qp(implied, pmtu=1)
    for qpn in senders:
        await env.add_qp(qpn, pmtu=1, ring_log_size=7)
    await env.mark_setup_done()

    # the NAKed Read loses responses 3 to 7 on their first answer only
    read_psn = psn_add(env.qps[naked].config.psn, 1)
    nak_psn = psn_add(read_psn, 3)
    for index in range(3, 8):
        env.peer.faults.drop_read_rsp.add((naked, psn_add(read_psn, index)))
    implied_read = env.qps[implied].config.psn
    env.peer.faults.drop_read_rsp.add((implied, psn_add(implied_read, 2)))

    read = env.read_wqe(8 * 256 - 30)
    work = [(naked, env.send_wqe(100)), (naked, read), (implied, env.read_wqe(6 * 256))]
    for _ in range(6):
        work += [(qpn, small_wqe(env)) for qpn in senders]

    def arrange(records):
        merged = interleave(records, env.rng)
        last = max(position for position, record in enumerate(merged) if record.qpn == naked)
        merged.insert(last + 1, ack(naked, nak_psn, L.SYN_NAK_SEQ))
        return merged

    released, _ = await held_burst(env, work, arrange)
    log_rate(env, "NAK inside a Read", released)
    await env.wait_done(budget=60000)

    psns = [psn for _, opcode, psn in env.requests(naked) if opcode == OP_READ_REQUEST]
    if psns != [read_psn, nak_psn]:
        env.checker.fault(f"QP {naked}: Read requests at {[hex(p) for p in psns]}, "
                          f"expected 0x{read_psn:06x} and 0x{nak_psn:06x}")
    # the last two responses of the second Read arrive past the live PSN during its replay
    check_restarts(env)
    await check_counters(env, {"nak_seq": 2, "ack_drop_window": 2})
    await env.finish("nak_inside_read_burst")


# -----------------------------------------------------------------------------
# Build commands between ACK bursts
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_builds_in_ack_bursts(dut):
    """ACK and Read response build commands placed among ACK bursts while a backlog of requests
    waits. Build commands leave in order and keep the RSP_FREE rule, and every one leaves while
    requests of its round still wait, so requests do not starve them."""
    env = await burst_env(dut, 1141, timing=ReadTiming(latency=30, jitter=30, reorder="random"))
    senders = [40, 41, 42, 43]
    builder = 44
    for qpn in senders + [builder]:
        await env.add_qp(qpn, pmtu=2, ring_log_size=8)
    await env.mark_setup_done()
    rounds = 6 if full_size() else 3
    worst = 0

    for _ in range(rounds):
        port = env.records
        port.hold()
        await post_all(env, [(qpn, small_wqe(env)) for _ in range(8) for qpn in senders])
        for qpn in senders:
            await env.wait_for(lambda: not env.model.pending(qpn), f"QP {qpn} sent everything")
        await gather(env, 1)

        issued = []
        for index in range(6):
            qpn = env.rng.choice([builder, senders[0]])
            psn = env.rng.randrange(1 << 24)
            if index % 3 == 2:
                length = env.rng.randrange(0, 2 * 512 + 1)
                source = env.buffer(length, offset=env.rng.randrange(64))
                issued.append(await env.responder.build_read(qpn, psn, index, source.addr, length, source.lkey))
            else:
                issued.append(await env.responder.build_ack(qpn, psn, index))

        # a backlog of requests waits for grants while the build commands go
        await post_all(env, [(qpn, small_wqe(env)) for _ in range(16) for qpn in senders])
        since = len(env.frame_log)
        port.release(alternate)
        for command in issued:
            await env.accepted(command.pending)
        unfinished = env.responder.outstanding
        free = await env.read(L.REG_RSP_FREE)
        if not L.RSP_QUEUE - unfinished <= free <= L.RSP_QUEUE:
            env.checker.fault(f"RSP_FREE reads {free} with {unfinished} build commands accepted and unfinished")
        await env.wait_done(budget=60000)

        frames = env.frame_log[since:]
        last_build = max(cycle for cycle, _, _, opcode, _, _ in frames if opcode in RESPONSE_OPCODES)
        last_request = max(cycle for cycle, _, _, opcode, _, _ in frames if opcode in REQUEST_OPCODES)
        if last_build > last_request:
            env.checker.fault(f"the last build packet left in cycle {last_build}, after every request "
                              f"(last in cycle {last_request})")
        starts = [cycle for cycle, _, _, opcode, _, _ in frames if opcode in RESPONSE_OPCODES]
        first = 0
        for command in issued:
            worst = max(worst, requests_between(env, command.pending.accept_cycle, starts[first]))
            first += len(command.packets)

    env.log.info("at most %d request packets left between a build command's acceptance and its first packet",
                 worst)
    await check_counters(env, {"ack_drop_window": 0})
    await env.finish("builds_in_ack_bursts")


# -----------------------------------------------------------------------------
# Random record streams
# -----------------------------------------------------------------------------


def random_wqe(env, mtu):
    kind = env.rng.choices(["send", "write", "read", "inline"], weights=[4, 4, 2, 2])[0]
    length = env.rng.choice([0, env.rng.randrange(1, 64), env.rng.randrange(1, 3 * mtu + 2),
                             env.rng.randrange(1, 5000)])
    if kind == "inline":
        return env.send_wqe(min(length, L.MAX_INLINE), inline=True)
    if kind == "read":
        return env.read_wqe(length)
    if kind == "write":
        return env.write_wqe(length, pieces=env.rng.randrange(1, 5), offset=env.rng.randrange(64))
    return env.send_wqe(length, pieces=env.rng.randrange(1, 5), offset=env.rng.randrange(64))


@cocotb.test()
@cocotb.parametrize(seed=[61, 62, 63, 66])
async def test_random_record_stream(dut, seed):
    """Many QPs sending while the record port gathers ACK, NAK and READ_RSP records for random
    spells and offers each gathering back to back, coalesced, repeated and reordered at random."""
    rng = random.Random(seed * 7919)
    timing = ReadTiming(
        latency=rng.randrange(10, 150),
        jitter=rng.randrange(0, 60),
        reorder=rng.choice(["random", "none", "reverse"]),
    )
    env = await burst_env(dut, seed, mac=rng.choice(["ready", "random"]), timing=timing,
                          peer_delay=rng.randrange(10, 120), coalesce=rng.choice([1, 2, 4]))
    loss = LossyLink(env, 0.04, random.Random(seed))
    qp_count = 64 if full_size() else 32
    qpns = env.rng.sample(range(L.NUM_QP), qp_count)
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=env.rng.randrange(1, 4), ring_log_size=7)
    await env.mark_setup_done()

    # READ_RSP records keep their order here. A reordered response starts a replay, during which
    # the window drops depend on check-in timing that the ports do not show.
    bursts = Bursts(env, random.Random(seed + 1), spell=(100, 900), coalesce=0.3, duplicate=0.1, swap=0.1)
    bursts.start()
    per_qp = 24 if full_size() else 12
    for _ in range(per_qp):
        for qpn in qpns:
            await env.post(qpn, random_wqe(env, env.qps[qpn].config.mtu), ring=False)
        for qpn in env.rng.sample(qpns, len(qpns) // 2):
            await env.doorbell(qpn)
    for qpn in qpns:
        await env.doorbell(qpn)
    await env.wait_done(budget=600000)
    bursts.stop()
    await env.wait_quiet()

    env.log.info("seed %d: %d requests lost, %d bursts of %d records, largest %d, edits %s", seed, loss.lost,
                 bursts.count, bursts.records, bursts.largest, bursts.stats)
    check_restarts(env)
    await check_counters(env)
    await env.finish(f"random_record_stream_{seed}")
