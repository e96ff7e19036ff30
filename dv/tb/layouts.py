# =============================================================================
# layouts.py : register map, host memory and record layouts
# =============================================================================

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

REG_ID                    = 0x0000
REG_VERSION               = 0x0004
REG_CTRL                  = 0x0008
REG_STATUS                = 0x000C
REG_SRC_MAC_LO            = 0x0010
REG_SRC_MAC_HI            = 0x0014
REG_IP_TTL                = 0x0018
REG_TICK_PRESCALE         = 0x001C
REG_CREDIT_FREE           = 0x0020
REG_RSP_FREE              = 0x0024
REG_INT_STATUS            = 0x0028
REG_INT_ENABLE            = 0x002C
REG_DOORBELL              = 0x0030
REG_ACKREQ_INTERVAL       = 0x0034
REG_QP_CMD                = 0x0040
REG_QP_CMD_STATUS         = 0x0044
REG_QP_DATA               = 0x0080
REG_ERR_BASE              = 0x00C0
REG_ERR_STRIDE            = 8
REG_CNT_FRAMES            = 0x0100
REG_CNT_QPC_ACCESS        = 0x0104
REG_CNT_REC_DROP          = 0x0108
REG_CNT_ACK_DROP_WINDOW   = 0x010C
REG_CNT_ACK_DROP_STATE    = 0x0110
REG_CNT_CMPL              = 0x0114
REG_CNT_RETX              = 0x0118
REG_CNT_TIMEOUT           = 0x011C
REG_CNT_RNR_WAIT          = 0x0120
REG_CNT_NAK_SEQ           = 0x0124
REG_CNT_NAK_RNR           = 0x0128
REG_CNT_NAK_REMOTE_ACCESS = 0x012C
REG_CNT_NAK_INVALID_REQ   = 0x0130
REG_CNT_NAK_REMOTE_OP     = 0x0134
REG_CNT_BYTES_LO          = 0x0138
REG_CNT_BYTES_HI          = 0x013C
REG_CQ_BASE               = 0x1000
REG_CQ_STRIDE             = 32
REG_LIMIT                 = 0x1400

CQ_BASE_LO  = 0x0
CQ_BASE_HI  = 0x4
CQ_LOG_SIZE = 0x8
CQ_CI       = 0xC
CQ_PI       = 0x10

ID_VALUE      = 0x4C595254
VERSION_VALUE = 0x00010000

STATUS_CQ_STALL    = 0x1
STATUS_QP_CMD_BUSY = 0x2
STATUS_DB_FULL     = 0x4

INT_CQ_STALL = 0x01
INT_REC_DROP = 0x02
INT_ACK_DROP = 0x04
INT_NAK      = 0x08
INT_TIMEOUT  = 0x10
INT_QP_ERROR = 0x20
INT_CMD_DONE = 0x40
INT_ALL      = 0x7F

ACKREQ_LOG2_MAX = 12
ERR_FIRST       = 1
ERR_LAST        = 6

QP_CMD_WRITE  = 1
QP_CMD_READ   = 2
QP_CMD_MODIFY = 3

NUM_QP      = 1024
NUM_CQ      = 32
PSN_CREDITS = 4096
RSP_QUEUE   = 64
PSN_MOD     = 1 << 24


def cq_register(cqn, offset):
    return REG_CQ_BASE + REG_CQ_STRIDE * cqn + offset


def err_qp_register(status):
    return REG_ERR_BASE + REG_ERR_STRIDE * status


def err_psn_register(status):
    return REG_ERR_BASE + REG_ERR_STRIDE * status + 4


# -----------------------------------------------------------------------------
# QP context
# -----------------------------------------------------------------------------

QPS_RESET = 0
QPS_INIT  = 1
QPS_RTR   = 2
QPS_RTS   = 3
QPS_ERROR = 6

MTU_BYTES = {1: 256, 2: 512, 3: 1024, 4: 2048, 5: 4096}

