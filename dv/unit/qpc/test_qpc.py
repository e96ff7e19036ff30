# =============================================================================
# test_qpc.py : QP context store forwarding and arbitration
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

TOPLEVEL = "lyr_qpc_store"
SOURCES = ["rtl/lyr_pkg.sv", "rtl/lyr_ram_1p.sv", "rtl/lyr_qpc_store.sv"]

# -----------------------------------------------------------------------------
# Layout and constants
# -----------------------------------------------------------------------------

OP_READ = 0
OP_WRITE = 1
OP_CHECKOUT = 2
OP_CHECKIN = 3
OP_NAMES = {OP_READ: "READ", OP_WRITE: "WRITE", OP_CHECKOUT: "CHECKOUT", OP_CHECKIN: "CHECKIN"}

CLIENTS = 4
ENTRIES = 8
QPN_W = 10
WORD_W = 512
SEND_LO = 379
SEND_MASK = ((1 << WORD_W) - 1) ^ ((1 << SEND_LO) - 1)
WORD_MASK = (1 << WORD_W) - 1

# halves of the word that a write replaces, one RAM lane each
PART_ALL = 0
PART_SEND = 1
PART_STATE = 2
STATE_HALF = (1 << (WORD_W // 2)) - 1
SEND_HALF = WORD_MASK ^ STATE_HALF
PART_MASKS = {PART_ALL: WORD_MASK, PART_SEND: SEND_HALF, PART_STATE: STATE_HALF}

CLIENT_SEG = 0
CLIENT_CHECKIN = 1
CLIENT_RTX = 2
CLIENT_REGS = 3

PERIOD_PS = 1740


def pack_req(op, qpn, wdata, part=PART_ALL):
    return (part << (2 + QPN_W + WORD_W)) | (op << (QPN_W + WORD_W)) | (qpn << WORD_W) | (wdata & WORD_MASK)


def unpack_rsp(value):
    return (value >> WORD_W) & ((1 << QPN_W) - 1), value & WORD_MASK


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------


class StoreModel:
    """Architectural view of the store: one word per QP, served in acceptance order."""

    def __init__(self):
        self.mem = {}
        self.checked_out = set()
        self.accesses = 0

    def apply(self, op, qpn, wdata, part=PART_ALL):
        """Apply an accepted request and return the expected read word, or None."""
        held = qpn in self.checked_out
        if op == OP_READ:
            if not held:
                self.accesses += 1
            return self.mem[qpn]
        if op == OP_CHECKOUT:
            assert not held, f"test issued a second checkout of QP {qpn}"
            assert len(self.checked_out) < ENTRIES, "checkout accepted with every entry in use"
            self.accesses += 1
            self.checked_out.add(qpn)
            return self.mem[qpn]
        if op == OP_WRITE:
            self.accesses += 1
            lanes = PART_MASKS[part]
            self.mem[qpn] = (wdata & lanes) | (self.mem.get(qpn, 0) & ~lanes & WORD_MASK)
            return None
        assert held, f"test issued a check-in of QP {qpn} that is not checked out"
        self.accesses += 1
        self.mem[qpn] = (wdata & SEND_MASK) | (self.mem[qpn] & ~SEND_MASK & WORD_MASK)
        self.checked_out.discard(qpn)
        return None


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = StoreModel()
        self.queues = [deque() for _ in range(CLIENTS)]
        self.expect = [deque() for _ in range(CLIENTS)]
        self.driving = [None] * CLIENTS
        self.ram_pulses = 0
        self.cycle = 0
        self.accepted = 0
        self.accept_log = []
        self.responses = 0
        self.on_response = None
        self.on_accept = None
        self.stalls = 0
        self.hits = 0
        self.in_reset = False
        self.release_cycle = 0
        self.pending = ([], [None] * CLIENTS, 0)
        self.errors = []

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            assert condition, f"cycle {self.cycle}: {message}"

    async def reset(self, cycles=4):
        """Hold reset with every client requesting, then release."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        self.pending = ([], [None] * CLIENTS, 0)
        self.in_reset = True
        dut.rst_n.value = 0
        dut.req_valid.value = (1 << CLIENTS) - 1
        for c in range(CLIENTS):
            dut.req[c].value = pack_req(OP_WRITE, c, 0)
        for _ in range(cycles):
            await ReadOnly()
            self.check(int(dut.req_ready.value) == 0, "req_ready high during reset")
            await RisingEdge(dut.clk)
            self.cycle += 1
        dut.req_valid.value = 0
        dut.rst_n.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle
        self.ram_pulses = 0
        self.model.accesses = 0
        self.drive()

    def drive(self):
        dut = self.dut
        valid = 0
        for c in range(CLIENTS):
            if self.driving[c] is None and self.queues[c]:
                head = self.queues[c][0]
                if head["at"] <= self.cycle:
                    self.driving[c] = self.queues[c].popleft()
            if self.driving[c] is not None:
                request = self.driving[c]
                valid |= 1 << c
                dut.req[c].value = pack_req(request["op"], request["qpn"], request["wdata"], request["part"])
        dut.req_valid.value = valid

    def sample(self):
        """Read the handshake and outputs in the settled phase of the cycle."""
        dut = self.dut
        ready = int(dut.req_ready.value)
        valid = int(dut.req_valid.value)
        taken = []
        for c in range(CLIENTS):
            if (valid >> c) & 1 and (ready >> c) & 1:
                taken.append(c)
        self.check(len(taken) <= 1, f"clients {taken} accepted together")
        if int(dut.stall.value):
            self.stalls += 1
        rsp_valid = int(dut.rsp_valid.value)
        rsp = [int(dut.rsp[c].value) if (rsp_valid >> c) & 1 else None for c in range(CLIENTS)]
        ram = int(dut.ram_access.value)
        return taken, rsp, ram

    def commit(self, taken, rsp, ram):
        """Apply what happened at the clock edge that just passed."""
        for c in taken:
            request = self.driving[c]
            self.driving[c] = None
            self.accepted += 1
            self.accept_log.append(self.cycle)
            if request["op"] in (OP_READ, OP_CHECKOUT) and request["qpn"] in self.model.checked_out:
                self.hits += 1
            expected = self.model.apply(request["op"], request["qpn"], request["wdata"], request["part"])
            if expected is not None:
                self.expect[c].append((request, expected))
            if self.on_accept:
                self.on_accept(c, request)
        for c in range(CLIENTS):
            if rsp[c] is None:
                continue
            self.responses += 1
            self.check(len(self.expect[c]) > 0, f"client {c} response with no request")
            request, expected = self.expect[c].popleft()
            qpn, data = unpack_rsp(rsp[c])
            self.check(qpn == request["qpn"], f"client {c} response for QP {qpn}, expected {request['qpn']}")
            self.check(
                data == expected,
                f"client {c} {OP_NAMES[request['op']]} QP {qpn}: got {data:#x} expected {expected:#x}",
            )
            if self.on_response:
                self.on_response(c, request, data)
        self.ram_pulses += ram

    async def run(self, cycles, stop=None):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.commit(*self.pending)
            self.drive()
            await ReadOnly()
            self.pending = self.sample()
            if stop and stop():
                break

    def idle(self):
        return (
            all(not q for q in self.queues)
            and all(d is None for d in self.driving)
            and all(not e for e in self.expect)
        )

    async def drain(self, limit=200):
        await self.run(limit, stop=self.idle)
        await self.run(4)
        self.check(self.idle(), "requests or responses still pending after drain")
        self.check(self.ram_pulses == self.model.accesses,
                   f"RAM accesses {self.ram_pulses}, model {self.model.accesses}")

    def push(self, client, op, qpn, wdata=0, delay=0, part=PART_ALL):
        self.queues[client].append({"op": op, "qpn": qpn, "wdata": wdata, "at": self.cycle + delay, "part": part})


def random_word(rng):
    return rng.getrandbits(WORD_W)


async def start(dut, seed):
    dut.rst_n.value = 0
    dut.req_valid.value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
    bench = Bench(dut, random.Random(seed))
    await bench.reset()
    return bench


async def preload(bench, qpns):
    for qpn in qpns:
        bench.push(CLIENT_REGS, OP_WRITE, qpn, random_word(bench.rng))
    await bench.drain(2 * len(qpns) + 50)


# -----------------------------------------------------------------------------
# Random traffic on all four clients
# -----------------------------------------------------------------------------


class Traffic:
    """Segmenter-like checkout and check-in pairs, plus random reads and writes."""

    def __init__(self, bench, qpns, checkout_share=0.6, rtx_rate=0.15, regs_rate=0.1, parts=False):
        self.bench = bench
        self.parts = parts
        self.rng = bench.rng
        self.qpns = list(qpns)
        self.owned = set()
        self.checkout_share = checkout_share
        self.rtx_rate = rtx_rate
        self.regs_rate = regs_rate
        self.checkouts = 0
        self.checkins = 0
        bench.on_response = self.response
        bench.on_accept = self.accept

    def response(self, client, request, data):
        if client == CLIENT_SEG and request["op"] == OP_CHECKOUT:
            send = random_word(self.rng) & SEND_MASK
            self.bench.push(CLIENT_CHECKIN, OP_CHECKIN, request["qpn"], send, delay=self.rng.randint(0, 12))

    def accept(self, client, request):
        if request["op"] == OP_CHECKOUT:
            self.checkouts += 1
        if request["op"] == OP_CHECKIN:
            self.checkins += 1
            self.owned.discard(request["qpn"])

    def tick(self):
        bench = self.bench
        rng = self.rng
        if not bench.queues[CLIENT_SEG] and bench.driving[CLIENT_SEG] is None and rng.random() < 0.7:
            free = [q for q in self.qpns if q not in self.owned]
            if free and rng.random() < self.checkout_share:
                qpn = rng.choice(free)
                self.owned.add(qpn)
                bench.push(CLIENT_SEG, OP_CHECKOUT, qpn)
            else:
                bench.push(CLIENT_SEG, OP_READ, rng.choice(self.qpns))
        for client, rate in ((CLIENT_RTX, self.rtx_rate), (CLIENT_REGS, self.regs_rate)):
            if len(bench.queues[client]) < 2 and rng.random() < rate:
                op = OP_WRITE if rng.random() < 0.4 else OP_READ
                part = PART_ALL
                if self.parts and op == OP_WRITE:
                    part = rng.choice((PART_ALL, PART_SEND if client == CLIENT_RTX else PART_STATE))
                bench.push(client, op, rng.choice(self.qpns), random_word(rng), part=part)

    async def run(self, cycles):
        for _ in range(cycles):
            self.tick()
            await self.bench.run(1)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_forwarding_random(dut):
    """QP context store forwarding: all four clients on a few QPs."""
    bench = await start(dut, 11)
    qpns = [3, 5, 64, 65, 200, 511, 512, 700, 1023, 0, 17, 18]
    await preload(bench, qpns)
    traffic = Traffic(bench, qpns)
    await traffic.run(6000)
    traffic.checkout_share = 0.0
    await bench.drain(400)
    dut._log.info(
        "accepted %d, responses %d, checkouts %d, check-ins %d, entry hits %d, fill stalls %d, RAM %d",
        bench.accepted, bench.responses, traffic.checkouts, traffic.checkins,
        bench.hits, bench.stalls, bench.ram_pulses,
    )
    assert traffic.checkouts == traffic.checkins
    assert traffic.checkouts > 500
    assert bench.hits > 200, "too few reads met a checked-out QP"
    assert bench.stalls > 10, "the fill hazard was not exercised"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_forwarding_crowded(dut):
    """Nine QPs for eight entries, heavy writes from the retransmit and register clients."""
    bench = await start(dut, 12)
    qpns = list(range(40, 49))
    await preload(bench, qpns)
    traffic = Traffic(bench, qpns, checkout_share=0.9, rtx_rate=0.4, regs_rate=0.4)
    await traffic.run(5000)
    traffic.checkout_share = 0.0
    await bench.drain(400)
    assert traffic.checkouts == traffic.checkins
    assert bench.stalls > 10


# -----------------------------------------------------------------------------
# Directed cases
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_hazards_directed(dut):
    """Back-to-back requests on one QP in every order that meets a fill or a check-in."""
    bench = await start(dut, 13)
    qpn = 77
    await preload(bench, [qpn, 78])
    rng = bench.rng

    # every client request at each offset after a checkout, then the check-in
    for offset in range(0, 5):
        for client, op in ((CLIENT_RTX, OP_READ), (CLIENT_REGS, OP_WRITE), (CLIENT_SEG, OP_READ),
                           (CLIENT_RTX, OP_WRITE), (CLIENT_REGS, OP_READ)):
            bench.push(CLIENT_SEG, OP_CHECKOUT, qpn)
            if client == CLIENT_SEG:
                bench.push(client, op, qpn, random_word(rng))
            else:
                bench.push(client, op, qpn, random_word(rng), delay=offset)
            await bench.run(offset + 6)
            bench.push(CLIENT_CHECKIN, OP_CHECKIN, qpn, random_word(rng) & SEND_MASK)
            bench.push(CLIENT_RTX, OP_READ, qpn, delay=offset)
            bench.push(CLIENT_SEG, OP_READ, qpn, delay=offset)
            await bench.drain()

    # check-in, then an immediate checkout of the same QP (R15)
    for _ in range(8):
        bench.push(CLIENT_SEG, OP_CHECKOUT, qpn)
        await bench.drain()
        bench.push(CLIENT_CHECKIN, OP_CHECKIN, qpn, random_word(rng) & SEND_MASK)
        bench.push(CLIENT_SEG, OP_CHECKOUT, qpn, delay=1)
        await bench.drain()
        bench.push(CLIENT_CHECKIN, OP_CHECKIN, qpn, random_word(rng) & SEND_MASK)
        await bench.drain()
    assert bench.stalls > 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_checkout_full(dut):
    """A ninth checkout waits, while reads on every client keep flowing."""
    bench = await start(dut, 14)
    qpns = list(range(100, 110))
    await preload(bench, qpns)
    for qpn in qpns[:8]:
        bench.push(CLIENT_SEG, OP_CHECKOUT, qpn)
    await bench.drain()
    assert len(bench.model.checked_out) == 8

    bench.push(CLIENT_SEG, OP_CHECKOUT, qpns[8])
    for qpn in qpns:
        bench.push(CLIENT_RTX, OP_READ, qpn)
        bench.push(CLIENT_REGS, OP_READ, qpn)
    await bench.run(40)
    assert bench.driving[CLIENT_SEG] is not None, "ninth checkout was accepted"
    assert not bench.queues[CLIENT_RTX] and bench.driving[CLIENT_RTX] is None
    assert not bench.queues[CLIENT_REGS] and bench.driving[CLIENT_REGS] is None

    bench.push(CLIENT_CHECKIN, OP_CHECKIN, qpns[3], random_word(bench.rng) & SEND_MASK)
    await bench.drain()
    assert qpns[8] in bench.model.checked_out
    for qpn in list(bench.model.checked_out):
        bench.push(CLIENT_CHECKIN, OP_CHECKIN, qpn, random_word(bench.rng) & SEND_MASK)
    await bench.drain()
    assert not bench.model.checked_out


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_issue_rate(dut):
    """One request per cycle, and a checkout every two cycles beside check-ins."""
    bench = await start(dut, 15)
    qpns = list(range(256, 512))
    await preload(bench, qpns)

    # back-to-back reads
    first = bench.accepted
    start_cycle = bench.cycle
    for qpn in qpns:
        bench.push(CLIENT_SEG, OP_READ, qpn)
    await bench.drain(600)
    reads = bench.accept_log[first:]
    span = reads[-1] - reads[0] + 1
    dut._log.info("%d reads accepted over %d cycles", len(reads), span)
    assert span == len(qpns), f"reads took {span} cycles"
    assert bench.cycle > start_cycle

    # checkout stream with check-ins three cycles after each response
    bench.on_response = lambda c, r, d: bench.push(
        CLIENT_CHECKIN, OP_CHECKIN, r["qpn"], random_word(bench.rng) & SEND_MASK, delay=3
    ) if r["op"] == OP_CHECKOUT else None
    checkouts = []
    bench.on_accept = lambda c, r: checkouts.append(bench.cycle) if r["op"] == OP_CHECKOUT else None
    for index, qpn in enumerate(qpns[:128]):
        bench.push(CLIENT_SEG, OP_CHECKOUT, qpn, delay=2 * index)
    await bench.drain(1000)
    gaps = [b - a for a, b in zip(checkouts, checkouts[1:])]
    dut._log.info("checkout gaps: max %d, mean %.2f", max(gaps), sum(gaps) / len(gaps))
    assert max(gaps) <= 3, f"a checkout waited more than one cycle: gaps {gaps}"
    assert sum(gaps) <= 2 * len(gaps) + 2, f"checkout rate below one in two cycles: gaps {gaps}"


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset with requests in flight, then an access in the first cycle after release."""
    bench = await start(dut, 16)
    qpns = [1, 2, 3, 4, 900, 901]
    await preload(bench, qpns)
    traffic = Traffic(bench, qpns, rtx_rate=0.3, regs_rate=0.3)
    for round_index in range(3):
        await traffic.run(300 + 37 * round_index)

        # the design discards every request in flight, and so does the bench
        for c in range(CLIENTS):
            bench.queues[c].clear()
            bench.expect[c].clear()
            bench.driving[c] = None
        traffic.owned.clear()
        bench.model.checked_out.clear()

        # RAM words written just before reset are unknown, so every QP is written again,
        # starting in the first cycle after release
        for client in (CLIENT_REGS, CLIENT_RTX):
            for qpn in qpns[client - CLIENT_RTX::2]:
                bench.push(client, OP_WRITE, qpn, random_word(bench.rng))
        await bench.reset(3 + round_index)
        first = bench.accepted
        await bench.drain()
        # ready rises one cycle after release
        assert bench.accept_log[first] == bench.release_cycle + 2
        for qpn in qpns:
            bench.push(CLIENT_SEG, OP_READ, qpn)
        await bench.drain()
    await traffic.run(500)
    traffic.checkout_share = 0.0
    await bench.drain(400)


# -----------------------------------------------------------------------------
# Writes of one half
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_lane_writes(dut):
    """A write of one half replaces that half in the RAM and leaves the other, in one access."""
    bench = await start(dut, 21)
    qpns = [0, 9, 255, 256, 511, 767, 1023]
    await preload(bench, qpns)
    rng = bench.rng

    for qpn in qpns:
        before = bench.model.mem[qpn]
        for client, part in ((CLIENT_RTX, PART_SEND), (CLIENT_REGS, PART_STATE),
                             (CLIENT_REGS, PART_SEND), (CLIENT_RTX, PART_STATE)):
            accesses = bench.ram_pulses
            bench.push(client, OP_WRITE, qpn, random_word(rng), part=part)
            await bench.drain()
            assert bench.ram_pulses == accesses + 1, "a write of one half took more than one RAM access"
            bench.push(CLIENT_SEG, OP_READ, qpn)
            bench.push(CLIENT_RTX, OP_READ, qpn)
            await bench.drain()
        word = bench.model.mem[qpn]
        assert word != before

    # back to back, the two halves from two clients, then the whole word
    for qpn in qpns:
        send, state, whole = random_word(rng), random_word(rng), random_word(rng)
        bench.push(CLIENT_RTX, OP_WRITE, qpn, send, part=PART_SEND)
        bench.push(CLIENT_REGS, OP_WRITE, qpn, state, part=PART_STATE)
        bench.push(CLIENT_SEG, OP_READ, qpn, delay=2)
        await bench.drain()
        assert bench.model.mem[qpn] == (send & SEND_HALF) | (state & STATE_HALF)
        bench.push(CLIENT_REGS, OP_WRITE, qpn, whole, part=PART_ALL)
        bench.push(CLIENT_SEG, OP_READ, qpn, delay=1)
        await bench.drain()
        assert bench.model.mem[qpn] == whole


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_lane_forwarding(dut):
    """A write of one half to a checked-out QP updates only that half of its entry,
    at every offset from the checkout, and the check-in keeps the other half."""
    bench = await start(dut, 22)
    qpn = 300
    await preload(bench, [qpn, 301])
    rng = bench.rng

    for offset in range(0, 5):
        for client, part in ((CLIENT_RTX, PART_SEND), (CLIENT_REGS, PART_STATE),
                             (CLIENT_RTX, PART_STATE), (CLIENT_REGS, PART_SEND), (CLIENT_RTX, PART_ALL)):
            bench.push(CLIENT_SEG, OP_CHECKOUT, qpn)
            bench.push(client, OP_WRITE, qpn, random_word(rng), delay=offset, part=part)
            await bench.run(offset + 6)

            # reads served from the entry
            bench.push(CLIENT_RTX, OP_READ, qpn)
            bench.push(CLIENT_REGS, OP_READ, qpn)
            bench.push(CLIENT_SEG, OP_READ, qpn)
            await bench.drain()
            assert qpn in bench.model.checked_out

            # a second write of the other half while still checked out
            other = PART_STATE if part == PART_SEND else PART_SEND
            bench.push(client, OP_WRITE, qpn, random_word(rng), part=other)
            bench.push(CLIENT_SEG, OP_READ, qpn, delay=1)
            await bench.drain()

            bench.push(CLIENT_CHECKIN, OP_CHECKIN, qpn, random_word(rng) & SEND_MASK)
            bench.push(CLIENT_RTX, OP_READ, qpn, delay=offset)
            bench.push(CLIENT_SEG, OP_READ, qpn, delay=offset)
            await bench.drain()
    assert bench.hits > 20


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_lanes_random(dut):
    """Random traffic in which the retransmit client writes the send half and the
    register client the state half, beside whole-word writes."""
    bench = await start(dut, 23)
    qpns = list(range(60, 70)) + [1023]
    await preload(bench, qpns)
    traffic = Traffic(bench, qpns, checkout_share=0.8, rtx_rate=0.35, regs_rate=0.35, parts=True)
    await traffic.run(5000)
    traffic.checkout_share = 0.0
    await bench.drain(400)
    assert traffic.checkouts == traffic.checkins
    assert bench.hits > 100
