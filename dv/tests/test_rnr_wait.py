# =============================================================================
# test_rnr_wait.py : WQE buffer use of QPs in an RNR wait
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env
from tb.host import WQE_ID_FIRST, WQE_ID_LAST

MTU_256 = 1
WAITING = tuple(range(200, 208))
NINTH = 210
SENDS = 12
SETTLE = 3000

# Timer code 0 is the longest delay of the RNR timer table (655.36 ms), far past the end of the
# test, so the waiting QPs stay blocked throughout
RNR_CODE = 0

# A four-slot Send of 14 SGEs costs one WQE fetch and 14 payload reads at the host's 20-cycle
# latency. With the waiting QPs holding no slots, the ninth QP's Send goes as it would on an idle
# block, which is a few hundred cycles, and far less than the shortest RNR delay (10 us).
SEND_BOUND = 1000

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def four_slot_send(env):
    return env.send_wqe(700, pieces=L.MAX_SGES)


class FetchLog:
    """Cycle and QP of every WQE fetch."""

    def __init__(self, env):
        self.env = env
        self.fetches = []
        env.host.observers.append(self._read)

    def _read(self, arid, addr, beats, user):
        if not WQE_ID_FIRST <= arid <= WQE_ID_LAST:
            return
        for qpn, state in self.env.qps.items():
            if state.ring_base <= addr < state.ring_base + 64 * state.config.ring_slots:
                self.fetches.append((self.env.cycle(), qpn))

    def since(self, cycle, qpns):
        return [(when, qpn) for when, qpn in self.fetches if when >= cycle and qpn in qpns]


async def first_request(env, qpn, budget):
    await env.wait_for(lambda: env.requests(qpn), f"QP {qpn}'s first request", budget=budget, poll=1)
    return env.requests(qpn)[0][0]


# -----------------------------------------------------------------------------
# Eight QPs in an RNR wait beside a ninth
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_rnr_wait_holds_no_slots(dut):
    """Eight QPs each post twelve four-slot Sends and get an RNR NAK with timer code 0 on their
    first packet. A ninth QP's four-slot Send, posted 3,000 cycles after the last NAK, is fetched
    and sent at once, and the waiting QPs fetch nothing meanwhile."""
    env = Env(dut, seed=2501)
    await env.start()
    for qpn in WAITING + (NINTH,):
        await env.add_qp(qpn, pmtu=MTU_256)
    await env.mark_setup_done()
    log = FetchLog(env)

    # the ninth QP alone on an idle block
    started = env.cycle()
    await env.post(NINTH, four_slot_send(env))
    idle_took = await first_request(env, NINTH, SEND_BOUND) - started
    await env.wait_done(budget=20000)

    for qpn in WAITING:
        env.peer.faults.nak[(qpn, env.qps[qpn].config.psn)] = L.SYN_RNR | RNR_CODE
        for _ in range(SENDS):
            await env.post(qpn, four_slot_send(env), ring=False)
        await env.doorbell(qpn)
    await env.wait_for(lambda: all(env.model.qps[qpn].rnr_waits for qpn in WAITING), "eight RNR NAKs")
    last_nak = max(env.model.qps[qpn].rnr_waits[-1][0] for qpn in WAITING)
    await ClockCycles(dut.clk, last_nak + SETTLE - env.cycle())

    # the ninth QP beside the waiting ones
    frames = len(env.frame_log)
    started = env.cycle()
    index = await env.post(NINTH, four_slot_send(env))
    await ClockCycles(dut.clk, SEND_BOUND)
    sent = env.requests(NINTH, frames)
    fetched = log.since(started, (NINTH,))
    if not sent:
        env.checker.fault(f"the ninth QP's Send not sent within {SEND_BOUND} cycles of its doorbell, "
                          f"{len(fetched)} fetches of its WQE")
        raise AssertionError(env.checker.faults[-1])
    env.log.info("ninth QP's first packet %d cycles after its doorbell, %d on an idle block",
                 sent[0][0] - started, idle_took)
    await env.wait_for(lambda: env.qps[NINTH].completed == 2, "the ninth QP's completion", budget=20000)
    statuses = [cqe.status for _, cqe in env.completion_cycles if cqe.qpn == NINTH and cqe.wqe_idx == index]
    if statuses != [L.CST_SUCCESS]:
        env.checker.fault(f"the ninth QP's WQE {index} completed with {statuses}")
    fetched = log.since(last_nak + SETTLE, WAITING)
    if fetched:
        env.checker.fault(f"{len(fetched)} WQE fetches of QPs in an RNR wait, first {fetched[0]}")

    # the waiting QPs flush, and their credits return
    for qpn in WAITING:
        await env.modify_qp(qpn, L.QPS_ERROR)
    await env.wait_done(budget=60000)
    for qpn in WAITING:
        statuses = {cqe.status for _, cqe in env.completion_cycles if cqe.qpn == qpn}
        if statuses != {L.CST_FLUSHED}:
            env.checker.fault(f"QP {qpn}: completions {statuses}, expected FLUSHED only")
    await env.check_counters(["nak_rnr", "rnr_wait", "timeout"])
    await env.finish("rnr_wait_holds_no_slots")
