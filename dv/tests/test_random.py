# =============================================================================
# test_random.py : random traffic with backpressure on every port
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env, full_size
from tb.host import ReadTiming

SEEDS = [11, 12, 13]


def random_wqe(env, mtu):
    kind = env.rng.choices(["send", "write", "read", "inline"], weights=[4, 4, 2, 2])[0]
    length = env.rng.choice([0, env.rng.randrange(1, 64), env.rng.randrange(1, 3 * mtu + 2),
                             env.rng.randrange(1, 12000)])
    pieces = env.rng.randrange(1, L.MAX_SGES + 1)
    offset = env.rng.randrange(64)
    if kind == "inline":
        return env.send_wqe(min(length, L.MAX_INLINE), inline=True, solicited=env.rng.random() < 0.3)
    if kind == "read":
        return env.read_wqe(length)
    if kind == "write":
        return env.write_wqe(length, pieces=pieces, offset=offset)
    return env.send_wqe(length, pieces=pieces, offset=offset, solicited=env.rng.random() < 0.3)


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_random_traffic(dut, seed):
    # every seed has backpressure on every port, only its amount is drawn
    rng = random.Random(seed * 7919)
    timing = ReadTiming(
        latency=rng.randrange(10, 300),
        jitter=rng.randrange(20, 200),
        reorder=rng.choice(["random", "reverse"]),
        interleave=rng.random() < 0.5,
        ar_backpressure=rng.choice([0.2, 0.5]),
        r_gaps=rng.choice([0.2, 0.5]),
        write_backpressure=rng.choice([0.2, 0.5]),
        b_delay=rng.randrange(4, 64),
    )
    env = Env(
        dut,
        seed=seed,
        mac=rng.choice(["random", "100g"]),
        mac_pause=rng.choice([0.1, 0.5, 0.8]),
        timing=timing,
        record_gap=rng.choice([0.3, 0.6]),
        peer_delay=rng.randrange(1, 400),
        coalesce=rng.choice([1, 1, 4, 16]),
    )
    env.log.info("seed %d: %s, MAC %s (pause %.1f), record gaps %.1f, peer delay %d, coalesce %d", seed, timing,
                 env.mac_mode, env.mac_pause, env.record_gap, env.peer_delay, env.coalesce)
    await env.start()

    qpns = env.rng.sample(range(1024), env.rng.randrange(2, 12))
    for cqn in (1, 2):
        await env.add_cq(cqn, log_size=env.rng.randrange(4, 9))
    for qpn in qpns:
        await env.add_qp(
            qpn,
            pmtu=env.rng.randrange(1, 6),
            weight=env.rng.randrange(1, 17),
            cqn=env.rng.randrange(3),
            ring_log_size=env.rng.randrange(4, 9),
            ring_offset=env.rng.choice([0, 0x100, 0xF00]),
            psn=env.rng.choice([env.rng.randrange(1 << 24), (1 << 24) - env.rng.randrange(1, 40)]),
            tos=env.rng.randrange(256),
            pkey=env.rng.randrange(1 << 16),
        )
    await env.mark_setup_done()

    async def build_commands():
        for _ in range(env.rng.randrange(5, 30)):
            qpn = env.rng.choice(qpns)
            if env.rng.random() < 0.6:
                await env.responder.build_ack(qpn, env.rng.randrange(1 << 24), env.rng.randrange(1 << 24))
            else:
                length = env.rng.randrange(0, 9000)
                source = env.buffer(length, offset=env.rng.randrange(64))
                await env.responder.build_read(qpn, env.rng.randrange(1 << 24), env.rng.randrange(1 << 24),
                                               source.addr, length, source.lkey)
            await ClockCycles(dut.clk, env.rng.randrange(0, 300))

    task = cocotb.start_soon(build_commands())
    count = 300 if full_size() else 80
    for _ in range(count):
        qpn = env.rng.choice(qpns)
        await env.post(qpn, random_wqe(env, env.qps[qpn].config.mtu), ring=env.rng.random() < 0.7)
        if env.rng.random() < 0.2:
            await ClockCycles(dut.clk, env.rng.randrange(1, 200))
    for qpn in qpns:
        await env.doorbell(qpn)
    await task
    await env.wait_done(budget=3_000_000)
    env.log.info("record port: %d records, tready low in %d offered cycles", env.records.accepted,
                 env.records.refused_cycles)
    await env.finish(f"random_{seed}")
