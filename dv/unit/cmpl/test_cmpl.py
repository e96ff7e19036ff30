# =============================================================================
# test_cmpl.py : completion writer and AXI master against host memory
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam

TOPLEVEL = "tb_cmpl"
SOURCES = [
    "rtl/lyr_pkg.sv",
    "rtl/lyr_skid.sv",
    "rtl/lyr_cmpl_writer.sv",
    "rtl/lyr_axi_master.sv",
    "dv/unit/cmpl/tb_cmpl.sv",
]

SEED = 20261221
CLOCK_PS = 1740
MEMORY_SIZE = 1 << 22
CQE_BYTES = 32
WQE_ID_BASE = 32


# -----------------------------------------------------------------------------
# Host side
# -----------------------------------------------------------------------------


class CompletionQueue:
    """Software view of one CQ: where the next CQE goes and which phase it has."""

    def __init__(self, cqn, base, log_size):
        self.cqn = cqn
        self.base = base
        self.size = 1 << log_size
        self.ci = 0
        self.phase = 1
        self.issued = 0
        self.expected = deque()
        self.consumed = 0

    def next_address(self):
        address = self.base + CQE_BYTES * (self.issued % self.size)
        self.issued += 1
        return address


def random_completion(rng, cqn):
    return {
        "qpn": rng.randrange(1024),
        "cqn": cqn,
        "wqe_idx": rng.randrange(1 << 16),
        "opcode": rng.randrange(3),
        "status": rng.randrange(8),
        "syndrome": rng.randrange(256),
    }


def expected_cqe(completion, phase):
    entry = bytearray(CQE_BYTES)
    entry[0:2] = completion["wqe_idx"].to_bytes(2, "little")
    entry[2:4] = completion["qpn"].to_bytes(2, "little")
    entry[4] = completion["opcode"]
    entry[5] = completion["status"]
    entry[6] = completion["syndrome"]
    entry[31] = phase << 7
    return bytes(entry)


