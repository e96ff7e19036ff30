# =============================================================================
# host.py : host memory with a latency and reordering read port
# =============================================================================

from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiBus, AxiRamWrite
from cocotbext.axi.axi_channels import AxiARSink, AxiAWMonitor, AxiRSource, AxiWMonitor
from cocotbext.axi.sparse_memory import SparseMemory

BEAT = 32
PAYLOAD_TAGS = 32
WQE_ID_FIRST = 32
WQE_ID_LAST = 35
MEMORY_SIZE = 1 << 48

# -----------------------------------------------------------------------------
# Address map of the test
# -----------------------------------------------------------------------------


class Allocator:
    """Bump allocator for rings, completion queues and buffers, in disjoint areas."""

    def __init__(self, base=0x1_0000_0000):
        self.next = base

    def take(self, size, align=4096, offset=0):
        start = (self.next + align - 1) // align * align + offset
        self.next = start + size
        return start


@dataclass
class Region:
    start: int
    end: int
    lkey: int


# -----------------------------------------------------------------------------
# Read port timing
# -----------------------------------------------------------------------------


@dataclass
class ReadTiming:
    latency: int = 20            # cycles from AR to the first beat
    jitter: int = 0              # extra random cycles per burst
    reorder: str = "none"        # none, random or reverse (across IDs)
    interleave: bool = False     # beats of different IDs may interleave
    ar_backpressure: float = 0.0
    r_gaps: float = 0.0
    write_backpressure: float = 0.0   # AW and W ready low
    b_delay: int = 0                  # longest hold of a write response, in cycles


@dataclass
class Burst:
    arid: int
    addr: int
    beats: int
    ready_cycle: int
    sequence: int
    sent: int = 0
    error: bool = False


def random_pauses(probability, rng):
    while True:
        yield rng.random() < probability


def random_holds(longest, rng):
    """Pauses of 1 to longest cycles, each followed by one open cycle."""
    while True:
        for _ in range(rng.randrange(1, longest + 1)):
            yield True
        yield False


