# =============================================================================
# test_stale_nak.py : NAKs past a Read that a rewind left unsent
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from tb import layouts as L
from tb.layouts import Record
from tb.env import Env
from tb.model import OP_READ_RSP_ONLY, REQUEST_OPCODES, packet_count, psn_add, psn_diff
from tb.records import (
    acknowledge_all,
    check_counters,
    check_credits_idle,
    check_statuses,
    offer_together,
    statuses,
    wait_sent,
    wait_until,
)

FIRST_QP = 300
PMTU_512 = 2

READ_BYTES = 452
SEND_BYTES = 1200
SHORT_SEND_BYTES = 400
WRITE_BYTES = 30

# ACK of the Send's first packet after that packet started to leave, and the NAK after the ACK
ACK_DELAY = 35
NAK_DELAY = 27

# RNR NAK of 10 us, so that a wrongly taken wait ends within the test
RNR_SHORT = L.SYN_RNR | 1

ROUNDS = 6

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def aligned_psn(env):
    """A first PSN p with p mod 4 = 2, so that p + 1 asks for an ACK."""
    return (env.rng.randrange(1 << 24) & ~3) | 2


async def manual_qp(env, qpn, **fields):
    """A QP whose responder the test plays itself."""
    config = await env.add_qp(qpn, pmtu=PMTU_512, psn=aligned_psn(env), **fields)
    env.peer.faults.dead.add(qpn)
    return config.psn


def first_sent(env, qpn, psn, times=1):
    cycles = [cycle for cycle, _, seen in env.requests(qpn) if seen == psn]
    return cycles[times - 1] if len(cycles) >= times else None


async def send_at(env, cycle, qpn, psn, syndrome=L.SYN_ACK):
    """Offer a record so that it is accepted in the given cycle while the port is ready. The
    record port drives a record two cycles after it is handed one."""
    await wait_until(env, cycle - 2)
    return await env.send_record(qpn, psn, syndrome)


async def post_round(env, qpn, send_bytes=SEND_BYTES):
    """A 452-byte Read (one response), a Send and a 30-byte inline Write, rung once."""
    read = await env.post(qpn, env.read_wqe(READ_BYTES), ring=False)
    send = await env.post(qpn, env.send_wqe(send_bytes, pieces=2), ring=False)
    write = await env.post(qpn, env.write_wqe(WRITE_BYTES, inline=True), ring=False)
    await env.doorbell(qpn)
    return read, send, write


async def stale_nak_case(env, qpn, syndrome, offset):
    """The Read's response and the Send packet at p + 2 are lost. The ACK at p + 1 raises the
    implied sequence error at p, and the NAK at p + 2 follows it after offset cycles. The test
    then answers the Read sent again and acknowledges the rest."""
    base = env.qps[qpn].config.psn
    read, send, write = await post_round(env, qpn)
    await env.wait_for(lambda: first_sent(env, qpn, psn_add(base, 1)) is not None, f"QP {qpn} Send sent")
    left = first_sent(env, qpn, psn_add(base, 1))

    ack = Record(L.REC_ACK, qpn=qpn, psn=psn_add(base, 1), syndrome=L.SYN_ACK)
    nak = Record(L.REC_ACK, qpn=qpn, psn=psn_add(base, 2), syndrome=syndrome)
    if offset == 1:
        await wait_until(env, left + ACK_DELAY - 2)
        pending = await offer_together(env, [ack, nak])
        ack_cycle, nak_cycle = pending[0].accept_cycle, pending[1].accept_cycle
    else:
        ack_cycle = await send_at(env, left + ACK_DELAY, qpn, ack.psn)
        nak_cycle = await send_at(env, ack_cycle + offset, qpn, nak.psn, syndrome)

    # the Read sent again, or an error move that completes all three
    await env.wait_for(lambda: first_sent(env, qpn, base, 2) is not None or statuses(env, qpn),
                       f"QP {qpn} Read sent again")
    replayed = first_sent(env, qpn, base, 2)
    if replayed is not None:
        await env.send_record(qpn, base, L.SYN_ACK, L.REC_READ_RSP, OP_READ_RSP_ONLY)
        await acknowledge_all(env, qpn)
    else:
        await env.wait_for(lambda: len(statuses(env, qpn)) >= 3, f"QP {qpn} completions")

    env.log.info("QP %d: ACK %d cycles after PSN +1 left, NAK 0x%02x %d cycles after the ACK, Read sent again "
                 "%s cycles after the ACK, completions %s", qpn, ack_cycle - left, syndrome, nak_cycle - ack_cycle,
                 None if replayed is None else replayed - ack_cycle, statuses(env, qpn))
    check_statuses(env, qpn, [(read, L.CST_SUCCESS, 0), (send, L.CST_SUCCESS, 0), (write, L.CST_SUCCESS, 0)])
    restarts = [psn_diff(psn, base) for psn, _ in env.model.qps[qpn].restarts]
    if restarts != [0]:
        env.checker.fault(f"QP {qpn}: restarts at offsets {restarts}, expected one at 0")
    await check_credits_idle(env, f"QP {qpn}")


