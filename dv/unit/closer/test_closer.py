# =============================================================================
# test_closer.py : CRC-32 and ICRC closer against independent CRCs
# =============================================================================

import random
import struct
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from scapy.compat import raw
from scapy.contrib.roce import BTH
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

TOPLEVEL = "lyr_closer_tb"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_fifo.sv",
    "rtl/lyr_skid.sv",
    "rtl/lyr_ram_1r1w.sv",
    "rtl/lyr_crc32_d256.sv",
    "rtl/lyr_closer_fifo.sv",
    "rtl/lyr_icrc_closer.sv",
    "dv/unit/closer/lyr_closer_tb.sv",
]

CLOCK_NS = 2
LANES = 32

# A frame starts at the latest once the 64-beat FIFO is full. The RAM is
# refilled seven cycles after the first read frees a beat, so the stream may
# take at most 56 idle cycles once its first payload beat is in.
FIFO_BUBBLES = 56
HEADER_LENGTHS = {"bth": 54, "aeth": 58, "reth": 70}
MASKED_BYTES = (15, 22, 24, 25, 40, 41, 46)

# -----------------------------------------------------------------------------
# Reference frames
# -----------------------------------------------------------------------------


def own_icrc(frame):
    """ICRC of a finished frame from the RoCEv2 rules, least significant byte first."""
    covered = bytearray(frame[14:-4])
    for position in MASKED_BYTES:
        covered[position - 14] = 0xFF
    return struct.pack("<I", zlib.crc32(b"\xff" * 8 + bytes(covered)))


class Frame:
    """One packet as the header builder and the payload DMA present it."""

    def __init__(self, rng, pay_len, kind, drop=False, bubbles=0):
        self.hdr_len = HEADER_LENGTHS[kind]
        self.pay_len = pay_len
        self.pad = (4 - pay_len % 4) % 4
        self.drop = drop
        self.bubbles = bubbles
        ext = bytes(rng.getrandbits(8) for _ in range(self.hdr_len - 54))
        payload = bytes(rng.getrandbits(8) for _ in range(pay_len))
        total_len = self.hdr_len - 14 + pay_len + self.pad + 4

        # Fields that the ICRC masks get random values, to show that they
        # do not reach it.
        packet = (
            Ether(dst=mac_text(rng.getrandbits(48)), src=mac_text(rng.getrandbits(48)))
            / IP(
                tos=rng.getrandbits(8),
                len=total_len,
                id=0,
                flags="DF",
                ttl=rng.getrandbits(8),
                chksum=rng.getrandbits(16),
                src=".".join(str(rng.getrandbits(8)) for _ in range(4)),
                dst=".".join(str(rng.getrandbits(8)) for _ in range(4)),
            )
            / UDP(sport=rng.getrandbits(16), dport=4791, len=total_len - 20, chksum=rng.getrandbits(16))
            / BTH(
                opcode=rng.choice([0x00, 0x04, 0x06, 0x0A, 0x0C, 0x0D, 0x10, 0x11]),
                solicited=rng.getrandbits(1),
                migreq=1,
                padcount=self.pad,
                pkey=rng.getrandbits(16),
                fecn=rng.getrandbits(1),
                becn=rng.getrandbits(1),
                resv6=rng.getrandbits(6),
                dqpn=rng.getrandbits(24),
                ackreq=rng.getrandbits(1),
                psn=rng.getrandbits(24),
            )
            / Raw(ext + payload + bytes(self.pad))
        )
        self.bytes = raw(packet)
        assert len(self.bytes) == self.hdr_len + pay_len + self.pad + 4
        assert own_icrc(self.bytes) == self.bytes[-4:], "own ICRC disagrees with scapy"

    def start_beats(self):
        """Beats in the FIFO at which the frame may start."""
        frame_beats = (len(self.bytes) + LANES - 1) // LANES
        return min(frame_beats, self.bubbles + 1, 64)

    def header_beats(self, rng):
        count = (self.hdr_len + LANES - 1) // LANES
        beats = []
        for number in range(count):
            lanes = min(LANES, self.hdr_len - LANES * number)
            data = self.bytes[LANES * number : LANES * number + lanes] + junk(rng, LANES - lanes)
            beats.append(
                dict(
                    data=int.from_bytes(data, "little"),
                    keep=(1 << lanes) - 1,
                    last=int(number == count - 1),
                )
            )
        return beats

    @property
    def has_body(self):
        """Every packet but a response without payload, which alone carries an AETH, takes a
        payload beat, an empty one for a request without payload."""
        return self.pay_len > 0 or self.hdr_len != HEADER_LENGTHS["aeth"]

    def payload_beats(self, rng):
        if not self.has_body:
            return []
        if self.drop:
            return [dict(data=rng.getrandbits(256), keep=0, last=1, drop=1)]
        if self.pay_len == 0:
            return [dict(data=rng.getrandbits(256), keep=0, last=1, drop=0)]
        first = self.hdr_len // LANES
        last = (self.hdr_len + self.pay_len - 1) // LANES
        beats = []
        for number in range(first, last + 1):
            data = bytearray(junk(rng, LANES))
            keep = 0
            for lane in range(LANES):
                position = LANES * number + lane
                if self.hdr_len <= position < self.hdr_len + self.pay_len:
                    data[lane] = self.bytes[position]
                    keep |= 1 << lane
            beats.append(dict(data=int.from_bytes(data, "little"), keep=keep, last=int(number == last), drop=0))
        return beats