def random_pauses(rng, probability):
    while True:
        yield rng.random() < probability


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False, size=MEMORY_SIZE)
        self.queues = {}
        self.aw_log = []
        self.stall_cycles = 0

    async def start(self):
        dut = self.dut
        for name in (
            "cmpl_valid",
            "cmpl_qpn",
            "cmpl_cqn",
            "cmpl_wqe_idx",
            "cmpl_opcode",
            "cmpl_status",
            "cmpl_syndrome",
            "cq_cfg_valid",
            "cq_cfg_cqn",
            "cq_cfg_base",
            "cq_cfg_log_size",
            "cq_ci_valid",
            "cq_ci_cqn",
            "cq_ci_value",
            "dma_ar_valid",
            "dma_ar_id",
            "dma_ar_addr",
            "dma_ar_len",
            "dma_ar_user",
            "dma_r_ready",
            "wqe_ar_valid",
            "wqe_ar_id",
            "wqe_ar_addr",
            "wqe_ar_len",
            "wqe_r_ready",
        ):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        cocotb.start_soon(self.monitor_writes())

    def backpressure(self, probability):
        for channel in (self.ram.write_if.aw_channel, self.ram.write_if.w_channel, self.ram.write_if.b_channel):
            channel.set_pause_generator(random_pauses(self.rng, probability))
        for channel in (self.ram.read_if.ar_channel, self.ram.read_if.r_channel):
            channel.set_pause_generator(random_pauses(self.rng, probability))

    # ------------------------------------------------------------------- CQ setup

    async def configure(self, cqn, base, log_size):
        dut = self.dut
        self.ram.write(base, bytes(CQE_BYTES << log_size))
        await RisingEdge(dut.clk)
        dut.cq_cfg_valid.value = 1
        dut.cq_cfg_cqn.value = cqn
        dut.cq_cfg_base.value = base
        dut.cq_cfg_log_size.value = log_size
        await RisingEdge(dut.clk)
        dut.cq_cfg_valid.value = 0
        self.queues[cqn] = CompletionQueue(cqn, base, log_size)

    async def write_ci(self, queue):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.cq_ci_valid.value = 1
        dut.cq_ci_cqn.value = queue.cqn
        dut.cq_ci_value.value = queue.ci & 0xFFFF
        await RisingEdge(dut.clk)
        dut.cq_ci_valid.value = 0

    # --------------------------------------------------------------- completions

    async def send(self, completions, gap_probability):
        dut = self.dut
        index = 0
        valid = False
        while index < len(completions) or valid:
            await RisingEdge(dut.clk)
            if valid and dut.cmpl_ready.value:
                index += 1
                valid = False
            if dut.cq_stall.value:
                self.stall_cycles += 1
            if not valid and index < len(completions) and self.rng.random() >= gap_probability:
                completion = completions[index]
                for field in ("qpn", "cqn", "wqe_idx", "opcode", "status", "syndrome"):
                    getattr(dut, f"cmpl_{field}").value = completion[field]
                valid = True
            dut.cmpl_valid.value = int(valid)

    def expect(self, completion):
        queue = self.queues[completion["cqn"]]
        address = queue.next_address()
        queue.expected.append((completion, address))
        return address

    async def monitor_writes(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_awvalid.value and dut.m_axi_awready.value:
                self.aw_log.append(
                    {
                        "id": dut.m_axi_awid.value.to_unsigned(),
                        "addr": dut.m_axi_awaddr.value.to_unsigned(),
                        "len": dut.m_axi_awlen.value.to_unsigned(),
                        "size": dut.m_axi_awsize.value.to_unsigned(),
                        "burst": dut.m_axi_awburst.value.to_unsigned(),
                        "user": dut.m_axi_awuser.value.to_unsigned(),
                    }
                )
            if dut.m_axi_wvalid.value and dut.m_axi_wready.value:
                assert dut.m_axi_wstrb.value.to_unsigned() == (1 << 32) - 1, "completion write without all strobes"
                assert dut.m_axi_wlast.value, "completion write beat without WLAST"

    # -------------------------------------------------------------- software side

    def poll(self, queue):
        """Consumes every valid CQE of a queue, as driver software would."""
        consumed = 0
        while True:
            address = queue.base + CQE_BYTES * (queue.ci % queue.size)
            entry = self.ram.read(address, CQE_BYTES)
            if entry[31] >> 7 != queue.phase:
                return consumed
            assert queue.expected, f"CQ {queue.cqn}: CQE at {address:#x} that no completion produced"
            completion, expected_address = queue.expected.popleft()
            assert address == expected_address
            assert bytes(entry) == expected_cqe(completion, queue.phase), (
                f"CQ {queue.cqn} index {queue.ci}: {bytes(entry).hex()} != {expected_cqe(completion, queue.phase).hex()}"
            )
            queue.ci += 1
            queue.consumed += 1
            consumed += 1
            if queue.ci % queue.size == 0:
                queue.phase ^= 1

    async def consume(self, period, stop):
        while not stop["done"]:
            await ClockCycles(self.dut.clk, period)
            for queue in self.queues.values():
                if self.poll(queue):
                    await self.write_ci(queue)

    def check_write_shape(self):
        for write in self.aw_log:
            assert write["id"] == 0 and write["len"] == 0 and write["size"] == 5
            assert write["burst"] == 1 and write["user"] == 0
            assert write["addr"] % CQE_BYTES == 0


async def run_completions(bench, completions, gap_probability, poll_period):
    """Sends completions with software consuming them, and returns their CQE addresses in order."""
    addresses = [bench.expect(completion) for completion in completions]
    stop = {"done": False}
    consumer = cocotb.start_soon(bench.consume(poll_period, stop))
    await bench.send(completions, gap_probability)
    for _ in range(4000):
        await RisingEdge(bench.dut.clk)
        if all(queue.consumed == queue.issued for queue in bench.queues.values()):
            break
    stop["done"] = True
    await consumer
    for queue in bench.queues.values():
        assert queue.consumed == queue.issued, f"CQ {queue.cqn}: {queue.consumed} of {queue.issued} completions seen"
    bench.check_write_shape()
    return addresses


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_completions_in_order(dut):
    """Random completions to eight CQs with AXI backpressure and a slow consumer."""
    bench = Bench(dut, SEED)
    await bench.start()
    bench.backpressure(0.3)
    rng = bench.rng
    for cqn in range(8):
        await bench.configure(cqn, 0x10000 * (cqn + 1) + 0x40 * rng.randrange(16), rng.randrange(4, 7))

    completions = []
    while len(completions) < 800:
        cqn = rng.randrange(8)
        completions += [random_completion(rng, cqn) for _ in range(rng.randrange(1, 12))]

    order = await run_completions(bench, completions, 0.2, 60)
    assert [write["addr"] for write in bench.aw_log] == order, "completion writes out of order or misplaced"
    dut._log.info("%d completions, %d cycles with a full CQ", len(completions), bench.stall_cycles)
    assert bench.stall_cycles > 0


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_back_to_back_one_cq(dut):
    """Back-to-back completions to one small CQ, so several advances are in flight across each wrap."""
    bench = Bench(dut, SEED + 1)
    await bench.start()
    await bench.configure(5, 0x4000, 4)
    await bench.configure(6, 0x8000 - 0x20, 5)
    rng = bench.rng
    completions = [random_completion(rng, 5) for _ in range(200)]
    completions += [random_completion(rng, 5 + (i % 2)) for i in range(200)]
    deepest = {"ahead": 0}

    async def watch_ahead():
        while True:
            await RisingEdge(dut.clk)
            if dut.u_cmpl.cap_valid.value:
                deepest["ahead"] = max(deepest["ahead"], dut.u_cmpl.cap_ahead.value.to_unsigned())

    cocotb.start_soon(watch_ahead())
    await run_completions(bench, completions, 0.0, 1)
    dut._log.info("most advances in flight at capture: %d", deepest["ahead"])
    assert deepest["ahead"] >= 3
    dut._log.info("%d completions, %d cycles with a full CQ", len(completions), bench.stall_cycles)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_full_cq_stalls(dut):
    """A full CQ stops completion writes until software moves its consumer index."""
    bench = Bench(dut, SEED + 2)
    await bench.start()
    await bench.configure(3, 0x20000, 4)
    await bench.configure(4, 0x30000, 4)
    queue = bench.queues[3]
    rng = bench.rng
    completions = [random_completion(rng, 3) for _ in range(40)] + [random_completion(rng, 4)]
    for completion in completions:
        bench.expect(completion)
    sender = cocotb.start_soon(bench.send(completions, 0.0))

    # sixteen written, then a stall that holds
    await ClockCycles(dut.clk, 200)
    assert len(bench.aw_log) == 16
    assert dut.cq_stall.value == 1
    assert bench.poll(queue) == 16
    assert len(bench.aw_log) == 16

    # five slots freed, five more written
    queue_ci = queue.ci
    queue.ci = 5
    await bench.write_ci(queue)
    queue.ci = queue_ci
    await ClockCycles(dut.clk, 100)
    assert len(bench.aw_log) == 21
    assert dut.cq_stall.value == 1

    # the rest, the later CQ behind it last
    stop = {"done": False}
    consumer = cocotb.start_soon(bench.consume(3, stop))
    await sender
    for _ in range(1000):
        await RisingEdge(dut.clk)
        if queue.consumed == 40 and bench.queues[4].consumed == 1:
            break
    stop["done"] = True
    await consumer
    assert queue.consumed == 40 and bench.queues[4].consumed == 1
    assert dut.cq_stall.value == 0
    assert bench.aw_log[-1]["addr"] == 0x30000
    pi_phase = dut.cq_pi_phase.value.to_unsigned() >> (17 * 3)
    assert pi_phase & 0xFFFF == 40 and (pi_phase >> 16) & 1 == 1
    bench.check_write_shape()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_read_routing(dut):
    """Payload reads and WQE fetches share AR round robin, and R data returns to the right client."""
    bench = Bench(dut, SEED + 3)
    await bench.start()
    bench.backpressure(0.25)
    rng = bench.rng
    image = bytes(rng.getrandbits(8) for _ in range(1 << 16))
    bench.ram.write(0, image)

    requests = {"dma": deque(), "wqe": deque()}
    for _ in range(150):
        length = rng.randrange(1, 17)
        address = 512 * rng.randrange(128) + 32 * rng.randrange(17 - length)
        requests["dma"].append((rng.randrange(32), address, length - 1, rng.getrandbits(32)))
        length = 2 * rng.randrange(1, 5)
        requests["wqe"].append((WQE_ID_BASE + rng.randrange(4), 256 * rng.randrange(0, 250), length - 1, 0))
    outstanding = {"dma": {}, "wqe": {}}
    received = {"dma": 0, "wqe": 0}
    total_beats = sum(r[2] + 1 for side in requests.values() for r in side)
    both_waiting = {"dma": 0, "wqe": 0}
    accepted_order = []

    async def issue(side):
        valid = False
        while requests[side] or valid:
            await RisingEdge(dut.clk)
            if valid and getattr(dut, f"{side}_ar_ready").value:
                request = requests[side].popleft()
                outstanding[side].setdefault(request[0], deque()).append(request)
                accepted_order.append(side)
                if dut.dma_ar_valid.value and dut.wqe_ar_valid.value:
                    both_waiting[side] += 1
                valid = False
            if not valid and requests[side] and rng.random() < 0.7:
                request = requests[side][0]
                getattr(dut, f"{side}_ar_id").value = request[0]
                getattr(dut, f"{side}_ar_addr").value = request[1]
                getattr(dut, f"{side}_ar_len").value = request[2]
                if side == "dma":
                    dut.dma_ar_user.value = request[3]
                valid = True
            getattr(dut, f"{side}_ar_valid").value = int(valid)

    async def collect(side):
        beat = {}
        while received[side] < sum(r[2] + 1 for r in requests_copy[side]):
            await RisingEdge(dut.clk)
            if getattr(dut, f"{side}_r_valid").value and getattr(dut, f"{side}_r_ready").value:
                rid = getattr(dut, f"{side}_r_id").value.to_unsigned()
                assert (rid >= WQE_ID_BASE) == (side == "wqe"), f"ID {rid} delivered to the {side} client"
                queue = outstanding[side][rid]
                request = queue[0]
                offset = beat.get(rid, 0)
                data = getattr(dut, f"{side}_r_data").value.to_unsigned().to_bytes(32, "little")
                address = request[1] + 32 * offset
                assert data == image[address : address + 32], f"{side} read {address:#x} beat {offset}"
                last = bool(getattr(dut, f"{side}_r_last").value)
                assert last == (offset == request[2])
                received[side] += 1
                if last:
                    queue.popleft()
                    beat[rid] = 0
                else:
                    beat[rid] = offset + 1
            getattr(dut, f"{side}_r_ready").value = int(rng.random() < 0.8)

    ar_log = []

    async def monitor_reads():
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_arvalid.value and dut.m_axi_arready.value:
                assert dut.m_axi_arsize.value == 5 and dut.m_axi_arburst.value == 1
                ar_log.append(
                    (
                        dut.m_axi_arid.value.to_unsigned(),
                        dut.m_axi_araddr.value.to_unsigned(),
                        dut.m_axi_arlen.value.to_unsigned(),
                        dut.m_axi_aruser.value.to_unsigned(),
                    )
                )

    requests_copy = {side: list(queue) for side, queue in requests.items()}
    cocotb.start_soon(monitor_reads())
    tasks = [cocotb.start_soon(issue("dma")), cocotb.start_soon(issue("wqe"))]
    collectors = [cocotb.start_soon(collect("dma")), cocotb.start_soon(collect("wqe"))]
    for task in tasks + collectors:
        await task
    assert received["dma"] + received["wqe"] == total_beats
    assert sorted(ar_log) == sorted(requests_copy["dma"] + requests_copy["wqe"]), "AR fields changed on the way out"

    # When both clients wait, grants alternate.
    dut._log.info("grants while both waited: %s", both_waiting)
    assert abs(both_waiting["dma"] - both_waiting["wqe"]) <= 1 + (both_waiting["dma"] + both_waiting["wqe"]) // 10


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears the writer, and the first cycle after release accepts nothing."""
    bench = Bench(dut, SEED + 4)
    await bench.start()
    bench.backpressure(0.5)
    rng = bench.rng
    await bench.configure(2, 0x6000, 5)
    completions = [random_completion(rng, 2) for _ in range(100)]
    sender = cocotb.start_soon(bench.send(completions, 0.1))
    await ClockCycles(dut.clk, 37)
    await Timer(CLOCK_PS // 3, unit="ps")
    dut.rst_n.value = 0
    sender.cancel()
    dut.cmpl_valid.value = 0
    await Timer(1, unit="ps")

    for _ in range(5):
        for name in ("cmpl_ready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_rready", "m_axi_bready"):
            assert getattr(dut, name).value == 0, f"{name} high in reset"
        assert dut.dma_ar_ready.value == 0 and dut.wqe_ar_ready.value == 0
        assert dut.writer_active.value == 0 and dut.axi_active.value == 0
        await FallingEdge(dut.clk)

    # release between edges; a completion offered at once waits one cycle
    dut.rst_n.value = 1
    bench.queues.clear()
    bench.aw_log.clear()
    early = random_completion(rng, 2)
    for field in ("qpn", "cqn", "wqe_idx", "opcode", "status", "syndrome"):
        getattr(dut, f"cmpl_{field}").value = early[field]
    dut.cmpl_valid.value = 1
    await RisingEdge(dut.clk)
    assert dut.cmpl_ready.value == 0, "completion accepted in the first cycle after reset"
    assert dut.m_axi_rready.value == 0 and dut.m_axi_bready.value == 0
    await RisingEdge(dut.clk)
    assert dut.cmpl_ready.value == 1
    dut.cmpl_valid.value = 0

    # the table was reset too, so it lands at index 0 of a CQ at address 0
    for _ in range(100):
        await RisingEdge(dut.clk)
        if bench.ram.read(0, CQE_BYTES) == expected_cqe(early, 1):
            break
    assert bench.ram.read(0, CQE_BYTES) == expected_cqe(early, 1)
    assert bench.aw_log[0]["addr"] == 0
    bench.aw_log.clear()

    # the table was reset with the block, so set the CQ up again and run
    await bench.configure(2, 0x6000, 5)
    completions = [random_completion(rng, 2) for _ in range(60)]
    await run_completions(bench, completions, 0.1, 5)
    assert bench.aw_log[0]["addr"] == 0x6000
