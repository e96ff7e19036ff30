# =============================================================================
# test_dma.py : payload DMA against host memory through an AXI slave model
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TOPLEVEL = "lyr_payload_dma"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_fifo.sv",
    "rtl/lyr_skid.sv",
    "rtl/lyr_ram_1r1w.sv",
    "rtl/lyr_dma_aligner.sv",
    "rtl/lyr_dma_rob.sv",
    "rtl/lyr_dma_issue.sv",
    "rtl/lyr_dma_tracker.sv",
    "rtl/lyr_dma_streamer.sv",
    "rtl/lyr_payload_dma.sv",
]

CLOCK_NS = 2
LANES = 32
BLOCK = 512
MEMORY_SIZE = 1 << 20
HEADER_LANES = (54 % LANES, 58 % LANES, 70 % LANES)
RESP_OKAY = 0
RESP_SLVERR = 2
FULL = os.environ.get("LYR_TEST_SIZE") == "full"
TIME_SCALE = 10 if FULL else 1

# -----------------------------------------------------------------------------
# Layouts of lyr_pkg, first field in the top bits
# -----------------------------------------------------------------------------

CMD_FIELDS = [
    ("first", 1),
    ("last", 1),
    ("is_inline", 1),
    ("lane", 5),
    ("pay_len", 13),
    ("qpn", 10),
    ("wqe_idx", 16),
    ("is_rsp", 1),
    ("addr", 64),
    ("len", 10),
    ("lkey", 32),
]
INLINE_FIELDS = [("data", 256), ("last", 1)]
AR_FIELDS = [("id", 6), ("addr", 64), ("len", 8), ("user", 32)]
R_FIELDS = [("id", 6), ("data", 256), ("resp", 2), ("last", 1)]
PAY_FIELDS = [("data", 256), ("keep", 32), ("last", 1), ("drop", 1)]
ERR_FIELDS = [("qpn", 10), ("wqe_idx", 16)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), name
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


# -----------------------------------------------------------------------------
# Packets and the expected payload stream
# -----------------------------------------------------------------------------


class Packet:
    def __init__(self, qpn, wqe_idx, lane, is_rsp=False):
        self.qpn = qpn
        self.wqe_idx = wqe_idx
        self.lane = lane
        self.is_rsp = is_rsp
        self.reads = []  # (addr, size, lkey, error beat or None)
        self.inline = None
        self.payload = b""
        self.dropped = False
        self.failed = False

    @property
    def read_count(self):
        return 1 if self.inline is not None else len(self.reads)

    def commands(self):
        pay_len = len(self.payload)
        common = {
            "lane": self.lane,
            "pay_len": pay_len,
            "qpn": self.qpn,
            "wqe_idx": self.wqe_idx,
            "is_rsp": int(self.is_rsp),
        }
        if self.inline is not None:
            return [dict(common, first=1, last=1, is_inline=1)]
        commands = []
        for index, (addr, size, lkey, _) in enumerate(self.reads):
            command = dict(common, addr=addr, len=size, lkey=lkey)
            command["first"] = int(index == 0)
            command["last"] = int(index == len(self.reads) - 1)
            commands.append(command)
        return commands

    def inline_beats(self):
        if self.inline is None:
            return []
        beats = []
        for offset in range(0, len(self.inline), LANES):
            piece = self.inline[offset : offset + LANES]
            beats.append(
                {
                    "data": int.from_bytes(piece, "little"),
                    "last": int(offset + LANES >= len(self.inline)),
                }
            )
        return beats

    def expected(self):
        if self.dropped:
            return [{"drop": 1, "last": 1, "keep": 0, "lanes": {}}]
        if not self.payload:
            return [{"drop": 0, "last": 1, "keep": 0, "lanes": {}}]
        total = self.lane + len(self.payload)
        count = (total + LANES - 1) // LANES
        beats = []
        for beat in range(count):
            keep = 0
            lanes = {}
            for lane in range(LANES):
                position = beat * LANES + lane - self.lane
                if 0 <= position < len(self.payload):
                    keep |= 1 << lane
                    lanes[lane] = self.payload[position]
            beats.append({"drop": 0, "last": int(beat == count - 1), "keep": keep, "lanes": lanes})
        return beats


