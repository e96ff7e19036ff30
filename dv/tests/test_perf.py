# =============================================================================
# test_perf.py : wire throughput against a 100 Gb/s MAC
# =============================================================================

import cocotb

from tb.env import CLOCK_PS, Env, full_size
from tb.host import ReadTiming
from tb.mac import FCS, IFG, PREAMBLE

THROUGHPUT_TARGET = 97.0
HOST_LATENCY = 575
QPS = 8


@cocotb.test()
async def test_throughput(dut):
    """8 QPs posting 4,096-byte Writes at MTU 4,096 from buffers at random offsets, host reads
    taking 1 us and returning out of order, MAC at 100 Gb/s with preamble, IFG and FCS."""
    timing = ReadTiming(latency=HOST_LATENCY, jitter=64, reorder="random")
    env = Env(dut, seed=801, mac="100g", timing=timing, peer_delay=400, stall_cycles=40000)
    await env.start()
    for qpn in range(QPS):
        await env.add_qp(qpn, pmtu=5, ring_log_size=8)
    await env.mark_setup_done()

    per_qp = 64 if full_size() else 24
    for index in range(per_qp):
        for qpn in range(QPS):
            sge = env.buffer(4096, offset=env.rng.randrange(4096))
            await env.post(qpn, env.write_wqe(4096, sges=[sge]), ring=False)
            if index % 4 == 3:
                await env.doorbell(qpn)
    for qpn in range(QPS):
        await env.doorbell(qpn)
    await env.wait_done(budget=2_000_000)

    # steady state: drop the first and last eighth of the frames
    frames = [entry for entry in env.frame_log if entry[3] == 0x0A]
    skip = max(4, len(frames) // 8)
    window = frames[skip:len(frames) - skip]
    if len(window) < 8:
        env.checker.fault(f"only {len(frames)} Write frames, too few to measure")
    else:
        start = window[0][0]
        end = frames[len(frames) - skip][0]
        frame_bytes = sum(entry[5] for entry in window)
        seconds = (end - start) * CLOCK_PS * 1e-12
        rate = frame_bytes * 8 / seconds / 1e9
        wire = sum(entry[5] + PREAMBLE + IFG + FCS for entry in window) * 8 / seconds / 1e9
        env.log.info(
            "throughput %.2f Gb/s of frame bytes (%.2f Gb/s on the wire) over %d frames, target %.0f",
            rate,
            wire,
            len(window),
            THROUGHPUT_TARGET,
        )
        env.log.info("payload reads in flight at most %d", env.host.max_outstanding_payload)
        if rate < THROUGHPUT_TARGET:
            env.checker.fault(f"throughput {rate:.2f} Gb/s below the target of {THROUGHPUT_TARGET} Gb/s")
    await env.finish("throughput")
