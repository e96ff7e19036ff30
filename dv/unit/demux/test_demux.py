# =============================================================================
# test_demux.py : record input split and the response queue rule
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

TOPLEVEL = "lyr_rec_demux"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_skid.sv",
    "rtl/lyr_rec_demux.sv",
]

# -----------------------------------------------------------------------------
# Layouts, least significant field first
# -----------------------------------------------------------------------------

PERIOD_PS = 1740
RSP_QUEUE = 64

REC_ACK = 1
REC_READ_RSP = 2
REC_BUILD_ACK = 3
REC_BUILD_RD = 4
BUILD_TYPES = (REC_BUILD_ACK, REC_BUILD_RD)
ACK_TYPES = (REC_ACK, REC_READ_RSP)

RECORD = [("rtype", 8), ("syndrome", 8), ("qpn", 16), ("psn", 24), ("rsvd_p", 8), ("msn", 24),
          ("rsvd0", 8), ("bth_opcode", 8), ("rsvd1", 24), ("addr", 64), ("length", 32), ("lkey", 32)]
ACK = [("bth_opcode", 8), ("syndrome", 8), ("psn", 24), ("qpn", 10), ("is_rd_rsp", 1)]
BUILD = [("lkey", 32), ("length", 32), ("addr", 64), ("syndrome", 8), ("msn", 24), ("psn", 24),
         ("qpn", 10), ("is_read", 1)]


def pack(layout, fields):
    value, shift = 0, 0
    for name, width in layout:
        value |= (fields.get(name, 0) & ((1 << width) - 1)) << shift
        shift += width
    return value


def unpack(layout, value):
    fields, shift = {}, 0
    for name, width in layout:
        fields[name] = (value >> shift) & ((1 << width) - 1)
        shift += width
    return fields


def random_record(rng, rtype):
    record = {name: rng.getrandbits(width) for name, width in RECORD}
    record["rtype"] = rtype
    return record


def expected_output(record):
    """The channel and fields a record leaves on, from the record layout."""
    if record["rtype"] in ACK_TYPES:
        return "ack", {
            "bth_opcode": record["bth_opcode"],
            "syndrome": record["syndrome"],
            "psn": record["psn"],
            "qpn": record["qpn"] & 0x3FF,
            "is_rd_rsp": int(record["rtype"] == REC_READ_RSP),
        }
    if record["rtype"] in BUILD_TYPES:
        return "build", {
            "lkey": record["lkey"],
            "length": record["length"],
            "addr": record["addr"],
            "syndrome": record["syndrome"],
            "msn": record["msn"],
            "psn": record["psn"],
            "qpn": record["qpn"] & 0x3FF,
            "is_read": int(record["rtype"] == REC_BUILD_RD),
        }
    return "drop", None


# -----------------------------------------------------------------------------
# Environment: record source, retransmit queue and response queue models
# -----------------------------------------------------------------------------


class DemuxEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.source = deque()
        self.expected = deque()
        self.response_queue = 0
        self.in_flight = 0
        self.accepted = []
        self.builds_out = 0
        self.acks_out = 0
        self.drops = 0
        self.ack_ready = lambda cycle: True
        self.pop = lambda cycle: False
        self.reset_cycles = 0
        self.release_cycle = None
        self.first_inputs = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        dut.rec_tvalid.value = 0
        dut.rec_tdata.value = 0
        dut.ack_ready.value = 0
        dut.build_ready.value = 0
        dut.rsp_free.value = RSP_QUEUE
        cocotb.start_soon(self.run())
        await self.reset(4)

    async def reset(self, cycles, first_inputs=None):
        self.first_inputs = first_inputs
        self.reset_cycles = cycles
        await self.until(lambda: self.reset_cycles == 0, cycles + 4, "reset release")

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if self.reset_cycles:
                dut.rst_n.value = 0
                dut.rec_tvalid.value = 0
                self.reset_cycles -= 1
                if not self.reset_cycles:
                    self.source.clear()
                    self.expected.clear()
                    self.response_queue = 0
                    self.in_flight = 0
                    self.release_cycle = cycle + 1
                    if self.first_inputs is not None:
                        self.first_inputs()
                continue
            dut.rst_n.value = 1
            if self.source:
                dut.rec_tvalid.value = 1
                dut.rec_tdata.value = pack(RECORD, self.source[0])
            else:
                dut.rec_tvalid.value = 0
            ack_ready = bool(self.ack_ready(cycle))
            build_ready = self.response_queue < RSP_QUEUE
            dut.ack_ready.value = int(ack_ready)
            dut.build_ready.value = int(build_ready)
            dut.rsp_free.value = RSP_QUEUE - self.response_queue
            await ReadOnly()
            self.sample(cycle, ack_ready, build_ready)

    def sample(self, cycle, ack_ready, build_ready):
        dut = self.dut
        if self.source and int(dut.rec_tready.value):
            record = self.source.popleft()
            self.accepted.append((cycle, record["rtype"]))
            channel, fields = expected_output(record)
            self.expected.append((channel, fields))
            if channel == "build":
                self.in_flight += 1

        outputs = []
        if int(dut.ack_valid.value) and ack_ready:
            outputs.append(("ack", unpack(ACK, int(dut.ack.value))))
        if int(dut.build_valid.value) and build_ready:
            outputs.append(("build", unpack(BUILD, int(dut.build.value))))
        if int(dut.ev_rec_drop.value):
            outputs.append(("drop", None))
        assert len(outputs) <= 1, f"cycle {cycle}: {len(outputs)} outputs in one cycle"
        for channel, fields in outputs:
            assert self.expected, f"cycle {cycle}: {channel} output without a record"
            want_channel, want_fields = self.expected.popleft()
            assert channel == want_channel, f"cycle {cycle}: record left on {channel}, expected {want_channel}"
            assert fields == want_fields, f"cycle {cycle}: {channel} fields {fields}, expected {want_fields}"
            if channel == "build":
                self.in_flight -= 1
                self.response_queue += 1
                self.builds_out += 1
            elif channel == "ack":
                self.acks_out += 1
            else:
                self.drops += 1

        if self.response_queue and self.pop(cycle):
            self.response_queue -= 1

        # the rule: queued and in-flight build commands never exceed the queue
        assert self.response_queue + self.in_flight <= RSP_QUEUE, (
            f"cycle {cycle}: {self.response_queue} queued and {self.in_flight} in flight "
            f"against {RSP_QUEUE} entries"
        )

    def send(self, rtype):
        self.source.append(random_record(self.rng, rtype))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        assert condition(), f"timed out after {limit} cycles waiting for {what}"

    def drained(self):
        return not self.source and not self.expected


