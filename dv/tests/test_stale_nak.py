# =============================================================================
# test_stale_nak.py : NAKs past a Read that a rewind left unsent
# =============================================================================

import cocotb

from tb import layouts as L
from tb.layouts import Record
from tb.env import Env
from tb.model import OP_READ_RSP_ONLY, psn_add, psn_diff
from tb.records import (
    acknowledge_all,
    check_counters,
    check_credits_idle,
    check_statuses,
    offer_together,
    statuses,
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
