# =============================================================================
# test_reads.py : RDMA Read requests, splitting and response reports
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env
from tb.model import packet_count, psn_add


@cocotb.test()
async def test_read_lengths(dut):
    """Reads of assorted lengths at every MTU, with Writes between them."""
    env = Env(dut, seed=401, peer_delay=80)
    await env.start()
    for pmtu in range(1, 6):
        await env.add_qp(pmtu, pmtu=pmtu)
    await env.mark_setup_done()
    for pmtu in range(1, 6):
        mtu = L.MTU_BYTES[pmtu]
        for length in (0, 1, mtu, mtu + 1, 10 * mtu - 3):
            await env.post(pmtu, env.read_wqe(length), ring=False)
            await env.post(pmtu, env.write_wqe(env.rng.randrange(1, 2 * mtu)), ring=False)
        await env.doorbell(pmtu)
    await env.wait_done(budget=200000)
    await env.finish("read_lengths")


@cocotb.test()
async def test_long_read_split(dut):
    """Reads longer than 256 responses go out as several requests from increasing offsets."""
    env = Env(dut, seed=402)
    await env.start()
    await env.add_qp(1, pmtu=1, ring_log_size=5)
    await env.mark_setup_done()
    await env.post(1, env.read_wqe(256 * 256 + 1000))
    await env.post(1, env.send_wqe(100))
    await env.post(1, env.read_wqe(3 * 256 * 256))
    await env.wait_done(budget=100000)
    await env.finish("long_read_split")


@cocotb.test()
async def test_read_limited_credits(dut):
    """A long Read posted while few PSN credits are free is cut into shorter requests."""
    env = Env(dut, seed=403)
    env.model.strict_reads = False
    await env.start()
    senders = range(8, 16)
    for qpn in senders:
        await env.add_qp(qpn, pmtu=1, ring_log_size=9)
    await env.add_qp(1, pmtu=1, ring_log_size=5)
    await env.mark_setup_done()

    # take most credits with requests the peer does not acknowledge yet
    env.peer.hold()
    per_qp = 500
    for qpn in senders:
        for _ in range(per_qp):
            await env.post(qpn, env.send_wqe(0), ring=False)
        await env.doorbell(qpn)
    target = per_qp * len(senders)
    for _ in range(2000):
        if env.request_frames >= target:
            break
        await ClockCycles(dut.clk, 50)
    free = await env.read(L.REG_CREDIT_FREE)
    expected_free = L.PSN_CREDITS - env.request_frames
    env.log.info("credits free before the Read: %d (%d requests unacknowledged)", free, env.request_frames)
    if free != expected_free:
        env.checker.fault(f"CREDIT_FREE reads {free} with {env.request_frames} requests unacknowledged")

    await env.post(1, env.read_wqe(256 * 256))
    await ClockCycles(dut.clk, 2000)
    env.peer.release()
    await env.wait_done(budget=400000)
    requests = sum(1 for frame in env.frame_log if frame[2] == 1 and frame[3] == 0x0C)
    env.log.info("the 64 KB Read went out as %d requests", requests)
    if requests < 2:
        env.checker.fault("the Read was not cut although credits were short")
    await env.finish("read_limited_credits")


@cocotb.test()
async def test_lost_read_response(dut):
    """Read PSNs 0 to 3 then a Write at PSN 4. Response 3 is lost once and the Write is acknowledged.
    The ACK passes the missing response, so it is an implied sequence error: the Read is sent again
    from PSN 3, and the Read and the Write each complete once, after the response arrives."""
    env = Env(dut, seed=404)
    await env.start()
    await env.add_qp(2, pmtu=1, psn=100)
    await env.mark_setup_done()
    env.peer.faults.drop_read_rsp.add((2, psn_add(100, 3)))
    await env.post(2, env.read_wqe(4 * 256))
    await env.post(2, env.write_wqe(64))
    for _ in range(400):
        if env.qps[2].completed >= 2 and env.peer.idle():
            break
        await ClockCycles(dut.clk, 50)
    rewinds = env.model.qps[2].rewinds
    if (psn_add(100, 3), "implied") not in rewinds:
        env.checker.fault(f"no restart at the missing response PSN 0x{psn_add(100, 3):06x}, rewinds {rewinds}")
    env.log.info("rewinds %s, completions %d", rewinds, env.qps[2].completed)
    await env.finish("lost_read_response")
