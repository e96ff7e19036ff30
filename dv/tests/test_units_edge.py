# =============================================================================
# test_units_edge.py : unit rules seen from the top level
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from tb.env import Env
from tb.host import ReadTiming

# -----------------------------------------------------------------------------
# Host read arbitration
# -----------------------------------------------------------------------------

STREAM_QPS = range(1, 5)
FETCH_QPS = range(5, 9)
FETCHES = 32
FETCH_GAP = 20
LEAST_CONTENDED = 8


def read_clients(dut):
    """Request and ready of the payload DMA and WQE prefetch at the AXI master."""
    try:
        port = dut.u_axi
        return {
            "payload": (port.dma_ar_valid, port.dma_ar_ready),
            "wqe": (port.wqe_ar_valid, port.wqe_ar_ready),
        }
    except AttributeError:
        return None


async def watch_read_turns(env, clients, tally):
    # Sampled mid-cycle, where the handshake of the next edge is settled
    last = None
    while True:
        await FallingEdge(env.dut.clk)
        values = {}
        for name, (valid, ready) in clients.items():
            if not (valid.value.is_resolvable and ready.value.is_resolvable):
                break
            values[name] = (int(valid.value), int(ready.value))
        else:
            granted = [name for name, (valid, ready) in values.items() if valid and ready]
            if len(granted) > 1:
                env.checker.fault(f"cycle {env.cycle()}: both read clients granted at once")
            if not granted:
                continue
            if all(valid for valid, _ in values.values()):
                tally["contended"] += 1
                if granted[0] == last:
                    env.checker.fault(f"cycle {env.cycle()}: {last} read granted twice in a row while the other waited")
            tally[granted[0]] += 1
            last = granted[0]


@cocotb.test()
async def test_read_turns(dut):
    """Payload reads and WQE fetches that wait together are granted in turn."""
    env = Env(dut, seed=901, timing=ReadTiming(latency=30, jitter=20, ar_backpressure=0.8))
    await env.start()
    clients = read_clients(dut)
    if clients is None:
        env.checker.fault("the AXI master's read clients are not visible in the simulator")
        await env.finish("read_turns")
        return
    tally = {"contended": 0, "payload": 0, "wqe": 0}
    cocotb.start_soon(watch_read_turns(env, clients, tally))

    # long payload streams, then single-WQE doorbells that land among their reads
    for qpn in list(STREAM_QPS) + list(FETCH_QPS):
        await env.add_qp(qpn, pmtu=3, ring_log_size=6)
    await env.mark_setup_done()
    for qpn in STREAM_QPS:
        await env.post(qpn, env.send_wqe(4000, pieces=8))
        await env.post(qpn, env.send_wqe(4000, pieces=8))
    await ClockCycles(dut.clk, 100)
    for index in range(FETCHES):
        await env.post(FETCH_QPS[index % len(FETCH_QPS)], env.send_wqe(200))
        await ClockCycles(dut.clk, FETCH_GAP)
    await env.wait_done(budget=100000)

    env.log.info("read grants: %s", tally)
    if tally["contended"] < LEAST_CONTENDED:
        env.checker.fault(f"only {tally['contended']} grants met a waiting request, at least {LEAST_CONTENDED} needed")
    await env.finish("read_turns")