class Workload:
    def __init__(self, rng, memory):
        self.rng = rng
        self.memory = memory
        self.next_wqe = {}

    def _wqe(self, qpn):
        index = self.next_wqe.get(qpn, 0)
        self.next_wqe[qpn] = (index + 1) & 0xFFFF
        return index

    def sge_reads(self, addr, size, lkey):
        reads = []
        while size:
            part = min(size, BLOCK - addr % BLOCK)
            reads.append((addr, part, lkey, None))
            addr += part
            size -= part
        return reads

    def sgl_packet(self, qpn, sizes, lane=None, is_rsp=False, aligned=False):
        rng = self.rng
        packet = Packet(qpn, self._wqe(qpn), rng.choice(HEADER_LANES) if lane is None else lane, is_rsp)
        for size in sizes:
            if aligned:
                addr = rng.randrange(0, MEMORY_SIZE - size, BLOCK)
            else:
                addr = rng.randrange(0, MEMORY_SIZE - size)
            packet.reads.extend(self.sge_reads(addr, size, rng.getrandbits(32)))
        packet.payload = b"".join(bytes(self.memory[a : a + s]) for a, s, _, _ in packet.reads)
        return packet

    def inline_packet(self, qpn, size, lane=None):
        rng = self.rng
        packet = Packet(qpn, self._wqe(qpn), rng.choice(HEADER_LANES) if lane is None else lane)
        packet.inline = rng.randbytes(size)
        packet.payload = packet.inline
        return packet

    def empty_packet(self, qpn, is_rsp=False):
        """A packet without payload, given to the DMA as an inline command of no bytes."""
        packet = Packet(qpn, self._wqe(qpn), self.rng.choice(HEADER_LANES), is_rsp)
        packet.inline = b""
        return packet

    def random_packet(self, qpn, max_bytes=4096):
        rng = self.rng
        kind = rng.random()
        lane = rng.randrange(LANES) if rng.random() < 0.3 else None
        if kind < 0.15:
            return self.inline_packet(qpn, rng.randint(1, 224), lane)
        if kind < 0.35:
            sizes = [rng.randint(1, 48) for _ in range(rng.randint(2, 14))]
        elif kind < 0.7:
            sizes = [rng.randint(1, max_bytes)]
        else:
            sizes = [rng.randint(1, max_bytes // 4) for _ in range(rng.randint(1, 4))]
        return self.sgl_packet(qpn, sizes, lane)


def mark_drops(packets, halted):
    """A failed packet is dropped. A failed request also halts its QP: its later request packets
    are dropped until the QP restarts. Response packets are dropped only for their own failure."""
    for packet in packets:
        packet.failed = any(error is not None for _, _, _, error in packet.reads)
        if packet.qpn in halted and not packet.is_rsp:
            packet.dropped = True
            packet.failed = False
        elif packet.failed:
            packet.dropped = True
            if not packet.is_rsp:
                halted.add(packet.qpn)
    return [(p.qpn, p.wqe_idx) for p in packets if p.failed and not p.is_rsp]


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------


class DmaEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.noise = random.Random(seed + 1000)
        self.memory = bytearray(self.rng.randbytes(MEMORY_SIZE))
        self.work = Workload(self.rng, self.memory)
        self.cycle = 0

        # stimulus and channel settings
        self.cmd_gap = 0.0
        self.inline_gap = 0.0
        self.ar_ready_chance = 1.0
        self.r_valid_chance = 1.0
        self.interleave = 0.0
        self.in_order = False
        self.latency = (1, 1)
        self.pay_ready_chance = 1.0
        self.err_ready_chance = 1.0
        self.gate_reads = False
        self.pay_hold_until = 0
        self.peaks = {}
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.halted = set()
        self.clear()

    def clear(self):
        self.commands = []
        self.inline = []
        self.expected_reads = []
        self.expected_beats = []
        self.beat_owner = []
        self.expected_errors = []
        self.packets = []
        self.cmd_offer = None
        self.inline_offer = None
        self.bursts = {}
        self.r_offer = None
        self.r_current = None
        self.received = []
        self.errors = []
        self.idle = []
        self.beats_out = 0
        self.first_beat_cycle = None
        self.last_beat_cycle = None
        self.ar_seen = 0
        self.return_stage = None
        self.r_taken = False

    async def reset(self, cycles=4):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for name in ("dma_cmd_valid", "inl_valid", "ar_ready", "r_valid", "pay_ready", "rd_err_ready",
                     "restart_valid", "restart_qpn"):
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in ("dma_cmd_ready", "inl_ready", "r_ready", "ar_valid", "pay_valid", "rd_err_valid"):
                assert getattr(dut, name).value == 0, f"{name} high in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.halted.clear()
        self.clear()

    async def restart(self, qpn):
        """A context WRITE of the QP, which lifts the halt of a failed QP."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.restart_valid.value = 1
        dut.restart_qpn.value = qpn
        await RisingEdge(dut.clk)
        dut.restart_valid.value = 0
        self.halted.discard(qpn)

    def submit(self, packets):
        self.expected_errors.extend(mark_drops(packets, self.halted))
        for packet in packets:
            self.packets.append(packet)
            self.idle.append(0)
            self.commands.extend(packet.commands())
            self.inline.extend(packet.inline_beats())
            self.expected_reads.extend(packet.reads)
            for beat in packet.expected():
                self.expected_beats.append(beat)
                self.beat_owner.append(len(self.packets) - 1)

    # -------------------------------------------------------------------------
    # One cycle of every channel
    # -------------------------------------------------------------------------

    def drive(self):
        dut = self.dut
        rng = self.rng

        if self.cmd_offer is None and self.commands and rng.random() >= self.cmd_gap:
            self.cmd_offer = self.commands.pop(0)
            dut.dma_cmd.value = pack(CMD_FIELDS, self.cmd_offer)
        dut.dma_cmd_valid.value = int(self.cmd_offer is not None)

        if self.inline_offer is None and self.inline and rng.random() >= self.inline_gap:
            self.inline_offer = self.inline.pop(0)
            dut.inl.value = pack(INLINE_FIELDS, self.inline_offer)
        dut.inl_valid.value = int(self.inline_offer is not None)

        dut.ar_ready.value = int(rng.random() < self.ar_ready_chance)
        pay_ready = self.cycle >= self.pay_hold_until and rng.random() < self.pay_ready_chance
        dut.pay_ready.value = int(pay_ready)
        dut.rd_err_ready.value = int(rng.random() < self.err_ready_chance)

        if self.r_offer is None:
            self.r_offer = self.next_r_beat()
            if self.r_offer is not None:
                dut.r.value = pack(R_FIELDS, self.r_offer)
            else:
                # idle cycles carry random R fields, which the DMA must ignore
                dut.r.value = self.noise.getrandbits(sum(width for _, width in R_FIELDS))
        dut.r_valid.value = int(self.r_offer is not None)

    def next_r_beat(self):
        rng = self.rng
        if rng.random() >= self.r_valid_chance:
            return None
        if self.gate_reads and (self.commands or self.cmd_offer is not None):
            return None
        due = [tag for tag, burst in self.bursts.items() if burst["due"] <= self.cycle]
        if not due:
            return None
        if self.in_order:
            self.r_current = min(due, key=lambda tag: self.bursts[tag]["order"])
        elif self.r_current not in due or rng.random() < self.interleave:
            self.r_current = rng.choice(due)
        burst = self.bursts[self.r_current]
        beat = burst["next"]
        base = burst["addr"] - burst["addr"] % LANES + beat * LANES
        data = int.from_bytes(bytes(self.memory[base : base + LANES]), "little")
        resp = RESP_SLVERR if burst["error"] == beat else RESP_OKAY
        return {"id": self.r_current, "data": data, "resp": resp, "last": int(beat == burst["len"])}

    def check_return_stage(self):
        # The stage behind R may load only from an accepted beat, so idle R cycles toggle no flops.
        issue = self.dut.u_issue
        stage = (int(issue.r1_err.value), int(issue.r1_last.value))
        assert self.return_stage is None or stage == self.return_stage or self.r_taken, (
            f"cycle {self.cycle}: read return stage loaded without an R beat"
        )
        self.return_stage = stage
        self.r_taken = self.dut.r_valid.value == 1 and self.dut.r_ready.value == 1

    def sample(self):
        dut = self.dut
        self.check_return_stage()

        if self.cmd_offer is not None and dut.dma_cmd_ready.value == 1:
            self.cmd_offer = None
        if self.inline_offer is not None and dut.inl_ready.value == 1:
            self.inline_offer = None

        if dut.ar_valid.value == 1 and dut.ar_ready.value == 1:
            self.take_ar(unpack(AR_FIELDS, int(dut.ar.value)))

        if self.r_offer is not None and dut.r_ready.value == 1:
            burst = self.bursts[self.r_offer["id"]]
            burst["next"] += 1
            if self.r_offer["last"]:
                del self.bursts[self.r_offer["id"]]
            self.r_offer = None

        pay_ready = dut.pay_ready.value == 1
        if pay_ready and dut.pay_valid.value == 1:
            self.take_beat(unpack(PAY_FIELDS, int(dut.pay.value)))
        elif pay_ready and self.received and not self.received[-1]["last"]:
            self.idle[self.beat_owner[len(self.received)]] += 1

        if dut.rd_err_valid.value == 1 and dut.rd_err_ready.value == 1:
            error = unpack(ERR_FIELDS, int(dut.rd_err.value))
            self.errors.append((error["qpn"], error["wqe_idx"]))
            assert self.errors == self.expected_errors[: len(self.errors)], (
                f"read error reports {self.errors}, expected {self.expected_errors}"
            )

    def record_peaks(self):
        """Occupancy seen inside, to show that the full conditions were reached."""
        dut = self.dut
        levels = {
            "packet slots": int(dut.u_tracker.slot_count.value),
            "regions": int(dut.u_tracker.used.value),
            "read tags": 32 - bin(int(dut.u_issue.tag_free.value)).count("1"),
            "inline beats": int(dut.u_streamer.inl_count.value),
        }
        for name, level in levels.items():
            self.peaks[name] = max(self.peaks.get(name, 0), level)

    def take_ar(self, ar):
        assert self.expected_reads, f"unexpected read {ar}"
        addr, size, lkey, error = self.expected_reads.pop(0)
        beats = (addr % LANES + size - 1) // LANES + 1
        assert ar["addr"] == addr, f"AR address {ar['addr']:#x}, expected {addr:#x}"
        assert ar["len"] == beats - 1, f"AR len {ar['len']}, expected {beats - 1}"
        assert ar["user"] == lkey, f"ARUSER {ar['user']:#x}, expected lkey {lkey:#x}"
        assert ar["id"] < 32 and ar["id"] not in self.bursts, f"AR ID {ar['id']} in use"
        assert addr // 4096 == (addr + size - 1) // 4096, "read across 4 KB"
        low, high = self.latency
        self.bursts[ar["id"]] = {
            "addr": addr,
            "len": beats - 1,
            "next": 0,
            "due": self.cycle + self.rng.randint(low, high),
            "error": error,
            "order": self.ar_seen,
        }
        self.ar_seen += 1

    def take_beat(self, got):
        index = len(self.received)
        assert index < len(self.expected_beats), f"extra payload beat {got}"
        want = self.expected_beats[index]
        owner = self.packets[self.beat_owner[index]]
        where = f"beat {index} (qpn {owner.qpn} wqe {owner.wqe_idx})"
        assert got["drop"] == want["drop"], f"{where}: drop {got['drop']}, expected {want['drop']}"
        assert got["last"] == want["last"], f"{where}: last {got['last']}, expected {want['last']}"
        assert got["keep"] == want["keep"], f"{where}: keep {got['keep']:08x}, expected {want['keep']:08x}"
        for lane, value in want["lanes"].items():
            byte = (got["data"] >> (8 * lane)) & 0xFF
            assert byte == value, f"{where} lane {lane}: {byte:02x}, expected {value:02x}"
        self.received.append(got)
        self.beats_out += 1
        if self.first_beat_cycle is None:
            self.first_beat_cycle = self.cycle
        self.last_beat_cycle = self.cycle

    def done(self):
        beats_done = len(self.received) == len(self.expected_beats)
        return beats_done and len(self.errors) == len(self.expected_errors)

    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, limit=200000):
        start = self.cycle
        while not self.done():
            await self.step()
            assert self.cycle - start < limit, (
                f"stalled: {len(self.received)} of {len(self.expected_beats)} beats, "
                f"{len(self.commands)} commands and {len(self.inline)} inline beats not taken"
            )

    async def drain(self, cycles=16):
        """After the last output, active and the reorder-buffer enables must fall and nothing more may come out."""
        rob = self.dut.u_rob
        low_at = None
        ram_low_at = None
        for count in range(cycles + 8):
            await self.step()
            if self.dut.active.value == 0 and low_at is None:
                low_at = count
            ram_on = int(rob.re.value) != 0 or int(rob.we.value) != 0
            if ram_on:
                ram_low_at = None
            elif ram_low_at is None:
                ram_low_at = count
        assert low_at is not None and low_at <= cycles, "active still high after traffic"
        assert self.dut.active.value == 0, "active rose again without input"
        assert ram_low_at is not None and ram_low_at <= cycles, "reorder buffer enabled while idle"
        assert not self.bursts and not self.expected_reads, "reads left over"

    def check_bubbles(self):
        """Idle cycles with pay_ready high inside a packet: at most one per read that ends
        off a beat boundary, the last read excepted, which is within the one per read promised."""
        worst = 0
        for packet, idle in zip(self.packets, self.idle):
            if packet.dropped:
                continue
            partial = sum(1 for _, size, _, _ in packet.reads[:-1] if size % LANES)
            assert idle <= partial <= packet.read_count, (
                f"packet qpn {packet.qpn} wqe {packet.wqe_idx}: {idle} idle cycles, "
                f"{partial} partial reads of {packet.read_count}"
            )
            worst = max(worst, idle)
        return worst


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


def busy_channels(env):
    env.cmd_gap = 0.2
    env.inline_gap = 0.3
    env.ar_ready_chance = 0.7
    env.r_valid_chance = 0.8
    env.interleave = 0.3
    env.latency = (1, 300)
    env.pay_ready_chance = 0.7
    env.err_ready_chance = 0.5


@cocotb.test(timeout_time=200 * TIME_SCALE, timeout_unit="us")
async def test_random_traffic(dut):
    """SGL and inline packets, reads returned out of order and interleaved, backpressure."""
    env = DmaEnv(dut, 21)
    busy_channels(env)
    await env.reset()
    rng = env.rng
    packets = [env.work.random_packet(rng.randrange(1024)) for _ in range(1200 if FULL else 250)]
    env.submit(packets)
    await env.run()
    worst = env.check_bubbles()
    await env.drain()
    reads = sum(p.read_count for p in packets)
    dut._log.info(f"{len(packets)} packets, {reads} reads, {env.beats_out} beats, worst bubbles {worst}")


@cocotb.test(timeout_time=50 * TIME_SCALE, timeout_unit="us")
async def test_small_sges_full_rate(dut):
    """Many tiny unaligned SGEs behind a large one, output always ready: the bubble bound."""
    env = DmaEnv(dut, 22)
    env.latency = (1, 100)
    env.interleave = 0.5
    await env.reset()
    rng = env.rng
    packets = []
    for _ in range(300 if FULL else 80):
        sizes = [rng.randint(64, 1024)] + [rng.randint(1, 8) for _ in range(rng.randint(1, 13))]
        packet = env.work.sgl_packet(rng.randrange(8), sizes)
        packets.append(packet)
    env.submit(packets)
    await env.run()
    worst = env.check_bubbles()
    await env.drain()
    dut._log.info(f"worst idle cycles inside a packet: {worst}")


@cocotb.test(timeout_time=200 * TIME_SCALE, timeout_unit="us")
async def test_full_resources(dut):
    """Output held back, then long read latency: slots, regions, tags and the inline FIFO fill."""
    env = DmaEnv(dut, 26)
    env.inline_gap = 0.0
    await env.reset()
    rng = env.rng
    phases = (
        ("inline and short packets, output held", (1, 20), 3000, lambda: (
            env.work.inline_packet(rng.randrange(64), rng.randint(1, 224)) if rng.random() < 0.5
            else env.work.sgl_packet(rng.randrange(64), [rng.randint(1, 64)]))),
        ("4 KB packets, output held", (1, 20), 3000, lambda: env.work.sgl_packet(rng.randrange(64), [4096])),
        ("small reads, long latency", (800, 1200), 0, lambda: env.work.sgl_packet(
            rng.randrange(64), [rng.randint(1, 64) for _ in range(rng.randint(1, 4))])),
    )
    for label, latency, hold, build in phases:
        env.latency = latency
        env.pay_hold_until = env.cycle + hold
        env.submit([build() for _ in range(60)])
        while not env.done():
            await env.step()
            env.record_peaks()
            assert env.cycle < env.pay_hold_until + 100000, f"{label}: stalled"
        env.check_bubbles()
        await env.drain()
    dut._log.info(f"peak occupancy {env.peaks}")
    assert env.peaks == {"packet slots": 32, "regions": 48, "read tags": 32, "inline beats": 14}


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_idle_read_channel(dut):
    """R carries random ID, data, response and last in every cycle without rvalid, while
    many bursts are open: only beats with rvalid may move a tag."""
    env = DmaEnv(dut, 27)
    busy_channels(env)
    env.r_valid_chance = 0.25
    env.interleave = 0.6
    env.latency = (1, 200)
    await env.reset()
    rng = env.rng
    packets = []
    for _ in range(150 if FULL else 60):
        if rng.random() < 0.5:
            packets.append(env.work.sgl_packet(rng.randrange(16), [rng.randint(300, 4096)]))
        else:
            packets.append(env.work.random_packet(rng.randrange(16)))
    env.submit(packets)
    await env.run()
    env.check_bubbles()
    await env.drain()


@cocotb.test(timeout_time=50 * TIME_SCALE, timeout_unit="us")
async def test_inline_trickle(dut):
    """Runs of inline packets whose beats arrive slowly, so that a packet waits for its last
    beat while the one before it claims beats from the same FIFO."""
    env = DmaEnv(dut, 28)
    env.inline_gap = 0.6
    env.pay_ready_chance = 0.9
    await env.reset()
    rng = env.rng
    packets = []
    for _ in range(400 if FULL else 150):
        if rng.random() < 0.85:
            size = rng.choice((rng.randint(1, 64), rng.randint(1, 224)))
            packets.append(env.work.inline_packet(rng.randrange(8), size))
        else:
            packets.append(env.work.sgl_packet(rng.randrange(8), [rng.randint(1, 96)]))
    env.submit(packets)
    await env.run()
    env.check_bubbles()
    await env.drain()


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_read_errors(dut):
    """Error responses: one drop beat per failed packet, later request packets of the QP dropped
    too."""
    env = DmaEnv(dut, 23)
    busy_channels(env)
    env.gate_reads = True
    env.err_ready_chance = 0.3
    await env.reset()
    rng = env.rng
    failed = 0
    for _ in range(60 if FULL else 25):
        qps = [rng.randrange(1024) for _ in range(3)]
        batch = []
        reads = 0
        inline_beats = 0
        while len(batch) < rng.randint(2, 10):
            qpn = rng.choice(qps)
            if rng.random() < 0.2 and inline_beats < 7:
                packet = env.work.inline_packet(qpn, rng.randint(1, 224))
                inline_beats += len(packet.inline_beats())
            else:
                sizes = [rng.randint(1, 700) for _ in range(rng.randint(1, 3))]
                packet = env.work.sgl_packet(qpn, sizes, is_rsp=rng.random() < 0.3)
                if reads + len(packet.reads) > 32:
                    break
                reads += len(packet.reads)
                if rng.random() < 0.3:
                    index = rng.randrange(len(packet.reads))
                    addr, size, lkey, _ = packet.reads[index]
                    beats = (addr % LANES + size - 1) // LANES + 1
                    packet.reads[index] = (addr, size, lkey, rng.randrange(beats))
            batch.append(packet)
        env.submit(batch)
        await env.run()
        await env.drain()
        failed += sum(p.failed for p in batch)
        for qpn in sorted(env.halted):
            if rng.random() < 0.5:
                await env.restart(qpn)
    dropped = sum(p.dropped for p in env.packets)
    dut._log.info(f"{failed} failed packets, {dropped} dropped, {len(env.errors)} read errors reported")


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_failed_qp_halt(dut):
    """Request packets of a QP that arrive after its failed packet was dropped are dropped too,
    while its Read responses and other QPs go on, until a context WRITE restarts the QP."""
    env = DmaEnv(dut, 24)
    busy_channels(env)
    await env.reset()
    failing = env.work.sgl_packet(7, [300])
    addr, size, lkey, _ = failing.reads[0]
    failing.reads[0] = (addr, size, lkey, 0)
    env.submit([failing, env.work.sgl_packet(9, [200])])
    await env.run()
    await env.drain()
    assert env.halted == {7}

    later = [env.work.sgl_packet(7, [150]), env.work.inline_packet(7, 40),
             env.work.sgl_packet(7, [90], is_rsp=True), env.work.sgl_packet(9, [120])]
    env.submit(later)
    await env.run()
    await env.drain()
    assert [p.dropped for p in later] == [True, True, False, False]

    await env.restart(7)
    again = [env.work.sgl_packet(7, [180]), env.work.inline_packet(7, 24)]
    env.submit(again)
    await env.run()
    await env.drain()
    assert not any(p.dropped for p in again)
    assert len(env.errors) == 1


def fail_read(packet, index, beat=0):
    addr, size, lkey, _ = packet.reads[index]
    packet.reads[index] = (addr, size, lkey, beat)


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_failed_response_alone(dut):
    """A failed Read response packet is dropped alone: later responses and requests of its QP
    are sent, nothing is reported, and a failed request leaves the QP's responses alone."""
    env = DmaEnv(dut, 29)
    await env.reset()

    # two four-packet Read responses, the last packet of the first one fails
    responses = [env.work.sgl_packet(5, [256], is_rsp=True, aligned=True) for _ in range(8)]
    fail_read(responses[3], 0, 3)
    env.submit(responses)
    await env.run()
    await env.drain()
    assert [p.dropped for p in responses] == [False] * 3 + [True] + [False] * 4

    # a response whose read fails late, and a request of the QP behind it
    env.latency = (400, 400)
    slow = env.work.sgl_packet(6, [200], is_rsp=True)
    fail_read(slow, 0)
    write = env.work.sgl_packet(6, [200])
    env.submit([slow, write])
    await env.run()
    await env.drain()
    assert slow.dropped and not write.dropped and not env.halted

    # a failed request of a QP, then Read responses of the same QP
    env.latency = (1, 40)
    request = env.work.sgl_packet(8, [300])
    fail_read(request, 0)
    later = [env.work.sgl_packet(8, [size], is_rsp=True) for size in (100, 256, 40)]
    env.submit([request] + later)
    await env.run()
    await env.drain()
    assert request.dropped and not any(p.dropped for p in later)
    assert env.errors == [(8, request.wqe_idx)]


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_halt_without_payload(dut):
    """Request packets without payload pass the DMA as one empty beat each, in packet order: those
    of a QP behind its failed request are dropped until a restart, responses and other QPs not."""
    env = DmaEnv(dut, 30)
    busy_channels(env)
    await env.reset()
    work = env.work

    # a failed Write packet with empty packets of its QP on both sides, in one batch
    failing = work.sgl_packet(3, [256], aligned=True)
    fail_read(failing, 0, 7)
    batch = [work.empty_packet(3), work.sgl_packet(3, [200]), failing, work.inline_packet(3, 64),
             work.empty_packet(3), work.empty_packet(3, is_rsp=True), work.empty_packet(4),
             work.sgl_packet(3, [100], is_rsp=True), work.empty_packet(3)]
    env.submit(batch)
    await env.run()
    await env.drain()
    assert [p.dropped for p in batch] == [False, False, True, True, True, False, False, False, True]
    assert env.halted == {3}

    # long after the drop, then again after the restart
    later = [work.empty_packet(3), work.empty_packet(3, is_rsp=True), work.empty_packet(4)]
    env.submit(later)
    await env.run()
    await env.drain()
    assert [p.dropped for p in later] == [True, False, False]
    await env.restart(3)
    again = [work.empty_packet(3) for _ in range(4)] + [work.sgl_packet(3, [64])]
    env.submit(again)
    await env.run()
    await env.drain()
    assert not any(p.dropped for p in again)
    assert env.errors == [(3, failing.wqe_idx)]


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset with reads outstanding and payload queued, then traffic from the first cycle."""
    env = DmaEnv(dut, 24)
    busy_channels(env)
    await env.reset()
    rng = env.rng
    for round_index in range(4):
        env.submit([env.work.random_packet(rng.randrange(1024)) for _ in range(40)])
        for _ in range(rng.randint(50, 400)):
            await env.step()
        await env.reset(cycles=rng.randint(1, 5))
        packets = [env.work.random_packet(rng.randrange(1024)) for _ in range(30)]
        env.submit(packets)
        await env.run()
        await env.drain()


async def measure(env, packets):
    env.submit(packets)
    await env.run()
    span = env.last_beat_cycle - env.first_beat_cycle + 1
    await env.drain()
    return env.beats_out / span


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_throughput(dut):
    """Beats per cycle of 4 KB packets with the output always ready."""
    env = DmaEnv(dut, 25)
    rng = env.rng
    count = 40 if FULL else 16
    # 97 Gb/s of frames is 0.66 of the 147 Gb/s datapath
    wire_share = 0.66
    cases = (
        ("aligned, 20 cycles, in order", (20, 20), True, True, 0.99),
        ("random offsets, 20 cycles, in order", (20, 20), False, True, 0.95),
        ("aligned, 575 cycles, in order", (575, 575), True, True, wire_share),
        ("random offsets, 575 cycles, in order", (575, 575), False, True, wire_share),
        ("random offsets, 475 to 675 cycles, reordered", (475, 675), False, False, wire_share),
    )
    for label, latency, aligned, in_order, floor in cases:
        env.latency = latency
        env.in_order = in_order
        await env.reset()
        packets = [env.work.sgl_packet(rng.randrange(8), [4096], aligned=aligned) for _ in range(count)]
        rate = await measure(env, packets)
        dut._log.info(f"{label}: {rate:.3f} beats per cycle")
        assert rate >= floor, f"{label}: {rate:.3f} beats per cycle, below {floor}"
