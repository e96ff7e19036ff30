# =============================================================================
# mac.py : MAC models and frame output monitor
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamSink
from cocotbext.eth import EthMacTx

from .host import random_pauses

LANES = 32
LINK_RATE = 100e9
PREAMBLE = 8
IFG = 12
FCS = 4


class Mac:
    """Sink on the frame output, in one of three modes.

    ready: tready always high.
    100g: cocotbext-eth's MAC transmit model at 100 Gb/s. Its inter-frame gap is widened by
    the FCS, which the block does not send, so every frame costs preamble, IFG and FCS.
    random: random tready with the given probability of a pause.
    """

    def __init__(self, dut, clock, reset, mode="ready", pause=0.3, rng=None):
        self.mode = mode
        self.bus = AxiStreamBus.from_prefix(dut, "m_axis_tx")
        self.rng = rng or random.Random(1)
        if mode == "100g":
            self.model = EthMacTx(
                self.bus, clock, reset, reset_active_level=False, ifg=IFG + FCS, speed=LINK_RATE
            )
            self.model.stream.queue_occupancy_limit = 2
        else:
            self.model = AxiStreamSink(self.bus, clock, reset, reset_active_level=False)
            if mode == "random":
                self.model.set_pause_generator(random_pauses(pause, self.rng))
        self._task = None

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._drain())

    def stop(self):
        if self._task:
            self._task.cancel()
            self._task = None

    async def _drain(self):
        while True:
            await self.model.recv()


class FrameMonitor:
    """Captures every frame accepted on m_axis_tx and checks the stream rules."""

    def __init__(self, dut, clock, checker, cycle, on_frame):
        self.dut = dut
        self.clock = clock
        self.checker = checker
        self.cycle = cycle
        self.on_frame = on_frame
        self.frames = 0
        self.bytes = 0
        self.first_beat_cycles = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task:
            self._task.cancel()
            self._task = None

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(self.clock)
        data = bytearray()
        held = None
        start_cycle = 0
        while True:
            await edge
            if not to_int(dut.rst_n.value):
                data.clear()
                held = None
                continue
            valid_value = dut.m_axis_tx_tvalid.value
            if not valid_value.is_resolvable:
                self.checker.fault("m_axis_tx_tvalid is unknown out of reset")
                continue
            valid = int(valid_value)
            ready = to_int(dut.m_axis_tx_tready.value)

            if data and not valid:
                self.checker.fault(f"tvalid dropped inside a frame after {len(data)} bytes")
            if held is not None:
                if not valid:
                    self.checker.fault("tvalid withdrawn before the beat was accepted")
                elif self._beat() != held:
                    self.checker.fault("tdata, tkeep or tlast changed while tready was low")
            held = None
            if not valid:
                continue
            beat = self._beat()
            if not ready:
                held = beat
                continue

            # accepted beat
            data_value, keep_value, last_value = beat
            if not (data_value.is_resolvable and keep_value.is_resolvable and last_value.is_resolvable):
                self.checker.fault("unknown bits in an accepted beat")
            keep = to_int(keep_value)
            last = to_int(last_value)
            if not data:
                start_cycle = self.cycle()
            count = bin(keep).count("1")
            if keep != (1 << count) - 1:
                self.checker.fault(f"tkeep 0x{keep:08x} is not contiguous from lane 0")
            if not last and keep != (1 << LANES) - 1:
                self.checker.fault(f"tkeep 0x{keep:08x} on a beat that is not the last")
            data += to_int(data_value).to_bytes(LANES, "little")[:count]
            if last:
                frame = bytes(data)
                data.clear()
                self.frames += 1
                self.bytes += len(frame)
                self.on_frame(frame, start_cycle, self.cycle())

    def _beat(self):
        dut = self.dut
        return (dut.m_axis_tx_tdata.value, dut.m_axis_tx_tkeep.value, dut.m_axis_tx_tlast.value)


def to_int(value):
    """Integer value of a signal, with unknown bits read as zero."""
    if value.is_resolvable:
        return int(value)
    text = str(value).lower()
    return int("".join("1" if c == "1" else "0" for c in text), 2)
