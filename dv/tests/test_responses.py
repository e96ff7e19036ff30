# =============================================================================
# test_responses.py : ACK and Read response builds on command
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env, full_size
from tb.host import ReadTiming


@cocotb.test()
async def test_build_ack(dut):
    """ACKs and NAKs built with the command's PSN, MSN and syndrome, on several QPs."""
    env = Env(dut, seed=601)
    await env.start()
    for qpn in (1, 2, 3):
        await env.add_qp(qpn, pmtu=qpn)
    await env.mark_setup_done()
    for index in range(30):
        qpn = 1 + index % 3
        syndrome = env.rng.choice([L.SYN_ACK, 0x00, 0x05, L.SYN_RNR | 3, L.SYN_NAK_SEQ, L.SYN_NAK_ACCESS])
        await env.responder.build_ack(qpn, env.rng.randrange(1 << 24), env.rng.randrange(1 << 24), syndrome)
    await env.responder.build_ack(1, (1 << 24) - 1, (1 << 24) - 1)
    await env.wait_done(budget=40000)
    credits = await env.read(L.REG_CREDIT_FREE)
    if credits != L.PSN_CREDITS:
        env.checker.fault(f"ACK builds took PSN credits: CREDIT_FREE reads {credits}")
    await env.finish("build_ack")


@cocotb.test()
async def test_build_read(dut):
    """Read responses of every packet count form, from unaligned host addresses, at every MTU."""
    env = Env(dut, seed=602, timing=ReadTiming(latency=40, jitter=60, reorder="random"))
    await env.start()
    for pmtu in range(1, 6):
        await env.add_qp(pmtu, pmtu=pmtu)
    await env.mark_setup_done()
    for pmtu in range(1, 6):
        mtu = L.MTU_BYTES[pmtu]
        for length in (0, 1, 31, mtu, mtu + 1, 3 * mtu + 7):
            source = env.buffer(length, offset=env.rng.randrange(64))
            await env.responder.build_read(
                pmtu, env.rng.randrange(1 << 24), env.rng.randrange(1 << 24), source.addr, length, source.lkey
            )
    before = env.qps[1].config
    await env.wait_done(budget=200000)
    word = await env.read_qp(1)
    if L.qpc_field(word, "psn") != before.psn:
        env.checker.fault("a Read response build changed the QP's send PSN")
    await env.finish("build_read")


@cocotb.test()
async def test_interleaved(dut):
    """Long Read responses interleaved with ACK records and requester traffic. The latency from an
    ACK record's acceptance to its completion is measured."""
    env = Env(dut, seed=603, mac="100g", timing=ReadTiming(latency=100, jitter=100, reorder="random"))
    await env.start()
    await env.add_qp(1, pmtu=3, ring_log_size=8)
    await env.add_qp(2, pmtu=3, ring_log_size=8)
    await env.add_qp(3, pmtu=3)
    await env.mark_setup_done()

    ack_cycles = {}

    def note_ack(pending):
        record = pending.record
        if record.rtype == L.REC_ACK:
            ack_cycles[(record.qpn, record.psn)] = pending.accept_cycle

    env.records.listeners.append(note_ack)

    async def responses():
        count = 24 if full_size() else 8
        for _ in range(count):
            length = env.rng.randrange(16 * 1024, 64 * 1024)
            source = env.buffer(length, offset=env.rng.randrange(64))
            await env.responder.build_read(3, env.rng.randrange(1 << 24), 1, source.addr, length, source.lkey)
            for _ in range(4):
                await env.responder.build_ack(3, env.rng.randrange(1 << 24), 2)

    task = cocotb.start_soon(responses())
    count = 120 if full_size() else 50
    for index in range(count):
        await env.post(1 + index % 2, env.send_wqe(env.rng.randrange(0, 2048), pieces=2))
        await ClockCycles(dut.clk, env.rng.randrange(0, 60))
    await task
    await env.wait_done(budget=600000)

    # latency from the ACK record to the completion it retires
    latencies = []
    for cycle, cqe in env.completion_cycles:
        candidates = [c for (qpn, _), c in ack_cycles.items() if qpn == cqe.qpn and c <= cycle]
        if candidates:
            latencies.append(cycle - max(candidates))
    if latencies:
        env.log.info(
            "ACK to completion visible: mean %.0f cycles, max %d cycles (CQ polled every 32 cycles)",
            sum(latencies) / len(latencies),
            max(latencies),
        )
    env.log.info("build commands unfinished at the MAC at most %d", env.responder.max_outstanding)
    await env.finish("interleaved")


@cocotb.test()
async def test_rsp_free(dut):
    """RSP_FREE stays between 64 minus the unfinished build commands and 64, and returns to 64."""
    env = Env(dut, seed=604, mac="random", mac_pause=0.9)
    await env.start()
    await env.add_qp(1, pmtu=1)
    await env.mark_setup_done()
    source = env.buffer(4096)
    for _ in range(10):
        await env.responder.build_read(1, 0, 0, source.addr, 4096, source.lkey)
    for pending in [command.pending for command in env.responder.commands]:
        await env.accepted(pending)
    # The block may free an entry before the last packet reaches the MAC, never before acceptance
    unfinished = env.responder.outstanding
    free = await env.read(L.REG_RSP_FREE)
    if free < L.RSP_QUEUE - unfinished or free > L.RSP_QUEUE:
        env.checker.fault(f"RSP_FREE reads {free} with {unfinished} commands accepted and unfinished")
    env.log.info("RSP_FREE reads %d with %d commands accepted and unfinished", free, unfinished)
    await env.wait_done(budget=200000)
    await env.finish("rsp_free")
