# =============================================================================
# test_hdr.py : header builder against headers built by scapy
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from scapy.compat import raw
from scapy.contrib.roce import BTH
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

TOPLEVEL = "lyr_hdr_builder"
SOURCES = ["rtl/lyr_pkg.sv", "rtl/lyr_skid.sv", "rtl/lyr_hdr_builder.sv"]

# -----------------------------------------------------------------------------
# Layouts of lyr_pkg, first field in the top bits
# -----------------------------------------------------------------------------

DESC_FIELDS = [
    ("qpn", 10),
    ("opcode", 8),
    ("se", 1),
    ("ackreq", 1),
    ("pad", 2),
    ("psn", 24),
    ("pay_len", 13),
    ("bubbles", 8),
    ("has_reth", 1),
    ("has_aeth", 1),
    ("reth_va", 64),
    ("reth_rkey", 32),
    ("reth_len", 32),
    ("aeth_syndrome", 8),
    ("aeth_msn", 24),
    ("dest_qpn", 24),
    ("pkey", 16),
    ("dst_mac", 48),
    ("src_ip", 32),
    ("dst_ip", 32),
    ("udp_sport", 16),
    ("tos", 8),
    ("ip_csum_part", 16),
]

BEAT_FIELDS = [
    ("data", 256),
    ("keep", 32),
    ("last", 1),
    ("hdr_len", 7),
    ("pay_len", 13),
    ("pad", 2),
    ("bubbles", 8),
]

GLB_FIELDS = [("enable", 1), ("src_mac", 48), ("ttl", 8), ("prescale", 16)]

CLOCK_NS = 2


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
# Reference
# -----------------------------------------------------------------------------


def ones_sum(words):
    total = 0
    for word in words:
        total += word
        total = (total & 0xFFFF) + (total >> 16)
    return total


def csum_part(desc):
    return ones_sum(
        [
            0x4500 | desc["tos"],
            0x4000,
            0x0011,
            desc["src_ip"] >> 16,
            desc["src_ip"] & 0xFFFF,
            desc["dst_ip"] >> 16,
            desc["dst_ip"] & 0xFFFF,
        ]
    )


def mac_text(value):
    return ":".join(f"{byte:02x}" for byte in value.to_bytes(6, "big"))


def ip_text(value):
    return ".".join(str(byte) for byte in value.to_bytes(4, "big"))


def header_len(desc):
    return 70 if desc["has_reth"] else 58 if desc["has_aeth"] else 54


def expected_header(desc, glb):
    """The header bytes that scapy builds for the descriptor."""
    if desc["has_reth"]:
        ext = (
            desc["reth_va"].to_bytes(8, "big")
            + desc["reth_rkey"].to_bytes(4, "big")
            + desc["reth_len"].to_bytes(4, "big")
        )
    elif desc["has_aeth"]:
        ext = bytes([desc["aeth_syndrome"]]) + desc["aeth_msn"].to_bytes(3, "big")
    else:
        ext = b""
    total_len = 20 + 8 + 12 + len(ext) + desc["pay_len"] + desc["pad"] + 4
    frame = (
        Ether(dst=mac_text(desc["dst_mac"]), src=mac_text(glb["src_mac"]), type=0x0800)
        / IP(
            version=4,
            ihl=5,
            tos=desc["tos"],
            len=total_len,
            id=0,
            flags="DF",
            frag=0,
            ttl=glb["ttl"],
            proto=17,
            src=ip_text(desc["src_ip"]),
            dst=ip_text(desc["dst_ip"]),
        )
        / UDP(sport=desc["udp_sport"], dport=4791, len=total_len - 20, chksum=0)
        / BTH(
            opcode=desc["opcode"],
            solicited=desc["se"],
            migreq=1,
            padcount=desc["pad"],
            version=0,
            pkey=desc["pkey"],
            dqpn=desc["dest_qpn"],
            ackreq=desc["ackreq"],
            psn=desc["psn"],
        )
        / Raw(ext)
    )
    return raw(frame)[: header_len(desc)]


