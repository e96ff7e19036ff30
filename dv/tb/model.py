# =============================================================================
# model.py : transaction model of the RC requester and packet builder
# =============================================================================

import zlib
from collections import deque
from dataclasses import dataclass, field, replace

from .layouts import (
    CST_FLUSHED,
    CST_LOCAL_ACCESS,
    CST_REMOTE_ACCESS,
    CST_REMOTE_INVALID,
    CST_REMOTE_OP,
    CST_RETRY_EXCEEDED,
    CST_RNR_EXCEEDED,
    CST_SUCCESS,
    INT_NAK,
    INT_QP_ERROR,
    INT_TIMEOUT,
    PSN_MOD,
    QPS_ERROR,
    QPS_RESET,
    QPS_RTS,
    REC_ACK,
    REC_READ_RSP,
    SYN_NAK_ACCESS,
    SYN_NAK_INVALID,
    SYN_NAK_OP,
    WQE_READ,
    WQE_SEND,
    WQE_WRITE,
    Cqe,
    QpConfig,
    Record,
    Wqe,
)

# -----------------------------------------------------------------------------
# Opcodes and frame constants
# -----------------------------------------------------------------------------

OP_SEND_FIRST      = 0x00
OP_SEND_MIDDLE     = 0x01
OP_SEND_LAST       = 0x02
OP_SEND_ONLY       = 0x04
OP_WRITE_FIRST     = 0x06
OP_WRITE_MIDDLE    = 0x07
OP_WRITE_LAST      = 0x08
OP_WRITE_ONLY      = 0x0A
OP_READ_REQUEST    = 0x0C
OP_READ_RSP_FIRST  = 0x0D
OP_READ_RSP_MIDDLE = 0x0E
OP_READ_RSP_LAST   = 0x0F
OP_READ_RSP_ONLY   = 0x10
OP_ACKNOWLEDGE     = 0x11

REQUEST_OPCODES = {
    OP_SEND_FIRST, OP_SEND_MIDDLE, OP_SEND_LAST, OP_SEND_ONLY,
    OP_WRITE_FIRST, OP_WRITE_MIDDLE, OP_WRITE_LAST, OP_WRITE_ONLY,
    OP_READ_REQUEST,
}
RESPONSE_OPCODES = {
    OP_READ_RSP_FIRST, OP_READ_RSP_MIDDLE, OP_READ_RSP_LAST, OP_READ_RSP_ONLY,
    OP_ACKNOWLEDGE,
}
RETH_OPCODES = {OP_WRITE_FIRST, OP_WRITE_ONLY, OP_READ_REQUEST}
AETH_OPCODES = {OP_READ_RSP_FIRST, OP_READ_RSP_LAST, OP_READ_RSP_ONLY, OP_ACKNOWLEDGE}

# opcode by (kind, position)
POSITION_OPCODES = {
    "send": (OP_SEND_FIRST, OP_SEND_MIDDLE, OP_SEND_LAST, OP_SEND_ONLY),
    "write": (OP_WRITE_FIRST, OP_WRITE_MIDDLE, OP_WRITE_LAST, OP_WRITE_ONLY),
    "response": (OP_READ_RSP_FIRST, OP_READ_RSP_MIDDLE, OP_READ_RSP_LAST, OP_READ_RSP_ONLY),
}

ETH_HEADER  = 14
ROCE_PORT   = 4791
ICRC_BYTES  = 4
MAX_READ_RESPONSES = 256

# Frame bytes replaced by 0xFF before the ICRC is computed
ICRC_MASKED = (15, 22, 24, 25, 40, 41, 46)


