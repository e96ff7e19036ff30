# =============================================================================
# test_cover.py : directed tests for cover points random traffic misses
# =============================================================================

import cocotb

from tb import layouts as L
from tb.env import Env
from tb.model import OP_READ_RSP_ONLY, psn_add

PRESCALE = 64


async def wait_sent(env, qpn, psn, times=1, budget=50000):
    def sent():
        return sum(1 for _, _, seen in env.requests(qpn) if seen == psn) >= times

    await env.wait_for(sent, f"QP {qpn} PSN 0x{psn:06x} sent {times} times", budget=budget)


@cocotb.test()
async def test_stale_response_after_replay(dut):
    """retry_cnt 1. A timeout replays a four-response Read and a Send, and once the replay has
    been sent a stale response from the first transmission passes the expected one. It is
    ignored, so it spends no retry, and the responses that follow in order complete both WQEs."""
    env = Env(dut, seed=1401)
    await env.start()
    await env.set_tick_prescale(PRESCALE)
    qpn = 116
    await env.add_qp(qpn, pmtu=1, timeout=2, retry_cnt=1)
    await env.mark_setup_done()

    # the test answers for the responder
    env.peer.faults.dead.add(qpn)
    base = env.qps[qpn].config.psn
    read = await env.post(qpn, env.read_wqe(4 * 256))
    send = await env.post(qpn, env.send_wqe(50))
    await wait_sent(env, qpn, psn_add(base, 4))
    await wait_sent(env, qpn, psn_add(base, 4), times=2, budget=40 * 16 * PRESCALE)

    # stale response, then the responses in order
    await env.send_record(qpn, psn_add(base, 2), L.SYN_ACK, L.REC_READ_RSP, OP_READ_RSP_ONLY)
    for offset in range(4):
        await env.send_record(qpn, psn_add(base, offset), L.SYN_ACK, L.REC_READ_RSP, OP_READ_RSP_ONLY)
    await env.send_record(qpn, psn_add(base, 4))
    await env.wait_done(budget=20000)

    seen = [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles if cqe.qpn == qpn]
    if seen != [(read, L.CST_SUCCESS), (send, L.CST_SUCCESS)]:
        env.checker.fault(f"QP {qpn}: completions {seen}, expected SUCCESS for WQEs {read} and {send}")
    await env.check_counters(["timeout", "nak_seq"])
    await env.finish("stale_response_after_replay")