def mac_text(value):
    return ":".join(f"{byte:02x}" for byte in value.to_bytes(6, "big"))


def junk(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


async def handshake(dut, valid, ready):
    """Holds valid until the receiver takes the transfer."""
    valid.value = 1
    while True:
        await ReadOnly()
        taken = ready.value == 1
        await RisingEdge(dut.clk)
        if taken:
            break
    valid.value = 0


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_chance = 1.0
        self.head_gap = 0.0
        self.out_frames = []
        self.out_beats = 0
        self.events = 0
        self.event_bytes = []
        self.gap_errors = []
        self.first_out_cycle = None
        self.last_out_cycle = None
        self.cycle = 0
        self.beat = []
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.mac())

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("hb_valid", "pay_valid", "crc_in_valid"):
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    # MAC model, also checking the output rules
    async def mac(self):
        dut = self.dut
        open_frame = False
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            dut.tx_tready.value = int(self.rng.random() < self.ready_chance)
            await ReadOnly()
            if dut.rst_n.value != 1:
                open_frame = False
                self.beat = []
                continue
            if dut.ev_frame.value == 1:
                self.events += 1
                self.event_bytes.append(int(dut.ev_frame_bytes.value))
            valid = dut.tx_tvalid.value == 1
            if open_frame and not valid:
                self.gap_errors.append(self.cycle)
            if not valid:
                continue
            open_frame = True
            if dut.tx_tready.value != 1:
                continue
            keep = int(dut.tx_tkeep.value)
            lanes = keep.bit_length()
            assert keep == (1 << lanes) - 1, f"tkeep {keep:#x} not contiguous from lane 0"
            last = dut.tx_tlast.value == 1
            assert last or lanes == LANES, "short beat before the last"
            self.beat.append(int(dut.tx_tdata.value).to_bytes(LANES, "little")[:lanes])
            self.out_beats += 1
            if self.first_out_cycle is None:
                self.first_out_cycle = self.cycle
            self.last_out_cycle = self.cycle
            if last:
                self.out_frames.append(b"".join(self.beat))
                self.beat = []
                open_frame = False

    async def drive_headers(self, frames):
        dut = self.dut
        for frame in frames:
            for beat in frame.header_beats(self.rng):
                dut.hb_data.value = beat["data"]
                dut.hb_keep.value = beat["keep"]
                dut.hb_last.value = beat["last"]
                dut.hb_hdr_len.value = frame.hdr_len
                dut.hb_pay_len.value = frame.pay_len
                dut.hb_pad.value = frame.pad
                dut.hb_bubbles.value = frame.bubbles
                await handshake(dut, dut.hb_valid, dut.hb_ready)
                while self.rng.random() < self.head_gap:
                    await RisingEdge(dut.clk)

    async def drive_payload(self, frames, lead_gap=0.0):
        """Payload beats, with any wait before a packet's first beat and at most
        its bubble count of idle cycles after it."""
        dut = self.dut
        for frame in frames:
            beats = frame.payload_beats(self.rng)
            if not beats:
                continue
            while self.rng.random() < lead_gap:
                await RisingEdge(dut.clk)
            idle = [0] * len(beats)
            allowed = min(frame.bubbles, FIFO_BUBBLES)
            if len(beats) > 1 and self.rng.random() < 0.3:
                idle[min(len(beats) - 1, max(1, frame.start_beats() - frame.hdr_len // LANES))] = allowed
            else:
                for _ in range(self.rng.randint(0, allowed)):
                    idle[self.rng.randrange(len(beats))] += 1
            for number, beat in enumerate(beats):
                if number > 0:
                    for _ in range(idle[number]):
                        await RisingEdge(dut.clk)
                dut.pay_data.value = beat["data"]
                dut.pay_keep.value = beat["keep"]
                dut.pay_last.value = beat["last"]
                dut.pay_drop.value = beat["drop"]
                await handshake(dut, dut.pay_valid, dut.pay_ready)

    async def run(self, frames, lead_gap=0.0, limit=200000):
        expected = [frame.bytes for frame in frames if not frame.drop]
        start = len(self.out_frames)
        event_start = len(self.event_bytes)
        head = cocotb.start_soon(self.drive_headers(frames))
        body = cocotb.start_soon(self.drive_payload(frames, lead_gap))
        for _ in range(limit):
            if len(self.out_frames) - start >= len(expected) and head.done() and body.done():
                break
            await RisingEdge(self.dut.clk)
        await self.check_idle()
        for _ in range(20):
            await RisingEdge(self.dut.clk)
        self.compare(self.out_frames[start:], expected)
        lengths = [len(frame) for frame in expected]
        assert self.event_bytes[event_start:] == lengths, "frame event lengths differ from the frames sent"

    async def check_idle(self, cycles=16):
        """The closer drops active within the idle bound once the output is drained."""
        for _ in range(cycles):
            await ReadOnly()
            if self.dut.active.value == 0:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"active still high {cycles} cycles after the last frame")

    def compare(self, got, expected):
        assert not self.gap_errors, f"tvalid dropped inside a frame at cycles {self.gap_errors[:5]}"
        assert len(got) == len(expected), f"{len(got)} frames out, {len(expected)} expected"
        for index, (frame, want) in enumerate(zip(got, expected)):
            if frame != want:
                first = next((n for n in range(min(len(frame), len(want))) if frame[n] != want[n]), None)
                raise AssertionError(
                    f"frame {index} ({len(frame)} bytes, want {len(want)}) differs from byte {first}:\n"
                    f" got {frame.hex()}\nwant {want.hex()}"
                )


def mixed_frames(rng, lengths, drop_chance=0.0, max_bubbles=4):
    frames = []
    for pay_len in lengths:
        kind = rng.choice(list(HEADER_LENGTHS))
        has_body = pay_len > 0 or kind != "aeth"
        drop = has_body and rng.random() < drop_chance
        frames.append(Frame(rng, pay_len, kind, drop=drop, bubbles=rng.randint(0, max_bubbles)))
    return frames


# -----------------------------------------------------------------------------
# CRC-32 alone
# -----------------------------------------------------------------------------


class CrcBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.results = []
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if self.dut.crc_out_valid.value == 1:
                self.results.append(int(self.dut.crc_out.value))

    async def send(self, data, lead, gap_chance):
        """Sends data starting at lane lead, with junk outside the byte enables."""
        dut = self.dut
        stream = bytes(lead) + data
        count = (len(stream) + LANES - 1) // LANES
        for number in range(count):
            keep = 0
            for lane in range(LANES):
                position = LANES * number + lane
                if lead <= position < len(stream):
                    keep |= 1 << lane
            chunk = bytearray(junk(self.rng, LANES))
            for lane in range(LANES):
                if keep >> lane & 1:
                    chunk[lane] = stream[LANES * number + lane]
            dut.crc_in_valid.value = 1
            dut.crc_in_sof.value = int(number == 0)
            dut.crc_in_eof.value = int(number == count - 1)
            dut.crc_in_keep.value = keep
            dut.crc_in_data.value = int.from_bytes(chunk, "little")
            await RisingEdge(dut.clk)
            dut.crc_in_valid.value = 0
            while self.rng.random() < gap_chance:
                await RisingEdge(dut.clk)

    async def check(self, cases, gap_chance):
        dut = self.dut
        dut.rst_n.value = 0
        dut.crc_in_valid.value = 0
        dut.hb_valid.value = 0
        dut.pay_valid.value = 0
        dut.tx_tready.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        for data, lead in cases:
            await self.send(data, lead, gap_chance)
        for _ in range(10):
            await RisingEdge(dut.clk)
        assert len(self.results) == len(cases), f"{len(self.results)} results for {len(cases)} frames"
        for index, ((data, lead), got) in enumerate(zip(cases, self.results)):
            want = zlib.crc32(data)
            assert got == want, f"case {index} (lead {lead}, {len(data)} bytes): {got:#010x}, want {want:#010x}"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def crc_random_frames(dut):
    """Random frames of 1 to 600 bytes at random start lanes, with gaps."""
    bench = CrcBench(dut, seed=21)
    cases = []
    for _ in range(400):
        length = bench.rng.randint(1, 600)
        cases.append((junk(bench.rng, length), bench.rng.randrange(LANES)))
    await bench.check(cases, gap_chance=0.3)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def crc_every_byte_enable(dut):
    """Every first-beat and last-beat enable pattern, back to back."""
    bench = CrcBench(dut, seed=22)
    cases = []
    for lead in range(LANES):
        for length in range(1, LANES - lead + 1):
            cases.append((junk(bench.rng, length), lead))
        for trail in range(LANES):
            for middle in (0, 1):
                length = (LANES - lead) + LANES * middle + (LANES - trail)
                cases.append((junk(bench.rng, length), lead))
    await bench.check(cases, gap_chance=0.0)


# -----------------------------------------------------------------------------
# Closer
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=100, timeout_unit="us")
async def closer_every_length(dut):
    """Payload lengths 0 to 300 under every header, random gaps and backpressure."""
    bench = Bench(dut, seed=31)
    await bench.reset()
    bench.ready_chance = 0.7
    bench.head_gap = 0.2
    lengths = [length for length in range(301) for _ in HEADER_LENGTHS]
    frames = []
    for index, pay_len in enumerate(lengths):
        kind = list(HEADER_LENGTHS)[index % 3]
        frames.append(Frame(bench.rng, pay_len, kind, bubbles=bench.rng.randint(0, 4)))
    await bench.run(frames, lead_gap=0.3)
    assert bench.events == len(frames), f"{bench.events} frame events for {len(frames)} frames"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def closer_long_frames(dut):
    """Frames up to 4,096 bytes of payload, longer than the FIFO, with long stalls."""
    bench = Bench(dut, seed=32)
    await bench.reset()
    bench.ready_chance = 0.5
    lengths = [4096, 4095, 4093, 2048, 1500, 1025, 4096] + [bench.rng.randint(301, 4096) for _ in range(25)]
    frames = mixed_frames(bench.rng, lengths, max_bubbles=20)
    await bench.run(frames, lead_gap=0.5)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def closer_drop(dut):
    """Packets whose payload failed, and requests without payload withheld by the payload DMA,
    leave no trace, before or after good ones."""
    bench = Bench(dut, seed=33)
    await bench.reset()
    bench.ready_chance = 0.6
    bench.head_gap = 0.2
    lengths = [bench.rng.choice([0, 1, 10, 64, 100, 300, 1024, 4096]) for _ in range(150)]
    frames = mixed_frames(bench.rng, lengths, drop_chance=0.35)
    assert sum(frame.drop for frame in frames) > 20
    await bench.run(frames, lead_gap=0.3)
    assert bench.events == sum(not frame.drop for frame in frames)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def closer_bubbles_ready_mac(dut):
    """A MAC that is always ready sees no gap inside a frame while the payload
    takes its stated bubbles, also with counts past what the FIFO holds."""
    bench = Bench(dut, seed=34)
    await bench.reset()
    bench.ready_chance = 1.0
    frames = []
    for _ in range(120):
        pay_len = bench.rng.choice([1, 33, 200, 512, 1000, 2048, 4096])
        bubbles = bench.rng.choice([0, 1, 3, 8, 16, 40, FIFO_BUBBLES, 63, 64, 100, 255])
        frames.append(Frame(bench.rng, pay_len, bench.rng.choice(list(HEADER_LENGTHS)), bubbles=bubbles))
    await bench.run(frames, lead_gap=0.6)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def closer_full_rate(dut):
    """64-byte Sends back to back leave one every four cycles, and a random mix
    keeps the output busy every cycle."""
    bench = Bench(dut, seed=35)
    await bench.reset()
    frames = [Frame(bench.rng, 64, "bth") for _ in range(100)]
    await bench.run(frames)
    cycles = bench.last_out_cycle - bench.first_out_cycle + 1
    dut._log.info("64-byte Send frames: %d frames, %d beats in %d cycles", len(frames), bench.out_beats, cycles)
    assert bench.out_beats == 4 * len(frames)
    assert cycles == bench.out_beats, f"{bench.out_beats} beats took {cycles} cycles"

    bench.out_beats = 0
    bench.first_out_cycle = None
    lengths = [bench.rng.randint(0, 4096) for _ in range(60)]
    frames = [Frame(bench.rng, length, bench.rng.choice(list(HEADER_LENGTHS))) for length in lengths]
    await bench.run(frames)
    cycles = bench.last_out_cycle - bench.first_out_cycle + 1
    dut._log.info("mixed frames: %d beats in %d cycles", bench.out_beats, cycles)

    # The reader trails the writer by the cycles to a frame's merged beat, which
    # is one more with a RETH. Each time a longer header first follows a frame
    # the lag grows by one idle cycle between frames, then stays.
    assert cycles - bench.out_beats <= 2, f"{bench.out_beats} beats took {cycles} cycles"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def closer_latency(dut):
    """Cycles from the first header beat to the first output beat, idle closer."""
    bench = Bench(dut, seed=36)
    await bench.reset()
    for kind in HEADER_LENGTHS:
        for _ in range(20):
            await RisingEdge(dut.clk)
        frame = Frame(bench.rng, 64, kind)
        start = bench.cycle + 1
        await bench.run([frame])
        latency = bench.first_out_cycle - start
        dut._log.info("%s header, 64-byte payload: first byte out %d cycles after the first header beat", kind, latency)
        bench.first_out_cycle = None
        assert latency <= 12


@cocotb.test(timeout_time=50, timeout_unit="us")
async def closer_reset_mid_traffic(dut):
    """A reset in mid-frame empties the closer, nothing is taken while it lasts,
    and frames sent from the first cycle after it come out whole."""
    bench = Bench(dut, seed=37)
    await bench.reset()
    bench.ready_chance = 0.5
    frames = mixed_frames(bench.rng, [bench.rng.randint(0, 2000) for _ in range(40)])
    head = cocotb.start_soon(bench.drive_headers(frames))
    body = cocotb.start_soon(bench.drive_payload(frames))
    for _ in range(150):
        await RisingEdge(dut.clk)
    head.cancel()
    body.cancel()

    dut.rst_n.value = 0
    dut.hb_valid.value = 1
    dut.pay_valid.value = 1
    for _ in range(4):
        await ReadOnly()
        assert dut.hb_ready.value == 0 and dut.pay_ready.value == 0, "input taken in reset"
        assert dut.tx_tvalid.value == 0, "output offered in reset"
        await RisingEdge(dut.clk)
    # Release mid-cycle, so that the first cycle out of reset already offers
    # the next frame without racing the clock edge.
    await FallingEdge(dut.clk)
    dut.hb_valid.value = 0
    dut.pay_valid.value = 0
    dut.rst_n.value = 1
    bench.gap_errors.clear()
    start = len(bench.out_frames)

    frames = mixed_frames(bench.rng, [bench.rng.randint(0, 600) for _ in range(30)])
    await bench.run(frames)
    assert len(bench.out_frames) - start == len(frames)
