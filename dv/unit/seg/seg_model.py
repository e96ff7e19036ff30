# =============================================================================
# seg_model.py : reference model of packet decision and SGL walk
# =============================================================================

from dataclasses import dataclass, field

PSN_MOD = 1 << 24
ADDR_MOD = 1 << 64
LEN_MOD = 1 << 32
WIDX_MOD = 1 << 16

READ_BYTES = 512
INLINE_MAX = 224
SGE_MAX = 14

WQE_SEND, WQE_WRITE, WQE_READ = 0, 1, 2
FLAG_INLINE, FLAG_SOLICITED = 1, 2

OP = {
    "SEND_FIRST": 0x00,
    "SEND_MIDDLE": 0x01,
    "SEND_LAST": 0x02,
    "SEND_ONLY": 0x04,
    "WRITE_FIRST": 0x06,
    "WRITE_MIDDLE": 0x07,
    "WRITE_LAST": 0x08,
    "WRITE_ONLY": 0x0A,
    "READ_REQUEST": 0x0C,
    "READ_RSP_FIRST": 0x0D,
    "READ_RSP_MIDDLE": 0x0E,
    "READ_RSP_LAST": 0x0F,
    "READ_RSP_ONLY": 0x10,
    "ACKNOWLEDGE": 0x11,
}
REQUEST_OPCODES = {OP[name] for name in OP if not name.startswith(("READ_RSP", "ACK"))}

ISS_MESSAGE, ISS_READ, ISS_HOLD_ACK, ISS_REPLAY = 0, 1, 2, 3

HDR_LEN_BTH, HDR_LEN_AETH, HDR_LEN_RETH = 54, 58, 70


# -----------------------------------------------------------------------------
# Packed structs, first field is the most significant
# -----------------------------------------------------------------------------


class Struct:
    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)
        self.layout = {}
        position = self.width
        for name, width in fields:
            position -= width
            self.layout[name] = (position, width)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            position, width = self.layout[name]
            word |= (value & ((1 << width) - 1)) << position
        return word

    def unpack(self, word):
        return {name: (word >> pos) & ((1 << width) - 1) for name, (pos, width) in self.layout.items()}


