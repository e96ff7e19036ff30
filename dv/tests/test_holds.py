# =============================================================================
# test_holds.py : holds under load and read error holds
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from tb import layouts as L
from tb.env import Env
from tb.host import ReadTiming
from tb.model import psn_add

MTU_4096 = 5
GOOD_QPS = 12

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def check_statuses(env, qpn, wanted):
    seen = [(cqe.wqe_idx, cqe.status) for _, cqe in env.completion_cycles if cqe.qpn == qpn]
    if seen != wanted:
        env.checker.fault(f"QP {qpn}: completions {seen}, expected {wanted}")


def read_counter(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


async def longest_hold(dut, result):
    """Longest retransmit and register hold waits, in the cycles that the top-level check counts."""
    while True:
        await RisingEdge(dut.clk)
        result["rtx"] = max(result["rtx"], read_counter(dut.rtx_hold_cycles))
        result["regs"] = max(result["regs"], read_counter(dut.regs_hold_cycles))


# -----------------------------------------------------------------------------
# Payload read errors on many QPs
# -----------------------------------------------------------------------------


@cocotb.test()
@cocotb.parametrize(failing=[7, 12])
async def test_read_errors_many_qps(dut, failing):
    """Several QPs each fail the payload read of a 4,096-byte Write while twelve others stream
    4,096-byte Writes behind a 300-cycle host read latency. Every failed packet must be reported
    while the holds of the other failing QPs are still waiting."""
    env = Env(dut, seed=1500 + failing, mac="ready", timing=ReadTiming(latency=300), stall_cycles=20000,
              watchdog=20000)
    await env.start()
    failing_qps = list(range(1, failing + 1))
    good_qps = list(range(failing + 1, failing + 1 + GOOD_QPS))
    for qpn in failing_qps + good_qps:
        await env.add_qp(qpn, pmtu=MTU_4096)
    await env.mark_setup_done()

    wanted = {}
    for qpn in failing_qps:
        bad = env.buffer(4096)
        failed = await env.post(qpn, env.write_wqe(4096, sges=[bad]), ring=False)
        env.fail_payload(qpn, failed, bad, env.qps[qpn].config.psn)
        after = await env.post(qpn, env.write_wqe(4096), ring=False)
        wanted[qpn] = [(failed, L.CST_LOCAL_ACCESS), (after, L.CST_FLUSHED)]
    for qpn in good_qps:
        posted = [await env.post(qpn, env.write_wqe(4096), ring=False) for _ in range(4)]
        wanted[qpn] = [(index, L.CST_SUCCESS) for index in posted]
    for qpn in failing_qps + good_qps:
        await env.doorbell(qpn)

    await env.wait_done(budget=300000)
    for qpn, statuses in wanted.items():
        check_statuses(env, qpn, statuses)
    for qpn in failing_qps:
        state = L.qpc_field(await env.read_qp(qpn), "state")
        if state != L.QPS_ERROR:
            env.checker.fault(f"QP {qpn}: READ returns state {state}, expected ERROR")
    await env.finish(f"read_errors_{failing}_qps")


# -----------------------------------------------------------------------------
# Hold behind fragmented request packets
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_hold_fragmented(dut):
    """A lost request on QP 12 while twelve QPs send 28-byte Sends of 14 two-byte SGEs, each SGE
    starting on the last byte of a 512-byte block, so that every packet walks its longest."""
    env = Env(dut, seed=1520, mac="ready", timing=ReadTiming(latency=4))
    await env.start()
    qpns = list(range(1, 13))
    for qpn in qpns:
        await env.add_qp(qpn, pmtu=MTU_4096, ring_log_size=8)
    await env.mark_setup_done()

    result = {"rtx": 0, "regs": 0}
    monitor = cocotb.start_soon(longest_hold(dut, result))
    lossy = qpns[-1]
    env.peer.faults.drop_requests.add((lossy, psn_add(env.qps[lossy].config.psn, 6)))
    for _ in range(12):
        for qpn in qpns:
            sges = [env.buffer(2, offset=511, align=512) for _ in range(L.MAX_SGES)]
            await env.post(qpn, env.send_wqe(2 * L.MAX_SGES, sges=sges), ring=False)
    for qpn in qpns:
        await env.doorbell(qpn)

    await env.wait_done(budget=400000)
    monitor.cancel()
    env.log.info("longest hold wait: retransmit %d cycles, registers %d cycles", result["rtx"], result["regs"])
    if result["rtx"] == 0:
        env.checker.fault("no retransmit hold was seen")
    await env.finish("hold_fragmented")
