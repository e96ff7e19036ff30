# =============================================================================
# waits.py : longest ACK path count and job wait per test
# =============================================================================

import logging

import cocotb
from cocotb.triggers import FallingEdge

from .cover import current_test

# run.py reads this line back from the simulator logs
LINE_FORMAT = "wait figures of %s: ack path count max %d cycles, job wait max %d cycles"

# Note that job_wait stays high from a recovery's hold until its release, so a run of it covers the
# recovery's own steps as well as its wait to be taken.
RESET          = "rst_n_sync"
ACK_PATH_COUNT = "ack_wait_cycles"
JOB_WAIT       = "u_rtx.u_pick.u_select.job_wait"

_running = None


def find(dut, path):
    handle = dut
    for name in path.split("."):
        try:
            handle = getattr(handle, name)
        except AttributeError:
            raise AssertionError(f"wait figures: {dut._name}.{path} not found in the simulation model") from None
    return handle


class WaitFigures:
    """Samples the top level's ACK path count and the pick stage's job wait at every falling edge,
    and logs the largest of each when the test ends and the task is cancelled."""

    def __init__(self, dut, test):
        self.test = test
        self.reset = find(dut, RESET)
        self.count = find(dut, ACK_PATH_COUNT)
        self.job_wait = find(dut, JOB_WAIT)
        self.clk = dut.clk
        self.count_max = 0
        self.wait_max = 0
        self.log = logging.getLogger("cocotb.tb")
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        run = 0
        edge = FallingEdge(self.clk)
        try:
            while True:
                await edge
                if not self._high(self.reset):
                    run = 0
                    continue
                self.count_max = max(self.count_max, self._read(self.count))
                run = run + 1 if self._high(self.job_wait) else 0
                self.wait_max = max(self.wait_max, run)
        finally:
            self.log.info(LINE_FORMAT, self.test, self.count_max, self.wait_max)

    def _read(self, signal):
        value = signal.value
        if not value.is_resolvable:
            raise AssertionError(f"wait figures: {signal._path} is {value} out of reset")
        return int(value)

    def _high(self, signal):
        return self._read(signal) != 0


def start(dut):
    """One monitor per test, started once the block is out of its first reset."""
    global _running
    test = current_test()
    if _running is None or _running.test != test or _running.task.done():
        _running = WaitFigures(dut, test)
    return _running
