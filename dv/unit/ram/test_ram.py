# =============================================================================
# test_ram.py : RAM wrappers against a Python model
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TOPLEVEL = "tb_ram"
SOURCES = [
    "rtl/asap7/fakeram7_256x256.sv",
    "rtl/asap7/fakeram_256x128.sv",
    "rtl/asap7/fakeram7_2048x39.sv",
    "rtl/asap7/fakeregfile_128x64.sv",
    "rtl/asap7/fakeregfile_64x64.sv",
    "rtl/lyr_ram_1p.sv",
    "rtl/lyr_ram_1r1w.sv",
    "dv/unit/ram/tb_ram.sv",
]
# Every geometry is built twice, with MACRO left to the wrapper (macro tiles
# under LYR_ASAP7) and with MACRO "flops" (the mapping used without it).
DEFINES = {"LYR_ASAP7": 1}

SEED = 20261220
CLOCK_PS = 1740
ADDR_MAX = 13
DATA_MAX = 512

# (depth, width, words per macro) in the order of tb_ram
ONE_PORT = [(1024, 512, 256), (1024, 128, 256), (1024, 200, 256), (5120, 78, 2048), (5120, 13, 2048), (64, 32, 64)]
TWO_PORT = [(256, 256, 128), (768, 256, 128), (64, 289, 64), (64, 256, 64), (16, 64, 16)]
# (lanes, staged) of the 1,024 x 512 arrays with lanes, in the order of tb_ram
LANE_PORT = [(2, False), (4, False), (2, True)]
LANE_DEPTH = 1024
LANE_MAX = 4


# -----------------------------------------------------------------------------
# Model and bus packing
# -----------------------------------------------------------------------------


class RamModel:
    def __init__(self, depth, width, words):
        self.depth = depth
        self.width = width
        self.mask = (1 << width) - 1
        self.mem = {}
        edges = set()
        for base in range(0, depth, words):
            edges.update((base, base + words - 1))
        self.edges = sorted(a for a in edges | {0, depth - 1} if 0 <= a < depth)

    def pick_address(self, rng, for_read):
        if for_read and self.mem and rng.random() < 0.8:
            return rng.choice(list(self.mem))
        if rng.random() < 0.3:
            return rng.choice(self.edges)
        return rng.randrange(self.depth)


def pack(values, lane_bits):
    word = 0
    for lane, value in enumerate(values):
        word |= value << (lane * lane_bits)
    return word


def unpack(bits, lane, lane_bits, width):
    """One lane of a packed bus given as a bit string, or None if any bit is unknown."""
    low = lane * lane_bits
    lane_text = bits[len(bits) - low - width : len(bits) - low]
    if set(lane_text) <= {"0", "1"}:
        return int(lane_text, 2)
    return None