def packet_count(length, mtu):
    return max(1, (length + mtu - 1) // mtu)


def opcode_for(kind, index, count):
    first, middle, last, only = POSITION_OPCODES[kind]
    if count == 1:
        return only
    if index == 0:
        return first
    if index == count - 1:
        return last
    return middle


def pad_count(length):
    return (4 - length % 4) % 4


def psn_add(psn, count):
    return (psn + count) % PSN_MOD


def psn_diff(newer, older):
    return (newer - older) % PSN_MOD


# -----------------------------------------------------------------------------
# Checksums
# -----------------------------------------------------------------------------


def ones_complement_sum(words):
    total = 0
    for word in words:
        total += word
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ipv4_checksum(header):
    words = [int.from_bytes(header[k:k + 2], "big") for k in range(0, len(header), 2)]
    return (~ones_complement_sum(words)) & 0xFFFF


def icrc(frame_without_icrc):
    masked = bytearray(frame_without_icrc)
    for offset in ICRC_MASKED:
        masked[offset] = 0xFF
    return zlib.crc32(b"\xff" * 8 + bytes(masked[ETH_HEADER:])) & 0xFFFFFFFF


# -----------------------------------------------------------------------------
# Packets
# -----------------------------------------------------------------------------


@dataclass
class Packet:
    """One frame's transport content, as the model predicts or the parser finds it."""

    opcode: int
    psn: int
    dest_qpn: int = 0
    payload: bytes = b""
    se: bool = False
    ackreq: bool = False
    reth: tuple = None       # (virtual address, rkey, DMA length)
    aeth: tuple = None       # (syndrome, MSN)
    qpn: int = None          # local QP, filled in by the environment
    wqe_idx: int = None
    note: str = ""

    def describe(self):
        text = f"op 0x{self.opcode:02x} psn 0x{self.psn:06x} len {len(self.payload)}"
        if self.reth:
            text += f" reth va 0x{self.reth[0]:x} rkey 0x{self.reth[1]:08x} len {self.reth[2]}"
        if self.aeth:
            text += f" aeth syn 0x{self.aeth[0]:02x} msn {self.aeth[1]}"
        flags = [name for name, value in (("se", self.se), ("ackreq", self.ackreq)) if value]
        if flags:
            text += " " + ",".join(flags)
        return text


@dataclass
class GlobalConfig:
    src_mac: int = 0x02_00_00_00_00_AA
    ttl: int = 64
    ackreq_log2: int = 0
    tick_prescale: int = 589

    def ackreq_inside(self, psn):
        """AckReq inside a message: the low LOG2 bits of the PSN are all ones, two bits when LOG2 is 0."""
        mask = (1 << (self.ackreq_log2 or 2)) - 1
        return psn & mask == mask


def build_frame(packet, qp, glb):
    """Expected frame bytes, Ethernet header through ICRC."""
    ext = b""
    if packet.reth is not None:
        va, rkey, length = packet.reth
        ext = va.to_bytes(8, "big") + rkey.to_bytes(4, "big") + length.to_bytes(4, "big")
    elif packet.aeth is not None:
        syndrome, msn = packet.aeth
        ext = bytes([syndrome]) + msn.to_bytes(3, "big")
    pad = pad_count(len(packet.payload))
    ip_length = 20 + 8 + 12 + len(ext) + len(packet.payload) + pad + ICRC_BYTES

    ethernet = qp.dst_mac.to_bytes(6, "big") + glb.src_mac.to_bytes(6, "big") + b"\x08\x00"
    ip = bytearray(
        bytes([0x45, qp.tos])
        + ip_length.to_bytes(2, "big")
        + b"\x00\x00\x40\x00"
        + bytes([glb.ttl, 17])
        + b"\x00\x00"
        + qp.src_ip.to_bytes(4, "big")
        + qp.dst_ip.to_bytes(4, "big")
    )
    ip[10:12] = ipv4_checksum(ip).to_bytes(2, "big")
    udp = qp.udp_sport.to_bytes(2, "big") + ROCE_PORT.to_bytes(2, "big")
    udp += (ip_length - 20).to_bytes(2, "big") + b"\x00\x00"
    bth = bytes([
        packet.opcode,
        (int(packet.se) << 7) | (1 << 6) | (pad << 4),
    ])
    bth += qp.pkey.to_bytes(2, "big") + b"\x00" + qp.dest_qpn.to_bytes(3, "big")
    bth += bytes([int(packet.ackreq) << 7]) + packet.psn.to_bytes(3, "big")

    frame = ethernet + bytes(ip) + udp + bth + ext + packet.payload + bytes(pad)
    return frame + icrc(frame).to_bytes(4, "little")


# -----------------------------------------------------------------------------
# Recovery timing and syndromes
# -----------------------------------------------------------------------------

TICK_US = 1.024

# RNR timer table of the InfiniBand Architecture Specification Volume 1, in microseconds
RNR_DELAY_US = (
    655360, 10,     20,     30,     40,     60,     80,     120,
    160,    240,    320,    480,    640,    960,    1280,   1920,
    2560,   3840,   5120,   7680,   10240,  15360,  20480,  30720,
    40960,  61440,  81920,  122880, 163840, 245760, 327680, 491520,
)

SYN_KIND_ACK = 0
SYN_KIND_RNR = 1
SYN_KIND_NAK = 3
SYN_SEQ      = 0x60

NAK_STATUS = {
    SYN_NAK_INVALID: CST_REMOTE_INVALID,
    SYN_NAK_ACCESS:  CST_REMOTE_ACCESS,
    SYN_NAK_OP:      CST_REMOTE_OP,
}
NAK_COUNTER = {
    SYN_NAK_INVALID: "nak_invalid",
    SYN_NAK_ACCESS:  "nak_access",
    SYN_NAK_OP:      "nak_op",
}

# Requests of a QP still allowed on the wire after its error move or reset, because packets
# past check-in leave the block anyway
STRAGGLER_CYCLES = 3000


def ack_timeout_ticks(code):
    """4.096 us times 2^code, in ticks of 1.024 us."""
    return 4 << code


def rnr_delay_ticks(code):
    return RNR_DELAY_US[code & 0x1F] / TICK_US


def before(psn, other):
    """psn is earlier than other, modulo 2^24."""
    return 0 < psn_diff(other, psn) < PSN_MOD // 2


# -----------------------------------------------------------------------------
# Requester model
# -----------------------------------------------------------------------------


@dataclass
class PostedWqe:
    index: int
    wqe: Wqe
    payload: bytes
    kind: str


@dataclass
class QpModel:
    config: QpConfig
    next_psn: int = 0
    head: PostedWqe = None
    offset: int = 0
    posted: deque = field(default_factory=deque)
    requests: list = field(default_factory=list)
    sent_packets: int = 0
    rewind_psn: int = None          # rewind applied by the block whose restart has not reached the wire
    rewind_kind: str = None
    nak_psns: list = field(default_factory=list)     # sequence error rewinds, implied ones included
    rewinds: list = field(default_factory=list)      # (PSN, kind) of every rewind
    restarts: list = field(default_factory=list)     # (PSN, PSNs discarded) seen on the wire
    sent_after_nak: int = 0

    # recovery state
    state: int = QPS_RTS
    una: int = 0
    retry_left: int = 7
    rnr_left: int = 7
    copy_psn: int = None
    replay: bool = False
    horizon: int = 0
    ignoring: bool = False
    order: deque = field(default_factory=deque)      # posted WQEs not yet completed
    timer_floor: int = 0
    restart_floor: int = 0
    error_cycle: int = None
    error: tuple = None                              # (status, WQE index, syndrome)
    timeouts: list = field(default_factory=list)     # (wire cycle, PSN)
    rnr_waits: list = field(default_factory=list)    # (accept cycle, PSN, timer code)
    read_requests: list = field(default_factory=list)  # (first PSN, last PSN) on the wire
    reads_unanswered: list = field(default_factory=list)  # (first PSN, last PSN) sent, not all answered
    copies: list = field(default_factory=list)         # PSNs of sequence error NAK copies dropped
    most_reads: int = 0
    acked_at_modify: set = field(default_factory=set)   # WQEs that may complete SUCCESS or FLUSHED
    read_error: tuple = None                            # (WQE index, log PSN) of a report not yet moved
    late_rewind: tuple = None                           # (wire PSN, NAK PSN) of a cut NAK that may still rewind
    restart_low: int = None                             # oldest PSN a timeout just before the error move names
    halt_psn: int = None                                # failed request packet, nothing from it on may leave


@dataclass
class Message:
    """A message in flight, from its first request to its completion."""

    qpn: int
    wqe_idx: int
    opcode: int
    first_psn: int
    last_psn: int
    is_read: bool
    done_issuing: bool = False
    read_ranges: list = field(default_factory=list)
    posted: PostedWqe = None


@dataclass
class ErrorEntry:
    qpn: int
    psn: int
    overrun: bool = False


COUNTERS = (
    "ack_drop_window", "ack_drop_state", "retx", "timeout", "rnr_wait", "nak_seq",
    "nak_rnr", "nak_access", "nak_invalid", "nak_op",
)


class RequesterModel:
    """Predicts every QP's request packets and completions from its context, posted WQEs and
    the ACK records accepted by the block.

    Send and Write packets are fully determined. The length of a Read request depends on the
    free PSN credits when it is built, so a request may be cut short to a multiple of the MTU
    unless the test has declared that credits cannot run short. ACK timeouts are internal to
    the block, so a timeout is recognised by its restart at the oldest unacknowledged PSN.
    """

    def __init__(self, glb):
        self.glb = glb
        self.qps = {}
        self.expected_completions = {}
        self.strict_reads = True
        self.check_read_limit = False
        self.counts = dict.fromkeys(COUNTERS, 0)
        self.errors = {}
        self.interrupts = 0

    # setup and posting

    def add_qp(self, config, cycle=0):
        qp = QpModel(config=config, next_psn=config.psn, una=config.psn, state=config.state)
        qp.retry_left = config.retry_cnt
        qp.rnr_left = config.rnr_retry
        qp.timer_floor = cycle + self.timeout_cycles(qp)
        self.qps[config.qpn] = qp
        self.expected_completions[config.qpn] = deque()

    def post(self, qpn, index, wqe, payload):
        kind = {WQE_WRITE: "write", WQE_READ: "read"}.get(wqe.opcode, "send")
        qp = self.qps[qpn]
        posted = PostedWqe(index=index, wqe=wqe, payload=payload, kind=kind)
        qp.posted.append(posted)
        qp.order.append(posted)

        # a doorbell that reaches the block before its error move may still send, as a straggler
        if qp.state == QPS_ERROR:
            self.expected_completions[qpn].append(self._cqe(qpn, posted, CST_FLUSHED))

    def completed(self, qpn, index):
        qp = self.qps.get(qpn)
        if qp is None:
            return
        for posted in qp.order:
            if posted.index == index:
                qp.order.remove(posted)
                return

    def timeout_cycles(self, qp):
        return ack_timeout_ticks(qp.config.timeout) * self.glb.tick_prescale

    def rnr_cycles(self, code):
        return int(rnr_delay_ticks(code) * self.glb.tick_prescale)

    # request stream

    def _head(self, qp):
        if qp.head is None and qp.posted:
            qp.head = qp.posted.popleft()
            qp.offset = 0
        return qp.head

    def expected_next(self, qpn):
        """The next request packet of the QP, or None when nothing is posted.

        For a Read the request asks for the most it may; check_request allows a shorter one.
        """
        qp = self.qps[qpn]
        head = self._head(qp)
        if head is None:
            return None
        mtu = qp.config.mtu
        wqe = head.wqe
        if head.kind == "read":
            remaining = wqe.message_length - qp.offset
            responses = min(packet_count(remaining, mtu), MAX_READ_RESPONSES)
            if qp.replay and before(qp.next_psn, qp.horizon):
                responses = 1
            length = remaining if responses == packet_count(remaining, mtu) else responses * mtu
            return Packet(
                opcode=OP_READ_REQUEST,
                psn=qp.next_psn,
                dest_qpn=qp.config.dest_qpn,
                ackreq=True,
                reth=(wqe.remote_addr + qp.offset, wqe.rkey, length),
                qpn=qpn,
                wqe_idx=head.index,
            )
        count = packet_count(wqe.message_length, mtu)
        index = qp.offset // mtu
        payload = head.payload[qp.offset:qp.offset + mtu]
        opcode = opcode_for(head.kind, index, count)
        last = index == count - 1
        reth = None
        if head.kind == "write" and index == 0:
            reth = (wqe.remote_addr, wqe.rkey, wqe.message_length)
        return Packet(
            opcode=opcode,
            psn=qp.next_psn,
            dest_qpn=qp.config.dest_qpn,
            payload=payload,
            se=head.kind == "send" and last and wqe.solicited,
            ackreq=last or self.glb.ackreq_inside(qp.next_psn),
            reth=reth,
            qpn=qpn,
            wqe_idx=head.index,
        )

    def check_request(self, qpn, packet, cycle=None):
        """Compare a request seen on the wire with the model and advance. Returns a list of faults."""
        qp = self.qps[qpn]
        faults = []
        timing = []
        if qp.halt_psn is not None and not before(packet.psn, qp.halt_psn):
            return [f"QP {qpn}: request {packet.describe()} sent after the failed payload read of "
                    f"PSN 0x{qp.halt_psn:06x}"]
        if qp.state != QPS_RTS:
            late = cycle is not None and qp.error_cycle is not None and cycle - qp.error_cycle > STRAGGLER_CYCLES
            if qp.state == QPS_RESET:
                return [f"QP {qpn}: request {packet.describe()} {cycle - qp.error_cycle} cycles after its reset"] \
                    if late else []
            if late:
                return [f"QP {qpn}: request {packet.describe()} {cycle - qp.error_cycle} cycles after its error move"]
            if qp.rewind_psn is not None and packet.psn == qp.rewind_psn:
                self._rewind(qp)
            elif self._timeout_before_error(qp, packet.psn, cycle):
                qp.rewind_psn, qp.rewind_kind = packet.psn, "timeout"
                qp.restart_low = None
                self._rewind(qp)
            elif packet.psn != qp.next_psn:
                return [f"QP {qpn}: request {packet.describe()} after its error move does not continue at "
                        f"0x{qp.next_psn:06x}"]
        elif qp.rewind_psn is not None and packet.psn == qp.rewind_psn:
            if qp.rewind_kind == "rnr" and cycle is not None and cycle < qp.restart_floor:
                timing.append(f"QP {qpn}: restart at 0x{packet.psn:06x} in cycle {cycle}, RNR delay ends "
                              f"no earlier than cycle {qp.restart_floor}")
            self._rewind(qp)
        elif qp.rewind_psn is not None:
            qp.sent_after_nak += 1
        elif self.late_restart(qp, packet.psn):
            self._start_rewind(qp, packet.psn, "seq")
            qp.copy_psn = packet.psn
            qp.late_rewind = None
            self._rewind(qp)
        elif packet.psn != qp.next_psn and self.timeout_possible(qp, packet.psn):
            timing += self._timeout(qp, cycle)

        expected = self.expected_next(qpn)
        if expected is None:
            return timing + [f"QP {qpn}: unexpected request {packet.describe()} (nothing posted)"]
        head = qp.head
        mtu = qp.config.mtu

        # Read requests may be cut short by free credits
        if expected.opcode == OP_READ_REQUEST and packet.opcode == OP_READ_REQUEST and packet.reth:
            want = expected.reth[2]
            got = packet.reth[2]
            remaining = head.wqe.message_length - qp.offset
            allowed = got == want
            if not self.strict_reads and got < remaining and got % mtu == 0 and 0 < got // mtu:
                allowed = True
            if not allowed:
                faults.append(f"QP {qpn}: Read request length {got}, expected {want}")
            else:
                expected.reth = (expected.reth[0], expected.reth[1], got)

        for name in ("opcode", "psn", "dest_qpn", "payload", "se", "ackreq", "reth", "aeth"):
            seen = getattr(packet, name)
            want = getattr(expected, name)
            if seen != want:
                if name == "payload":
                    faults.append(
                        f"QP {qpn}: payload differs at byte {first_difference(seen, want)} "
                        f"(len {len(seen)} vs {len(want)}), expected {expected.describe()}"
                    )
                else:
                    faults.append(f"QP {qpn}: {name} {fmt(seen)}, expected {fmt(want)} in {expected.describe()}")
        if faults:
            return timing + faults

        # advance
        faults = timing
        qp.sent_packets += 1
        if expected.opcode == OP_READ_REQUEST:
            length = expected.reth[2]
            responses = packet_count(length, mtu)
            first = qp.next_psn
            last = psn_add(first, responses - 1)
            faults += self._check_read_limit(qp, first, last)
            self._note_read_sent(qp, first, last)
            qp.next_psn = psn_add(qp.next_psn, responses)
            qp.offset += length
            done = qp.offset >= head.wqe.message_length
            self._note_request(qpn, head, first, last, True, done, responses)
        else:
            first = qp.next_psn
            qp.next_psn = psn_add(qp.next_psn, 1)
            qp.offset += len(expected.payload)
            done = qp.offset >= head.wqe.message_length
            self._note_request(qpn, head, first, first, False, done, 1)
        if done:
            qp.head = None
        return faults

    def _check_read_limit(self, qp, first, last):
        limit = qp.config.max_rd or 16
        qp.read_requests = [r for r in qp.read_requests if not before(r[1], qp.una)]
        qp.read_requests.append((first, last))
        qp.most_reads = max(qp.most_reads, len(qp.read_requests))
        if self.check_read_limit and len(qp.read_requests) > limit:
            return [f"QP {qp.config.qpn}: Read request at 0x{first:06x} makes {len(qp.read_requests)} outstanding, "
                    f"max_rd {limit}"]
        return []

    def _note_read_sent(self, qp, first, last):
        """A replayed request lies inside the PSNs of the one first sent, so only a new range is kept."""
        for low, high in qp.reads_unanswered:
            if psn_diff(first, low) <= psn_diff(high, low):
                return
        qp.reads_unanswered.append((first, last))

    def _note_request(self, qpn, head, first_psn, last_psn, is_read, done, responses):
        qp = self.qps[qpn]
        messages = qp.requests
        if messages and messages[-1].wqe_idx == head.index and not messages[-1].done_issuing:
            message = messages[-1]
            message.last_psn = last_psn
        else:
            message = Message(
                qpn=qpn,
                wqe_idx=head.index,
                opcode=head.wqe.opcode if head.wqe.opcode in (WQE_SEND, WQE_WRITE, WQE_READ) else WQE_SEND,
                first_psn=first_psn,
                last_psn=last_psn,
                is_read=is_read,
                posted=head,
            )
            messages.append(message)
        if is_read:
            message.read_ranges.append((first_psn, responses))
        message.done_issuing = done

        # a message finished by packets that a pending rewind discards completes only when resent
        if done and qp.rewind_psn is None and qp.state == QPS_RTS:
            self.expected_completions[qpn].append(
                Cqe(wqe_idx=head.index, qpn=qpn, opcode=message.opcode, status=CST_SUCCESS)
            )

    def pending(self, qpn):
        qp = self.qps[qpn]
        return qp.head is not None or bool(qp.posted)

    # acknowledgement records

    def _live(self, qp):
        return qp.rewind_psn if qp.rewind_psn is not None else qp.next_psn

    def _window(self, qp):
        """Number of PSNs from the oldest unacknowledged one that an ACK may name."""
        size = psn_diff(self._live(qp), qp.una)
        if qp.replay:
            size = max(size, psn_diff(qp.horizon, qp.una))
        if qp.requests:
            size = max(size, psn_diff(self._message_end(qp, qp.requests[-1]), qp.una))
        return size if size < PSN_MOD // 2 else 0

    def _message_end(self, qp, message):
        """The PSN after the last one of a message, which is tracked from its first packet on."""
        if message.is_read or message.posted is None:
            return psn_add(message.last_psn, 1)
        count = packet_count(message.posted.wqe.message_length, qp.config.mtu)
        return psn_add(message.first_psn, count)

    def _in_window(self, qp, psn):
        return psn_diff(psn, qp.una) < self._window(qp)

    def _expected_response(self, qp):
        """PSN of the next response of the oldest Read not fully acknowledged, or None."""
        for message in qp.requests:
            if not message.is_read or before(message.last_psn, qp.una):
                continue
            if before(message.first_psn, qp.una) or message.first_psn == qp.una:
                return qp.una
            return message.first_psn
        return None

    def _unsent_read(self, qp):
        """Expected response of the oldest incomplete Read when a rewind has left its request unsent,
        or None. A Read counts from its first request on the wire until its last response is
        acknowledged, tracked or not. A rewind at its first PSN or inside its responses leaves it
        expecting the oldest unacknowledged PSN, which is then the live PSN, and a rewind to an
        earlier message leaves it expecting its own first PSN, past the live PSN. Once its request
        has been sent again, the expected response lies before the live PSN."""
        qp.reads_unanswered = [entry for entry in qp.reads_unanswered if not before(entry[1], qp.una)]
        if not qp.reads_unanswered:
            return None
        first = qp.reads_unanswered[0][0]
        expected = first if before(qp.una, first) else qp.una
        return None if before(expected, self._live(qp)) else expected

    def _acknowledge(self, qp, upto, cycle, reload):
        """Acknowledge every PSN before upto. Returns True if new PSNs were acknowledged."""
        live = self._live(qp)
        if before(live, upto):
            upto = live
        if not before(qp.una, upto):
            return False
        qp.una = upto
        if qp.late_rewind is not None and before(qp.late_rewind[1], upto):
            qp.late_rewind = None
        qp.copy_psn = None
        if reload:
            qp.retry_left = qp.config.retry_cnt
            qp.rnr_left = qp.config.rnr_retry
            if cycle is not None:
                qp.timer_floor = max(qp.timer_floor, cycle + self.timeout_cycles(qp))
        if qp.replay and not before(qp.una, qp.horizon):
            qp.replay = False
            qp.ignoring = False
        return True

    def is_ack(self, record):
        return record.rtype == REC_ACK and record.syndrome >> 5 == SYN_KIND_ACK

    def on_record(self, record, cycle=None):
        """Apply an accepted ACK or READ_RSP record as the block must. Returns what it did."""
        qp = self.qps.get(record.qpn)
        if qp is None or record.rtype not in (REC_ACK, REC_READ_RSP):
            return None
        if qp.state != QPS_RTS:
            self.counts["ack_drop_state"] += 1
            return "drop_state"
        psn = record.psn
        kind = record.syndrome >> 5
        is_read_rsp = record.rtype == REC_READ_RSP
        is_nak = not is_read_rsp and kind != SYN_KIND_ACK

        if not self._in_window(qp, psn):
            self.counts["ack_drop_window"] += 1
            return "drop_window"

        # a NAK past a Read that a rewind left unsent finds the send state already before that Read's
        # response, so it is dropped and not counted
        live = self._live(qp)
        unsent = self._unsent_read(qp)
        if is_nak and unsent is not None and before(unsent, psn):
            return "ignored"

        # nothing at or past the live PSN is acknowledged. The block's live PSN can be ahead of
        # the wire, so a sequence NAK cut back here may still rewind to its own PSN, unless an
        # incomplete Read lies before the live PSN, whose expected response it passes anyway.
        if not before(psn, live):
            if is_read_rsp:
                self.counts["ack_drop_window"] += 1
                return "drop_live"
            if is_nak and record.syndrome == SYN_SEQ:
                if qp.copy_psn == psn and not qp.replay:
                    qp.copies.append(psn)
                    self.counts["ack_drop_window"] += 1
                    return "copy"
                expected = self._expected_response(qp)
                if expected is None or not before(expected, live):
                    self._acknowledge(qp, live, cycle, reload=False)
                    self.counts["nak_seq"] += 1
                    self.interrupts |= INT_NAK
                    if not self._spend_retry(qp, cycle, SYN_SEQ):
                        return "error"
                    qp.late_rewind = (live, psn)
                    return "clamped"
            if is_nak:
                psn = live

        # a record that passes a missing Read response
        expected = self._expected_response(qp)
        if expected is not None:
            ahead = psn_diff(psn, expected)
            passes = ahead < PSN_MOD // 2 and (ahead > 0 or not (is_read_rsp or is_nak))
            if passes:
                if qp.ignoring:
                    return "ignored"
                return self._implied(qp, expected, cycle)
            if is_read_rsp and ahead == 0:
                qp.ignoring = False
                self._acknowledge(qp, psn_add(psn, 1), cycle, reload=True)
                return "ack"
        if is_read_rsp:
            self.counts["ack_drop_window"] += 1
            return "drop_window"

        if not is_nak:
            self._acknowledge(qp, psn_add(psn, 1), cycle, reload=True)
            return "ack"
        if kind == SYN_KIND_RNR:
            return self._rnr(qp, psn, record.syndrome, cycle)
        if record.syndrome == SYN_SEQ:
            if qp.copy_psn == psn:
                qp.copies.append(psn)
                self.counts["ack_drop_window"] += 1
                return "copy"
            self._acknowledge(qp, psn, cycle, reload=False)
            self.counts["nak_seq"] += 1
            self.interrupts |= INT_NAK
            if not self._spend_retry(qp, cycle, SYN_SEQ):
                return "error"
            self._start_rewind(qp, psn, "seq")
            qp.copy_psn = psn
            return "rewind"
        if record.syndrome in NAK_STATUS:
            una = qp.una
            self._acknowledge(qp, psn, cycle, reload=False)
            self.counts[NAK_COUNTER[record.syndrome]] += 1
            self.interrupts |= INT_NAK
            holder = self._holder(qp, psn)
            self._error(qp, NAK_STATUS[record.syndrome], holder, record.syndrome, psn, cycle)
            qp.restart_low = una
            return "error"
        return "unknown"

    def note_nak(self, qpn, psn):
        """A sequence error NAK at psn was accepted. Returns False when the block drops it."""
        record = Record(REC_ACK, qpn=qpn, psn=psn, syndrome=SYN_SEQ)
        return self.on_record(record) == "rewind"

    def _implied(self, qp, expected, cycle):
        self._acknowledge(qp, expected, cycle, reload=False)
        self.counts["nak_seq"] += 1
        self.interrupts |= INT_NAK
        if not self._spend_retry(qp, cycle, 0):
            return "error"
        self._start_rewind(qp, expected, "implied")
        qp.copy_psn = expected
        self._start_replay(qp)
        qp.ignoring = True
        return "implied"

    def _rnr(self, qp, psn, syndrome, cycle):
        self._acknowledge(qp, psn, cycle, reload=False)
        self.counts["nak_rnr"] += 1
        self.interrupts |= INT_NAK
        qp.last_rnr_psn = psn
        if qp.config.rnr_retry != 7:
            if qp.rnr_left == 0:
                self._error(qp, CST_RNR_EXCEEDED, self._oldest_unacknowledged(qp), syndrome, psn, cycle)
                return "error"
            qp.rnr_left -= 1
        self.counts["rnr_wait"] += 1
        code = syndrome & 0x1F
        qp.rnr_waits.append((cycle, psn, code))
        qp.restart_floor = (cycle or 0) + self.rnr_cycles(code)
        qp.timer_floor = max(qp.timer_floor, qp.restart_floor + self.timeout_cycles(qp))
        self._start_rewind(qp, psn, "rnr")
        return "rnr"

    def _spend_retry(self, qp, cycle, syndrome):
        if qp.retry_left == 0:
            self._error(qp, CST_RETRY_EXCEEDED, self._oldest_unacknowledged(qp), syndrome, qp.una, cycle)
            return False
        qp.retry_left -= 1
        return True

    def _start_replay(self, qp):
        live = qp.next_psn
        if not qp.replay or before(qp.horizon, live):
            qp.horizon = live
        qp.replay = True

    def _start_rewind(self, qp, psn, kind):
        qp.rewinds.append((psn, kind))
        if kind in ("seq", "implied"):
            qp.nak_psns.append(psn)
        qp.rewind_psn = psn
        qp.rewind_kind = kind
        qp.sent_after_nak = 0
        resent = {m.wqe_idx for m in qp.requests if reaches(m, psn)}
        expected = self.expected_completions[qp.config.qpn]
        kept = [cqe for cqe in expected if cqe.wqe_idx not in resent]
        expected.clear()
        expected.extend(kept)

    def _timeout_before_error(self, qp, psn, cycle):
        """A restart of a QP in error that an ACK timeout rewind taken just before the move explains.
        The rewind names the oldest unacknowledged PSN as of before the record that moved the QP."""
        if qp.restart_low is None or cycle is None or cycle < qp.timer_floor or psn == qp.next_psn:
            return False
        return psn_diff(psn, qp.restart_low) <= psn_diff(qp.una, qp.restart_low)

    def timeout_possible(self, qp, psn):
        return qp.state == QPS_RTS and psn == qp.una and psn_diff(qp.next_psn, qp.una) != 0

    def _timeout(self, qp, cycle):
        faults = []
        qpn = qp.config.qpn
        qp.timeouts.append((cycle, qp.una))
        self.counts["timeout"] += 1
        self.interrupts |= INT_TIMEOUT
        if qp.copies and qp.copies[-1] == qp.una:
            faults.append(f"QP {qpn}: restart at 0x{qp.una:06x} follows a copy of a sequence error NAK, "
                          "which must be dropped")
        elif cycle is not None and cycle < qp.timer_floor:
            faults.append(f"QP {qpn}: timeout restart at 0x{qp.una:06x} in cycle {cycle}, "
                          f"the ACK timer expires no earlier than cycle {qp.timer_floor}")
        qp.timer_floor = max(qp.timer_floor, cycle or 0) + self.timeout_cycles(qp)
        if qp.retry_left == 0:
            faults.append(f"QP {qpn}: timeout restart at 0x{qp.una:06x} with no retry left")
        else:
            qp.retry_left -= 1
        self._start_replay(qp)
        qp.ignoring = True
        self._start_rewind(qp, qp.una, "timeout")
        self._rewind(qp)
        return faults

    def is_restart(self, qpn, psn, cycle=None):
        qp = self.qps.get(qpn)
        if qp is None:
            return False
        if qp.rewind_psn is not None:
            return psn == qp.rewind_psn
        if qp.state == QPS_ERROR:
            return self._timeout_before_error(qp, psn, cycle)
        return self.late_restart(qp, psn) or self.timeout_possible(qp, psn)

    def late_restart(self, qp, psn):
        """A restart that a cut sequence NAK explains: the block cuts it at its own live PSN, which
        lies between the wire's and the NAK's."""
        if qp.late_rewind is None or not before(psn, qp.next_psn):
            return False
        low, high = qp.late_rewind
        return psn_diff(psn, low) <= psn_diff(high, low)

    def _rewind(self, qp):
        psn = qp.rewind_psn
        kind = qp.rewind_kind
        qp.rewind_psn = None
        qp.rewind_kind = None
        discarded = psn_diff(qp.next_psn, psn)
        qp.restarts.append((psn, discarded))
        self.counts["retx"] += discarded
        if kind == "implied" and before(qp.horizon, qp.next_psn):
            qp.horizon = qp.next_psn
        qp.read_requests = [r for r in qp.read_requests if before(r[1], psn)]

        kept = [m for m in qp.requests if not reaches(m, psn)]
        resent = [m for m in qp.requests if reaches(m, psn)]
        wqes = [m.posted for m in resent]
        if qp.head is not None and (not wqes or wqes[-1] is not qp.head):
            wqes.append(qp.head)
        qp.posted.extendleft(reversed(wqes))
        qp.head = qp.posted.popleft() if qp.posted else None
        qp.offset = 0

        # restarting inside a message keeps its first PSN and resends from the NAKed packet
        holder = resent[0] if resent else None
        if holder is not None and holder.first_psn != psn:
            before_count = psn_diff(psn, holder.first_psn)
            qp.offset = before_count * qp.config.mtu
            holder.last_psn = psn_add(psn, -1)
            holder.done_issuing = False
            ranges = []
            for first, count in holder.read_ranges:
                inside = psn_diff(psn, first)
                if inside == 0 or inside >= PSN_MOD // 2:
                    break
                ranges.append((first, min(count, inside)))
            holder.read_ranges = ranges
            kept.append(holder)
        qp.requests = kept
        qp.next_psn = psn

    # error moves

    def _holder(self, qp, psn):
        for message in qp.requests:
            if not before(message.last_psn, psn):
                return message.wqe_idx
        return qp.head.index if qp.head is not None else None

    def _acknowledged(self, qp, index):
        for message in qp.requests:
            if message.wqe_idx == index:
                return message.done_issuing and before(message.last_psn, qp.una)
        return False

    def _oldest_unacknowledged(self, qp):
        for posted in qp.order:
            if not self._acknowledged(qp, posted.index):
                return posted.index
        return None

    def _cqe(self, qpn, posted, status, syndrome=0):
        opcode = posted.wqe.opcode if posted.wqe.opcode in (WQE_SEND, WQE_WRITE, WQE_READ) else WQE_SEND
        return Cqe(wqe_idx=posted.index, qpn=qpn, opcode=opcode, status=status, syndrome=syndrome)

    def _error(self, qp, status, cause, syndrome, log_psn, cycle):
        """Move the QP to error. Acknowledged WQEs complete with SUCCESS, the cause with its status
        and every other WQE, including those posted later, with FLUSHED."""
        qpn = qp.config.qpn
        qp.state = QPS_ERROR
        qp.error_cycle = cycle
        qp.error = (status, cause, syndrome)
        qp.rewind_psn = None
        qp.rewind_kind = None
        qp.replay = False
        qp.ignoring = False
        qp.restart_low = qp.una
        qp.reads_unanswered = []
        expected = self.expected_completions[qpn]
        expected.clear()
        for posted in qp.order:
            if self._acknowledged(qp, posted.index):
                expected.append(self._cqe(qpn, posted, CST_SUCCESS))
            elif status is not None and posted.index == cause:
                expected.append(self._cqe(qpn, posted, status, syndrome))
            else:
                expected.append(self._cqe(qpn, posted, CST_FLUSHED))
        if status is not None:
            previous = self.errors.get(status)
            self.errors[status] = ErrorEntry(qpn, log_psn, previous is not None)
            self.interrupts |= INT_QP_ERROR

    def timeout_exhausted(self, qpn, cycle):
        """A RETRY_EXCEEDED completion arrived that no record explains: it is the ACK timeout that
        found no retry left, which the wire cannot show. Returns False if no such timeout can be due."""
        qp = self.qps[qpn]
        if qp.state != QPS_RTS or qp.retry_left != 0 or psn_diff(self._live(qp), qp.una) == 0:
            return False
        self.counts["timeout"] += 1
        self.interrupts |= INT_TIMEOUT
        qp.timeouts.append((cycle, qp.una))
        self._error(qp, CST_RETRY_EXCEEDED, self._oldest_unacknowledged(qp), 0, qp.una, cycle)
        return True

    def settle(self, qpn, wanted, cqe):
        """The expected completion to compare cqe with. An ACK accepted before a MODIFY to ERROR
        may be applied before or after the error move, so its WQEs complete SUCCESS or FLUSHED.
        ACKs are applied in order, so once one of them flushes, every later one does too."""
        qp = self.qps.get(qpn)
        if qp is None or wanted.wqe_idx not in qp.acked_at_modify:
            return wanted
        qp.acked_at_modify.discard(wanted.wqe_idx)
        flushed = replace(wanted, status=CST_FLUSHED)
        if cqe != flushed:
            return wanted
        expected = self.expected_completions[qpn]
        for position, entry in enumerate(expected):
            if entry.wqe_idx in qp.acked_at_modify:
                expected[position] = replace(entry, status=CST_FLUSHED)
        qp.acked_at_modify.clear()
        return flushed

    def fail_payload(self, qpn, index, first_psn, cycle, addr=None):
        """A payload read at addr of WQE index, whose first PSN is first_psn, returned an error. The
        report stays pending until the QP's error move, and a second report of the QP is dropped
        meanwhile. The failed packet and every later request packet of the QP stay off the wire
        until its context is written again, whatever the QP's state."""
        qp = self.qps[qpn]
        failed = self._failed_psn(qp, index, first_psn, addr)
        if failed is not None and (qp.halt_psn is None or before(failed, qp.halt_psn)):
            qp.halt_psn = failed
        if qp.state == QPS_RTS and qp.read_error is None:
            qp.read_error = (index, first_psn)

    def _failed_psn(self, qp, index, first_psn, addr):
        """PSN of the packet of WQE index whose payload includes the byte at addr."""
        posted = next((p for p in qp.order if p.index == index), None)
        if addr is None or posted is None or posted.wqe.inline is not None:
            return None
        offset = 0
        for sge in posted.wqe.sges:
            if sge.length and sge.addr <= addr < sge.addr + sge.length:
                return psn_add(first_psn, (offset + addr - sge.addr) // qp.config.mtu)
            offset += sge.length
        return None

    def move_pending(self, qpn, cycle):
        """A completion of the QP is taken as the sign that its pending read error has been moved.
        Records of the QP that race the move are not modelled, so tests keep them apart."""
        qp = self.qps.get(qpn)
        if qp is None or qp.read_error is None:
            return
        index, first_psn = qp.read_error
        qp.read_error = None
        if qp.state == QPS_RTS:
            self._error(qp, CST_LOCAL_ACCESS, index, 0, first_psn, cycle)

    def modify(self, qpn, state, cycle):
        qp = self.qps[qpn]

        # a move out of RTS drops a pending read error, and a reset discards it
        if state in (QPS_ERROR, QPS_RESET):
            qp.read_error = None
        if state == QPS_ERROR and qp.state != QPS_ERROR:
            # a retransmission already past check-in still leaves after the move
            rewind = (qp.rewind_psn, qp.rewind_kind)
            self._error(qp, None, None, 0, 0, cycle)
            qp.rewind_psn, qp.rewind_kind = rewind
            qp.acked_at_modify = {posted.index for posted in qp.order if self._acknowledged(qp, posted.index)}
        elif state == QPS_RESET:
            qp.state = QPS_RESET
            qp.error_cycle = cycle
            qp.rewind_psn = None
            qp.acked_at_modify.clear()
            qp.order.clear()
            qp.posted.clear()
            qp.head = None
            qp.requests = []
            qp.reads_unanswered = []
            self.expected_completions[qpn].clear()
        elif state != QPS_ERROR:
            qp.state = state


# -----------------------------------------------------------------------------
# Responses built on command
# -----------------------------------------------------------------------------


def expected_ack(qp, psn, msn, syndrome):
    return Packet(opcode=OP_ACKNOWLEDGE, psn=psn, dest_qpn=qp.dest_qpn, aeth=(syndrome, msn))


def expected_read_response(qp, psn, msn, syndrome, data):
    """The packets of a built Read response whose source bytes are data."""
    mtu = qp.mtu
    count = packet_count(len(data), mtu)
    packets = []
    for index in range(count):
        opcode = opcode_for("response", index, count)
        aeth = (syndrome, msn) if opcode != OP_READ_RSP_MIDDLE else None
        packets.append(
            Packet(
                opcode=opcode,
                psn=psn_add(psn, index),
                dest_qpn=qp.dest_qpn,
                payload=data[index * mtu:(index + 1) * mtu],
                aeth=aeth,
            )
        )
    return packets


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def reaches(message, psn):
    """The message holds psn or a later PSN."""
    return psn_diff(message.last_psn, psn) < PSN_MOD // 2


def first_difference(left, right):
    for index, (a, b) in enumerate(zip(left, right)):
        if a != b:
            return index
    return min(len(left), len(right))


def fmt(value):
    if isinstance(value, bool):
        return str(int(value))
    if isinstance(value, int):
        return f"0x{value:x}"
    if isinstance(value, tuple):
        return "(" + ", ".join(fmt(v) for v in value) + ")"
    return repr(value)
