# =============================================================================
# test_empty_moves.py : error and reset moves of QPs with nothing tracked
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tb import layouts as L
from tb.env import Env

# The power-up contents of the tracking RAMs follow the simulator's seed, and a word that has
# never been written keeps them. On some seeds such a word names an address past the RAM.
SIM_SEEDS = (1, 3, 5, 7)

QPNS = (5, 46, 87, 128, 169, 210)


@cocotb.test()
async def test_moves_of_emptied_qps(dut):
    """QPs whose messages have all completed are moved to ERROR, to ERROR and then RESET, or to
    RESET, and are then brought up again. Their tracking lists are empty, so no move may read the
    tracking RAMs, whatever they held at power-up."""
    env = Env(dut, seed=2601)
    await env.start()
    for qpn in QPNS:
        await env.add_qp(qpn, pmtu=2)
    await env.mark_setup_done()

    # every message is tracked before any is acknowledged, so that each list ends in an entry
    # that has never been used since power-up
    env.peer.hold()
    for qpn in QPNS:
        for _ in range(2):
            await env.post(qpn, env.send_wqe(env.rng.randrange(1, 1200), pieces=2), ring=False)
    for qpn in QPNS:
        await env.doorbell(qpn)
    await env.wait_for(lambda: all(not env.model.pending(qpn) for qpn in QPNS), "every message sent")
    env.peer.release()
    await env.wait_done(budget=40000)
    await env.wait_quiet()

    # moves of the empty lists
    third = len(QPNS) // 3
    for qpn in QPNS[:2 * third]:
        await env.modify_qp(qpn, L.QPS_ERROR)
    for qpn in QPNS[:third]:
        state = L.qpc_field(await env.read_qp(qpn), "state")
        if state != L.QPS_ERROR:
            env.checker.fault(f"QP {qpn}: READ returns state {state} after a MODIFY to ERROR")
    for qpn in QPNS[third:]:
        await env.modify_qp(qpn, L.QPS_RESET)
    await ClockCycles(dut.clk, 500)
    for cq in env.cqs.values():
        await env._drain_cq(cq)

    # the same QPs brought up again
    for qpn in QPNS:
        await env.add_qp(qpn, pmtu=1)
        await env.post(qpn, env.write_wqe(env.rng.randrange(0, 700), pieces=2), ring=False)
    for qpn in QPNS:
        await env.doorbell(qpn)
    await env.wait_done(budget=40000)
    await env.finish("moves_of_emptied_qps")