# -----------------------------------------------------------------------------
# A stale NAK after an implied sequence error
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_stale_nak_reported(dut):
    """retry_cnt 1, MTU 512, a Read at p (p mod 4 = 2), a 1,200-byte Send at p + 1 to p + 3 and an
    inline Write at p + 4. The Read's response and the Send packet at p + 2 are lost. The ACK at
    p + 1, 35 cycles after that packet left, is an implied sequence error at p, which rewinds to
    the Read and leaves nothing tracked. The sequence NAK at p + 2, 27 cycles later, is past the
    Read's expected response and is dropped, so the Read is sent again and every WQE completes
    with SUCCESS after one rewind."""
    env = Env(dut, seed=1500)
    await env.start()
    qpn = FIRST_QP
    await manual_qp(env, qpn, retry_cnt=1)
    await env.mark_setup_done()

    await stale_nak_case(env, qpn, L.SYN_NAK_SEQ, NAK_DELAY)

    await check_counters(env, {"nak_seq": 1, "timeout": 0, "ack_drop_window": 0})
    await env.finish("stale_nak_reported")


@cocotb.test()
@cocotb.parametrize(syndrome=[L.SYN_NAK_SEQ, RNR_SHORT, L.SYN_NAK_ACCESS])
async def test_stale_nak_sweep(dut, syndrome):
    """The reported case on one QP per offset, with the NAK at p + 2 accepted 1 to 200 cycles
    after the ACK, so that it meets the implied rewind while it is taken, before the Read is sent
    again and after. The NAK is a sequence, RNR or remote access error NAK. Any kind
    is dropped, so no NAK counts, the RNR retry count of 0 is not spent and every WQE completes
    with SUCCESS after one rewind."""
    env = Env(dut, seed=1510 + syndrome)
    await env.start()
    offsets = (1, 3, 6, 9, 12, 15, 18, 21, 24, 27, 30, 35, 40, 45, 50, 55, 60, 80, 120, 130, 150, 200)
    qpns = [FIRST_QP + k for k in range(len(offsets))]
    for qpn in qpns:
        await manual_qp(env, qpn, retry_cnt=1, rnr_retry=0)
    await env.mark_setup_done()

    for qpn, offset in zip(qpns, offsets):
        await stale_nak_case(env, qpn, syndrome, offset)

    await check_counters(env, {"nak_seq": len(qpns), "nak_rnr": 0, "rnr_wait": 0, "nak_access": 0,
                               "timeout": 0})
    await env.check_error_log()
    await env.finish(f"stale_nak_sweep_{syndrome:02x}")