# name: (low bit, width)
QPC_FIELDS = {
    "state":         (0, 3),
    "pmtu":          (3, 3),
    "dest_qpn":      (6, 24),
    "pkey":          (30, 16),
    "dst_mac":       (46, 48),
    "src_ip":        (94, 32),
    "dst_ip":        (126, 32),
    "udp_sport":     (158, 16),
    "tos":           (174, 8),
    "weight":        (182, 4),
    "cqn":           (186, 5),
    "ring_base":     (191, 56),
    "ring_log_size": (247, 4),
    "timeout":       (251, 5),
    "retry_cnt":     (256, 3),
    "rnr_retry":     (259, 3),
    "max_rd":        (262, 5),
    "ip_csum_part":  (267, 16),
    "horizon":       (379, 24),
    "replay":        (403, 1),
    "sge_ofs":       (404, 32),
    "sge_idx":       (436, 4),
    "msg_ofs":       (440, 32),
    "wqe_idx":       (472, 16),
    "psn":           (488, 24),
}


@dataclass
class QpConfig:
    qpn: int
    pmtu: int = 5
    dest_qpn: int = 0
    pkey: int = 0xFFFF
    dst_mac: int = 0x02_00_00_00_00_01
    src_ip: int = 0x0A000001
    dst_ip: int = 0x0A000002
    udp_sport: int = 0xC000
    tos: int = 0
    weight: int = 1
    cqn: int = 0
    ring_base: int = 0
    ring_log_size: int = 6
    timeout: int = 14
    retry_cnt: int = 7
    rnr_retry: int = 7
    max_rd: int = 0
    psn: int = 0
    wqe_idx: int = 0
    state: int = QPS_RTS

    @property
    def mtu(self):
        return MTU_BYTES[self.pmtu]

    @property
    def ring_slots(self):
        return 1 << self.ring_log_size

    def image(self):
        values = {
            "state": self.state,
            "pmtu": self.pmtu,
            "dest_qpn": self.dest_qpn,
            "pkey": self.pkey,
            "dst_mac": self.dst_mac,
            "src_ip": self.src_ip,
            "dst_ip": self.dst_ip,
            "udp_sport": self.udp_sport,
            "tos": self.tos,
            "weight": self.weight - 1,
            "cqn": self.cqn,
            "ring_base": self.ring_base >> 8,
            "ring_log_size": self.ring_log_size,
            "timeout": self.timeout,
            "retry_cnt": self.retry_cnt,
            "rnr_retry": self.rnr_retry,
            "max_rd": self.max_rd,
            "psn": self.psn,
            "wqe_idx": self.wqe_idx,
        }
        word = 0
        for name, value in values.items():
            low, width = QPC_FIELDS[name]
            assert 0 <= value < (1 << width), f"{name} out of range"
            word |= value << low
        return word


def qpc_field(word, name):
    low, width = QPC_FIELDS[name]
    return (word >> low) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# WQE
# -----------------------------------------------------------------------------

WQE_SEND  = 0
WQE_WRITE = 1
WQE_READ  = 2

FLAG_INLINE    = 0x01
FLAG_SOLICITED = 0x02

WQE_SLOT   = 64
WQE_DATA   = 32
SGE_BYTES  = 16
MAX_SGES   = 14
MAX_INLINE = 224
MAX_SLOTS  = 4


@dataclass
class Sge:
    addr: int
    length: int
    lkey: int