def random_desc(rng, pay_len=None, kind=None):
    kind = kind if kind is not None else rng.choice(["bth", "aeth", "reth"])
    if pay_len is None:
        pay_len = rng.choice([0, rng.randrange(1, 64), rng.randrange(1, 4097), 4096, 8191])
    desc = {name: rng.getrandbits(width) for name, width in DESC_FIELDS}
    desc.update(
        pay_len=pay_len,
        pad=(4 - pay_len % 4) % 4,
        has_reth=int(kind == "reth"),
        has_aeth=int(kind == "aeth"),
    )
    desc["ip_csum_part"] = csum_part(desc)
    return desc


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.beats = []
        self.idle_cycles = 0
        self.idle_pending = 0
        self.ready_chance = 1.0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.sink())

    async def reset(self):
        self.dut.rst_n.value = 0
        self.dut.desc_valid.value = 0
        self.dut.hb_ready.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def set_glb(self, src_mac, ttl):
        self.glb = {"enable": 1, "src_mac": src_mac, "ttl": ttl, "prescale": 589}
        self.dut.glb_cfg.value = pack(GLB_FIELDS, self.glb)

    async def send(self, desc):
        dut = self.dut
        dut.desc.value = pack(DESC_FIELDS, desc)
        dut.desc_valid.value = 1
        while True:
            await ReadOnly()
            accepted = dut.desc_ready.value == 1
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.desc_valid.value = 0

    async def send_all(self, descs, gap_chance):
        for desc in descs:
            await self.send(desc)
            while self.rng.random() < gap_chance:
                await RisingEdge(self.dut.clk)

    async def sink(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.hb_ready.value = int(self.rng.random() < self.ready_chance)
            await ReadOnly()
            if dut.rst_n.value != 1:
                continue
            if dut.hb_valid.value == 1 and dut.hb_ready.value == 1:
                self.beats.append(unpack(BEAT_FIELDS, int(dut.hb.value)))
                self.idle_cycles = self.idle_pending
            elif dut.hb_ready.value == 1 and self.beats:
                self.idle_pending += 1

    async def drain(self, count):
        for _ in range(20000):
            if len(self.packets()) >= count:
                break
            await RisingEdge(self.dut.clk)
        else:
            raise AssertionError(f"only {len(self.packets())} of {count} headers came out")
        await ReadOnly()
        assert self.dut.active.value == 0, "active still high after the last header"
        await RisingEdge(self.dut.clk)

    def packets(self):
        packets = []
        current = []
        for beat in self.beats:
            current.append(beat)
            if beat["last"]:
                packets.append(current)
                current = []
        return packets

    def check(self, descs):
        packets = self.packets()
        assert len(packets) == len(descs), f"{len(packets)} headers for {len(descs)} descriptors"
        for index, (desc, beats) in enumerate(zip(descs, packets)):
            length = header_len(desc)
            assert len(beats) == (length + 31) // 32, f"header {index}: {len(beats)} beats"
            image = b""
            for number, beat in enumerate(beats):
                lanes = min(32, length - 32 * number)
                assert beat["keep"] == (1 << lanes) - 1, f"header {index} beat {number}: keep {beat['keep']:#x}"
                assert beat["hdr_len"] == length, f"header {index}: hdr_len {beat['hdr_len']}"
                assert beat["pay_len"] == desc["pay_len"], f"header {index}: pay_len"
                assert beat["pad"] == desc["pad"], f"header {index}: pad"
                assert beat["bubbles"] == desc["bubbles"], f"header {index}: bubbles"
                image += beat["data"].to_bytes(32, "little")[:lanes]
            expected = expected_header(desc, self.glb)
            if image != expected:
                first = next(n for n in range(length) if image[n] != expected[n])
                raise AssertionError(
                    f"header {index} differs from byte {first}:\n got {image.hex()}\nwant {expected.hex()}"
                )


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=50, timeout_unit="us")
async def random_headers(dut):
    """Random descriptors, gaps and backpressure, checked byte for byte."""
    bench = Bench(dut, seed=11)
    bench.set_glb(0x02_11_22_33_44_55, 64)
    await bench.reset()
    bench.ready_chance = 0.6
    descs = [random_desc(bench.rng) for _ in range(300)]
    await bench.send_all(descs, gap_chance=0.3)
    await bench.drain(len(descs))
    bench.check(descs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def global_settings(dut):
    """Source MAC and TTL from the global settings, with checksum carries at TTL 255."""
    bench = Bench(dut, seed=12)
    await bench.reset()
    for src_mac, ttl in [(0xFFFF_FFFF_FFFF, 255), (0x0000_0000_0001, 0), (0xA0B1_C2D3_E4F5, 1)]:
        bench.set_glb(src_mac, ttl)
        bench.beats.clear()
        descs = [random_desc(bench.rng) for _ in range(40)]
        await bench.send_all(descs, gap_chance=0.1)
        await bench.drain(len(descs))
        bench.check(descs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def checksum_all_ones(dut):
    """Fields whose ones' complement sum is 0xFFFF, giving a checksum of zero."""
    bench = Bench(dut, seed=13)
    bench.set_glb(0x02_00_00_00_00_01, 200)
    await bench.reset()
    descs = []
    for _ in range(20):
        desc = random_desc(bench.rng)
        total_len = header_len(desc) - 14 + desc["pay_len"] + desc["pad"] + 4
        desc["src_ip"] &= 0xFFFF_0000
        rest = ones_sum([csum_part(desc), bench.glb["ttl"] << 8, total_len])
        desc["src_ip"] |= 0xFFFF - rest if rest != 0xFFFF else 0
        desc["ip_csum_part"] = csum_part(desc)
        assert expected_header(desc, bench.glb)[24:26] == bytes(2)
        descs.append(desc)
    await bench.send_all(descs, gap_chance=0.0)
    await bench.drain(len(descs))
    bench.check(descs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def full_rate(dut):
    """Back-to-back descriptors give one header beat every cycle."""
    bench = Bench(dut, seed=14)
    bench.set_glb(0x02_11_22_33_44_55, 64)
    await bench.reset()
    descs = [random_desc(bench.rng) for _ in range(200)]
    await bench.send_all(descs, gap_chance=0.0)
    await bench.drain(len(descs))
    bench.check(descs)
    assert bench.idle_cycles == 0, f"{bench.idle_cycles} idle cycles between header beats"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def reset_mid_traffic(dut):
    """A reset with headers in flight, then clean headers from the first cycle after it."""
    bench = Bench(dut, seed=15)
    bench.set_glb(0x02_11_22_33_44_55, 64)
    await bench.reset()
    bench.ready_chance = 0.5
    sender = cocotb.start_soon(bench.send_all([random_desc(bench.rng) for _ in range(50)], 0.2))
    for _ in range(37):
        await RisingEdge(dut.clk)
    sender.cancel()

    dut.rst_n.value = 0
    dut.desc_valid.value = 1
    for _ in range(3):
        await ReadOnly()
        assert dut.desc_ready.value == 0, "descriptor taken in reset"
        assert dut.hb_valid.value == 0, "header beat offered in reset"
        await RisingEdge(dut.clk)
    # Release mid-cycle, so that the first cycle out of reset already offers
    # a descriptor without racing the clock edge.
    await FallingEdge(dut.clk)
    dut.desc_valid.value = 0
    dut.rst_n.value = 1
    bench.beats.clear()

    descs = [random_desc(bench.rng) for _ in range(30)]
    await bench.send_all(descs, gap_chance=0.2)
    await bench.drain(len(descs))
    bench.check(descs)
