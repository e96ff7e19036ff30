# =============================================================================
# waits.py : longest ACK path count and job wait per test
# =============================================================================

import logging

import cocotb
from cocotb.triggers import FallingEdge

from .cover import current_test

# run.py reads this line back from the simulator logs
LINE_FORMAT = "wait figures of %s: ack path count max %d cycles, job wait max %d cycles"

# A job waits at the pick stage from the cycle in which it can be taken until it is taken. A recovery
# job's wait flag stays high from its QP's hold until the release, so only the cycles before its take
# count. A flush record that follows another one waits from the take of the one before.
RESET          = "rst_n_sync"
ACK_PATH_COUNT = "ack_wait_cycles"
SELECT         = "u_rtx.u_pick.u_select."
JOBS           = (("rec_wait", "take_rec"), ("fire_wait", "take_fire"), ("flush_wait", "take_flush"))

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
        self.jobs = [(find(dut, SELECT + wait), find(dut, SELECT + take)) for wait, take in JOBS]
        self.clk = dut.clk
        self.count_max = 0
        self.wait_max = 0
        self.log = logging.getLogger("cocotb.tb")
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        runs = [0] * len(self.jobs)
        taken = [False] * len(self.jobs)
        edge = FallingEdge(self.clk)
        try:
            while True:
                await edge
                if not self._high(self.reset):
                    runs = [0] * len(self.jobs)
                    taken = [False] * len(self.jobs)
                    continue
                self.count_max = max(self.count_max, self._read(self.count))
                for index, (wait, take) in enumerate(self.jobs):
                    waiting = self._high(wait)
                    if not waiting:
                        taken[index] = False
                    if waiting and not taken[index]:
                        runs[index] += 1
                        self.wait_max = max(self.wait_max, runs[index])
                    if self._high(take):
                        runs[index] = 0
                        taken[index] = index == 0
                    elif not waiting:
                        runs[index] = 0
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