class HostMemory:
    """Host memory behind the AXI master port.

    Writes go through cocotbext-axi's RAM model. Reads are answered by a layer of its own,
    built on cocotbext-axi's channel drivers, that delays each burst and returns bursts out of
    order across IDs (and in order within an ID).
    """

    def __init__(self, dut, clock, reset, checker, cycle, rng, timing=None):
        self.dut = dut
        self.clock = clock
        self.reset = reset
        self.checker = checker
        self.cycle = cycle
        self.rng = rng
        self.timing = timing or ReadTiming()
        self.mem = SparseMemory(MEMORY_SIZE)
        self.allocator = Allocator()
        self.payload_regions = []
        self.rings = []
        self.error_ranges = []

        bus = AxiBus.from_prefix(dut, "m_axi")
        self.write_port = AxiRamWrite(bus.write, clock, reset, reset_active_level=False, mem=self.mem)
        self.ar_sink = AxiARSink(bus.read.ar, clock, reset, reset_active_level=False)
        self.r_source = AxiRSource(bus.read.r, clock, reset, reset_active_level=False)
        self.r_source.queue_occupancy_limit = 2
        self.aw_monitor = AxiAWMonitor(bus.write.aw, clock, reset, reset_active_level=False)
        self.w_monitor = AxiWMonitor(bus.write.w, clock, reset, reset_active_level=False)

        self.pending = deque()
        self.wake = Event()
        self.sequence = 0
        self.reads = []
        self.payload_reads = 0
        self.wqe_reads = 0
        self.completion_writes = 0
        self.outstanding_payload = 0
        self.max_outstanding_payload = 0
        self.observers = []
        self.error_observers = []
        self._tasks = []
        self.apply_timing(self.timing)
        cocotb.start_soon(self._follow_reset())

    # memory access

    def write(self, address, data):
        self.mem[address:address + len(data)] = bytes(data)

    def read(self, address, length):
        return bytes(self.mem[address:address + length])

    def add_payload_region(self, start, length, lkey):
        self.payload_regions.append(Region(start, start + length, lkey))

    def add_ring(self, start, length):
        self.rings.append((start, start + length))

    def apply_timing(self, timing):
        self.timing = timing
        pauses = [
            (self.ar_sink, timing.ar_backpressure and random_pauses(timing.ar_backpressure, self.rng)),
            (self.r_source, timing.r_gaps and random_pauses(timing.r_gaps, self.rng)),
            (self.write_port.aw_channel, timing.write_backpressure and random_pauses(timing.write_backpressure, self.rng)),
            (self.write_port.w_channel, timing.write_backpressure and random_pauses(timing.write_backpressure, self.rng)),
            (self.write_port.b_channel, timing.b_delay and random_holds(timing.b_delay, self.rng)),
        ]
        for channel, generator in pauses:
            if generator:
                channel.set_pause_generator(generator)
            else:
                # clearing the generator keeps its last value, which may be a pause
                channel.clear_pause_generator()
                channel.pause = False

    # processes

    def start(self):
        self._tasks = [
            cocotb.start_soon(self._accept_reads()),
            cocotb.start_soon(self._answer_reads()),
            cocotb.start_soon(self._watch_writes()),
        ]

    def stop(self):
        for task in self._tasks:
            task.cancel()
        self._tasks = []
        self.pending.clear()
        self.outstanding_payload = 0

        # The channel models keep their queues through a reset, so a beat queued before it
        # would be driven after it. Outstanding transactions are reset with the block.
        for channel in (self.ar_sink, self.r_source, self.aw_monitor, self.w_monitor):
            channel.clear()

    async def _follow_reset(self):
        while True:
            await FallingEdge(self.reset)
            running = bool(self._tasks)
            self.stop()
            await RisingEdge(self.reset)
            if running:
                self.start()

    async def _accept_reads(self):
        while True:
            ar = await self.ar_sink.recv()
            burst = self._check_ar(ar)
            if burst is None:
                continue
            self.pending.append(burst)
            self.wake.set()

    def _check_ar(self, ar):
        arid = int(ar.arid)
        addr = int(ar.araddr)
        beats = int(ar.arlen) + 1
        size = int(ar.arsize)
        burst_type = int(ar.arburst)
        user = int(ar.aruser)
        start = addr - addr % BEAT
        end = start + beats * BEAT
        check = self.checker.fault

        if size != 5 or burst_type != 1:
            check(f"AR id {arid} addr 0x{addr:x}: size {size} burst {burst_type}, expected 5 and INCR")
        if start // 4096 != (end - 1) // 4096:
            check(f"AR id {arid} addr 0x{addr:x} len {beats} crosses a 4 KB boundary")

        if arid < PAYLOAD_TAGS:
            self.payload_reads += 1
            self.outstanding_payload += 1
            self.max_outstanding_payload = max(self.max_outstanding_payload, self.outstanding_payload)
            if beats > 16:
                check(f"payload read id {arid} addr 0x{addr:x} has {beats} beats")
            if start // 512 != (end - 1) // 512:
                check(f"payload read id {arid} addr 0x{addr:x} len {beats} crosses a 512-byte boundary")
            regions = [r for r in self.payload_regions if r.start < end and addr < r.end]
            if not regions:
                check(f"payload read id {arid} addr 0x{addr:x} len {beats} outside every buffer")
            elif not any(r.lkey == user for r in regions):
                keys = ", ".join(f"0x{r.lkey:08x}" for r in regions)
                check(f"payload read id {arid} addr 0x{addr:x}: ARUSER 0x{user:08x}, buffer lkey {keys}")
        elif WQE_ID_FIRST <= arid <= WQE_ID_LAST:
            self.wqe_reads += 1
            if user != 0:
                check(f"WQE fetch id {arid} addr 0x{addr:x}: ARUSER 0x{user:08x}, expected 0")
            if addr % 64 or beats % 2 or not 2 <= beats <= 8:
                check(f"WQE fetch id {arid} addr 0x{addr:x} len {beats} is not 1 to 4 whole slots")
            if start // 256 != (end - 1) // 256:
                check(f"WQE fetch id {arid} addr 0x{addr:x} len {beats} crosses a 256-byte boundary")
            if not any(low <= addr and end <= high for low, high in self.rings):
                check(f"WQE fetch id {arid} addr 0x{addr:x} len {beats} outside every ring")
        else:
            check(f"AR with unused id {arid} addr 0x{addr:x}")

        for observer in self.observers:
            observer(arid, addr, beats, user)

        delay = self.timing.latency
        if self.timing.jitter:
            delay += self.rng.randrange(self.timing.jitter + 1)
        self.sequence += 1
        error = any(low <= addr < high for low, high in self.error_ranges)
        return Burst(arid, addr, beats, self.cycle() + delay, self.sequence, error=error)

    def _eligible(self):
        """Bursts that may send now: the oldest of each ID whose latency has passed."""
        now = self.cycle()
        seen_ids = set()
        ready = []
        earliest = None
        for burst in self.pending:
            if burst.arid in seen_ids:
                continue
            seen_ids.add(burst.arid)
            if burst.ready_cycle <= now:
                ready.append(burst)
            elif earliest is None or burst.ready_cycle < earliest:
                earliest = burst.ready_cycle
        return ready, earliest

    def _choose(self, ready):
        mode = self.timing.reorder
        if mode == "random":
            return self.rng.choice(ready)
        if mode == "reverse":
            return max(ready, key=lambda b: b.sequence)
        return min(ready, key=lambda b: b.sequence)

    async def _answer_reads(self):
        current = None
        while True:
            if not self.pending:
                self.wake.clear()
                await self.wake.wait()
                continue
            ready, earliest = self._eligible()
            if not ready:
                await ClockCycles(self.clock, max(1, earliest - self.cycle()))
                continue
            if current is None or current not in self.pending or self.timing.interleave:
                current = self._choose(ready)
            await self._send_beat(current)
            if current.sent == current.beats:
                self.pending.remove(current)
                if current.arid < PAYLOAD_TAGS:
                    self.outstanding_payload -= 1
                current = None

    async def _send_beat(self, burst):
        beat = self.r_source._transaction_obj()
        address = burst.addr - burst.addr % BEAT + BEAT * burst.sent
        beat.rid = burst.arid
        beat.rdata = int.from_bytes(self.read(address, BEAT), "little")
        beat.rresp = 2 if burst.error else 0
        if burst.error and burst.sent == 0:
            for observer in self.error_observers:
                observer(burst.arid, burst.addr)
        burst.sent += 1
        beat.rlast = int(burst.sent == burst.beats)
        await self.r_source.send(beat)

    async def _watch_writes(self):
        while True:
            aw = await self.aw_monitor.recv()
            w = await self.w_monitor.recv()
            awid = int(aw.awid)
            addr = int(aw.awaddr)
            strobes = int(w.wstrb)
            self.completion_writes += 1
            if awid != 0 or int(aw.awuser) != 0 or int(aw.awlen) != 0:
                self.checker.fault(
                    f"completion write addr 0x{addr:x}: id {awid} user 0x{int(aw.awuser):x} "
                    f"len {int(aw.awlen) + 1}, expected 0, 0 and 1 beat"
                )
            if int(aw.awsize) != 5 or int(aw.awburst) != 1:
                self.checker.fault(f"completion write addr 0x{addr:x}: size {int(aw.awsize)} burst {int(aw.awburst)}")
            if strobes != 0xFFFF_FFFF or addr % BEAT:
                self.checker.fault(f"completion write addr 0x{addr:x}: strobes 0x{strobes:08x}, expected a whole beat")
            if not int(w.wlast):
                self.checker.fault(f"completion write addr 0x{addr:x}: WLAST low on its only beat")
