# =============================================================================
# test_acks.py : acknowledgement handling, credits and tracking capacity
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env, full_size


@cocotb.test()
async def test_coalesced_acks(dut):
    """The peer acknowledges only every eighth ACK request, so one ACK retires many messages."""
    env = Env(dut, seed=501, coalesce=8, peer_delay=100)
    await env.start()
    for qpn in (1, 2, 3, 4):
        await env.add_qp(qpn, pmtu=env.rng.randrange(1, 6), ring_log_size=8)
    await env.mark_setup_done()
    count = 120 if full_size() else 40
    for index in range(count):
        qpn = 1 + index % 4
        length = env.rng.randrange(0, 3000)
        wqe = env.send_wqe(length, pieces=2) if index % 3 else env.write_wqe(length, pieces=3)
        await env.post(qpn, wqe)
    await env.wait_done(budget=400000)
    for qpn, acks in env.peer.ack_counts.items():
        env.log.info("QP %d: %d ACK records", qpn, acks)
    await env.finish("coalesced_acks")


@cocotb.test()
async def test_many_outstanding(dut):
    """4,096 one-packet messages outstanding at once: credits run out, then all retire."""
    env = Env(dut, seed=502, stall_cycles=40000)
    await env.start()
    qpns = list(range(100, 116))
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=1, ring_log_size=9)
    await env.mark_setup_done()
    env.peer.hold()
    per_qp = L.PSN_CREDITS // len(qpns) + 8
    for qpn in qpns:
        for _ in range(per_qp):
            await env.post(qpn, env.send_wqe(env.rng.randrange(0, 9), inline=True), ring=False)
        await env.doorbell(qpn)

    for _ in range(4000):
        if env.request_frames >= L.PSN_CREDITS:
            break
        await ClockCycles(dut.clk, 50)
    await ClockCycles(dut.clk, 2000)
    if env.request_frames != L.PSN_CREDITS:
        env.checker.fault(f"{env.request_frames} requests sent with no ACK, expected exactly {L.PSN_CREDITS}")
    free = await env.read(L.REG_CREDIT_FREE)
    if free != 0:
        env.checker.fault(f"CREDIT_FREE reads {free} with every credit taken")

    env.peer.release()
    await env.wait_done(budget=600000)
    await env.finish("many_outstanding")


@cocotb.test()
async def test_ack_fast(dut):
    """ACKs returned within a few cycles while long coalesced retirements are still queued."""
    env = Env(dut, seed=503, peer_delay=1, coalesce=1)
    await env.start()
    await env.add_qp(1, pmtu=1, ring_log_size=9)
    await env.add_qp(2, pmtu=1, ring_log_size=9)
    await env.mark_setup_done()
    env.peer.coalesce = 64
    count = 300 if full_size() else 150
    for index in range(count):
        await env.post(1 + index % 2, env.send_wqe(0), ring=False)
    await env.doorbell(1)
    await env.doorbell(2)
    await env.wait_done(budget=200000)
    await env.finish("ack_fast")


@cocotb.test()
async def test_cq_wrap(dut):
    """Completions fill small CQs many times over; the phase bit flips on every pass."""
    env = Env(dut, seed=504)
    await env.start()
    await env.add_cq(3, log_size=4)
    await env.add_cq(9, log_size=5)
    await env.add_qp(1, pmtu=2, cqn=3, ring_log_size=6)
    await env.add_qp(2, pmtu=2, cqn=9, ring_log_size=6)
    await env.add_qp(3, pmtu=2, cqn=9, ring_log_size=6)
    await env.mark_setup_done()
    for index in range(120):
        await env.post(1 + index % 3, env.send_wqe(env.rng.randrange(0, 64), inline=True))
    await env.wait_done(budget=200000)
    for cqn in (3, 9):
        value = await env.read(L.cq_register(cqn, L.CQ_PI))
        state = env.cqs[cqn]
        if value != state.ci | (state.phase << 16):
            env.checker.fault(f"CQ {cqn} PI reads 0x{value:x}, expected 0x{state.ci | (state.phase << 16):x}")
    await env.finish("cq_wrap")
