# =============================================================================
# test_sched.py : weighted round robin shares and issue latency
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb import layouts as L
from tb.env import Env, full_size

LATENCY_TARGET = 40


@cocotb.test()
async def test_wrr_shares(dut):
    """QPs of weight 1, 4 and 16, all backlogged: grants follow the weights."""
    env = Env(dut, seed=701)
    await env.start(enable=False)
    weights = {1: 1, 2: 4, 3: 16}
    for qpn, weight in weights.items():
        await env.add_qp(qpn, pmtu=5, weight=weight, ring_log_size=9)
    await env.mark_setup_done()
    backlog = 400 if full_size() else 220
    for qpn in weights:
        for _ in range(backlog):
            await env.post(qpn, env.send_wqe(16, inline=True), ring=False)
        await env.doorbell(qpn)
    await ClockCycles(dut.clk, 3000)
    await env.write(L.REG_CTRL, 1)
    await env.wait_done(budget=400000)

    # shares while every QP still had work: until the heaviest sent most of its backlog
    order = [entry[2] for entry in env.frame_log if entry[3] == 0x04]
    counts = {qpn: 0 for qpn in weights}
    for qpn in order:
        counts[qpn] += 1
        if counts[3] >= backlog * 3 // 4:
            break
    rounds = counts[3] / weights[3]
    env.log.info("grants while all QPs were backlogged: %s (%.1f rounds)", counts, rounds)
    for qpn, weight in weights.items():
        expected = rounds * weight
        if abs(counts[qpn] - expected) > weight + 0.15 * expected:
            env.checker.fault(f"QP {qpn} of weight {weight} got {counts[qpn]} grants, expected about {expected:.0f}")
    await env.finish("wrr_shares")


def grant_probe(dut):
    """The scheduler's grant handshake, if the simulator exposes it."""
    try:
        scheduler = dut.u_sched
        return scheduler.grant_valid, scheduler.grant_ready
    except AttributeError:
        return None


@cocotb.test()
async def test_inline_latency(dut):
    """Inline 64-byte Send with its WQE already in the buffer: cycles to the first byte on the MAC."""
    env = Env(dut, seed=702)
    await env.start(enable=False)
    await env.add_qp(5, pmtu=5)
    await env.mark_setup_done()
    probe = grant_probe(dut)
    grants = []

    async def watch_grants():
        valid, ready = probe
        while True:
            await RisingEdge(dut.clk)
            if valid.value.is_resolvable and ready.value.is_resolvable and int(valid.value) and int(ready.value):
                grants.append(env.cycle())

    if probe is not None:
        cocotb.start_soon(watch_grants())

    # WQE prefetched while the scheduler is disabled, then enabled
    await env.post(5, env.send_wqe(64, inline=True))
    for _ in range(200):
        if env.host.wqe_reads:
            break
        await ClockCycles(dut.clk, 10)
    await ClockCycles(dut.clk, 300)
    await env.write(L.REG_CTRL, 1)
    enable_cycle = env.cycle()
    await env.wait_done(budget=20000)
    first_byte = env.frame_log[0][0] if env.frame_log else None

    # doorbell to first byte, the WQE fetched on the way
    await env.post(5, env.send_wqe(64, inline=True), ring=False)
    await env.doorbell(5)
    doorbell_cycle = env.cycle()
    await env.wait_done(budget=20000)
    second_byte = env.frame_log[1][0] if len(env.frame_log) > 1 else None

    if first_byte is None:
        env.checker.fault("the prefetched Send never left")
    else:
        from_enable = first_byte - enable_cycle
        env.log.info("enable write to first byte: %d cycles (an upper bound on grant to first byte)", from_enable)
        if grants:
            from_grant = first_byte - grants[0]
            env.log.info("grant to first byte, probed at u_sched: %d cycles (target %d)", from_grant, LATENCY_TARGET)
            if from_grant > LATENCY_TARGET:
                env.checker.fault(f"grant to first byte took {from_grant} cycles, target {LATENCY_TARGET}")
        else:
            env.log.info("u_sched grant handshake not visible, so the enable write stands in for the grant")
            if from_enable > LATENCY_TARGET:
                env.checker.fault(f"enable to first byte took {from_enable} cycles, target {LATENCY_TARGET}")
    if second_byte is not None:
        env.log.info(
            "doorbell write to first byte with a host read latency of %d cycles: %d cycles",
            env.timing.latency,
            second_byte - doorbell_cycle,
        )
    await env.finish("inline_latency")
