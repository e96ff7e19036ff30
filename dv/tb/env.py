# =============================================================================
# env.py : top-level environment and scoreboard
# =============================================================================

import logging
import os
import random
import warnings
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, SimTimeoutError, Timer, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.axi import ApbBus, ApbMaster

from . import layouts as L
from .cover import Sampler
from .frames import FrameError, dissect, header_fields, parse_frame, write_pcap
from .host import HostMemory, ReadTiming
from .layouts import QpConfig, Record, Sge, Wqe
from .mac import FrameMonitor, Mac
from .model import (
    REQUEST_OPCODES,
    RESPONSE_OPCODES,
    STRAGGLER_CYCLES,
    GlobalConfig,
    RequesterModel,
    packet_count,
    psn_add,
    psn_diff,
)
from .peer import LocalResponder, RecordPort, RemotePeer
from .waits import start as start_wait_figures

# cocotbext-axi still uses calls that cocotb 2 deprecates
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CLOCK_PS = 1740
RESET_CYCLES = 8
APB_TIMEOUT = 2000
WATCHDOG_CYCLES = 200_000
WATCHDOG_POLL = 1000


def full_size():
    return os.environ.get("LYR_TEST_SIZE") == "full"


def netlist_model():
    """The simulation model is a gate-level netlist, which keeps the ports but not the RTL's inner signals."""
    return os.environ.get("LYR_SIM_MODEL") == "netlist"


class Checker:
    """Collects faults so that a test reports all of them at the end."""

    def __init__(self, log, limit=50):
        self.log = log
        self.limit = limit
        self.faults = []

    def fault(self, message):
        if len(self.faults) < self.limit:
            self.log.error(message)
        self.faults.append(message)

    def __bool__(self):
        return bool(self.faults)


@dataclass
class QpState:
    config: QpConfig
    pi: int
    ring_base: int
    wire_psn: int
    posted: int = 0
    posted_slots: int = 0
    completed: int = 0
    completed_slots: int = 0
    slots_by_index: dict = field(default_factory=dict)
    acked_position: int = -1
    read_reported: set = field(default_factory=set)


@dataclass
class CqState:
    cqn: int
    base: int
    log_size: int
    ci: int = 0
    phase: int = 1
    ci_written: int = 0
    manual_ci: bool = False     # the test writes CI itself

    @property
    def size(self):
        return 1 << self.log_size