# -----------------------------------------------------------------------------
# Rounds of lost Read responses
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_stale_nak_rounds(dut):
    """retry_cnt 7 and the responder model. Six rounds of a Read whose response is lost, a Send and
    an inline Write, each completed before the next. In every other round the Send is 1,200 bytes
    and its packet at p + 2 is lost, so the responder's sequence NAK at p + 2 follows its ACK at
    p + 1 and the implied sequence error. The other rounds send 400 bytes, which keeps p mod 4 = 2
    in the lossy ones. Exactly six rewinds are made and counted, every WQE completes with SUCCESS,
    and QP context accesses stay within 2 per packet plus 2 per rewind."""
    env = Env(dut, seed=1520)
    await env.start()
    qpn = FIRST_QP
    await env.add_qp(qpn, pmtu=PMTU_512, psn=aligned_psn(env), retry_cnt=7)
    await env.mark_setup_done()

    psn = env.qps[qpn].config.psn
    wanted = []
    reads = []
    for round_index in range(ROUNDS):
        lossy = round_index % 2 == 0
        env.peer.faults.drop_read_rsp.add((qpn, psn))
        if lossy:
            env.peer.faults.drop_requests.add((qpn, psn_add(psn, 2)))
        indices = await post_round(env, qpn, SEND_BYTES if lossy else SHORT_SEND_BYTES)
        wanted += [(index, L.CST_SUCCESS, 0) for index in indices]
        reads.append(psn)
        psn = psn_add(psn, 5 if lossy else 3)
        if not await env.wait_done(budget=40000):
            break
    await env.wait_quiet(200)

    check_statuses(env, qpn, wanted)
    model = env.model.qps[qpn]
    offsets = [psn_diff(read, reads[0]) for read in reads]
    rewinds = [(psn_diff(rewound, reads[0]), kind) for rewound, kind in model.rewinds]
    if rewinds != [(offset, "implied") for offset in offsets]:
        env.checker.fault(f"QP {qpn}: rewinds {rewinds}, expected an implied one at each of {offsets}")
    restarts = [psn_diff(restart, reads[0]) for restart, _ in model.restarts]
    if restarts != offsets:
        env.checker.fault(f"QP {qpn}: restarts at offsets {restarts}, expected {offsets}")
    await check_counters(env, {"nak_seq": ROUNDS, "timeout": 0})

    packets = len(env.captured) - env.baseline["captured"]
    accesses = (await env.read(L.REG_CNT_QPC_ACCESS) - env.baseline["qpc"]) & 0xFFFFFFFF
    env.log.info("QP %d: %d QP context accesses for %d packets and %d rewinds", qpn, accesses, packets, ROUNDS)
    if accesses > 2 * packets + 2 * ROUNDS:
        env.checker.fault(f"{accesses} QP context accesses for {packets} packets and {ROUNDS} rewinds, "
                          f"limit {2 * packets + 2 * ROUNDS}")
    await env.finish("stale_nak_rounds")


# -----------------------------------------------------------------------------
# Reads left unsent behind another message by a timeout rewind
# -----------------------------------------------------------------------------

PMTU_256 = 1
TIMEOUT_CODE = 4
PRESCALE = 8
BEHIND_QP = 400

LONG_SEND_BYTES = 4096
SHORT_READ_BYTES = 200
TWO_PACKETS = 512

# A packet starts to leave within 40 cycles of its grant, so one that starts later than this
# after the NAK was granted after it
UNSENT_MARGIN = 40

# Send (p to p + 15), Read (p + 16) and Write (p + 17, p + 18)
BEHIND_SEND = (("send", LONG_SEND_BYTES), ("read", SHORT_READ_BYTES), ("write", TWO_PACKETS))


def read_plan(reads):
    """A two-packet Send and a Read for each Read but the last, then the long Send, the last Read
    and a two-packet Write."""
    plan = []
    for _ in range(reads - 1):
        plan += [("send", TWO_PACKETS), ("read", SHORT_READ_BYTES)]
    return tuple(plan) + BEHIND_SEND


async def timed_env(dut, seed):
    env = Env(dut, seed=seed)
    await env.start()
    await env.set_tick_prescale(PRESCALE)
    await env.write(L.REG_ACKREQ_INTERVAL, 0)
    return env


async def timed_qp(env, qpn, **fields):
    """An MTU of 256 bytes and an ACK timeout of 512 cycles, with the responder played by the test."""
    config = await env.add_qp(qpn, pmtu=PMTU_256, timeout=TIMEOUT_CODE, **fields)
    env.peer.faults.dead.add(qpn)
    return config.psn


async def post_plan(env, qpn, plan):
    """Post the messages of plan, rung once. Returns (WQE index, kind, first PSN offset, PSN count)
    of each."""
    mtu = env.qps[qpn].config.mtu
    messages = []
    offset = 0
    for kind, length in plan:
        if kind == "send":
            wqe = env.send_wqe(length, pieces=2)
        elif kind == "write":
            wqe = env.write_wqe(length, pieces=2)
        else:
            wqe = env.read_wqe(length)
        index = await env.post(qpn, wqe, ring=False)
        count = packet_count(length, mtu)
        messages.append((index, kind, offset, count))
        offset += count
    await env.doorbell(qpn)
    return messages


def answers(messages):
    """(PSN offset, record kind) that answer each message: a READ_RSP at a Read's PSN, or an ACK
    of the last PSN of a Send or Write."""
    return [(offset, "read") if kind == "read" else (offset + count - 1, "ack")
            for _, kind, offset, count in messages]


