# =============================================================================
# test_aligner.py : payload aligner against a byte placement model
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TOPLEVEL = "lyr_dma_aligner"
SOURCES = ["rtl/lyr_pkg.sv", "rtl/lyr_dma_aligner.sv"]

CLOCK_NS = 2
LANES = 32
BLOCK = 512
FULL = os.environ.get("LYR_TEST_SIZE") == "full"
TIME_SCALE = 40 if FULL else 1

# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------


def host_reads(host_lane, length, rng):
    """One SGE at the given host lane, cut at 512-byte host boundaries."""
    addr = rng.randrange(0, 1 << 20, BLOCK) + rng.randrange(0, BLOCK, LANES) + host_lane
    reads = []
    while length:
        size = min(length, BLOCK - addr % BLOCK)
        reads.append((addr, size))
        addr += size
        length -= size
    return reads


def chunks_of_read(addr, data, rng):
    """Chunks as the streamer merges them: byte j of chunk k at lane (addr + j) mod 32."""
    start = addr % LANES
    chunks = []
    for offset in range(0, len(data), LANES):
        piece = data[offset : offset + LANES]
        lanes = bytearray(rng.randbytes(LANES))
        for index, value in enumerate(piece):
            lanes[(start + index) % LANES] = value
        chunks.append((int.from_bytes(lanes, "little"), start, len(piece)))
    return chunks


def packet_chunks(pieces, frame_lane, rng):
    """pieces: list of (host addr, payload bytes) in payload order."""
    chunks = []
    for addr, data in pieces:
        chunks.extend(chunks_of_read(addr, data, rng))
    stream = []
    for index, (word, start, count) in enumerate(chunks):
        stream.append(
            {
                "data": word,
                "start": start,
                "count": count,
                "sop": int(index == 0),
                "eop": int(index == len(chunks) - 1),
                "lane": frame_lane,
                "drop": 0,
            }
        )
    return stream


def expected_beats(payload, frame_lane):
    beats = []
    total = frame_lane + len(payload)
    count = (total + LANES - 1) // LANES
    for beat in range(count):
        keep = 0
        lanes = {}
        for lane in range(LANES):
            position = beat * LANES + lane - frame_lane
            if 0 <= position < len(payload):
                keep |= 1 << lane
                lanes[lane] = payload[position]
        beats.append({"keep": keep, "lanes": lanes, "last": int(beat == count - 1), "drop": 0})
    return beats


DROP_BEAT = {"keep": 0, "lanes": {}, "last": 1, "drop": 1}
DROP_CHUNK = {"data": 0, "start": 0, "count": 1, "sop": 1, "eop": 1, "lane": 0, "drop": 1}

# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------


def unpack_beat(word):
    return {
        "data": word >> 34,
        "keep": (word >> 2) & 0xFFFFFFFF,
        "last": (word >> 1) & 1,
        "drop": word & 1,
    }


class AlignerEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.out_ready.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def run(self, packets, gap_chance=0.0, ready_chance=1.0):
        """packets: list of (chunks, expected beats, bubble bound). Returns idle cycles per packet."""
        dut = self.dut
        rng = self.rng
        stream = [chunk for chunks, _, _ in packets for chunk in chunks]
        expected = [beat for _, beats, _ in packets for beat in beats]
        owner = [index for index, (_, beats, _) in enumerate(packets) for _ in beats]
        received = []
        idle = [0] * len(packets)
        position = 0
        offered = False
        cycles = 0
        limit = 4 * (len(stream) + len(expected)) + 100

        while len(received) < len(expected):
            await RisingEdge(dut.clk)
            cycles += 1
            assert cycles < limit, "aligner stopped producing beats"

            # a chunk stays offered until it is taken
            if not offered:
                if position < len(stream) and rng.random() >= gap_chance:
                    chunk = stream[position]
                    dut.in_data.value = chunk["data"]
                    dut.in_start.value = chunk["start"]
                    dut.in_count.value = chunk["count"]
                    dut.in_sop.value = chunk["sop"]
                    dut.in_eop.value = chunk["eop"]
                    dut.in_lane.value = chunk["lane"]
                    dut.in_drop.value = chunk["drop"]
                    dut.in_valid.value = 1
                    offered = True
                else:
                    dut.in_valid.value = 0
            ready = int(ready_chance >= 1.0 or rng.random() < ready_chance)
            dut.out_ready.value = ready

            await ReadOnly()
            if offered and dut.in_ready.value == 1:
                position += 1
                offered = False
            if ready and dut.out_valid.value == 1:
                received.append(unpack_beat(int(dut.out.value)))
            elif ready and received and not received[-1]["last"]:
                idle[owner[len(received)]] += 1

        self.check(expected, received)
        return idle

    @staticmethod
    def check(expected, received):
        assert len(received) == len(expected)
        for index, (want, got) in enumerate(zip(expected, received)):
            where = f"beat {index}"
            assert got["drop"] == want["drop"], f"{where}: drop {got['drop']}, expected {want['drop']}"
            assert got["last"] == want["last"], f"{where}: last {got['last']}, expected {want['last']}"
            assert got["keep"] == want["keep"], (
                f"{where}: keep {got['keep']:08x}, expected {want['keep']:08x}"
            )
            for lane, value in want["lanes"].items():
                byte = (got["data"] >> (8 * lane)) & 0xFF
                assert byte == value, f"{where} lane {lane}: {byte:02x}, expected {value:02x}"


