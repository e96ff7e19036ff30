# =============================================================================
# peer.py : record port driver, remote peer and local responder models
# =============================================================================

import heapq
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, RisingEdge

from .layouts import (
    REC_ACK,
    REC_BUILD_ACK,
    REC_BUILD_RD,
    REC_READ_RSP,
    RSP_QUEUE,
    SYN_ACK,
    SYN_NAK_SEQ,
    Record,
)
from .model import (
    OP_READ_REQUEST,
    OP_SEND_FIRST,
    OP_SEND_MIDDLE,
    OP_READ_RSP_MIDDLE,
    OP_SEND_LAST,
    OP_SEND_ONLY,
    OP_WRITE_LAST,
    OP_WRITE_ONLY,
    expected_ack,
    expected_read_response,
    opcode_for,
    packet_count,
    psn_add,
    psn_diff,
)

SEND_OPCODES = (OP_SEND_FIRST, OP_SEND_MIDDLE, OP_SEND_LAST, OP_SEND_ONLY)

# build commands the record port may hold, which RSP_FREE does not count
PORT_HELD = 2

# -----------------------------------------------------------------------------
# Record port
# -----------------------------------------------------------------------------


@dataclass
class PendingRecord:
    record: Record
    accepted: Event = field(default_factory=Event)
    accept_cycle: int = None
    offer_cycle: int = None


class RecordPort:
    """Drives s_axis_rec one record per transfer, with optional random gaps in tvalid."""

    def __init__(self, dut, clock, cycle, rng, gap=0.0):
        self.dut = dut
        self.clock = clock
        self.cycle = cycle
        self.rng = rng
        self.gap = gap
        self.queue = deque()
        self.wake = Event()
        self.accepted = 0
        self.refused_cycles = 0
        self.listeners = []
        self.offered = None
        self.holding = False
        self._task = None
        dut.s_axis_rec_tvalid.value = 0
        dut.s_axis_rec_tdata.value = 0

    def send(self, record):
        pending = PendingRecord(record)
        self.queue.append(pending)
        self.wake.set()
        return pending

    def idle(self):
        return not self.queue and self.offered is None

    def hold(self):
        """Keep queuing records without offering them, after the one already offered."""
        self.holding = True

    def release(self, arrange=None):
        """Offer the queued records back to back. arrange takes the queued records and returns
        them in the order to offer. It may leave out records that no one waits for, and may add
        new Record objects."""
        if arrange is not None:
            pending = {id(p.record): p for p in self.queue}
            order = arrange([p.record for p in self.queue])
            self.queue = deque(pending.pop(id(record), None) or PendingRecord(record) for record in order)
        self.holding = False
        self.wake.set()

    def forget(self, qpn):
        """Drop the ACK and READ_RSP records of the QP that are still waiting to be offered."""
        kept = [p for p in self.queue if p.record.qpn != qpn or p.record.rtype not in (REC_ACK, REC_READ_RSP)]
        self.queue = deque(kept)

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task:
            self._task.cancel()
            self._task = None
        self.dut.s_axis_rec_tvalid.value = 0
        self.queue.clear()
        self.offered = None
        self.holding = False

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(self.clock)
        current = None
        while True:
            if current is None:
                if not self.queue or self.holding:
                    dut.s_axis_rec_tvalid.value = 0
                    self.wake.clear()
                    await self.wake.wait()
                    await edge
                    continue
                if self.gap and self.rng.random() < self.gap:
                    dut.s_axis_rec_tvalid.value = 0
                    await edge
                    continue
                current = self.queue.popleft()
                self.offered = current
                current.offer_cycle = self.cycle()
                dut.s_axis_rec_tdata.value = int.from_bytes(current.record.encode(), "little")
                dut.s_axis_rec_tvalid.value = 1
            await edge
            if int(dut.rst_n.value) and dut.s_axis_rec_tready.value.is_resolvable and int(dut.s_axis_rec_tready.value):
                current.accept_cycle = self.cycle()
                self.accepted += 1
                for listener in self.listeners:
                    listener(current)
                current.accepted.set()
                current = None
                self.offered = None
                if not self.queue:
                    dut.s_axis_rec_tvalid.value = 0
            else:
                self.refused_cycles += 1


# -----------------------------------------------------------------------------
# Remote peer
# -----------------------------------------------------------------------------


@dataclass
class PeerQp:
    qpn: int
    mtu: int
    epsn: int
    msn: int = 0
    nak_sent: bool = False
    unacked_requests: int = 0


@dataclass
class PeerFaults:
    """Faults injected by a test. Off unless a test sets them."""

    drop_read_rsp: set = field(default_factory=set)   # (qpn, psn) responses never reported
    drop_requests: set = field(default_factory=set)   # (qpn, psn) requests lost on the wire
    nak: dict = field(default_factory=dict)           # (qpn, psn) -> syndrome
    drop_acks: dict = field(default_factory=dict)     # qpn -> ACKs still to lose, -1 for all
    dead: set = field(default_factory=set)            # QPs whose responder went to error