SEND_STATE = Struct(
    [
        ("psn", 24),
        ("wqe_idx", 16),
        ("msg_ofs", 32),
        ("sge_idx", 4),
        ("sge_ofs", 32),
        ("replay", 1),
        ("horizon", 24),
    ]
)
QPC = Struct(
    [
        ("send", SEND_STATE.width),
        ("rsvd", 96),
        ("ip_csum_part", 16),
        ("max_rd", 5),
        ("rnr_retry", 3),
        ("retry_cnt", 3),
        ("timeout", 5),
        ("ring_log_size", 4),
        ("ring_base", 56),
        ("cqn", 5),
        ("weight", 4),
        ("tos", 8),
        ("udp_sport", 16),
        ("dst_ip", 32),
        ("src_ip", 32),
        ("dst_mac", 48),
        ("pkey", 16),
        ("dest_qpn", 24),
        ("pmtu", 3),
        ("state", 3),
    ]
)
GRANT = Struct([("qpn", 10), ("kind", 2)])
QPC_REQ = Struct([("op", 2), ("qpn", 10), ("wdata", 512)])
QPC_RSP = Struct([("qpn", 10), ("rdata", 512)])
HEAD_REQ = Struct([("qpn", 10)])
WQE_BEAT = Struct([("data", 256), ("beat", 3), ("last", 1), ("wqe_idx", 16)])
RELEASE = Struct([("qpn", 10)])
CRED_REQ = Struct([("want", 9)])
CRED_RSP = Struct([("got", 9)])
BUILD_CMD = Struct(
    [
        ("is_read", 1),
        ("qpn", 10),
        ("psn", 24),
        ("msn", 24),
        ("syndrome", 8),
        ("addr", 64),
        ("length", 32),
        ("lkey", 32),
    ]
)
DMA_CMD = Struct(
    [
        ("first", 1),
        ("last", 1),
        ("is_inline", 1),
        ("lane", 5),
        ("pay_len", 13),
        ("qpn", 10),
        ("wqe_idx", 16),
        ("is_rsp", 1),
        ("addr", 64),
        ("len", 10),
        ("lkey", 32),
    ]
)
INLINE_BEAT = Struct([("data", 256), ("last", 1)])
HDR_DESC = Struct(
    [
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
)
ISSUE_REC = Struct(
    [
        ("kind", 2),
        ("qpn", 10),
        ("wqe_idx", 16),
        ("slots", 3),
        ("wqe_op", 2),
        ("first_psn", 24),
        ("last_psn", 24),
        ("done", 1),
    ]
)

GNT_PACKET, GNT_HOLD_ACK = 0, 1
QPC_READ, QPC_WRITE, QPC_CHECKOUT, QPC_CHECKIN = 0, 1, 2, 3

STATIC_FIELDS = ("dest_qpn", "pkey", "dst_mac", "src_ip", "dst_ip", "udp_sport", "tos", "ip_csum_part")


# -----------------------------------------------------------------------------
# Host-side objects
# -----------------------------------------------------------------------------


@dataclass
class Sge:
    addr: int
    length: int
    lkey: int


@dataclass
class Wqe:
    opcode: int
    length: int
    flags: int = 0
    remote_addr: int = 0
    rkey: int = 0
    sges: list = field(default_factory=list)
    inline: bytes = b""
    slots: int = 1
    sge_count: int = None
    wqe_idx: int = 0

    def data_bytes(self):
        if self.flags & FLAG_INLINE:
            return bytes(self.inline)
        out = bytearray()
        for sge in self.sges:
            out += sge.addr.to_bytes(8, "little")
            out += sge.length.to_bytes(4, "little")
            out += sge.lkey.to_bytes(4, "little")
        return bytes(out)

    def to_bytes(self):
        count = len(self.sges) if self.sge_count is None else self.sge_count
        head = bytearray(32)
        head[0] = self.opcode
        head[1] = self.flags
        head[2] = self.slots
        head[3] = count & 0xFF
        head[4:8] = (self.length % LEN_MOD).to_bytes(4, "little")
        head[8:16] = (0x1122334455667788 ^ self.wqe_idx).to_bytes(8, "little")
        head[16:24] = self.remote_addr.to_bytes(8, "little")
        head[24:28] = self.rkey.to_bytes(4, "little")
        body = bytearray(self.data_bytes())
        size = 64 * self.slots
        body += bytes((0xA5 + i) & 0xFF for i in range(size - 32 - len(body)))
        return bytes(head) + bytes(body[: size - 32])

    def beats(self):
        raw = self.to_bytes()
        return [int.from_bytes(raw[32 * b : 32 * b + 32], "little") for b in range(2 * self.slots)]


@dataclass
class QpContext:
    qpn: int
    pmtu: int
    psn: int
    wqe_idx: int
    msg_ofs: int = 0
    sge_idx: int = 0
    sge_ofs: int = 0
    replay: int = 0
    horizon: int = 0
    static: dict = field(default_factory=dict)

    def send_word(self):
        return SEND_STATE.pack(
            psn=self.psn,
            wqe_idx=self.wqe_idx,
            msg_ofs=self.msg_ofs,
            sge_idx=self.sge_idx,
            sge_ofs=self.sge_ofs,
            replay=self.replay,
            horizon=self.horizon,
        )

    def word(self):
        return QPC.pack(send=self.send_word(), pmtu=self.pmtu, state=3, **self.static)


# -----------------------------------------------------------------------------
# Rules
# -----------------------------------------------------------------------------


def legal_pmtu(pmtu):
    return min(max(pmtu, 1), 5)


def mtu_of(pmtu):
    return 128 << legal_pmtu(pmtu)


def ceil_div(value, divisor):
    return -(-value // divisor)


def before_horizon(psn, horizon):
    """A PSN is before the horizon when it lies up to 2^23 - 1 behind it, modulo 2^24."""
    return 1 <= (horizon - psn) % PSN_MOD <= (PSN_MOD >> 1) - 1


def cut_reads(addr, length):
    """Contiguous bytes as reads that stop at every 512-byte host boundary."""
    reads = []
    while length > 0:
        size = min(length, READ_BYTES - addr % READ_BYTES)
        reads.append((addr, size))
        addr = (addr + size) % ADDR_MOD
        length -= size
    return reads


def walk_sgl(wqe, sge_idx, sge_ofs, pay):
    """Reads of one packet from (sge_idx, sge_ofs), and the position after it.

    SGEs past the count are not there. The last SGE of the list is taken as long as
    the message needs, so a list shorter than the message never stops the walk.
    """
    count = len(wqe.sges) if wqe.sge_count is None else wqe.sge_count
    count = min(max(count, 1), SGE_MAX)
    sges = list(wqe.sges) + [Sge(0, 0, 0)] * (count - len(wqe.sges))
    last = count - 1
    index, offset = sge_idx, sge_ofs
    while index < last and offset >= sges[index].length:
        offset -= sges[index].length
        index += 1
    index = min(index, last)
    reads = []
    remaining = pay
    while remaining > 0:
        sge = sges[index]
        left = None if index == last else sge.length - offset
        if left == 0:
            index += 1
            offset = 0
            continue
        addr = (sge.addr + offset) % ADDR_MOD
        size = min(remaining, READ_BYTES - addr % READ_BYTES)
        if left is not None:
            size = min(size, left)
        reads.append((addr, size, sge.lkey))
        offset += size
        remaining -= size
    if index != last and offset == sges[index].length and pay > 0:
        index, offset = index + 1, 0
    return reads, index, offset % LEN_MOD


def hdr_record(qpc, **fields):
    record = {name: 0 for name, _ in HDR_DESC.fields}
    record.update({name: qpc.static.get(name, 0) for name in STATIC_FIELDS})
    record.update(fields)
    return record


class SegmenterModel:
    """Expected outputs for the grants and build commands, in the order they were taken."""

    def __init__(self, contexts, wqes, ackreq_bits=2):
        self.ackreq_bits = ackreq_bits
        self.ctx = {qpn: QpContext(**vars(ctx)) for qpn, ctx in contexts.items()}
        self.wqes = {qpn: list(items) for qpn, items in wqes.items()}
        self.hdr_req = []
        self.hdr_rsp = []
        self.dma_req = []
        self.dma_rsp = []
        self.inline = []
        self.issue = []
        self.checkin = []
        self.notes = []
        self.read_requests = []
        self.note_reads = []
        self.credit_wants = []

    def interval_ackreq(self, psn):
        """AckReq inside a message: the low PSN bits of the interval are all ones."""
        span = 1 << self.ackreq_bits
        return psn % span == span - 1

    def dma_group(self, qpn, wqe_idx, is_rsp, lane, pay, reads):
        group = []
        for number, (addr, size, lkey) in enumerate(reads):
            group.append(
                {
                    "first": int(number == 0),
                    "last": int(number == len(reads) - 1),
                    "is_inline": 0,
                    "lane": lane % 32,
                    "pay_len": pay,
                    "qpn": qpn,
                    "wqe_idx": wqe_idx,
                    "is_rsp": is_rsp,
                    "addr": addr,
                    "len": size,
                    "lkey": lkey,
                }
            )
        return group

    def empty_cmd(self, qpn, wqe_idx, lane):
        """A request packet without payload passes the payload DMA as an inline command of no
        bytes, so that the halt of a failed QP meets it in packet order."""
        return [
            {
                "first": 1,
                "last": 1,
                "is_inline": 1,
                "lane": lane % 32,
                "pay_len": 0,
                "qpn": qpn,
                "wqe_idx": wqe_idx,
                "is_rsp": 0,
                "addr": 0,
                "len": 0,
                "lkey": 0,
            }
        ]

    def grant(self, kind, qpn, credits):
        if kind == GNT_HOLD_ACK:
            self.issue.append({"kind": ISS_HOLD_ACK, "qpn": qpn})
            return
        ctx = self.ctx[qpn]
        wqe = self.wqes[qpn][0]
        assert wqe.wqe_idx == ctx.wqe_idx, f"QP {qpn}: model head WQE out of step"
        mtu = mtu_of(ctx.pmtu)
        op = wqe.opcode if wqe.opcode in (WQE_SEND, WQE_WRITE, WQE_READ) else WQE_SEND
        inline = bool(wqe.flags & FLAG_INLINE) and op != WQE_READ
        length = min(wqe.length, INLINE_MAX) if inline else wqe.length
        slots = min(max(wqe.slots, 1), 4)
        psn = ctx.psn
        rem = max(0, length - ctx.msg_ofs)
        first = ctx.msg_ofs == 0
        replaying = bool(ctx.replay) and before_horizon(psn, ctx.horizon)
        issue_base = {"qpn": qpn, "wqe_idx": wqe.wqe_idx, "slots": slots, "wqe_op": op, "first_psn": psn}

        if op == WQE_READ:
            n_full = max(1, ceil_div(rem, mtu))
            # a replayed request asks for one response only
            want = 0 if replaying else min(n_full - 1, 255)
            got = 0
            if want > 0:
                asked, got = credits.pop(0)
                assert asked == want, f"QP {qpn}: credit request {asked}, expected {want}"
            chunk = min(rem, (1 + got) * mtu)
            count = max(1, ceil_div(chunk, mtu))
            done = chunk == rem
            self.hdr_req.append(
                hdr_record(
                    ctx,
                    qpn=qpn,
                    opcode=OP["READ_REQUEST"],
                    ackreq=1,
                    psn=psn,
                    has_reth=1,
                    reth_va=(wqe.remote_addr + ctx.msg_ofs) % ADDR_MOD,
                    reth_rkey=wqe.rkey,
                    reth_len=chunk,
                )
            )
            kind_rec = ISS_MESSAGE if first else (ISS_REPLAY if replaying else ISS_READ)
            self.issue.append(
                dict(issue_base, kind=kind_rec, last_psn=(psn + count - 1) % PSN_MOD, done=int(done))
            )
            # a Read request carries no WQE index to the payload DMA, which never reports it
            self.dma_req.append(self.empty_cmd(qpn, 0, 0))
            ctx.psn = (psn + count) % PSN_MOD
            ended = done
            self.read_requests.append(qpn)
            if not done:
                ctx.msg_ofs += chunk
        else:
            last = rem <= mtu
            pay = rem if last else mtu
            is_write = op == WQE_WRITE
            pos = ("ONLY" if last else "FIRST") if first else ("LAST" if last else "MIDDLE")
            opcode = OP[("WRITE_" if is_write else "SEND_") + pos]
            has_reth = is_write and first
            hdr = hdr_record(
                ctx,
                qpn=qpn,
                opcode=opcode,
                se=int(not is_write and last and bool(wqe.flags & FLAG_SOLICITED)),
                ackreq=int(last or self.interval_ackreq(psn)),
                pad=(-pay) % 4,
                psn=psn,
                pay_len=pay,
                has_reth=int(has_reth),
            )
            if has_reth:
                hdr.update(reth_va=wqe.remote_addr, reth_rkey=wqe.rkey, reth_len=length)
            lane = HDR_LEN_RETH if has_reth else HDR_LEN_BTH
            index, offset = ctx.sge_idx, ctx.sge_ofs
            if pay == 0:
                hdr["bubbles"] = 0
                self.dma_req.append(self.empty_cmd(qpn, wqe.wqe_idx, lane))
            elif inline:
                hdr["bubbles"] = 1
                self.dma_req.append(
                    [
                        {
                            "first": 1,
                            "last": 1,
                            "is_inline": 1,
                            "lane": lane % 32,
                            "pay_len": pay,
                            "qpn": qpn,
                            "wqe_idx": wqe.wqe_idx,
                            "is_rsp": 0,
                            "addr": 0,
                            "len": pay,
                            "lkey": 0,
                        }
                    ]
                )
                data = wqe.to_bytes()[32 : 32 + pay]
                for beat in range(ceil_div(pay, 32)):
                    chunk_bytes = data[32 * beat : 32 * beat + 32]
                    self.inline.append((chunk_bytes, int(beat == ceil_div(pay, 32) - 1)))
            else:
                reads, index, offset = walk_sgl(wqe, ctx.sge_idx, ctx.sge_ofs, pay)
                hdr["bubbles"] = min(len(reads), 255)
                self.dma_req.append(self.dma_group(qpn, wqe.wqe_idx, 0, lane, pay, reads))
            self.hdr_req.append(hdr)
            if first:
                count = max(1, ceil_div(length, mtu))
                self.issue.append(dict(issue_base, kind=ISS_MESSAGE, last_psn=(psn + count - 1) % PSN_MOD, done=1))
            else:
                # every later packet brings a live record, in a replay or not
                self.issue.append(dict(issue_base, kind=ISS_REPLAY, last_psn=psn, done=int(last)))
            ctx.psn = (psn + 1) % PSN_MOD
            ended = last
            if not last:
                ctx.msg_ofs += mtu
                ctx.sge_idx, ctx.sge_ofs = index, offset

        if ctx.replay and not before_horizon(ctx.psn, ctx.horizon):
            ctx.replay = 0
        if ended:
            ctx.wqe_idx = (ctx.wqe_idx + slots) % WIDX_MOD
            ctx.msg_ofs = ctx.sge_idx = ctx.sge_ofs = 0
            self.wqes[qpn].pop(0)
        self.checkin.append({"qpn": qpn, **SEND_STATE.unpack(ctx.send_word())})
        self.notes.append(("release" if ended else "checkin", qpn))
        self.note_reads.append(op == WQE_READ)

    def build(self, cmd):
        ctx = self.ctx[cmd["qpn"]]
        if not cmd["is_read"]:
            self.hdr_rsp.append(
                hdr_record(
                    ctx,
                    qpn=cmd["qpn"],
                    opcode=OP["ACKNOWLEDGE"],
                    psn=cmd["psn"],
                    has_aeth=1,
                    aeth_syndrome=cmd["syndrome"],
                    aeth_msn=cmd["msn"],
                )
            )
            return
        mtu = mtu_of(ctx.pmtu)
        length = cmd["length"]
        count = max(1, ceil_div(length, mtu))
        for number in range(count):
            offset = number * mtu
            pay = min(mtu, length - offset)
            first, last = number == 0, number == count - 1
            pos = ("ONLY" if last else "FIRST") if first else ("LAST" if last else "MIDDLE")
            has_aeth = pos != "MIDDLE"
            reads = [(addr, size, cmd["lkey"]) for addr, size in cut_reads((cmd["addr"] + offset) % ADDR_MOD, pay)]
            hdr = hdr_record(
                ctx,
                qpn=cmd["qpn"],
                opcode=OP["READ_RSP_" + pos],
                pad=(-pay) % 4,
                psn=(cmd["psn"] + number) % PSN_MOD,
                pay_len=pay,
                bubbles=min(len(reads), 255),
                has_aeth=int(has_aeth),
            )
            if has_aeth:
                hdr.update(aeth_syndrome=cmd["syndrome"], aeth_msn=cmd["msn"])
            self.hdr_rsp.append(hdr)
            if pay:
                lane = HDR_LEN_AETH if has_aeth else HDR_LEN_BTH
                self.dma_rsp.append(self.dma_group(cmd["qpn"], 0, 1, lane, pay, reads))


def hdr_view(record):
    """Header fields that carry meaning for this packet."""
    view = dict(record)
    if not view["has_reth"]:
        for name in ("reth_va", "reth_rkey", "reth_len"):
            view[name] = None
    if not view["has_aeth"]:
        for name in ("aeth_syndrome", "aeth_msn"):
            view[name] = None
    return view


def issue_view(record):
    if record["kind"] == ISS_HOLD_ACK:
        return {"kind": ISS_HOLD_ACK, "qpn": record["qpn"]}
    return dict(record)