# -----------------------------------------------------------------------------
# Packet builders
# -----------------------------------------------------------------------------


def single_sge_packet(host_lane, frame_lane, length, rng):
    payload = rng.randbytes(length)
    reads = host_reads(host_lane, length, rng)
    pieces = []
    offset = 0
    for addr, size in reads:
        pieces.append((addr, payload[offset : offset + size]))
        offset += size
    return packet_chunks(pieces, frame_lane, rng), expected_beats(payload, frame_lane), bubble_bound(reads)


def scattered_packet(frame_lane, rng):
    """Several SGEs of random lanes and sizes, each cut at 512-byte boundaries."""
    pieces = []
    reads = []
    for _ in range(rng.randint(1, 14)):
        size = rng.choice([rng.randint(1, 40), rng.randint(1, 600)])
        for addr, part in host_reads(rng.randrange(LANES), size, rng):
            pieces.append((addr, rng.randbytes(part)))
            reads.append((addr, part))
    payload = b"".join(data for _, data in pieces)
    return packet_chunks(pieces, frame_lane, rng), expected_beats(payload, frame_lane), bubble_bound(reads)


def bubble_bound(reads):
    """One idle cycle at most for each read but the last that ends off a beat boundary."""
    return sum(1 for _, size in reads[:-1] if size % LANES)


def check_bubbles(packets, idle):
    for (_, _, bound), count in zip(packets, idle):
        assert count <= bound, f"{count} idle cycles inside a packet, at most {bound} allowed"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=2000 * TIME_SCALE, timeout_unit="us")
async def test_every_lane_pair(dut):
    """Every host lane x frame lane, lengths 1 to 600 (a spread of them unless full size)."""
    env = AlignerEnv(dut, 11)
    await env.reset()
    rng = env.rng
    lengths_per_pair = 600 if FULL else 20
    total = 0
    for host_lane in range(LANES):
        packets = []
        for frame_lane in range(LANES):
            pair = host_lane * LANES + frame_lane
            for index in range(lengths_per_pair):
                length = 1 + (pair * lengths_per_pair + index) % 600
                packets.append(single_sge_packet(host_lane, frame_lane, length, rng))
        idle = await env.run(packets)
        check_bubbles(packets, idle)
        total += len(packets)
    dut._log.info(f"{total} packets checked")


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_scattered_full_rate(dut):
    """Packets of many SGEs at random lanes, input always offered and output always ready."""
    env = AlignerEnv(dut, 12)
    await env.reset()
    rng = env.rng
    packets = [scattered_packet(rng.randrange(LANES), rng) for _ in range(3000 if FULL else 400)]
    idle = await env.run(packets)
    check_bubbles(packets, idle)
    dut._log.info(f"{len(packets)} packets, {sum(idle)} idle cycles inside packets")


@cocotb.test(timeout_time=100 * TIME_SCALE, timeout_unit="us")
async def test_gaps_backpressure_drops(dut):
    """Input gaps, random output stalls and drop markers between packets."""
    env = AlignerEnv(dut, 13)
    await env.reset()
    rng = env.rng
    packets = []
    for _ in range(2000 if FULL else 300):
        if rng.random() < 0.1:
            packets.append(([dict(DROP_CHUNK)], [dict(DROP_BEAT)], 0))
        elif rng.random() < 0.5:
            length = rng.randint(1, 600)
            packets.append(single_sge_packet(rng.randrange(LANES), rng.randrange(LANES), length, rng))
        else:
            packets.append(scattered_packet(rng.randrange(LANES), rng))
    await env.run(packets, gap_chance=0.3, ready_chance=0.6)