async def make_env(dut, seed):
    env = DemuxEnv(dut, seed)
    await env.start()
    return env


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_full_queue(dut):
    """Build commands stop at the queue depth, ACK records pass a full queue, one more build waits."""
    env = await make_env(dut, 1)
    for _ in range(RSP_QUEUE):
        env.send(env.rng.choice(BUILD_TYPES))
    await env.until(lambda: env.response_queue == RSP_QUEUE, 400, "a full response queue")

    for _ in range(20):
        env.send(env.rng.choice(ACK_TYPES))
    await env.until(env.drained, 100, "ACK records past a full queue")

    env.send(REC_BUILD_ACK)
    env.send(REC_ACK)
    await env.cycles(300)
    assert len(env.source) == 2 and env.in_flight == 0, "a build command was taken with the queue full"

    # one entry frees: the waiting command and the ACK behind it pass
    env.pop = lambda cycle: True
    await env.cycles(1)
    env.pop = lambda cycle: False
    await env.until(env.drained, 20, "the waiting command after a free entry")
    assert env.response_queue == RSP_QUEUE


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_held_commands_count(dut):
    """With room for one or two, only that many build commands are taken, whatever the gaps."""
    env = await make_env(dut, 2)
    for room in (1, 2, 3):
        for gap in (0, 1, 3):
            env.pop = lambda cycle: True
            await env.until(lambda: env.response_queue == 0, 200, "an empty queue")
            env.pop = lambda cycle: False
            for _ in range(RSP_QUEUE - room):
                env.send(REC_BUILD_RD)
            await env.until(env.drained, 400, "the queue to fill")
            for _ in range(room + 2):
                env.send(REC_BUILD_ACK)
                await env.cycles(gap)
            await env.cycles(100)
            assert env.response_queue == RSP_QUEUE and len(env.source) == 2, (
                f"room {room} gap {gap}: {env.response_queue} queued, {len(env.source)} waiting"
            )
            env.pop = lambda cycle: True
            await env.until(env.drained, 100, "the waiting commands")
    env.pop = lambda cycle: True
    await env.until(lambda: env.response_queue == 0, 200, "an empty queue")


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_random_traffic(dut):
    """Mixed records, unknown types, ACK backpressure and a slow response queue, in order."""
    env = await make_env(dut, 3)
    env.ack_ready = lambda cycle: env.rng.random() < 0.6
    for phase in range(4):
        pop_rate = (0.05, 0.3, 0.9, 0.5)[phase]
        env.pop = lambda cycle, rate=pop_rate: env.rng.random() < rate
        for _ in range(3000):
            roll = env.rng.random()
            if len(env.source) < 8 and roll < 0.7:
                if roll < 0.3:
                    env.send(env.rng.choice(BUILD_TYPES))
                elif roll < 0.65:
                    env.send(env.rng.choice(ACK_TYPES))
                else:
                    env.send(env.rng.choice((0, 5, 6, 0x80, 0xFF)))
            await env.cycles(1)
        env.pop = lambda cycle: True
        await env.until(env.drained, 5000, "traffic to drain")
    dut._log.info("%d ACK records, %d build commands, %d dropped", env.acks_out, env.builds_out, env.drops)
    assert env.acks_out > 1000 and env.builds_out > 1000 and env.drops > 100


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ready_from_registers(dut):
    """tready does not follow tdata or tvalid within a cycle, with and without room for a build."""
    env = await make_env(dut, 5)
    env.ack_ready = lambda cycle: env.rng.random() < 0.7
    probes = [pack(RECORD, random_record(env.rng, rtype)) for rtype in (REC_ACK, REC_BUILD_ACK, REC_BUILD_RD, 0x80)]
    checked = 0
    for phase in range(2):
        # the second phase keeps the response queue nearly full, so room comes and goes
        env.pop = (lambda cycle: True) if phase == 0 else (lambda cycle: env.rng.random() < 0.1)
        for _ in range(600):
            if len(env.source) < 4:
                env.send(env.rng.choice(BUILD_TYPES + ACK_TYPES))
            await RisingEdge(dut.clk)
            await Timer(PERIOD_PS // 4, unit="ps")
            valid = int(dut.rec_tvalid.value)
            data = int(dut.rec_tdata.value)
            seen = set()
            for probe_valid in (0, 1):
                for probe in probes:
                    dut.rec_tvalid.value = probe_valid
                    dut.rec_tdata.value = probe
                    await Timer(1, unit="ps")
                    seen.add(int(dut.rec_tready.value))
            dut.rec_tvalid.value = valid
            dut.rec_tdata.value = data
            await Timer(1, unit="ps")
            seen.add(int(dut.rec_tready.value))
            assert len(seen) == 1, f"cycle {env.cycle}: tready follows the offered record"
            checked += 1
        env.pop = lambda cycle: True
        await env.until(env.drained, 2000, "traffic to drain")
    dut._log.info("tready checked against the offered record in %d cycles", checked)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_back_to_back(dut):
    """With no queue full, one record is taken per cycle whatever the types, and with the
    response queue full an ACK record is taken one cycle after it is first offered."""
    env = await make_env(dut, 6)
    env.pop = lambda cycle: True
    await env.cycles(2)
    start = len(env.accepted)
    for _ in range(200):
        env.send(env.rng.choice(BUILD_TYPES + ACK_TYPES + (0, 0x80)))
    await env.until(env.drained, 400, "a mixed burst")
    cycles = [cycle for cycle, _ in env.accepted[start:]]
    assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), "a gap in a burst with no queue full"

    env.pop = lambda cycle: False
    for _ in range(RSP_QUEUE):
        env.send(REC_BUILD_RD)
    await env.until(env.drained, 400, "a full response queue")
    start = len(env.accepted)
    for _ in range(20):
        env.send(env.rng.choice(ACK_TYPES))
    offered = env.cycle + 1
    await env.until(env.drained, 100, "ACK records past a full queue")
    cycles = [cycle for cycle, _ in env.accepted[start:]]
    assert cycles == list(range(offered + 1, offered + 41, 2)), f"ACK records taken at {cycles}, offered from {offered}"
    env.pop = lambda cycle: True
    await env.until(lambda: env.response_queue == 0, 200, "an empty queue")


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reset(dut):
    """A reset in mid-traffic drops held records, and a record offered after it waits a cycle."""
    env = await make_env(dut, 4)
    env.ack_ready = lambda cycle: False
    for _ in range(6):
        env.send(REC_ACK)
    await env.cycles(20)
    await env.reset(3, lambda: env.send(REC_BUILD_ACK))
    env.ack_ready = lambda cycle: True
    await env.until(env.drained, 50, "the first record after reset")
    first = env.accepted[-1]
    assert first[1] == REC_BUILD_ACK and first[0] == env.release_cycle + 1, (
        f"first record taken at cycle {first[0]}, release at {env.release_cycle}"
    )
    await env.cycles(4)
    await ReadOnly()
    assert not int(dut.active.value)