def all_completed(env, qpn):
    """Every posted WQE has a completion, whether the model expected it or not."""
    return len(statuses(env, qpn)) >= env.qps[qpn].posted


async def sent_again_or_done(env, qpn, psn, budget=20000):
    """Wait until psn has been sent a second time, or until every WQE has completed, as after an
    error move. True if it was sent again."""
    await env.wait_for(lambda: first_sent(env, qpn, psn, 2) is not None or all_completed(env, qpn),
                       f"QP {qpn} PSN 0x{psn:06x} sent again", budget=budget)
    return first_sent(env, qpn, psn, 2) is not None


async def answer(env, qpn, base, offset, kind):
    """Answer the request at base + offset once it has been sent again. False if the QP completed
    every WQE first."""
    psn = psn_add(base, offset)
    if not await sent_again_or_done(env, qpn, psn):
        return False
    if kind == "read":
        await env.send_record(qpn, psn, L.SYN_ACK, L.REC_READ_RSP, OP_READ_RSP_ONLY)
    else:
        await env.send_record(qpn, psn)
    return True


async def restart_end(env, qpn, psn, budget=4000):
    """Cycle in which the last beat of the next request frame of the QP at psn is accepted, found
    from the frame's second beat. The MAC model is always ready, so the beats of a frame are
    accepted on consecutive cycles. Call it between frames."""
    dut = env.dut
    dest_qpn = env.qps[qpn].config.dest_qpn
    beat = 0
    head = b""
    start = None
    limit = env.cycle() + budget
    while True:
        await RisingEdge(dut.clk)
        if env.cycle() > limit:
            env.checker.fault(f"QP {qpn}: PSN 0x{psn:06x} not sent again within {budget} cycles")
            raise AssertionError(env.checker.faults[-1])
        if not (int(dut.m_axis_tx_tvalid.value) and int(dut.m_axis_tx_tready.value)):
            continue
        data = int(dut.m_axis_tx_tdata.value).to_bytes(32, "little")
        if beat == 0:
            start = env.cycle()
            head = data
        elif beat == 1:
            head += data
            frame_length = 14 + int.from_bytes(head[16:18], "big")
            if int.from_bytes(head[47:50], "big") == dest_qpn and int.from_bytes(head[51:54], "big") == psn:
                return start + (frame_length + 31) // 32 - 1
        beat = 0 if int(dut.m_axis_tx_tlast.value) else beat + 1


def check_frame_end(env, qpn, psn, predicted):
    ends = [end for _, end, frame_qpn, opcode, seen, _ in env.frame_log
            if frame_qpn == qpn and seen == psn and opcode in REQUEST_OPCODES]
    if len(ends) < 2 or ends[1] != predicted:
        env.checker.fault(f"QP {qpn}: frame of PSN 0x{psn:06x} sent again ended in cycles {ends[1:2]}, "
                          f"predicted {predicted}")


def check_unsent_at(env, qpn, psn, cycle):
    """The request at psn was not granted again before the NAK's cycle, as its frame sent again
    started to leave more than UNSENT_MARGIN cycles after that cycle."""
    again = first_sent(env, qpn, psn, 2)
    if again is not None and again - cycle <= UNSENT_MARGIN:
        env.checker.fault(f"QP {qpn}: PSN 0x{psn:06x} sent again {again - cycle} cycles after the NAK, "
                          f"within {UNSENT_MARGIN}, so the case was not reached")


