# =============================================================================
# model.py : transaction model of the RC requester and packet builder
# =============================================================================

import zlib
from collections import deque
from dataclasses import dataclass, field

from .layouts import (
    CST_SUCCESS,
    PSN_MOD,
    WQE_READ,
    WQE_SEND,
    WQE_WRITE,
    Cqe,
    QpConfig,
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
    rewind_psn: int = None          # NAKed PSN whose restart has not reached the wire yet
    nak_psns: list = field(default_factory=list)
    restarts: list = field(default_factory=list)   # (PSN, PSNs discarded)
    sent_after_nak: int = 0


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


class RequesterModel:
    """Predicts every QP's request packets and completions from its context and posted WQEs.

    Send and Write packets are fully determined. The length of a Read request depends on the
    free PSN credits when it is built, so a request may be cut short to a multiple of the MTU
    unless the test has declared that credits cannot run short.
    """

    def __init__(self, glb):
        self.glb = glb
        self.qps = {}
        self.expected_completions = {}
        self.strict_reads = True

    # setup and posting

    def add_qp(self, config):
        self.qps[config.qpn] = QpModel(config=config, next_psn=config.psn)
        self.expected_completions[config.qpn] = deque()

    def post(self, qpn, index, wqe, payload):
        kind = {WQE_WRITE: "write", WQE_READ: "read"}.get(wqe.opcode, "send")
        self.qps[qpn].posted.append(PostedWqe(index=index, wqe=wqe, payload=payload, kind=kind))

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

    def check_request(self, qpn, packet):
        """Compare a request seen on the wire with the model and advance. Returns a list of faults."""
        qp = self.qps[qpn]
        if qp.rewind_psn is not None:
            if packet.psn == qp.rewind_psn:
                self._rewind(qp)
            else:
                qp.sent_after_nak += 1
        expected = self.expected_next(qpn)
        if expected is None:
            return [f"QP {qpn}: unexpected request {packet.describe()} (nothing posted)"]
        head = qp.head
        mtu = qp.config.mtu
        faults = []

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
            return faults

        # advance
        qp.sent_packets += 1
        if expected.opcode == OP_READ_REQUEST:
            length = expected.reth[2]
            responses = packet_count(length, mtu)
            first = qp.next_psn
            qp.next_psn = psn_add(qp.next_psn, responses)
            qp.offset += length
            done = qp.offset >= head.wqe.message_length
            self._note_request(qpn, head, first, psn_add(first, responses - 1), True, done, responses)
        else:
            first = qp.next_psn
            qp.next_psn = psn_add(qp.next_psn, 1)
            qp.offset += len(expected.payload)
            done = qp.offset >= head.wqe.message_length
            self._note_request(qpn, head, first, first, False, done, 1)
        if done:
            qp.head = None
        return []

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
        if done and qp.rewind_psn is None:
            self.expected_completions[qpn].append(
                Cqe(wqe_idx=head.index, qpn=qpn, opcode=message.opcode, status=CST_SUCCESS)
            )

    def pending(self, qpn):
        qp = self.qps[qpn]
        return qp.head is not None or bool(qp.posted)

    # go-back-N

    def note_nak(self, qpn, psn):
        """A sequence error NAK at psn was accepted: PSNs before it are acknowledged, and the QP
        restarts at psn once the packets already past check-in have left. Returns False for a NAK
        at or beyond the next PSN to send, which lies outside the window and is dropped."""
        qp = self.qps[qpn]
        ahead = psn_diff(qp.next_psn, psn)
        if ahead == 0 or ahead >= PSN_MOD // 2:
            return False
        qp.nak_psns.append(psn)
        qp.rewind_psn = psn
        qp.sent_after_nak = 0
        resent = {m.wqe_idx for m in qp.requests if reaches(m, psn)}
        expected = self.expected_completions[qpn]
        kept = [cqe for cqe in expected if cqe.wqe_idx not in resent]
        expected.clear()
        expected.extend(kept)
        return True

    def is_restart(self, qpn, psn):
        qp = self.qps.get(qpn)
        return qp is not None and qp.rewind_psn is not None and psn == qp.rewind_psn

    def _rewind(self, qp):
        psn = qp.rewind_psn
        qp.rewind_psn = None
        qp.restarts.append((psn, psn_diff(qp.next_psn, psn)))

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
            before = psn_diff(psn, holder.first_psn)
            qp.offset = before * qp.config.mtu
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
