# =============================================================================
# test_rings.py : send queue rings, doorbells and WQE fetch order
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb.env import Env, full_size
from tb.host import ReadTiming


def mixed_wqe(env, slots):
    """A Send whose WQE takes exactly the given number of slots."""
    if slots == 1:
        return env.send_wqe(env.rng.randrange(0, 33), inline=True)
    pieces = {2: 4, 3: 8, 4: 12}[slots]
    return env.send_wqe(env.rng.randrange(pieces, 400), pieces=pieces)


@cocotb.test()
async def test_ring_sizes(dut):
    """Rings of every size, placed across a 4 KB boundary, wrapping soon after the start index."""
    env = Env(dut, seed=301, timing=ReadTiming(latency=30, jitter=30, reorder="random"))
    await env.start()
    sizes = range(4, 16)
    for log_size in sizes:
        size = 1 << log_size
        await env.add_qp(log_size, pmtu=2, ring_log_size=log_size, ring_offset=0xF00, wqe_idx=size - 3)
    await env.add_qp(20, pmtu=2, ring_log_size=4, ring_offset=0xF00, wqe_idx=0xFFFE)
    await env.mark_setup_done()
    rounds = 12 if full_size() else 6
    for _ in range(rounds):
        for qpn in list(sizes) + [20]:
            await env.post(qpn, mixed_wqe(env, env.rng.randrange(1, 5)))
    await env.wait_done(budget=400000)
    await env.finish("ring_sizes")


@cocotb.test()
async def test_doorbell_race(dut):
    """Doorbells written while fetches of the same QP are in flight across the ring end."""
    env = Env(dut, seed=302, timing=ReadTiming(latency=60, jitter=120, reorder="random"))
    await env.start()
    qpns = (1, 2, 3)
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=1, ring_log_size=4, wqe_idx=13)
    await env.mark_setup_done()
    count = 60 if full_size() else 25
    for index in range(count):
        for qpn in qpns:
            await env.post(qpn, mixed_wqe(env, env.rng.randrange(1, 4)))
            if env.rng.random() < 0.3:
                await env.doorbell(qpn)
        if index % 4 == 0:
            await ClockCycles(dut.clk, env.rng.randrange(1, 40))
    await env.wait_done(budget=400000)
    await env.finish("doorbell_race")


@cocotb.test()
async def test_fetch_reverse(dut):
    """WQE fetches of one QP answered newest first, with multi-slot WQEs straddling two fetches."""
    env = Env(dut, seed=303, timing=ReadTiming(latency=120, reorder="reverse"))
    await env.start()
    await env.add_qp(7, pmtu=3, ring_log_size=6)
    await env.mark_setup_done()
    for slots in (1, 1, 1, 2, 3, 1, 4, 2, 2, 1, 3, 3):
        await env.post(7, mixed_wqe(env, slots), ring=False)
    await env.doorbell(7)
    await env.wait_done(budget=100000)
    await env.finish("fetch_reverse")


@cocotb.test()
async def test_doorbell_queue(dut):
    """Doorbells to many QPs back to back, more than the doorbell queue holds."""
    env = Env(dut, seed=304)
    await env.start()
    qpns = [env.rng.randrange(1024) for _ in range(40)]
    qpns = list(dict.fromkeys(qpns))
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=5, ring_log_size=4)
    await env.mark_setup_done()
    for qpn in qpns:
        await env.post(qpn, env.send_wqe(64, inline=True), ring=False)
    for qpn in qpns:
        await env.doorbell(qpn)
    await env.wait_done(budget=100000)
    await env.finish("doorbell_queue")