async def unsent_read_case(env, qpn, plan, syndrome, delay, nak_offset=None):
    """Send plan, which ends with BEHIND_SEND, once with every answer lost, so that the ACK
    timeout rewinds to its first PSN p. The messages ahead of the long Send are answered once sent
    again. A NAK from the first transmission is then accepted at p + nak_offset (by default the
    PSN after the last Read), delay cycles after the last of those answers, or after the frame
    sent again at p has left when there is none, while the last Read has not been sent again. The
    rest is answered after the NAK. Returns the WQE indices and the number of PSNs of plan."""
    base = env.qps[qpn].config.psn
    messages = await post_plan(env, qpn, plan)
    steps = answers(messages)
    last_read = max(offset for _, kind, offset, _ in messages if kind == "read")
    nak_offset = last_read + 1 if nak_offset is None else nak_offset
    total = sum(count for _, _, _, count in messages)

    # first transmission, whole before the timeout
    await wait_sent(env, qpn, psn_add(base, total - 1))
    if first_sent(env, qpn, base, 2) is not None:
        env.checker.fault(f"QP {qpn}: the ACK timeout rewound before the first transmission ended")
    restarted = await restart_end(env, qpn, base)

    # answers ahead of the long Send
    ahead = steps[:-len(BEHIND_SEND)]
    anchor = restarted
    for offset, kind in ahead:
        if not await answer(env, qpn, base, offset, kind):
            break
        anchor = env.cycle()

    nak_psn = psn_add(base, nak_offset)
    nak_cycle = await send_at(env, anchor + delay, qpn, nak_psn, syndrome)
    check_frame_end(env, qpn, base, restarted)
    for offset, kind in steps[len(ahead):]:
        if not await answer(env, qpn, base, offset, kind):
            break
    await env.wait_for(lambda: all_completed(env, qpn), f"QP {qpn} completions")

    read_again = first_sent(env, qpn, psn_add(base, last_read), 2)
    env.log.info("QP %d: NAK 0x%02x at +%d %d cycles after the frame sent again at p left, Read at +%d sent "
                 "again %s cycles after it, completions %s", qpn, syndrome, nak_offset, nak_cycle - restarted,
                 last_read, None if read_again is None else read_again - restarted, statuses(env, qpn))
    check_unsent_at(env, qpn, psn_add(base, last_read), nak_cycle)
    check_unsent_at(env, qpn, nak_psn, nak_cycle)
    return [index for index, _, _, _ in messages], total


def check_restarts(env, qpn):
    base = env.qps[qpn].config.psn
    restarts = [psn_diff(psn, base) for psn, _ in env.model.qps[qpn].restarts]
    if restarts != [0]:
        env.checker.fault(f"QP {qpn}: restarts at offsets {restarts}, expected one at 0")


@cocotb.test()
async def test_stale_nak_behind_send(dut):
    """retry_cnt 1, MTU 256, ACK timeout 512 cycles. A 4,096-byte Send (p to p + 15), a 200-byte
    Read (p + 16) and a 512-byte Write (p + 17, p + 18) go unanswered, so the ACK timeout rewinds
    to p and the Read is left unsent behind the Send. The sequence NAK at p + 17 from the first
    transmission, accepted in the cycle after the frame sent again at p has left, is past the
    Read's expected response at p + 16 and is dropped. The Send, Read and Write sent again are
    answered and complete with SUCCESS, with one timeout and no NAK counted."""
    env = await timed_env(dut, 1530)
    qpn = BEHIND_QP
    await timed_qp(env, qpn, retry_cnt=1)
    await env.mark_setup_done()

    indices, _ = await unsent_read_case(env, qpn, BEHIND_SEND, L.SYN_NAK_SEQ, 1)

    check_statuses(env, qpn, [(index, L.CST_SUCCESS, 0) for index in indices])
    check_restarts(env, qpn)
    await check_credits_idle(env, f"QP {qpn}")
    await check_counters(env, {"nak_seq": 0, "timeout": 1})
    await env.finish("stale_nak_behind_send")



@cocotb.test()
@cocotb.parametrize(syndrome=[L.SYN_NAK_SEQ, RNR_SHORT, L.SYN_NAK_ACCESS])
async def test_stale_nak_behind_send_sweep(dut, syndrome):
    """The case of test_stale_nak_behind_send with retry_cnt 7 and rnr_retry 0, on one QP per
    delay, with the NAK at p + 17 accepted 1 to 200 cycles after the frame sent again at p has
    left and before the Read is sent again. A sequence, RNR or remote access error NAK is dropped
    alike, so no NAK counts, no RNR wait starts and every WQE completes with SUCCESS after one
    timeout on each QP."""
    env = await timed_env(dut, 1540 + syndrome)
    delays = (1, 20, 100, 200)
    qpns = [BEHIND_QP + k for k in range(len(delays))]
    for qpn in qpns:
        await timed_qp(env, qpn, retry_cnt=7, rnr_retry=0)
    await env.mark_setup_done()

    for qpn, delay in zip(qpns, delays):
        indices, _ = await unsent_read_case(env, qpn, BEHIND_SEND, syndrome, delay)
        check_statuses(env, qpn, [(index, L.CST_SUCCESS, 0) for index in indices])
        check_restarts(env, qpn)
        await check_credits_idle(env, f"QP {qpn}")

    await check_counters(env, {"nak_seq": 0, "nak_rnr": 0, "rnr_wait": 0, "nak_access": 0,
                               "timeout": len(qpns)})
    await env.check_error_log()
    await env.finish(f"stale_nak_behind_send_sweep_{syndrome:02x}")


