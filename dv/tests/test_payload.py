# =============================================================================
# test_payload.py : scatter-gather payloads, alignment and frame pacing
# =============================================================================

import cocotb

from tb import layouts as L
from tb.env import Env, full_size
from tb.host import ReadTiming
from tb.layouts import Wqe


@cocotb.test()
async def test_sge_offsets(dut):
    """SGEs at every byte offset of a beat and of a 512-byte block, with lengths over 512."""
    env = Env(dut, seed=201, timing=ReadTiming(latency=30, jitter=40, reorder="random"))
    await env.start()
    await env.add_qp(1, pmtu=3, ring_log_size=8)
    await env.add_qp(2, pmtu=5, ring_log_size=8)
    await env.mark_setup_done()
    step = 1 if full_size() else 3
    for offset in range(0, 64, step):
        length = env.rng.randrange(513, 1600)
        await env.post(1, env.write_wqe(length, sges=[env.buffer(length, offset=offset)]), ring=False)
        pieces = env.rng.randrange(2, 6)
        await env.post(2, env.send_wqe(length * 2, pieces=pieces, offset=offset), ring=False)
        if offset % 8 == 7:
            await env.doorbell(1)
            await env.doorbell(2)

    # SGEs across 4 KB, ending one byte either side of a 512-byte boundary
    for start in (4096 - 1, 4096 - 511, 4096 - 513, 512 - 1, 512 + 1):
        await env.post(1, env.send_wqe(1500, sges=[env.buffer(1500, offset=start % 4096)]), ring=False)
    await env.doorbell(1)
    await env.doorbell(2)
    await env.wait_done(budget=400000)
    await env.finish("sge_offsets")


@cocotb.test()
@cocotb.parametrize(mac=["ready", "100g"])
async def test_tiny_sges(dut, mac):
    """Frames of one large SGE and many 8-byte unaligned SGEs: tvalid must not drop inside a frame."""
    env = Env(dut, seed=202, mac=mac, timing=ReadTiming(latency=40, jitter=80, reorder="random"))
    await env.start()
    await env.add_qp(3, pmtu=5, ring_log_size=8)
    await env.add_qp(4, pmtu=4, ring_log_size=8)
    await env.mark_setup_done()
    count = 16 if full_size() else 6
    for _ in range(count):
        small = [env.buffer(8, offset=env.rng.randrange(1, 64)) for _ in range(12)]
        large = env.buffer(4096 - 96, offset=env.rng.randrange(64))
        await env.post(3, env.write_wqe(4096, sges=[large] + small), ring=False)
        tiny = [env.buffer(env.rng.randrange(1, 9), offset=env.rng.randrange(64)) for _ in range(L.MAX_SGES)]
        await env.post(4, env.send_wqe(sum(s.length for s in tiny), sges=tiny), ring=False)
    await env.doorbell(3)
    await env.doorbell(4)
    await env.wait_done(budget=300000)
    await env.finish(f"tiny_sges_{mac}")


@cocotb.test()
async def test_inline_and_sgl(dut):
    """Inline and SGE payloads of the same QP interleaved, with backpressure on every port."""
    timing = ReadTiming(latency=25, jitter=60, reorder="random", ar_backpressure=0.3, r_gaps=0.3)
    env = Env(dut, seed=203, mac="random", timing=timing, record_gap=0.3)
    await env.start()
    await env.add_qp(5, pmtu=1, ring_log_size=8)
    await env.mark_setup_done()
    for index in range(40):
        if index % 2:
            wqe = env.send_wqe(env.rng.randrange(0, 225), inline=True)
        else:
            wqe = env.send_wqe(env.rng.randrange(1, 2000), pieces=env.rng.randrange(1, 8),
                               offset=env.rng.randrange(64))
        await env.post(5, wqe, ring=index % 5 == 4)
    await env.doorbell(5)
    await env.wait_done(budget=300000)
    await env.finish("inline_and_sgl")


@cocotb.test()
async def test_sge_zero_lengths(dut):
    """SGEs of length zero are skipped wherever they sit in the list."""
    env = Env(dut, seed=204)
    await env.start()
    await env.add_qp(6, pmtu=2)
    await env.mark_setup_done()
    pattern = [0, 100, 0, 0, 700, 0, 1, 0]
    sges = [env.buffer(length, offset=7) for length in pattern]
    await env.post(6, Wqe(opcode=L.WQE_SEND, length=sum(pattern), sges=sges))
    await env.post(6, Wqe(opcode=L.WQE_WRITE, length=801, sges=list(reversed(sges)), remote_addr=0x1000, rkey=5))
    await env.wait_done(budget=40000)
    await env.finish("sge_zero_lengths")
