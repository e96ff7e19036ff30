# =============================================================================
# test_timer_idle.py : timer activity through a long reset
# =============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from test_timer import NUM_QP, TMR_ACK, make_env

# the clock enable of an idle unit falls within this many cycles
IDLE_CYCLES = 16
RESET_CYCLES = 24


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_idle_in_long_reset(dut):
    """A reset held for 24 cycles in mid-traffic leaves nothing armed, so active is low from the
    16th cycle of it, stays low after the release, and nothing fires."""
    env = await make_env(dut, 9, prescale=1)
    for qpn in range(3, NUM_QP, 37):
        env.arm(qpn, TMR_ACK, 4)
    await env.cycles(60)
    assert int(dut.active.value), "no timer armed before the reset"

    release = cocotb.start_soon(env.reset(RESET_CYCLES))
    during = []
    while not release.done():
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.rst_n.value):
            during.append(int(dut.active.value))
    assert len(during) >= RESET_CYCLES - 1, f"reset held {len(during)} cycles"
    late = [cycle for cycle, active in enumerate(during) if active and cycle >= IDLE_CYCLES - 1]
    assert not late, f"active in reset cycles {late}"

    fires = len(env.fires)
    await env.cycles(200)
    assert not any(env.active_history.get(cycle, 0) for cycle in range(env.release_cycle, env.cycle))
    assert len(env.fires) == fires, "a timer fired after the reset with nothing armed"