class RemotePeer:
    """RC responder of the InfiniBand Architecture Specification, seen through the record port.

    It consumes the requests captured on the wire and answers with REC_ACK records and one
    REC_READ_RSP record per Read response packet it would have sent, after a round trip delay.
    """

    def __init__(self, port, clock, cycle, rng, delay=40, coalesce=1, flush=200):
        self.port = port
        self.clock = clock
        self.cycle = cycle
        self.rng = rng
        self.delay = delay
        self.coalesce = coalesce
        self.flush = flush
        self.qps = {}
        self.faults = PeerFaults()
        self.held = False
        self.schedule = []
        self.sequence = 0
        self.wake = Event()
        self.ack_counts = {}
        self.acks_lost = 0
        self.last_request_cycle = {}
        self.records_sent = 0
        self._task = None
        self._flush_task = None

    def add_qp(self, qpn, mtu, psn):
        self.faults.dead.discard(qpn)
        self.faults.drop_acks.pop(qpn, None)
        self.qps[qpn] = PeerQp(qpn=qpn, mtu=mtu, epsn=psn)
        self.ack_counts[qpn] = 0

    def start(self):
        self._task = cocotb.start_soon(self._deliver())
        self._flush_task = cocotb.start_soon(self._flush_acks())

    def stop(self):
        for task in (self._task, self._flush_task):
            if task:
                task.cancel()
        self._task = self._flush_task = None
        self.schedule.clear()

    def forget(self, qpn):
        """Drop every record still owed to the QP, as after its reset."""
        self.schedule = [entry for entry in self.schedule if entry[2].qpn != qpn]
        heapq.heapify(self.schedule)
        if qpn in self.qps:
            self.qps[qpn].unacked_requests = 0

    def hold(self):
        self.held = True

    def release(self):
        self.held = False
        self.wake.set()

    # request processing

    def receive(self, qpn, packet):
        qp = self.qps.get(qpn)
        if qp is None:
            return
        if (qpn, packet.psn) in self.faults.drop_requests:
            self.faults.drop_requests.discard((qpn, packet.psn))
            return
        if qpn in self.faults.dead:
            return
        self.last_request_cycle[qpn] = self.cycle()
        offset = psn_diff(packet.psn, qp.epsn)

        if offset == 0:
            syndrome = self.faults.nak.pop((qpn, packet.psn), None)

            # RNR NAKs answer Sends only
            if syndrome is not None and syndrome >> 5 == 1 and packet.opcode not in SEND_OPCODES:
                syndrome = None
            if syndrome is not None:
                self._queue(Record(REC_ACK, qpn=qpn, psn=packet.psn, syndrome=syndrome, msn=qp.msn))

                # an RNR NAK leaves later packets out of sequence, and a fatal NAK ends the connection
                if syndrome >> 5 == 1:
                    qp.nak_sent = True
                elif syndrome != SYN_NAK_SEQ:
                    self.faults.dead.add(qpn)
                return
            qp.nak_sent = False
            if packet.opcode == OP_READ_REQUEST:
                self._answer_read(qp, packet)
                return
            qp.epsn = psn_add(qp.epsn, 1)
            if packet.opcode in (OP_SEND_LAST, OP_SEND_ONLY, OP_WRITE_LAST, OP_WRITE_ONLY):
                qp.msn = (qp.msn + 1) % (1 << 24)
            if packet.ackreq:
                qp.unacked_requests += 1
                if qp.unacked_requests >= self.coalesce:
                    self._ack(qp)
        elif offset >= (1 << 23):
            # duplicate: answer again, as the specification requires of a responder
            if packet.opcode == OP_READ_REQUEST:
                self._answer_read(qp, packet, duplicate=True)
            else:
                self._queue(Record(REC_ACK, qpn=qpn, psn=psn_add(qp.epsn, -1), syndrome=SYN_ACK, msn=qp.msn))
        elif not qp.nak_sent:
            qp.nak_sent = True
            self._queue(Record(REC_ACK, qpn=qpn, psn=qp.epsn, syndrome=SYN_NAK_SEQ, msn=qp.msn))

    def _answer_read(self, qp, packet, duplicate=False):
        length = packet.reth[2] if packet.reth else 0
        count = packet_count(length, qp.mtu)
        if not duplicate:
            # the Read responses acknowledge every earlier request
            qp.unacked_requests = 0
            qp.msn = (qp.msn + 1) % (1 << 24)
            qp.epsn = psn_add(packet.psn, count)
        for index in range(count):
            psn = psn_add(packet.psn, index)
            if (qp.qpn, psn) in self.faults.drop_read_rsp:
                self.faults.drop_read_rsp.discard((qp.qpn, psn))
                continue
            opcode = opcode_for("response", index, count)
            syndrome = SYN_ACK if opcode != OP_READ_RSP_MIDDLE else 0
            self._queue(Record(REC_READ_RSP, qpn=qp.qpn, psn=psn, syndrome=syndrome, msn=qp.msn, bth_opcode=opcode))

    def _ack(self, qp):
        qp.unacked_requests = 0
        self.ack_counts[qp.qpn] += 1
        self._queue(Record(REC_ACK, qpn=qp.qpn, psn=psn_add(qp.epsn, -1), syndrome=SYN_ACK, msn=qp.msn))

    def _queue(self, record):
        lose = self.faults.drop_acks.get(record.qpn, 0)
        if lose and record.rtype == REC_ACK and record.syndrome >> 5 == 0:
            self.faults.drop_acks[record.qpn] = lose - 1 if lose > 0 else lose
            self.acks_lost += 1
            return
        self.sequence += 1
        heapq.heappush(self.schedule, (self.cycle() + self.delay, self.sequence, record))
        self.wake.set()

    async def _deliver(self):
        edge = RisingEdge(self.clock)
        while True:
            if not self.schedule or self.held:
                self.wake.clear()
                await self.wake.wait()
                continue
            due, _, record = self.schedule[0]
            if due > self.cycle():
                await edge
                continue
            heapq.heappop(self.schedule)
            self.records_sent += 1
            self.port.send(record)

    async def _flush_acks(self):
        """Coalesced ACKs still owed are sent once a QP has been quiet for a while."""
        edge = RisingEdge(self.clock)
        while True:
            for _ in range(max(1, self.flush // 4)):
                await edge
            now = self.cycle()
            for qp in self.qps.values():
                if qp.unacked_requests and now - self.last_request_cycle.get(qp.qpn, now) >= self.flush:
                    self._ack(qp)

    def idle(self):
        return not self.schedule and not any(qp.unacked_requests for qp in self.qps.values())


# -----------------------------------------------------------------------------
# Local responder
# -----------------------------------------------------------------------------


@dataclass
class BuildCommand:
    qpn: int
    packets: list
    pending: PendingRecord = None
    sent: int = 0
    is_read: bool = False


class LocalResponder:
    """Issues ACK and Read response build commands and checks the frames built from them."""

    def __init__(self, port, host, checker, qp_configs, cycle, read_free, wait):
        self.port = port
        self.read_free = read_free
        self.wait = wait
        self.credit = 0
        self.host = host
        self.checker = checker
        self.qp_configs = qp_configs
        self.cycle = cycle
        self.commands = deque()
        self.outstanding = 0
        self.max_outstanding = 0
        self.frames = 0
        self.read_packets = 0
        self.poll_limit = 2000

    async def build_ack(self, qpn, psn, msn, syndrome=SYN_ACK):
        qp = self.qp_configs[qpn]
        packets = [expected_ack(qp, psn, msn, syndrome)]
        record = Record(REC_BUILD_ACK, qpn=qpn, psn=psn, msn=msn, syndrome=syndrome)
        return await self._issue(qpn, record, packets, False)

    async def build_read(self, qpn, psn, msn, addr, length, lkey, syndrome=SYN_ACK):
        qp = self.qp_configs[qpn]
        self.host.add_payload_region(addr, max(1, length), lkey)
        data = self.host.read(addr, length)
        packets = expected_read_response(qp, psn, msn, syndrome, data)
        record = Record(
            REC_BUILD_RD, qpn=qpn, psn=psn, msn=msn, syndrome=syndrome, addr=addr, length=length, lkey=lkey
        )
        return await self._issue(qpn, record, packets, True)

    async def _issue(self, qpn, record, packets, is_read):
        # RSP_FREE less the commands that the port may hold and less the commands
        # sent since it was read must stay above zero
        polls = 0
        while self.credit <= 0:
            free = await self.read_free()
            if free > RSP_QUEUE:
                self.checker.fault(f"RSP_FREE reads {free}, more than the {RSP_QUEUE} entries")
            self.credit = free - PORT_HELD
            if self.credit <= 0:
                polls += 1
                if polls > self.poll_limit:
                    self.checker.fault(f"RSP_FREE stayed zero over {self.poll_limit} reads")
                    raise AssertionError(self.checker.faults[0])
                await self.wait(20)
        self.credit -= 1
        self.outstanding += 1
        self.max_outstanding = max(self.max_outstanding, self.outstanding)
        command = BuildCommand(qpn=qpn, packets=packets, is_read=is_read)
        self.commands.append(command)
        command.pending = self.port.send(record)
        return command

    def check(self, qpn, packet):
        """A response frame left the block. Compare with the oldest command still building."""
        if not self.commands:
            self.checker.fault(f"response frame {packet.describe()} with no build command outstanding")
            return
        command = self.commands[0]
        if command.pending.accept_cycle is None:
            self.checker.fault(f"response frame {packet.describe()} before its build command was accepted")
        expected = command.packets[command.sent]
        for name in ("opcode", "psn", "dest_qpn", "payload", "se", "ackreq", "reth", "aeth"):
            if getattr(packet, name) != getattr(expected, name):
                self.checker.fault(
                    f"QP {command.qpn} response {name} differs: seen {packet.describe()}, "
                    f"expected {expected.describe()}"
                )
                break
        if qpn != command.qpn:
            self.checker.fault(f"response frame for QP {qpn}, command was for QP {command.qpn}")
        self.frames += 1
        if command.is_read:
            self.read_packets += 1
        command.sent += 1
        if command.sent == len(command.packets):
            self.commands.popleft()
            self.outstanding -= 1

    def idle(self):
        return not self.commands