async def start(dut):
    for name in ("p_ce", "p_we", "p_addr", "p_wdata", "r_re", "r_we", "r_raddr", "r_waddr", "r_wdata",
                 "l_ce", "l_we", "l_addr", "l_wdata"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
    await FallingEdge(dut.clk)


def drive(dut, one_port, two_port):
    dut.p_ce.value = pack([op["ce"] for op in one_port], 1)
    dut.p_we.value = pack([op["we"] for op in one_port], 1)
    dut.p_addr.value = pack([op["addr"] for op in one_port], ADDR_MAX)
    dut.p_wdata.value = pack([op["wdata"] for op in one_port], DATA_MAX)
    dut.r_re.value = pack([op["re"] for op in two_port], 1)
    dut.r_we.value = pack([op["we"] for op in two_port], 1)
    dut.r_raddr.value = pack([op["raddr"] for op in two_port], ADDR_MAX)
    dut.r_waddr.value = pack([op["waddr"] for op in two_port], ADDR_MAX)
    dut.r_wdata.value = pack([op["wdata"] for op in two_port], DATA_MAX)


def apply_clock(one_models, one_port, two_models, two_port):
    """Updates the models for one rising edge and returns the expected reads."""
    expected_one = []
    for model, op in zip(one_models, one_port):
        expect = None
        if op["ce"] and op["we"]:
            model.mem[op["addr"]] = op["wdata"]
        elif op["ce"]:
            expect = model.mem.get(op["addr"])
        expected_one.append(expect)
    expected_two = []
    for model, op in zip(two_models, two_port):
        expect = model.mem.get(op["raddr"]) if op["re"] else None
        if op["we"]:
            model.mem[op["waddr"]] = op["wdata"]
        expected_two.append(expect)
    return expected_one, expected_two


def check(dut, expected_one, expected_two, counts):
    # read data is undefined until a lane's first read, so buses go as bit strings
    buses = {
        "p_rdata_auto": str(dut.p_rdata_auto.value),
        "p_rdata_flops": str(dut.p_rdata_flops.value),
        "r_rdata_auto": str(dut.r_rdata_auto.value),
        "r_rdata_flops": str(dut.r_rdata_flops.value),
    }
    for prefix, geometries, expected in (("p", ONE_PORT, expected_one), ("r", TWO_PORT, expected_two)):
        for lane, (geometry, expect) in enumerate(zip(geometries, expected)):
            if expect is None:
                continue
            for mapping in ("auto", "flops"):
                seen = unpack(buses[f"{prefix}_rdata_{mapping}"], lane, DATA_MAX, geometry[1])
                assert seen == expect, (
                    f"{prefix} {geometry[0]}x{geometry[1]} {mapping}: read {seen}, expected {expect:#x}"
                )
                counts[mapping] += 1


def idle_one_port():
    return [{"ce": 0, "we": 0, "addr": 0, "wdata": 0} for _ in ONE_PORT]


def idle_two_port():
    return [{"re": 0, "raddr": 0, "we": 0, "waddr": 0, "wdata": 0} for _ in TWO_PORT]


def idle_expectations():
    return [None] * len(ONE_PORT), [None] * len(TWO_PORT)


async def step(dut, one_port, two_port, expected, counts):
    """Drives the next cycle, checks the reads of the last edge, and clocks.

    The reads are checked after the new inputs have settled, so read data that
    follows the current address rather than the registered one is caught.
    """
    drive(dut, one_port, two_port)
    await ReadOnly()
    check(dut, *expected, counts)
    await FallingEdge(dut.clk)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_fill_and_read_back(dut):
    """Writes every word of every geometry, then reads every word back."""
    await start(dut)
    one_models = [RamModel(*geometry) for geometry in ONE_PORT]
    two_models = [RamModel(*geometry) for geometry in TWO_PORT]
    rng = random.Random(SEED)
    depth = max(g[0] for g in ONE_PORT + TWO_PORT)
    counts = {"auto": 0, "flops": 0}

    for phase in ("write", "read"):
        expected = idle_expectations()
        for address in range(depth):
            one_port = []
            for model in one_models:
                active = address < model.depth
                one_port.append(
                    {
                        "ce": int(active),
                        "we": int(phase == "write"),
                        "addr": address if active else 0,
                        "wdata": rng.getrandbits(model.width),
                    }
                )
            two_port = []
            for model in two_models:
                active = address < model.depth
                two_port.append(
                    {
                        "re": int(active and phase == "read"),
                        "raddr": address if active else 0,
                        "we": int(active and phase == "write"),
                        "waddr": address if active else 0,
                        "wdata": rng.getrandbits(model.width),
                    }
                )
            await step(dut, one_port, two_port, expected, counts)
            expected = apply_clock(one_models, one_port, two_models, two_port)
        await step(dut, idle_one_port(), idle_two_port(), expected, counts)
    dut._log.info("reads checked: %d macro mapping, %d flop mapping", counts["auto"], counts["flops"])
    assert counts["auto"] == sum(g[0] for g in ONE_PORT + TWO_PORT)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_random_traffic(dut):
    """Random reads and writes, with reads of the word being written on the 1R1W arrays."""
    await start(dut)
    one_models = [RamModel(*geometry) for geometry in ONE_PORT]
    two_models = [RamModel(*geometry) for geometry in TWO_PORT]
    rng = random.Random(SEED + 1)
    counts = {"auto": 0, "flops": 0}
    collisions = 0
    expected = idle_expectations()

    for _ in range(4000):
        one_port = []
        for model in one_models:
            ce = int(rng.random() < 0.8)
            we = int(rng.random() < 0.4)
            one_port.append(
                {
                    "ce": ce,
                    "we": we,
                    "addr": model.pick_address(rng, for_read=not we),
                    "wdata": rng.getrandbits(model.width),
                }
            )
        two_port = []
        for model in two_models:
            re = int(rng.random() < 0.7)
            we = int(rng.random() < 0.5)
            raddr = model.pick_address(rng, for_read=True)
            waddr = raddr if rng.random() < 0.2 else model.pick_address(rng, for_read=False)
            if re and we and raddr == waddr and raddr in model.mem:
                collisions += 1
            two_port.append({"re": re, "raddr": raddr, "we": we, "waddr": waddr, "wdata": rng.getrandbits(model.width)})
        await step(dut, one_port, two_port, expected, counts)
        expected = apply_clock(one_models, one_port, two_models, two_port)

    dut._log.info(
        "reads checked: %d macro mapping, %d flop mapping, %d reads of a word being written",
        counts["auto"],
        counts["flops"],
        collisions,
    )
    assert collisions > 100


# -----------------------------------------------------------------------------
# Lanes
# -----------------------------------------------------------------------------


class LaneModel:
    """One write enable per lane. A lane never written reads as unknown."""

    def __init__(self, lanes, staged):
        self.lanes = lanes
        self.lane_bits = DATA_MAX // lanes
        self.latency = 2 if staged else 1
        self.mem = {}
        self.pipe = [None] * (self.latency - 1)

    def lane_values(self, word):
        return [(word >> (lane * self.lane_bits)) & ((1 << self.lane_bits) - 1) for lane in range(self.lanes)]

    def clock(self, op):
        """Applies one command and returns the read due after this edge, or None."""
        expect = None
        if op["ce"] and op["we"]:
            stored = self.mem.setdefault(op["addr"], [None] * self.lanes)
            for lane, value in enumerate(self.lane_values(op["wdata"])):
                if (op["we"] >> lane) & 1:
                    stored[lane] = value
        elif op["ce"]:
            expect = list(self.mem.get(op["addr"], [None] * self.lanes))
        self.pipe.append(expect)
        return self.pipe.pop(0)


def drive_lanes(dut, ops):
    dut.l_ce.value = pack([op["ce"] for op in ops], 1)
    dut.l_we.value = pack([op["we"] for op in ops], LANE_MAX)
    dut.l_addr.value = pack([op["addr"] for op in ops], ADDR_MAX)
    dut.l_wdata.value = pack([op["wdata"] for op in ops], DATA_MAX)


def check_lanes(dut, models, expected, counts):
    buses = {"auto": str(dut.l_rdata_auto.value), "flops": str(dut.l_rdata_flops.value)}
    for port, (model, expect) in enumerate(zip(models, expected)):
        if expect is None:
            continue
        for mapping, bits in buses.items():
            word_bits = bits[len(bits) - (port + 1) * DATA_MAX : len(bits) - port * DATA_MAX]
            for lane, value in enumerate(expect):
                if value is None:
                    continue
                seen = unpack(word_bits, lane, model.lane_bits, model.lane_bits)
                assert seen == value, (
                    f"lanes {model.lanes} staged {model.latency == 2} {mapping} lane {lane}: "
                    f"read {seen}, expected {value:#x}"
                )
                counts[mapping] += 1


def idle_lanes():
    return [{"ce": 0, "we": 0, "addr": 0, "wdata": 0} for _ in LANE_PORT]


async def lane_step(dut, models, ops, expected, counts):
    """Drives the next cycle, checks the reads due at the last edge, and clocks."""
    drive_lanes(dut, ops)
    await ReadOnly()
    check_lanes(dut, models, expected, counts)
    await FallingEdge(dut.clk)
    return [model.clock(op) for model, op in zip(models, ops)]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lane_writes(dut):
    """Writes every word whole, then each lane alone, and reads back after each pass:
    a lane write replaces its lane and leaves every other one."""
    await start(dut)
    models = [LaneModel(*geometry) for geometry in LANE_PORT]
    rng = random.Random(SEED + 2)
    counts = {"auto": 0, "flops": 0}
    expected = [None] * len(LANE_PORT)

    passes = [[(1 << model.lanes) - 1 for model in models]]
    for lane in range(LANE_MAX):
        passes.append([1 << lane if lane < model.lanes else 0 for model in models])
    for enables in passes:
        for phase in ("write", "read"):
            for address in range(LANE_DEPTH):
                ops = []
                for model, we in zip(models, enables):
                    write = phase == "write"
                    ops.append(
                        {
                            "ce": int(not write or we != 0),
                            "we": we if write else 0,
                            "addr": address,
                            "wdata": rng.getrandbits(DATA_MAX),
                        }
                    )
                expected = await lane_step(dut, models, ops, expected, counts)
            for _ in range(2):
                expected = await lane_step(dut, models, idle_lanes(), expected, counts)
    dut._log.info("lane reads checked: %d macro mapping, %d flop mapping", counts["auto"], counts["flops"])
    assert counts["auto"] == counts["flops"]
    assert counts["auto"] == len(passes) * LANE_DEPTH * sum(model.lanes for model in models)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lane_random(dut):
    """Random reads and writes of random lane sets, with back-to-back reads of words just written."""
    await start(dut)
    models = [LaneModel(*geometry) for geometry in LANE_PORT]
    rng = random.Random(SEED + 3)
    counts = {"auto": 0, "flops": 0}
    expected = [None] * len(LANE_PORT)
    partial = 0
    recent = [[] for _ in models]

    for _ in range(4000):
        ops = []
        for index, model in enumerate(models):
            ce = int(rng.random() < 0.85)
            write = rng.random() < 0.5
            we = rng.randrange(1, 1 << model.lanes) if write else 0
            if write and rng.random() < 0.6:
                we = 1 << rng.randrange(model.lanes)
            if recent[index] and rng.random() < 0.5:
                address = rng.choice(recent[index])
            elif model.mem and rng.random() < 0.6:
                address = rng.choice(list(model.mem))
            else:
                address = rng.choice((0, 255, 256, 511, 512, 767, 768, LANE_DEPTH - 1, rng.randrange(LANE_DEPTH)))
            if ce and write:
                recent[index] = (recent[index] + [address])[-4:]
                if we != (1 << model.lanes) - 1:
                    partial += 1
            ops.append({"ce": ce, "we": we, "addr": address, "wdata": rng.getrandbits(DATA_MAX)})
        expected = await lane_step(dut, models, ops, expected, counts)
    for _ in range(2):
        expected = await lane_step(dut, models, idle_lanes(), expected, counts)
    dut._log.info("lane reads checked: %d macro mapping, %d flop mapping, %d partial writes",
                  counts["auto"], counts["flops"], partial)
    assert partial > 2000
    assert counts["auto"] > 3000