@cocotb.test()
@cocotb.parametrize(reads=[2, 3], syndrome=[L.SYN_NAK_SEQ, L.SYN_NAK_ACCESS])
async def test_stale_nak_second_read(dut, reads, syndrome):
    """retry_cnt 1. A two-packet Send and a Read ahead of the long Send for each Read but the last,
    then the 4,096-byte Send, the last Read and a two-packet Write, all unanswered until the ACK
    timeout rewinds to the first Send. The earlier Reads and the Sends ahead of them are answered
    once sent again. The NAK at the PSN after the last Read, from the first transmission, follows
    the last of those answers while the last Read has not been sent again. It is past that Read's
    expected response and is dropped, so every WQE completes with SUCCESS and no NAK counts."""
    env = await timed_env(dut, 1550 + 2 * reads + syndrome)
    qpn = BEHIND_QP
    await timed_qp(env, qpn, retry_cnt=1)
    await env.mark_setup_done()

    indices, _ = await unsent_read_case(env, qpn, read_plan(reads), syndrome, 1)

    check_statuses(env, qpn, [(index, L.CST_SUCCESS, 0) for index in indices])
    check_restarts(env, qpn)
    await check_credits_idle(env, f"QP {qpn}")
    await check_counters(env, {"nak_seq": 0, "nak_access": 0, "timeout": 1})
    await env.check_error_log()
    await env.finish(f"stale_nak_second_read_{reads}_{syndrome:02x}")


@cocotb.test()
@cocotb.parametrize(syndrome=[L.SYN_NAK_SEQ, L.SYN_NAK_ACCESS], offset=[5, 16])
async def test_nak_before_unsent_read_acts(dut, syndrome, offset):
    """The case of test_stale_nak_behind_send with the NAK at p + 5, a PSN of the Send, or at
    p + 16, the Read's first PSN. Either is past the live PSN but not past the Read's expected
    response, so it is cut back to the live PSN as its recovery finds it, and acts. A remote
    access error NAK moves the QP to error with the Send as the cause. A sequence NAK is counted
    and spends the retry left after the timeout, none, so the Send completes with
    RETRY_EXCEEDED, logged at the NAK's PSN cut back to the live PSN, which the frames sent again
    before the move show. The Read and Write are flushed."""
    env = await timed_env(dut, 1560 + syndrome + offset)
    qpn = BEHIND_QP
    base = await timed_qp(env, qpn, retry_cnt=1)
    await env.mark_setup_done()

    indices, total = await unsent_read_case(env, qpn, BEHIND_SEND, syndrome, 1, nak_offset=offset)

    if syndrome == L.SYN_NAK_SEQ:
        status, wanted = L.CST_RETRY_EXCEEDED, {"nak_seq": 1, "nak_access": 0, "timeout": 1}
    else:
        status, wanted = L.CST_REMOTE_ACCESS, {"nak_seq": 0, "nak_access": 1, "timeout": 1}
    send, read, write = indices
    check_statuses(env, qpn, [(send, status, syndrome), (read, L.CST_FLUSHED, 0), (write, L.CST_FLUSHED, 0)])

    # the QP was held for the recovery, so every packet it had sent again by then has left
    live = len(env.requests(qpn)) - total
    word = await env.read(L.err_qp_register(status))
    logged = psn_diff(await env.read(L.err_psn_register(status)), base)
    env.log.info("QP %d: live PSN +%d after the frames sent again, error log %d names PSN +%d",
                 qpn, live, status, logged)
    if word != (1 << 31) | qpn:
        env.checker.fault(f"QP {qpn}: ERR{status}_QP reads 0x{word:08x}, expected 0x{(1 << 31) | qpn:08x}")
    # a remote error logs the PSN of the NAK, which may be taken as sent or as cut back
    allowed = {min(offset, live)} if status == L.CST_RETRY_EXCEEDED else {offset, min(offset, live)}
    if logged not in allowed:
        env.checker.fault(f"QP {qpn}: ERR{status}_PSN reads +{logged}, expected one of {sorted(allowed)}")
    await check_credits_idle(env, f"QP {qpn}")
    await check_counters(env, wanted)
    await env.finish(f"nak_before_unsent_read_acts_{syndrome:02x}_{offset}")