@dataclass
class Wqe:
    opcode: int
    length: int = 0
    remote_addr: int = 0
    rkey: int = 0
    sges: list = field(default_factory=list)
    inline: bytes = None
    solicited: bool = False
    slot_count: int = 0
    wr_id: int = 0
    extra_flags: int = 0
    slot_byte: int = None       # byte 2 as written, when it is not the slot count itself

    def slots_needed(self):
        if self.inline is not None:
            data = len(self.inline)
        else:
            data = SGE_BYTES * len(self.sges)
        return max(1, (WQE_DATA + data + WQE_SLOT - 1) // WQE_SLOT)

    @property
    def slots(self):
        if self.slot_byte is not None:
            return min(max(self.slot_byte, 1), MAX_SLOTS)
        return self.slot_count or self.slots_needed()

    @property
    def message_length(self):
        """The length the block sends: an inline length above 224 is taken as 224."""
        if self.inline is not None:
            return min(self.length, MAX_INLINE)
        return self.length

    def encode(self):
        flags = self.extra_flags
        if self.inline is not None:
            flags |= FLAG_INLINE
        if self.solicited:
            flags |= FLAG_SOLICITED
        sge_count = 0 if self.inline is not None else len(self.sges)
        slots = self.slots
        data = bytearray(WQE_SLOT * slots)
        data[0] = self.opcode & 0xFF
        data[1] = flags
        data[2] = slots if self.slot_byte is None else self.slot_byte
        data[3] = sge_count
        data[4:8] = self.length.to_bytes(4, "little")
        data[8:16] = self.wr_id.to_bytes(8, "little")
        data[16:24] = self.remote_addr.to_bytes(8, "little")
        data[24:28] = self.rkey.to_bytes(4, "little")
        if self.inline is not None:
            data[WQE_DATA:WQE_DATA + len(self.inline)] = self.inline
        else:
            for index, sge in enumerate(self.sges):
                offset = WQE_DATA + SGE_BYTES * index
                data[offset:offset + 8] = sge.addr.to_bytes(8, "little")
                data[offset + 8:offset + 12] = sge.length.to_bytes(4, "little")
                data[offset + 12:offset + 16] = sge.lkey.to_bytes(4, "little")
        return bytes(data)


# -----------------------------------------------------------------------------
# Completion
# -----------------------------------------------------------------------------

CST_SUCCESS        = 0
CST_LOCAL_ACCESS   = 1
CST_REMOTE_ACCESS  = 2
CST_REMOTE_INVALID = 3
CST_REMOTE_OP      = 4
CST_RETRY_EXCEEDED = 5
CST_RNR_EXCEEDED   = 6
CST_FLUSHED        = 7

CQE_BYTES = 32


@dataclass(frozen=True)
class Cqe:
    wqe_idx: int
    qpn: int
    opcode: int
    status: int = CST_SUCCESS
    syndrome: int = 0


def decode_cqe(data):
    """Return (Cqe, phase, reserved bytes all zero)."""
    cqe = Cqe(
        wqe_idx=int.from_bytes(data[0:2], "little"),
        qpn=int.from_bytes(data[2:4], "little"),
        opcode=data[4],
        status=data[5],
        syndrome=data[6],
    )
    phase = data[31] >> 7
    clean = not any(data[7:31]) and (data[31] & 0x7F) == 0
    return cqe, phase, clean


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------

REC_ACK       = 1
REC_READ_RSP  = 2
REC_BUILD_ACK = 3
REC_BUILD_RD  = 4

SYN_ACK         = 0x1F
SYN_RNR         = 0x20
SYN_NAK_SEQ     = 0x60
SYN_NAK_INVALID = 0x61
SYN_NAK_ACCESS  = 0x62
SYN_NAK_OP      = 0x63


@dataclass
class Record:
    rtype: int
    qpn: int = 0
    psn: int = 0
    syndrome: int = 0
    msn: int = 0
    bth_opcode: int = 0
    addr: int = 0
    length: int = 0
    lkey: int = 0

    def encode(self):
        data = bytearray(32)
        data[0] = self.rtype
        data[1] = self.syndrome
        data[2:4] = self.qpn.to_bytes(2, "little")
        data[4:7] = self.psn.to_bytes(3, "little")
        data[8:11] = self.msn.to_bytes(3, "little")
        data[12] = self.bth_opcode
        data[16:24] = self.addr.to_bytes(8, "little")
        data[24:28] = self.length.to_bytes(4, "little")
        data[28:32] = self.lkey.to_bytes(4, "little")
        return bytes(data)