class Env:
    def __init__(
        self,
        dut,
        seed=1,
        mac="ready",
        mac_pause=0.3,
        timing=None,
        record_gap=0.0,
        peer_delay=40,
        coalesce=1,
        stall_cycles=20000,
        watchdog=None,
    ):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.checker = Checker(self.log)
        self.glb = GlobalConfig()
        self.model = RequesterModel(self.glb)
        self.qps = {}
        self.cqs = {}
        self.dest_map = {}
        self.captured = []
        self.frame_log = []
        self.request_frames = 0
        self.response_frames = 0
        self.completions = 0
        self.completion_cycles = []
        self.stall_cycles = stall_cycles
        self.mac_mode = mac
        self.mac_pause = mac_pause
        self.timing = timing or ReadTiming()
        self.record_gap = record_gap
        self.peer_delay = peer_delay
        self.coalesce = coalesce
        self.baseline = None
        self.recovery_events = 0
        self.unsent_packets = 0
        self.frames_at_reset = 0
        self.completions_at_reset = 0
        self.expect_idle_credits = True
        self.progress_cycle = 0
        self.watchdog_cycles = watchdog or max(WATCHDOG_CYCLES, 5 * stall_cycles)
        self.payload_failures = []
        self._tasks = []
        self._watchdog = None
        self.clock = None
        self.wait_figures = None
        self.cover = Sampler(self)

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------

    def cycle(self):
        return int(get_sim_time("ps") // CLOCK_PS)

    async def start(self, enable=True, configure=True):
        dut = self.dut
        for name in ("s_apb", "m_axi", "m_axis_tx"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, dut.rst_n, reset_active_level=False)
        self.host = HostMemory(dut, dut.clk, dut.rst_n, self.checker, self.cycle, self.rng, self.timing)
        self.host.error_observers.append(self._on_read_error)
        self.host.observers.append(self.cover.host_read)
        self.mac = Mac(dut, dut.clk, dut.rst_n, self.mac_mode, self.mac_pause, self.rng)
        self.monitor = FrameMonitor(dut, dut.clk, self.checker, self.cycle, self._on_frame)
        self.records = RecordPort(dut, dut.clk, self.cycle, self.rng, self.record_gap)
        self.records.listeners.append(self._on_record_accepted)
        self.peer = RemotePeer(self.records, dut.clk, self.cycle, self.rng, self.peer_delay, self.coalesce)
        self.responder = LocalResponder(
            self.records, self.host, self.checker, {}, self.cycle, self._read_rsp_free, self._wait_cycles
        )

        # Reset is driven before the first clock edge, because flops start from random values
        dut.rst_n.value = 0
        dut.clk.value = 0
        await Timer(CLOCK_PS, "ps")
        self.clock = Clock(dut.clk, CLOCK_PS, unit="ps")
        self.clock.start(start_high=False)

        await ClockCycles(dut.clk, RESET_CYCLES)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)
        if netlist_model():
            self.log.info("wait figures: not measured, the simulation model is a netlist")
        else:
            self.wait_figures = start_wait_figures(dut)
        self.progress_cycle = self.cycle()
        self._start_processes()
        if configure:
            await self.configure(enable)

    async def configure(self, enable=True):
        identity = await self.read(L.REG_ID)
        if identity != L.ID_VALUE:
            self.checker.fault(f"ID reads 0x{identity:08x}, expected 0x{L.ID_VALUE:08x}")
        await self.write(L.REG_SRC_MAC_LO, self.glb.src_mac & 0xFFFFFFFF)
        await self.write(L.REG_SRC_MAC_HI, self.glb.src_mac >> 32)
        await self.write(L.REG_IP_TTL, self.glb.ttl)
        await self.add_cq(0, 10)
        if enable:
            await self.write(L.REG_CTRL, 1)

    async def reset_block(self, cycles=RESET_CYCLES, configure=True):
        """Reset the block and the host memory model together and forget every QP."""
        self.cover.reset(bool(self.outstanding()))
        self._stop_processes()
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.model = RequesterModel(self.glb)
        self.qps.clear()
        self.cqs.clear()
        self.dest_map.clear()
        self.peer.qps.clear()
        self.responder.commands.clear()
        self.responder.outstanding = 0
        self.responder.credit = 0
        self.responder.qp_configs.clear()
        self.baseline = None
        self.frames_at_reset = len(self.captured)
        self.completions_at_reset = self.completions
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 4)
        self.progress_cycle = self.cycle()
        self._start_processes()
        if configure:
            await self.configure()

    def _start_processes(self):
        self.host.start()
        self.mac.start()
        self.monitor.start()
        self.records.start()
        self.peer.start()
        self._tasks = [cocotb.start_soon(self._poll_cqs())]
        if self._watchdog is None:
            self._watchdog = cocotb.start_soon(self._watch())

    def note_progress(self):
        self.progress_cycle = max(self.progress_cycle, self.cycle())

    async def _watch(self):
        """Fails the test when nothing moves at any port for watchdog_cycles, so a hang is
        reported in simulated cycles instead of by the runner's wall-clock limit."""
        while True:
            await ClockCycles(self.dut.clk, WATCHDOG_POLL)
            idle = self.cycle() - self.progress_cycle
            if idle > self.watchdog_cycles:
                waiting = "; ".join(self.outstanding()[:8]) or "nothing outstanding"
                self.checker.fault(f"watchdog: no frame, completion, record or register access for {idle} cycles "
                                   f"(limit {self.watchdog_cycles}): {waiting}")
                raise AssertionError(self.checker.faults[-1])

    def stop_polling(self):
        """Stop the CQ poller, whose CI writes are APB traffic."""
        for task in self._tasks:
            task.cancel()
        self._tasks = []

    def resume_polling(self):
        if not self._tasks:
            self._tasks = [cocotb.start_soon(self._poll_cqs())]

    def _stop_processes(self):
        self.stop_polling()
        if self._watchdog is not None:
            self._watchdog.cancel()
            self._watchdog = None
        self.host.stop()
        self.monitor.stop()
        self.records.stop()
        self.peer.stop()

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    async def write(self, address, value, expect_error=False):
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        alone = self.apb.idle()
        start = self.cycle()
        response = await self._apb(self.apb.write(address, data), f"write 0x{address:04x}")
        error = int(response.resp) != 0
        self.cover.register(address, value, True, error, self.cycle() - start if alone else 0)
        if error != expect_error:
            self.checker.fault(f"APB write 0x{address:04x}: PSLVERR {int(error)}, expected {int(expect_error)}")
        return error

    async def read(self, address, expect_error=False):
        response = await self._apb(self.apb.read(address, 4), f"read 0x{address:04x}")
        error = int(response.resp) != 0
        if error != expect_error:
            self.checker.fault(f"APB read 0x{address:04x}: PSLVERR {int(error)}, expected {int(expect_error)}")
        value = int.from_bytes(response.data, "little")
        self.cover.register(address, value, False, error)
        return value

    async def _apb(self, access, label):
        try:
            response = await with_timeout(access, APB_TIMEOUT * CLOCK_PS, "ps")
            self.note_progress()
            return response
        except SimTimeoutError:
            self.checker.fault(f"APB {label} got no PREADY within {APB_TIMEOUT} cycles")
            raise AssertionError(self.checker.faults[0]) from None

    async def _read_rsp_free(self):
        return await self.read(L.REG_RSP_FREE)

    async def _wait_cycles(self, cycles):
        await ClockCycles(self.dut.clk, cycles)

    async def accepted(self, pending, budget=5000):
        """Wait for a record to be accepted on the record port."""
        try:
            await with_timeout(pending.accepted.wait(), budget * CLOCK_PS, "ps")
        except SimTimeoutError:
            self.checker.fault(f"record {pending.record} not accepted within {budget} cycles")
            raise AssertionError(self.checker.faults[0]) from None
        return pending.accept_cycle

    async def frame_bytes(self):
        """CNT_BYTES, low word first because that read captures the high word."""
        low = await self.read(L.REG_CNT_BYTES_LO)
        return low | (await self.read(L.REG_CNT_BYTES_HI)) << 32

    async def counters(self):
        return {
            "frames": await self.read(L.REG_CNT_FRAMES),
            "qpc": await self.read(L.REG_CNT_QPC_ACCESS),
            "rec_drop": await self.read(L.REG_CNT_REC_DROP),
        }

    async def mark_setup_done(self):
        """QP context accesses and frames are counted from here."""
        self.baseline = await self.counters()
        self.baseline["captured"] = len(self.captured)

    # -------------------------------------------------------------------------
    # Completion queues and QPs
    # -------------------------------------------------------------------------

    async def add_cq(self, cqn, log_size=10):
        base = self.host.allocator.take(32 << log_size, align=4096)
        self.host.write(base, bytes(32 << log_size))
        await self.write(L.cq_register(cqn, L.CQ_BASE_LO), base & 0xFFFFFFFF)
        await self.write(L.cq_register(cqn, L.CQ_BASE_HI), base >> 32)
        await self.write(L.cq_register(cqn, L.CQ_LOG_SIZE), log_size)
        self.cqs[cqn] = CqState(cqn=cqn, base=base, log_size=log_size)
        return self.cqs[cqn]

    async def add_qp(self, qpn, ring_offset=0, **fields):
        config = await self.new_qp(qpn, ring_offset, **fields)
        await self.write_qp(config)
        return config

    async def new_qp(self, qpn, ring_offset=0, **fields):
        """A QP's ring and bookkeeping, without the WRITE command that brings it up."""
        defaults = {
            "dest_qpn": 0x400000 | (qpn * 7 + 0x155) & 0x3FFFFF,
            "dst_mac": 0x02_10_00_00_00_00 | qpn,
            "src_ip": 0x0A000001,
            "dst_ip": 0x0A010000 | qpn,
            "udp_sport": 0xC000 | qpn,
            "psn": self.rng.randrange(1 << 24),
        }
        defaults.update(fields)
        config = QpConfig(qpn=qpn, **defaults)
        if config.cqn not in self.cqs:
            await self.add_cq(config.cqn, 10)
        ring_bytes = 64 * config.ring_slots
        if not config.ring_base:
            config.ring_base = self.host.allocator.take(ring_bytes, align=4096, offset=ring_offset)
        self.host.add_ring(config.ring_base, config.ring_base + ring_bytes)

        self.qps[qpn] = QpState(config=config, pi=config.wqe_idx, ring_base=config.ring_base, wire_psn=config.psn)
        self.dest_map[config.dest_qpn] = qpn
        self.model.add_qp(config, self.cycle())
        self.peer.add_qp(qpn, config.mtu, config.psn)
        self.responder.qp_configs[qpn] = config
        return config

    async def write_qp(self, config, command=True):
        image = config.image()
        for word in range(16):
            await self.write(L.REG_QP_DATA + 4 * word, (image >> (32 * word)) & 0xFFFFFFFF)
        if command:
            await self.qp_command(config.qpn, L.QP_CMD_WRITE)

    async def qp_command(self, qpn, command, state=0, budget=2000):
        # a MODIFY reads and writes the context itself, then the move it starts is an event of its own
        if self.baseline is not None:
            self.recovery_events += 2 if command == L.QP_CMD_MODIFY else 1
        await self.write(L.REG_QP_CMD, qpn | (command << 16) | (state << 24))
        for _ in range(budget):
            if not (await self.read(L.REG_QP_CMD_STATUS)) & 1:
                return True
        self.checker.fault(f"QP command {command} on QP {qpn} still busy after {budget} polls")
        return False

    async def read_qp(self, qpn):
        await self.qp_command(qpn, L.QP_CMD_READ)
        word = 0
        for index in range(16):
            word |= (await self.read(L.REG_QP_DATA + 4 * index)) << (32 * index)
        return word

    async def set_tick_prescale(self, cycles):
        await self.write(L.REG_TICK_PRESCALE, cycles)
        self.glb.tick_prescale = cycles

    async def modify_qp(self, qpn, state):
        """MODIFY the QP to a new state. The model moves first, because records accepted while
        the command runs may be applied before or after it; tests keep the peer quiet meanwhile."""
        self.cover.modify(qpn, state)
        self.model.modify(qpn, state, self.cycle())
        if state == L.QPS_RESET:
            self.peer.forget(qpn)
            self.records.forget(qpn)
        return await self.qp_command(qpn, L.QP_CMD_MODIFY, state)

    async def reset_qp(self, qpn, settle=STRAGGLER_CYCLES):
        """MODIFY to RESET, then wait until packets already past check-in have left."""
        await self.modify_qp(qpn, L.QPS_RESET)
        await ClockCycles(self.dut.clk, settle)
        state = self.qps[qpn]
        state.completed = state.posted
        state.completed_slots = state.posted_slots

    def fail_payload(self, qpn, index, sge, first_psn):
        """Payload reads of the SGE return SLVERR. The first such read leaves a report pending with
        WQE index as the cause, and the model moves the QP at its first completion after that."""
        self.host.error_ranges.append((sge.addr, sge.addr + max(sge.length, 1)))
        self.payload_failures.append((sge.addr, sge.addr + max(sge.length, 1), qpn, index, first_psn))

    def _on_read_error(self, arid, addr):
        for low, high, qpn, index, first_psn in self.payload_failures:
            if low <= addr < high:
                self.model.fail_payload(qpn, index, first_psn, self.cycle(), addr)
                self.recovery_events += 1
                return

    async def check_counters(self, names=None):
        """Compare the recovery counters with the model's counts."""
        registers = {
            "ack_drop_window": L.REG_CNT_ACK_DROP_WINDOW,
            "ack_drop_state": L.REG_CNT_ACK_DROP_STATE,
            "retx": L.REG_CNT_RETX,
            "timeout": L.REG_CNT_TIMEOUT,
            "rnr_wait": L.REG_CNT_RNR_WAIT,
            "nak_seq": L.REG_CNT_NAK_SEQ,
            "nak_rnr": L.REG_CNT_NAK_RNR,
            "nak_access": L.REG_CNT_NAK_REMOTE_ACCESS,
            "nak_invalid": L.REG_CNT_NAK_INVALID_REQ,
            "nak_op": L.REG_CNT_NAK_REMOTE_OP,
        }
        seen = {}
        for name in names or registers:
            seen[name] = await self.read(registers[name])
            if seen[name] != self.model.counts[name]:
                self.checker.fault(f"CNT_{name.upper()} reads {seen[name]}, expected {self.model.counts[name]}")
        return seen

    async def check_error_log(self):
        """Every error log entry against the model's last error of each kind."""
        for status in range(L.ERR_FIRST, L.ERR_LAST + 1):
            word = await self.read(L.err_qp_register(status))
            psn = await self.read(L.err_psn_register(status))
            entry = self.model.errors.get(status)
            if entry is None:
                if word or psn:
                    self.checker.fault(f"ERR{status}: QP word 0x{word:08x} PSN 0x{psn:06x}, expected empty")
                continue
            wanted = (1 << 31) | (int(entry.overrun) << 30) | entry.qpn
            if word != wanted or psn != entry.psn:
                self.checker.fault(
                    f"ERR{status}: QP word 0x{word:08x} PSN 0x{psn:06x}, expected 0x{wanted:08x} PSN 0x{entry.psn:06x}"
                )

    async def check_interrupts(self, bits):
        """INT_STATUS has every bit of bits that the model raised."""
        status = await self.read(L.REG_INT_STATUS)
        wanted = self.model.interrupts & bits
        if status & bits != wanted:
            self.checker.fault(f"INT_STATUS reads 0x{status:02x}, expected 0x{wanted:02x} under mask 0x{bits:02x}")
        return status

    async def send_record(self, qpn, psn, syndrome=L.SYN_ACK, rtype=L.REC_ACK, bth_opcode=0, budget=5000):
        """Offer one ACK or READ_RSP record and wait until it is accepted."""
        record = Record(rtype, qpn=qpn, psn=psn, syndrome=syndrome, bth_opcode=bth_opcode)
        return await self.accepted(self.records.send(record), budget)

    async def wait_for(self, condition, what, budget=50000, poll=10):
        """Wait until condition() holds. A fault and an exception after budget cycles."""
        start = self.cycle()
        while not condition():
            if self.cycle() - start > budget:
                self.checker.fault(f"{what} not seen within {budget} cycles: " + "; ".join(self.outstanding()[:4]))
                raise AssertionError(self.checker.faults[-1])
            await ClockCycles(self.dut.clk, poll)
        return self.cycle()

    def requests(self, qpn, since=0):
        """(start cycle, opcode, PSN) of every request frame of the QP from frame_log entry since on."""
        return [(start, opcode, psn) for start, _, frame_qpn, opcode, psn, _ in self.frame_log[since:]
                if frame_qpn == qpn and opcode in REQUEST_OPCODES]

    async def wait_quiet(self, cycles=600, budget=60000):
        """Wait until the peer has nothing left to send and the record port has been idle a while."""
        start = self.cycle()
        while not self.peer.idle() or self.records.queue:
            if self.cycle() - start > budget:
                self.checker.fault(f"peer still busy after {budget} cycles")
                raise AssertionError(self.checker.faults[-1])
            await ClockCycles(self.dut.clk, 50)
        await ClockCycles(self.dut.clk, cycles)

    # -------------------------------------------------------------------------
    # Buffers and posting
    # -------------------------------------------------------------------------

    def buffer(self, length, offset=0, lkey=None, align=4096):
        """Host buffer filled with random bytes, registered for the ARUSER check."""
        lkey = self.rng.randrange(1, 1 << 32) if lkey is None else lkey
        address = self.host.allocator.take(max(length, 1) + 64, align=align, offset=offset)
        self.host.write(address, self.rng.randbytes(length))
        self.host.add_payload_region(address, max(length, 1), lkey)
        return Sge(address, length, lkey)

    def payload_of(self, wqe):
        if wqe.opcode == L.WQE_READ:
            return b""
        if wqe.inline is not None:
            return bytes(wqe.inline[:wqe.message_length])
        data = b"".join(self.host.read(sge.addr, sge.length) for sge in wqe.sges)

        # a short SGE list reads on past the end of its last SGE
        if len(data) < wqe.length and wqe.sges:
            last = wqe.sges[-1]
            data = data[:len(data) - last.length] + self.host.read(last.addr, wqe.length - len(data) + last.length)
        assert len(data) == wqe.length, "SGE lengths must not add up to more than the message length"
        return data

    def send_wqe(self, length, sges=None, inline=False, solicited=False, opcode=L.WQE_SEND, pieces=1, offset=0):
        if inline:
            return Wqe(opcode=opcode, length=length, inline=self.rng.randbytes(length), solicited=solicited)
        if sges is None:
            sges = self.split(length, pieces, offset)
        return Wqe(opcode=opcode, length=length, sges=sges, solicited=solicited)

    def write_wqe(self, length, sges=None, inline=False, pieces=1, offset=0):
        wqe = self.send_wqe(length, sges, inline, False, L.WQE_WRITE, pieces, offset)
        wqe.remote_addr = self.rng.randrange(1 << 64)
        wqe.rkey = self.rng.randrange(1 << 32)
        return wqe

    def read_wqe(self, length):
        local = self.buffer(length)
        return Wqe(
            opcode=L.WQE_READ,
            length=length,
            remote_addr=self.rng.randrange(1 << 64),
            rkey=self.rng.randrange(1 << 32),
            sges=[local],
        )

    def split(self, length, pieces, offset=0):
        """A list of SGEs in separate buffers that add up to length."""
        if length == 0:
            return []
        pieces = max(1, min(pieces, length, L.MAX_SGES))
        cuts = sorted(self.rng.sample(range(1, length), pieces - 1)) if pieces > 1 else []
        bounds = [0] + cuts + [length]
        return [self.buffer(bounds[k + 1] - bounds[k], offset=offset) for k in range(pieces)]

    async def post(self, qpn, wqe, ring=True):
        state = self.qps[qpn]
        slots = wqe.slots
        size = state.config.ring_slots
        while state.posted_slots - state.completed_slots + slots > size:
            await ClockCycles(self.dut.clk, 50)
            if self.cycle() - self.progress_cycle > self.stall_cycles:
                self.checker.fault(f"QP {qpn}: ring full and no progress for {self.stall_cycles} cycles")
                raise AssertionError(self.checker.faults[0])
        index = state.pi
        data = wqe.encode()
        for slot in range(slots):
            address = state.ring_base + 64 * ((index + slot) % size)
            self.host.write(address, data[64 * slot:64 * (slot + 1)])
        self.cover.posted(qpn, index)
        self.model.post(qpn, index, wqe, self.payload_of(wqe))
        state.slots_by_index[index] = slots
        state.pi = (index + slots) & 0xFFFF
        state.posted += 1
        state.posted_slots += slots
        if ring:
            await self.doorbell(qpn)
        return index

    async def doorbell(self, qpn, pi=None):
        state = self.qps[qpn]
        pi = state.pi if pi is None else pi
        await self.write(L.REG_DOORBELL, (qpn << 16) | pi)

    # -------------------------------------------------------------------------
    # Frames and records
    # -------------------------------------------------------------------------

    def _on_frame(self, frame, start_cycle, end_cycle):
        self.progress_cycle = self.cycle()
        self.captured.append(frame)
        try:
            packet, _ = parse_frame(frame)
        except FrameError as error:
            self.checker.fault(f"frame {len(self.captured)}: {error}")
            return
        qpn = self.dest_map.get(packet.dest_qpn)
        if qpn is None:
            self.checker.fault(f"frame {len(self.captured)} for unknown destination QP 0x{packet.dest_qpn:06x}")
            return
        packet.qpn = qpn
        self.cover.frame(packet, start_cycle, end_cycle, len(frame))
        self.frame_log.append((start_cycle, end_cycle, qpn, packet.opcode, packet.psn, len(frame)))
        self._check_header(frame, qpn)

        if packet.opcode in REQUEST_OPCODES:
            self.request_frames += 1
            state = self.qps[qpn]
            restart = self.model.is_restart(qpn, packet.psn, start_cycle)
            if packet.psn != state.wire_psn and not restart:
                self.checker.fault(
                    f"QP {qpn}: wire PSN 0x{packet.psn:06x} after 0x{psn_add(state.wire_psn, -1):06x}, "
                    f"expected 0x{state.wire_psn:06x}"
                )
            step = packet_count(packet.reth[2], state.config.mtu) if packet.opcode == 0x0C and packet.reth else 1
            state.wire_psn = psn_add(packet.psn, step)
            snapshot = self.cover.request(qpn, packet)
            faults = self.model.check_request(qpn, packet, start_cycle)
            for fault in faults:
                self.checker.fault(f"frame {len(self.captured)}: {fault}")
            self.cover.request_checked(qpn, packet, snapshot, faults)
            self.peer.receive(qpn, packet)
        elif packet.opcode in RESPONSE_OPCODES:
            self.response_frames += 1
            self.responder.check(qpn, packet)
        else:
            self.checker.fault(f"frame {len(self.captured)}: opcode 0x{packet.opcode:02x} is never sent")

    def _check_header(self, frame, qpn):
        config = self.qps[qpn].config
        seen = header_fields(frame)
        wanted = {
            "dst_mac": config.dst_mac,
            "src_mac": self.glb.src_mac,
            "ethertype": 0x0800,
            "tos": config.tos,
            "ttl": self.glb.ttl,
            "src_ip": config.src_ip,
            "dst_ip": config.dst_ip,
            "udp_sport": config.udp_sport,
            "pkey": config.pkey,
        }
        for name, value in wanted.items():
            if seen[name] != value:
                self.checker.fault(f"QP {qpn} frame {len(self.captured)}: {name} 0x{seen[name]:x}, expected 0x{value:x}")

    def _on_record_accepted(self, pending):
        self.note_progress()
        record = pending.record
        snapshot = self.cover.record(pending)
        state = self.qps.get(record.qpn)
        if state is None or record.rtype not in (L.REC_ACK, L.REC_READ_RSP):
            return
        action = self.model.on_record(record, pending.accept_cycle)
        self.cover.record_applied(record, action, snapshot)
        if action not in ("ack", "drop_window", "drop_state", "ignored", "copy", None):
            self.recovery_events += 1
        acked = psn_diff(self.model.qps[record.qpn].una, state.config.psn) - 1
        if action == "ack" and self.model.is_ack(record):
            # the block may clamp at a live PSN that is further than the wire shows
            acked = max(acked, psn_diff(record.psn, state.config.psn))
        elif action == "clamped":
            acked = max(acked, psn_diff(record.psn, state.config.psn) - 1)
        state.acked_position = max(state.acked_position, acked)
        if record.rtype == L.REC_READ_RSP:
            state.read_reported.add(psn_diff(record.psn, state.config.psn))

    # -------------------------------------------------------------------------
    # Completions
    # -------------------------------------------------------------------------

    async def _poll_cqs(self):
        while True:
            await ClockCycles(self.dut.clk, 32)
            for cq in list(self.cqs.values()):
                await self._drain_cq(cq)

    async def _drain_cq(self, cq):
        ci_before = cq.ci
        taken = 0
        while taken < cq.size:
            address = cq.base + 32 * (cq.ci % cq.size)
            cqe, phase, clean = L.decode_cqe(self.host.read(address, 32))
            if phase != cq.phase:
                break
            self._check_cqe(cq, cqe, clean)
            cq.ci = (cq.ci + 1) & 0xFFFF
            if cq.ci % cq.size == 0:
                cq.phase ^= 1
            taken += 1
        self.cover.completions_taken(cq, ci_before, taken)
        if not cq.manual_ci and (cq.ci - cq.ci_written) & 0xFFFF >= max(1, cq.size // 4):
            cq.ci_written = cq.ci
            await self.write(L.cq_register(cq.cqn, L.CQ_CI), cq.ci)

    def _check_cqe(self, cq, cqe, clean):
        self.progress_cycle = self.cycle()
        self.completions += 1
        self.completion_cycles.append((self.cycle(), cqe))
        if not clean:
            self.checker.fault(f"CQ {cq.cqn}: completion {cqe} has reserved bytes set")
        state = self.qps.get(cqe.qpn)
        if state is None:
            self.checker.fault(f"CQ {cq.cqn}: completion for unknown QP: {cqe}")
            return
        if state.config.cqn != cq.cqn:
            self.checker.fault(f"completion for QP {cqe.qpn} in CQ {cq.cqn}, its context names CQ {state.config.cqn}")
        self.model.move_pending(cqe.qpn, self.cycle())
        expected = self.model.expected_completions[cqe.qpn]
        if cqe.status == L.CST_RETRY_EXCEEDED and (not expected or expected[0] != cqe):
            if self.model.timeout_exhausted(cqe.qpn, self.cycle()):
                self.recovery_events += 1
        if not expected:
            self.checker.fault(f"QP {cqe.qpn}: completion {cqe} before its message was sent, or a second time")
            return
        wanted = self.model.settle(cqe.qpn, expected.popleft(), cqe)
        self.cover.completion(cqe)
        self.model.completed(cqe.qpn, wanted.wqe_idx)
        if cqe != wanted:
            self.checker.fault(f"QP {cqe.qpn}: completion {cqe}, expected {wanted}")
        message = next((m for m in self.model.qps[cqe.qpn].requests if m.wqe_idx == wanted.wqe_idx), None)
        if message is not None and wanted.status == L.CST_SUCCESS:
            self._check_acknowledged(state, message, cqe)
            self.model.qps[cqe.qpn].requests.remove(message)
        state.completed += 1
        state.completed_slots += state.slots_by_index.pop(wanted.wqe_idx, 1)

    def _check_acknowledged(self, state, message, cqe):
        last = psn_diff(message.last_psn, state.config.psn)
        if message.is_read:
            if last not in state.read_reported:
                self.checker.fault(f"QP {cqe.qpn}: Read WQE {cqe.wqe_idx} completed before its last response was reported")
        elif state.acked_position < last and not any(p >= last for p in state.read_reported):
            self.checker.fault(f"QP {cqe.qpn}: WQE {cqe.wqe_idx} completed before it was acknowledged")

    # -------------------------------------------------------------------------
    # Running and finishing
    # -------------------------------------------------------------------------

    def outstanding(self):
        waiting = []
        for qpn, state in self.qps.items():
            if state.completed != state.posted:
                model = self.model.qps[qpn]
                waiting.append(
                    f"QP {qpn}: {state.posted} posted, {model.sent_packets} packets matched, "
                    f"{state.completed} completed"
                )
        if not self.responder.idle():
            waiting.append(f"{len(self.responder.commands)} build commands not finished")
        return waiting

    async def wait_done(self, budget=None, poll=64):
        """Wait until every posted WQE has completed and every build command has left."""
        start = self.cycle()
        self.progress_cycle = max(self.progress_cycle, start)
        while True:
            if not self.outstanding():
                await ClockCycles(self.dut.clk, 64)
                for cq in self.cqs.values():
                    await self._drain_cq(cq)
                return True
            now = self.cycle()
            if budget is not None and now - start > budget:
                self.checker.fault(f"not done after {budget} cycles: " + "; ".join(self.outstanding()[:8]))
                return False
            if now - self.progress_cycle > self.stall_cycles:
                self.checker.fault(
                    f"no frame or completion for {self.stall_cycles} cycles: " + "; ".join(self.outstanding()[:8])
                )
                return False
            await ClockCycles(self.dut.clk, poll)

    async def finish(self, name=None, dissect_capture=True, quiet=False):
        """Final checks on counters and the capture. Raises if any check failed."""
        await ClockCycles(self.dut.clk, 32)

        # write responses and CQEs still in flight
        for _ in range(100):
            if self.host.write_port.b_channel.idle():
                break
            await ClockCycles(self.dut.clk, 20)
        for cq in self.cqs.values():
            await self._drain_cq(cq)

        counters = await self.counters()
        frames_seen = len(self.captured)
        since_reset = frames_seen - self.frames_at_reset
        if counters["frames"] != since_reset:
            self.checker.fault(f"CNT_FRAMES reads {counters['frames']}, {since_reset} frames were captured")
        frame_bytes = await self.frame_bytes()
        captured_bytes = sum(len(frame) for frame in self.captured[self.frames_at_reset:])
        if frame_bytes != captured_bytes:
            self.checker.fault(f"CNT_BYTES reads {frame_bytes}, {captured_bytes} frame bytes were captured")
        written = await self.read(L.REG_CNT_CMPL)
        if written != self.completions - self.completions_at_reset:
            self.checker.fault(
                f"CNT_CMPL reads {written}, {self.completions - self.completions_at_reset} completions were found"
            )
        if self.baseline is not None:
            # packets checked in and then dropped still cost their two accesses
            packets = frames_seen - self.baseline["captured"] + self.unsent_packets
            accesses = (counters["qpc"] - self.baseline["qpc"]) & 0xFFFFFFFF
            # every local ACK timeout is a rewind event
            limit = 2 * packets + 2 * (self.recovery_events + self.model.counts["timeout"])
            self.log.info(
                "QP context accesses %d for %d packets (%.2f per packet, limit %d)",
                accesses,
                packets,
                accesses / packets if packets else 0.0,
                limit,
            )
            if accesses > limit:
                self.checker.fault(f"{accesses} QP context accesses for {packets} packets, limit {limit}")
        if not self.outstanding():
            credits = await self.read(L.REG_CREDIT_FREE)
            if self.expect_idle_credits and credits != L.PSN_CREDITS:
                self.checker.fault(f"CREDIT_FREE reads {credits} when idle, expected {L.PSN_CREDITS}")
            rsp_free = await self.read(L.REG_RSP_FREE)
            if rsp_free != L.RSP_QUEUE:
                self.checker.fault(f"RSP_FREE reads {rsp_free} when idle, expected {L.RSP_QUEUE}")
        for qpn, expected in self.model.expected_completions.items():
            if expected:
                self.checker.fault(f"QP {qpn}: {len(expected)} completions missing, first {expected[0]}")

        if dissect_capture and self.captured:
            path = write_pcap(Path.cwd() / f"{name or 'capture'}.pcap", self.captured)
            for fault in dissect(path, len(self.captured)):
                self.checker.fault(fault)

        self.log.info(
            "%d frames (%d requests, %d responses), %d completions, %d payload reads, %d WQE fetches",
            frames_seen,
            self.request_frames,
            self.response_frames,
            self.completions,
            self.host.payload_reads,
            self.host.wqe_reads,
        )
        self._stop_processes()
        self.cover.save()
        if self.checker.faults:
            summary = self.checker.faults[0]
            raise AssertionError(f"{len(self.checker.faults)} faults, first: {summary}")

